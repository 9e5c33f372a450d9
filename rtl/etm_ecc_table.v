// ============================================================================
// etm_ecc_table.v : error counters of a table over several RAMs
// ============================================================================

module etm_ecc_table (
    clk,
    rst_n,
    clear,
    corr_event,
    uncorr_event,
    event_addr,
    status
);

  parameter integer SOURCES = 1;
  parameter integer ADDR_W = 16;

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 0;
  localparam integer TABLE_ADDR_W = ADDR_W + SOURCE_W;
  localparam integer SUM_W = $clog2(SOURCES + 1);

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [SOURCES-1:0] corr_event;
  input wire [SOURCES-1:0] uncorr_event;
  input wire [SOURCES*ADDR_W-1:0] event_addr;
  output wire [ECC_ST_W-1:0] status;

  integer                  s;

  // ==========================================================================
  // Events of the cycle
  // ==========================================================================
  // The table address of source s is {RAM address, s}, which is the queue
  // number for the scheduler's class banks. The lowest source with the worst
  // kind of error is the one captured.
  reg     [     SUM_W-1:0] corr_sum;
  reg     [     SUM_W-1:0] uncorr_sum;
  reg     [ECC_ADDR_W-1:0] corr_addr;
  reg     [ECC_ADDR_W-1:0] uncorr_addr;
  wire    [ECC_ADDR_W-1:0] table_addr  [0:SOURCES-1];

  genvar g;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_source
      wire [TABLE_ADDR_W-1:0] addr;

      if (SOURCE_W > 0) begin : g_index
        localparam [SOURCE_W-1:0] INDEX = g;
        assign addr = {event_addr[g*ADDR_W+:ADDR_W], INDEX};
      end else begin : g_single
        assign addr = event_addr[g*ADDR_W+:ADDR_W];
      end

      if (TABLE_ADDR_W < ECC_ADDR_W) begin : g_pad
        assign table_addr[g] = {{(ECC_ADDR_W - TABLE_ADDR_W) {1'b0}}, addr};
      end else begin : g_full
        assign table_addr[g] = addr;
      end
    end
  endgenerate

  always @* begin
    corr_sum    = {SUM_W{1'b0}};
    uncorr_sum  = {SUM_W{1'b0}};
    corr_addr   = {ECC_ADDR_W{1'b0}};
    uncorr_addr = {ECC_ADDR_W{1'b0}};
    for (s = SOURCES - 1; s >= 0; s = s - 1) begin
      corr_sum   = corr_sum + {{(SUM_W - 1) {1'b0}}, corr_event[s]};
      uncorr_sum = uncorr_sum + {{(SUM_W - 1) {1'b0}}, uncorr_event[s]};
      if (corr_event[s]) begin
        corr_addr = table_addr[s];
      end
      if (uncorr_event[s]) begin
        uncorr_addr = table_addr[s];
      end
    end
  end

  wire                   any_corr = |corr_event;
  wire                   any_uncorr = |uncorr_event;
  wire [ ECC_ADDR_W-1:0] worst_addr = any_uncorr ? uncorr_addr : corr_addr;

  // ==========================================================================
  // Counters and capture
  // ==========================================================================
  wire [ECC_COUNT_W-1:0] corr_count;
  wire [ECC_COUNT_W-1:0] uncorr_count;
  wire                   first_valid;
  wire                   first_uncorr;
  wire [ ECC_ADDR_W-1:0] first_addr;
  reg                    event_corr_q;
  reg                    event_uncorr_q;

  etm_ecc_err #(
      .ADDR_W (ECC_ADDR_W),
      .COUNT_W(ECC_COUNT_W),
      .EVENT_W(SUM_W)
  ) u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .corr_event  (corr_sum),
      .uncorr_event(uncorr_sum),
      .event_addr  (worst_addr),
      .corr_count  (corr_count),
      .uncorr_count(uncorr_count),
      .first_valid (first_valid),
      .first_uncorr(first_uncorr),
      .first_addr  (first_addr)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_corr_q   <= 1'b0;
      event_uncorr_q <= 1'b0;
    end else begin
      event_corr_q   <= any_corr;
      event_uncorr_q <= any_uncorr;
    end
  end

  // Status in the layout of etm_ram_ecc
  assign status = {
    event_uncorr_q, event_corr_q, first_uncorr, first_valid, first_addr, uncorr_count, corr_count
  };

endmodule
