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

  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire corr_event;
  input wire uncorr_event;
  input wire [ADDR_W-1:0] event_addr;
  output reg [COUNT_W-1:0] corr_count;
  output reg [COUNT_W-1:0] uncorr_count;
  output reg first_valid;
  output reg first_uncorr;
  output reg [ADDR_W-1:0] first_addr;

  // An uncorrectable error replaces a captured corrected one, so the address
  // of the worst error seen since the clear is kept.
  wire any_event = corr_event || uncorr_event;
  wire keep_first = first_valid && !clear && (first_uncorr || !uncorr_event);
  wire capture = any_event && !keep_first;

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
        corr_count <= {{(COUNT_W - 1) {1'b0}}, corr_event};
      end else if (corr_event && (corr_count != COUNT_MAX)) begin
        corr_count <= corr_count + 1'b1;
      end

      if (clear) begin
        uncorr_count <= {{(COUNT_W - 1) {1'b0}}, uncorr_event};
      end else if (uncorr_event && (uncorr_count != COUNT_MAX)) begin
        uncorr_count <= uncorr_count + 1'b1;
      end

      if (capture) begin
        first_valid  <= 1'b1;
        first_uncorr <= uncorr_event;
        first_addr   <= event_addr;
      end else if (clear) begin
        first_valid  <= 1'b0;
        first_uncorr <= 1'b0;
        first_addr   <= {ADDR_W{1'b0}};
      end
    end
  end

endmodule
