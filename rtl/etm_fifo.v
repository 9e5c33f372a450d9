// ============================================================================
// etm_fifo.v : flop FIFO with show-ahead output
// ============================================================================

module etm_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [WIDTH-1:0]           push_data,
    input  wire                       pop,
    output wire [WIDTH-1:0]           pop_data,
    output wire                       empty,
    output wire                       full,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];

  reg [WIDTH-1:0] slot_q[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire do_push = push && !full;
  wire do_pop  = pop && !empty;

  // Pointer and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{(CNT_W-1){1'b0}}, do_push} - {{(CNT_W-1){1'b0}}, do_pop};
    end
  end

  // Storage
  always @(posedge clk) begin
    if (do_push) begin
      slot_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = slot_q[rd_ptr_q];
  assign empty    = (count_q == {CNT_W{1'b0}});
  assign full     = (count_q == FULL_COUNT);
  assign count    = count_q;

endmodule
