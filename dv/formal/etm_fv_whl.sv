// ============================================================================
// etm_fv_whl.sv : timing wheel harness for the conservation proof
// ============================================================================

// Free inputs are wider than the built indices and some unit outputs are
// not looked at, so unused bits are expected here.
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_whl (
    input wire        clk,
    input wire        rst_n,
    input wire [ 1:0] want_ins,
    input wire [15:0] pick_node,
    input wire [31:0] pick_pwait,
    input wire [31:0] pick_cwait,
    input wire        pick_pexact,
    input wire        pick_cexact,
    input wire        want_touch,
    input wire [15:0] pick_touch,
    input wire        want_result,
    input wire [25:0] pick_hr,
    input wire [31:0] pick_rwait,
    input wire        pick_rexact,
    input wire        pick_rstale,
    input wire        want_notice,
    input wire [15:0] pick_notice,
    input wire        pick_wake_ready,
    input wire        pick_eval_ready
);

  parameter integer NUM_NODES = 4;

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer NODE_W = $clog2(NUM_NODES);
  localparam integer SPAN_W = $clog2(FINE_SLOTS * COARSE_SLOTS * FINE_SLOT_CYCLES);
  localparam integer PEND_DEPTH = 8;
  localparam integer PEND_W = 3;

  // ==========================================================================
  // Time base
  // ==========================================================================
  reg [TIME_W-1:0] now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {TIME_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // ==========================================================================
  // Token engine side
  // ==========================================================================
  // Waits run from one cycle to the full coarse span, one request pair per
  // slot, none before the wheel has swept its tables.
  reg ins_q;
  reg result_q;
  wire init_done;

  // A request of each kind is an insertion, or without ins_valid and with
  // its exact bit a cancel. touch_valid makes it a rate write's retime.
  wire request = !ins_q && init_done;
  wire [1:0] ins_valid = request ? want_ins : 2'b00;
  wire ins_pexact = request && pick_pexact;
  wire ins_cexact = request && pick_cexact;
  wire touch_valid = request && want_touch;
  wire [15:0] ins_node = {{(16 - NODE_W) {1'b0}}, pick_node[NODE_W-1:0]};
  wire [15:0] touch_node = ins_node;

  // Release notices of any node in any cycle
  wire notice_valid = want_notice && init_done;
  wire [15:0] notice_node = {{(16 - NODE_W) {1'b0}}, pick_notice[NODE_W-1:0]};
  wire [TIME_W-1:0] ins_ptime = now_q + {{(TIME_W - SPAN_W) {1'b0}}, pick_pwait[SPAN_W-1:0]} + 1'b1;
  wire [TIME_W-1:0] ins_ctime = now_q + {{(TIME_W - SPAN_W) {1'b0}}, pick_cwait[SPAN_W-1:0]} + 1'b1;

  // Evaluations are answered in request order
  wire              eval_valid;
  wire [      15:0] eval_node;
  wire              eval_kind;
  wire              eval_ready = pick_eval_ready;
  wire              wake_ready = pick_wake_ready;
  wire              result_wanted = want_result;

  reg  [NODE_W:0]   pend_q      [0:PEND_DEPTH-1];
  reg  [PEND_W-1:0] pend_head_q;
  reg  [PEND_W-1:0] pend_tail_q;
  reg  [  PEND_W:0] pend_count_q;

  wire              eval_take = eval_valid && eval_ready;
  wire              evres_valid = result_wanted && (pend_count_q != 0) && !result_q;
  wire [NODE_W:0]   pend_word = pend_q[pend_head_q];
  wire [      15:0] evres_node = {{(16 - NODE_W) {1'b0}}, pend_word[NODE_W-1:0]};
  wire              evres_kind = pend_word[NODE_W];
  wire [TIME_W-1:0] evres_time = now_q + {{(TIME_W - SPAN_W) {1'b0}}, pick_rwait[SPAN_W-1:0]} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_q        <= 1'b0;
      result_q     <= 1'b0;
      pend_head_q  <= {PEND_W{1'b0}};
      pend_tail_q  <= {PEND_W{1'b0}};
      pend_count_q <= {(PEND_W + 1) {1'b0}};
    end else begin
      ins_q        <= |{ins_valid, ins_pexact, ins_cexact};
      result_q     <= evres_valid;
      pend_count_q <= pend_count_q + eval_take - evres_valid;
      if (eval_take) begin
        pend_tail_q <= pend_tail_q + 1'b1;
      end
      if (evres_valid) begin
        pend_head_q <= pend_head_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (eval_take) begin
      pend_q[pend_tail_q] <= {eval_kind, eval_node[NODE_W-1:0]};
    end
  end

  // ==========================================================================
  // Wheel
  // ==========================================================================
  wire            wake_valid;
  wire [    15:0] wake_node;
  wire            wake_kind;
  wire [HR_W-1:0] wake_hr;

  etm_whl #(
      .NUM_NODES(NUM_NODES)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now_q),
      .ins_valid  (ins_valid),
      .ins_node   (ins_node),
      .ins_ptime  (ins_ptime),
      .ins_pexact (ins_pexact),
      .ins_ctime  (ins_ctime),
      .ins_cexact (ins_cexact),
      .touch_valid(touch_valid),
      .touch_node (touch_node),
      .eval_valid (eval_valid),
      .eval_ready (eval_ready),
      .eval_node  (eval_node),
      .eval_kind  (eval_kind),
      .evres_valid(evres_valid),
      .evres_node (evres_node),
      .evres_kind (evres_kind),
      .evres_hr   (pick_hr[HR_W-1:0]),
      .evres_time (evres_time),
      .evres_exact (pick_rexact),
      .evres_stale (pick_rstale),
      .notice_valid(notice_valid),
      .notice_node (notice_node),
      .wake_valid (wake_valid),
      .wake_ready (wake_ready),
      .wake_node  (wake_node),
      .wake_kind  (wake_kind),
      .wake_hr    (wake_hr),
      .init_done  (init_done)
  );

  // ==========================================================================
  // Reset of the proof
  // ==========================================================================
`ifdef FORMAL
  reg start_q = 1'b1;

  always @(posedge clk) begin
    start_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !start_q);
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
