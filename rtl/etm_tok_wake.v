// ============================================================================
// etm_tok_wake.v : token lane wake-up times and results
// ============================================================================

module etm_tok_wake (
    clk,
    rst_n,
    mark_valid,
    mark_node,
    s6_valid,
    s6_op,
    s6_node,
    s6_time,
    s6_kind,
    s6_czero,
    s6_precip,
    s6_crecip,
    s6_peak,
    s6_commit_token,
    s6_eval_hr,
    s6_marked,
    s6_replaced,
    ins_valid,
    ins_node,
    ins_ptime,
    ins_pexact,
    ins_ctime,
    ins_cexact,
    touch_valid,
    touch_node,
    evres_valid,
    evres_node,
    evres_kind,
    evres_hr,
    evres_time,
    evres_exact,
    evres_stale,
    tbl_done
);

`include "etm_params.vh"
`include "etm_defs.vh"
`include "etm_tok_defs.vh"

  parameter integer NUM_NODES = 1024;

  localparam integer NODE_W = 16;
  localparam integer ADDR_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;

  input wire clk;
  input wire rst_n;

  input wire mark_valid;
  input wire [ADDR_W-1:0] mark_node;

  input wire s6_valid;
  input wire [TOK_OP_W-1:0] s6_op;
  input wire [ADDR_W-1:0] s6_node;
  input wire [TIME_W-1:0] s6_time;
  input wire s6_kind;
  input wire s6_czero;
  input wire [RATE_CODE_W-1:0] s6_precip;
  input wire [RATE_CODE_W-1:0] s6_crecip;
  input wire [TOKEN_W-1:0] s6_peak;
  input wire [TOKEN_W-1:0] s6_commit_token;
  input wire [HR_W-1:0] s6_eval_hr;
  input wire s6_marked;
  input wire s6_replaced;

  output wire [1:0] ins_valid;
  output wire [NODE_W-1:0] ins_node;
  output wire [TIME_W-1:0] ins_ptime;
  output wire ins_pexact;
  output wire [TIME_W-1:0] ins_ctime;
  output wire ins_cexact;
  output wire touch_valid;
  output wire [NODE_W-1:0] touch_node;

  output wire evres_valid;
  output wire [NODE_W-1:0] evres_node;
  output wire evres_kind;
  output wire [HR_W-1:0] evres_hr;
  output wire [TIME_W-1:0] evres_time;
  output wire evres_exact;
  output wire evres_stale;

  output wire tbl_done;

  integer i;

  // ==========================================================================
  // Wait units
  // ==========================================================================
  // A zero committed rate never refills, whatever its reciprocal and bucket
  // say. A bucket at or above zero needs no wait otherwise.
  wire [RATE_CODE_W-1:0] s6_commit_recip = s6_czero ? RECIP_NEVER : s6_crecip;
  wire [TOKEN_W-1:0]     s6_commit_wait  = s6_czero ? {TOKEN_W{1'b1}} : s6_commit_token;

  wire wait_pexact;
  wire wait_cexact;
  wire next_pexact;
  wire next_cexact;

  etm_tok_wait u_wait_peak (
      .clk       (clk),
      .token     (s6_peak),
      .recip_code(s6_precip),
      .start_time(s6_time),
      .wake_time (ins_ptime),
      .wake_exact(wait_pexact),
      .exact_next(next_pexact)
  );

  etm_tok_wait u_wait_commit (
      .clk       (clk),
      .token     (s6_commit_wait),
      .recip_code(s6_commit_recip),
      .start_time(s6_time),
      .wake_time (ins_ctime),
      .wake_exact(wait_cexact),
      .exact_next(next_cexact)
  );

  // ==========================================================================
  // Stages 7 to 10
  // ==========================================================================
  reg                sw_valid[7:10];
  reg [TOK_OP_W-1:0] sw_op[7:10];
  reg [ADDR_W-1:0]   sw_node[7:10];
  reg                sw_kind[7:10];
  reg                sw_neg_peak[7:9];
  reg                sw_neg_commit[7:9];
  reg                sw_czero[7:9];
  reg [HR_W-1:0]     sw_eval_hr[7:10];
  reg                sw_marked[7:10];
  reg                sw_replaced[7:9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 7; i <= 10; i = i + 1) begin
        sw_valid[i] <= 1'b0;
      end
    end else begin
      sw_valid[7] <= s6_valid;
      for (i = 8; i <= 10; i = i + 1) begin
        sw_valid[i] <= sw_valid[i-1];
      end
    end
  end

  // An evaluation is marked by every release or write that enters the lane
  // behind it
  always @(posedge clk) begin
    sw_op[7]         <= s6_op;
    sw_node[7]       <= s6_node;
    sw_kind[7]       <= s6_kind;
    sw_neg_peak[7]   <= s6_peak[TOKEN_W-1];
    sw_neg_commit[7] <= !s6_czero && s6_commit_token[TOKEN_W-1];
    sw_czero[7]      <= s6_czero;
    sw_eval_hr[7]    <= s6_eval_hr;
    sw_marked[7]     <= s6_marked || (mark_valid && (mark_node == s6_node));
    sw_replaced[7]   <= s6_replaced;
    for (i = 8; i <= 10; i = i + 1) begin
      sw_op[i]         <= sw_op[i-1];
      sw_node[i]       <= sw_node[i-1];
      sw_kind[i]       <= sw_kind[i-1];
      sw_eval_hr[i]    <= sw_eval_hr[i-1];
      sw_marked[i]     <= sw_marked[i-1] || (mark_valid && (mark_node == sw_node[i-1]));
    end
    for (i = 8; i <= 9; i = i + 1) begin
      sw_neg_peak[i]   <= sw_neg_peak[i-1];
      sw_neg_commit[i] <= sw_neg_commit[i-1];
      sw_czero[i]      <= sw_czero[i-1];
      sw_replaced[i]   <= sw_replaced[i-1];
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  wire [NODE_W-1:0] s10_node = {{(NODE_W - ADDR_W) {1'b0}}, sw_node[10]};

  // A table read or refresh that replaced a word retimes the node as a write
  // does. A pending entry computed from the lost word may be trusted, and it
  // would wake a node in debt with headroom 0. A release or an evaluation
  // sends its own request for the node.
  wire s9_release  = sw_valid[9] && (sw_op[9] == OP_RELEASE);
  wire s9_write    = sw_valid[9] && (sw_op[9] == OP_WRITE);
  wire s9_replaced = sw_valid[9] && sw_replaced[9] &&
                     ((sw_op[9] == OP_READ_CFG) || (sw_op[9] == OP_READ_BUCKET) ||
                      (sw_op[9] == OP_REFRESH));
  wire s9_retime   = s9_write || s9_replaced;

  // Insertion requests
  // The requests to the wheel are formed a stage early and leave from
  // registers, because the unit's clock tree takes most of their budget.
  //
  // A release that leaves a bucket at or above zero cancels that kind's
  // pending entry, because an older wake-up could otherwise land after the
  // scheduler has made committed picks on the newer headroom.
  reg [1:0] ins_valid_q;
  reg       ins_pexact_q;
  reg       ins_cexact_q;
  reg       touch_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_valid_q   <= 2'b00;
      ins_pexact_q  <= 1'b0;
      ins_cexact_q  <= 1'b0;
      touch_valid_q <= 1'b0;
    end else begin
      ins_valid_q   <= {(s9_release && sw_neg_commit[9]) || (s9_retime && !sw_czero[9]),
                        (s9_release && sw_neg_peak[9]) || s9_retime};
      ins_pexact_q  <= (s9_release && (sw_neg_peak[9] ? next_pexact : 1'b1)) ||
                       (s9_retime && next_pexact);
      ins_cexact_q  <= (s9_release && (sw_neg_commit[9] ? next_cexact : 1'b1)) ||
                       (s9_retime && (sw_czero[9] || next_cexact));
      touch_valid_q <= s9_retime;
    end
  end

  assign ins_valid   = ins_valid_q;
  assign ins_node    = s10_node;
  assign ins_pexact  = ins_pexact_q;
  assign ins_cexact  = ins_cexact_q;

  // A rate write sends its request after those of every earlier release,
  // with touch_valid, so that the wheel moves the node's pending entries to
  // the new times.
  assign touch_valid = touch_valid_q;
  assign touch_node  = s10_node;

  // A marked result misses a release that the wheel may already have acted
  // on, so the wheel does not trust it for a wake-up.
  assign evres_valid = sw_valid[10] && (sw_op[10] == OP_EVAL);
  assign evres_node  = s10_node;
  assign evres_kind  = sw_kind[10];
  assign evres_hr    = sw_eval_hr[10];
  assign evres_time  = sw_kind[10] ? ins_ctime : ins_ptime;
  assign evres_exact = sw_kind[10] ? wait_cexact : wait_pexact;
  assign evres_stale = sw_marked[10];

  assign tbl_done = sw_valid[10] &&
                    ((sw_op[10] == OP_WRITE) || (sw_op[10] == OP_READ_CFG) ||
                     (sw_op[10] == OP_READ_BUCKET));

endmodule
