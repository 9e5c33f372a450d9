// ============================================================================
// etm_sch_cache_arrive.v : arrival counts per subscriber and class
// ============================================================================

module etm_sch_cache_arrive (
    clk,
    init_active,
    init_addr,
    issue,
    issue_sub,
    op_valid,
    op_notice,
    op_class0,
    op_sub,
    arr_rd_en,
    arr_rd_sub,
    arr_rd_data,
    rel_arr_rd_en,
    rel_arr_rd_sub,
    rel_arr_rd_data,
    second_arr_rd_en,
    second_arr_rd_sub,
    second_arr_rd_data
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer ARR_W = 34;

  input  wire                 clk;
  input  wire                 init_active;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [13:0]          init_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Notice read and its count update
  input  wire                 issue;
  input  wire [SUB_IDX_W-1:0] issue_sub;
  input  wire                 op_valid;
  input  wire                 op_notice;
  input  wire                 op_class0;
  input  wire [SUB_IDX_W-1:0] op_sub;

  // Copies read by the activation, the release filter and the second activation
  input  wire                 arr_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [13:0]          arr_rd_sub;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [ARR_W-1:0]     arr_rd_data;
  input  wire                 rel_arr_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [13:0]          rel_arr_rd_sub;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [ARR_W-1:0]     rel_arr_rd_data;
  input  wire                 second_arr_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [13:0]          second_arr_rd_sub;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [ARR_W-1:0]     second_arr_rd_data;

  // ==========================================================================
  // Count update
  // ==========================================================================
  wire [ARR_W-1:0] arr_op_rd;
  reg  [ARR_W-1:0] arr_op_new;
  reg              arr_op_wr;

  always @(*) begin
    arr_op_wr  = op_valid && op_notice;
    arr_op_new = arr_op_rd;
    if (op_class0) begin
      arr_op_new[16:0] = arr_op_rd[16:0] + 1'b1;
    end else begin
      arr_op_new[33:17] = arr_op_rd[33:17] + 1'b1;
    end
  end

  // ==========================================================================
  // Count RAMs
  // ==========================================================================
  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(ARR_W)
  ) u_arrive (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr(issue_sub),
      .rd_data(arr_op_rd),
      .wr_en  (init_active || arr_op_wr),
      .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : op_sub),
      .wr_data(init_active ? {ARR_W{1'b0}} : arr_op_new)
  );

  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(ARR_W)
  ) u_arrive_copy (
      .clk    (clk),
      .rd_en  (arr_rd_en),
      .rd_addr(arr_rd_sub[SUB_IDX_W-1:0]),
      .rd_data(arr_rd_data),
      .wr_en  (init_active || arr_op_wr),
      .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : op_sub),
      .wr_data(init_active ? {ARR_W{1'b0}} : arr_op_new)
  );

  // The activation and the release filter both read in phase 1
  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(ARR_W)
  ) u_arrive_release (
      .clk    (clk),
      .rd_en  (rel_arr_rd_en),
      .rd_addr(rel_arr_rd_sub[SUB_IDX_W-1:0]),
      .rd_data(rel_arr_rd_data),
      .wr_en  (init_active || arr_op_wr),
      .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : op_sub),
      .wr_data(init_active ? {ARR_W{1'b0}} : arr_op_new)
  );

  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(ARR_W)
  ) u_arrive_second (
      .clk    (clk),
      .rd_en  (second_arr_rd_en),
      .rd_addr(second_arr_rd_sub[SUB_IDX_W-1:0]),
      .rd_data(second_arr_rd_data),
      .wr_en  (init_active || arr_op_wr),
      .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : op_sub),
      .wr_data(init_active ? {ARR_W{1'b0}} : arr_op_new)
  );

endmodule
