// ============================================================================
// etm_whl_queue.v : wheel queue marking entries overtaken by releases
// ============================================================================

module etm_whl_queue (
    clk,
    rst_n,
    notice_valid,
    notice_node,
    push,
    push_node,
    push_data,
    push_mark,
    pop,
    pop_node,
    pop_data,
    pop_mark,
    empty,
    count
);

  parameter integer DEPTH  = 4;
  parameter integer NODE_W = 8;
  parameter integer DATA_W = 8;

  localparam integer PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W    = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST   = LAST_INDEX[PTR_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire notice_valid;
  input wire [NODE_W-1:0] notice_node;

  input wire push;
  input wire [NODE_W-1:0] push_node;
  input wire [DATA_W-1:0] push_data;
  input wire push_mark;

  input wire pop;
  output wire [NODE_W-1:0] pop_node;
  output wire [DATA_W-1:0] pop_data;
  output wire pop_mark;

  output wire empty;
  output wire [COUNT_W-1:0] count;

  integer i;

  reg [NODE_W-1:0]  node_q[0:DEPTH-1];
  reg [DATA_W-1:0]  data_q[0:DEPTH-1];
  reg [DEPTH-1:0]   mark_q;
  reg [PTR_W-1:0]   rd_ptr_q;
  reg [PTR_W-1:0]   wr_ptr_q;
  reg [COUNT_W-1:0] count_q;

  // Pushes never exceed the depth, which the owner guarantees by its credits
  wire do_push = push;
  wire do_pop  = pop && !empty;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{(COUNT_W - 1) {1'b0}}, do_push} -
                 {{(COUNT_W - 1) {1'b0}}, do_pop};
    end
  end

  // ==========================================================================
  // Entries and marks
  // ==========================================================================
  // Free slots are compared as well, and their mark is set again by the push.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= {DEPTH{1'b0}};
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (notice_valid && (node_q[i] == notice_node)) begin
          mark_q[i] <= 1'b1;
        end
      end
      if (do_push) begin
        mark_q[wr_ptr_q] <= push_mark;
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      node_q[wr_ptr_q] <= push_node;
      data_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_node = node_q[rd_ptr_q];
  assign pop_data = data_q[rd_ptr_q];
  assign pop_mark = mark_q[rd_ptr_q];
  assign empty    = (count_q == {COUNT_W{1'b0}});
  assign count    = count_q;

endmodule
