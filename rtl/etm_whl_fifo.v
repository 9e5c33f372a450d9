// ============================================================================
// etm_whl_fifo.v : show-ahead FIFO with next head
// ============================================================================

module etm_whl_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [WIDTH-1:0]           push_data,
    input  wire                       pop,
    output wire [WIDTH-1:0]           pop_data,
    output wire                       empty,
    output wire                       full,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire [WIDTH-1:0]           next_data,
    output wire                       next_empty
);

  localparam integer PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W      = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST       = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];

  reg [WIDTH-1:0] slot_q[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire do_push = push && !full;
  wire do_pop  = pop && !empty;

  wire [PTR_W-1:0] rd_ptr_next = !do_pop ? rd_ptr_q :
                                 (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
  wire [CNT_W-1:0] count_next  = count_q + {{(CNT_W - 1) {1'b0}}, do_push} -
                                 {{(CNT_W - 1) {1'b0}}, do_pop};

  // ==========================================================================
  // Pointer and count
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_next;
      count_q  <= count_next;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  always @(posedge clk) begin
    if (do_push) begin
      slot_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = slot_q[rd_ptr_q];
  assign empty    = (count_q == {CNT_W{1'b0}});
  assign full     = (count_q == FULL_COUNT);
  assign count    = count_q;

  // Head of the next cycle. The write pointer meets the next read pointer
  // with a push allowed only when the FIFO is empty after the pop.
  assign next_data  = (do_push && (wr_ptr_q == rd_ptr_next)) ? push_data : slot_q[rd_ptr_next];
  assign next_empty = (count_next == {CNT_W{1'b0}});

endmodule
