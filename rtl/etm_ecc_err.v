// ============================================================================
// etm_ecc_err.v : per-table ECC error counters and capture
// ============================================================================

module etm_ecc_err (
    clk,
    rst_n,
    clear,
    corr_event,
    uncorr_event,
    event_addr,
    corr_count,
    uncorr_count,
    first_valid,
    first_uncorr,
    first_addr
);

  parameter integer ADDR_W = 16;
  parameter integer COUNT_W = 16;
  parameter integer EVENT_W = 1;

  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clear;
  // Number of errors of each kind in the cycle
  input wire [EVENT_W-1:0] corr_event;
  input wire [EVENT_W-1:0] uncorr_event;
  input wire [ADDR_W-1:0] event_addr;
  output reg [COUNT_W-1:0] corr_count;
  output reg [COUNT_W-1:0] uncorr_count;
  output reg first_valid;
  output reg first_uncorr;
  output reg [ADDR_W-1:0] first_addr;

  // An uncorrectable error replaces a captured corrected one, so the address
  // of the worst error seen since the clear is kept.
  wire any_corr = |corr_event;
  wire any_uncorr = |uncorr_event;
  wire keep_first = first_valid && !clear && (first_uncorr || !any_uncorr);
  wire capture = (any_corr || any_uncorr) && !keep_first;

  wire [COUNT_W:0] corr_next = {1'b0, corr_count} + {{(COUNT_W + 1 - EVENT_W) {1'b0}}, corr_event};
  wire [COUNT_W:0] uncorr_next = {1'b0, uncorr_count} +
                                 {{(COUNT_W + 1 - EVENT_W) {1'b0}}, uncorr_event};

  // A clear in the same cycle as an event keeps that event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_count   <= {COUNT_W{1'b0}};
      uncorr_count <= {COUNT_W{1'b0}};
      first_valid  <= 1'b0;
      first_uncorr <= 1'b0;
      first_addr   <= {ADDR_W{1'b0}};
    end else begin
      if (clear) begin
        corr_count <= {{(COUNT_W - EVENT_W) {1'b0}}, corr_event};
      end else if (corr_next[COUNT_W]) begin
        corr_count <= COUNT_MAX;
      end else begin
        corr_count <= corr_next[COUNT_W-1:0];
      end

      if (clear) begin
        uncorr_count <= {{(COUNT_W - EVENT_W) {1'b0}}, uncorr_event};
      end else if (uncorr_next[COUNT_W]) begin
        uncorr_count <= COUNT_MAX;
      end else begin
        uncorr_count <= uncorr_next[COUNT_W-1:0];
      end

      if (capture) begin
        first_valid  <= 1'b1;
        first_uncorr <= any_uncorr;
        first_addr   <= event_addr;
      end else if (clear) begin
        first_valid  <= 1'b0;
        first_uncorr <= 1'b0;
        first_addr   <= {ADDR_W{1'b0}};
      end
    end
  end

endmodule
