// ============================================================================
// etm_tok_issue.v : token lane operation select
// ============================================================================

module etm_tok_issue (
    clk,
    rst_n,
    now,
    init_done,
    rel_valid,
    rel_node,
    rel_time,
    rel_debit,
    rel_commit,
    tbl_valid,
    tbl_write,
    tbl_bucket,
    tbl_node,
    tbl_done,
    eval_valid,
    eval_ready,
    eval_node,
    eval_kind,
    issue_release,
    issue_tbl,
    s0_valid,
    s0_op,
    s0_node,
    s0_time,
    s0_debit,
    s0_commit,
    s0_kind
);

`include "etm_params.vh"
`include "etm_defs.vh"
`include "etm_tok_defs.vh"

  parameter integer NUM_NODES = 1024;

  localparam integer NODE_W      = 16;
  localparam integer ADDR_W      = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam integer AGE_W       = 5;
  localparam integer SWEEP_AGE_W = 4;
  localparam integer LAST_INDEX  = NUM_NODES - 1;

  localparam [ADDR_W-1:0] LAST_NODE = LAST_INDEX[ADDR_W-1:0];
  localparam [AGE_W-1:0]  AGE_LIMIT = 5'd24;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] now;
  input wire init_done;

  // Node numbers above the lane's own width are zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rel_valid;
  input wire [NODE_W-1:0] rel_node;
  input wire [TIME_W-1:0] rel_time;
  input wire [DEBIT_W-1:0] rel_debit;
  input wire rel_commit;

  input wire tbl_valid;
  input wire tbl_write;
  input wire tbl_bucket;
  input wire [NODE_W-1:0] tbl_node;
  input wire tbl_done;

  input wire eval_valid;
  output wire eval_ready;
  input wire [NODE_W-1:0] eval_node;
  input wire eval_kind;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire issue_release;
  output wire issue_tbl;
  output reg s0_valid;
  output reg [TOK_OP_W-1:0] s0_op;
  output reg [ADDR_W-1:0] s0_node;
  output reg [TIME_W-1:0] s0_time;
  output reg [DEBIT_W-1:0] s0_debit;
  output reg s0_commit;
  output reg s0_kind;

  // A release always takes the cycle it arrives in, so a background
  // operation never sees a later time than a release behind it. A table
  // request or the sweep that has waited too long goes ahead of evaluations,
  // so that neither is starved by a busy wheel.
  reg                   tbl_issued;
  reg [AGE_W-1:0]       tbl_age;
  reg [ADDR_W-1:0]      sweep_node;
  reg [SWEEP_AGE_W-1:0] sweep_age;

  wire tbl_pending  = tbl_valid && !tbl_issued;
  wire tbl_urgent   = tbl_pending && (tbl_age >= AGE_LIMIT);
  wire sweep_urgent = &sweep_age;
  wire lane_free    = init_done && !rel_valid;

  assign eval_ready = lane_free && !tbl_urgent && !sweep_urgent;

  wire issue_eval    = eval_valid && eval_ready;
  wire issue_refresh = lane_free && !issue_eval && !issue_tbl;

  assign issue_release = init_done && rel_valid;
  assign issue_tbl     = lane_free && tbl_pending && !issue_eval && !(sweep_urgent && !tbl_urgent);

  always @* begin
    s0_valid  = issue_release || issue_eval || issue_tbl || issue_refresh;
    s0_op     = OP_REFRESH;
    s0_node   = sweep_node;
    s0_time   = now;
    s0_debit  = {DEBIT_W{1'b0}};
    s0_commit = 1'b0;
    s0_kind   = 1'b0;
    if (issue_release) begin
      s0_op     = OP_RELEASE;
      s0_node   = rel_node[ADDR_W-1:0];
      s0_time   = rel_time;
      s0_debit  = rel_debit;
      s0_commit = rel_commit;
    end else if (issue_eval) begin
      s0_op   = OP_EVAL;
      s0_node = eval_node[ADDR_W-1:0];
      s0_kind = eval_kind;
    end else if (issue_tbl) begin
      s0_op   = tbl_write ? OP_WRITE : (tbl_bucket ? OP_READ_BUCKET : OP_READ_CFG);
      s0_node = tbl_node[ADDR_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_issued <= 1'b0;
      tbl_age    <= {AGE_W{1'b0}};
      sweep_node <= {ADDR_W{1'b0}};
      sweep_age  <= {SWEEP_AGE_W{1'b0}};
    end else begin
      if (issue_tbl) begin
        tbl_issued <= 1'b1;
      end else if (tbl_done) begin
        tbl_issued <= 1'b0;
      end

      if (!tbl_pending || issue_tbl) begin
        tbl_age <= {AGE_W{1'b0}};
      end else if (!(&tbl_age)) begin
        tbl_age <= tbl_age + 1'b1;
      end

      if (issue_refresh) begin
        sweep_node <= (sweep_node == LAST_NODE) ? {ADDR_W{1'b0}} : sweep_node + 1'b1;
        sweep_age  <= {SWEEP_AGE_W{1'b0}};
      end else if (init_done && !sweep_urgent) begin
        sweep_age <= sweep_age + 1'b1;
      end
    end
  end

endmodule
