// ============================================================================
// etm_whl_lane_issue.v : wheel lane operation issue
// ============================================================================

module etm_whl_lane_issue (
    clk,
    rst_n,
    init_done,
    ins_empty,
    ins_head,
    ins_pop,
    result_empty,
    result_node,
    result_head,
    result_mark,
    result_pop,
    wake_count,
    eval_count,
    cursor_q,
    coarse_due_q,
    coarse_slot_q,
    due_q,
    drain_now_valid,
    drain_now_head,
    drain_now_tail,
    queued_now_valid,
    drain_at_cursor,
    move_valid_q,
    move_head_q,
    move_tail_q,
    move_busy,
    unlink_q,
    unlink_node_q,
    unlink_slot_q,
    unlink_exact_q,
    unlink_list_q,
    do_eval,
    issue_detach,
    entry_rd_en,
    entry_rd_addr,
    next_rd_en,
    next_rd_addr,
    prev_rd_en,
    prev_rd_addr,
    head_rd_en,
    head_rd_addr,
    tail_rd_en,
    tail_rd_addr,
    exec_op,
    exec_node,
    exec_slot,
    exec_exact,
    exec_cancel,
    exec_retime,
    exec_reinsert,
    exec_hr,
    exec_list,
    exec_detach,
    exec_detach_list,
    exec_last,
    exec_overtaken
);

  parameter integer NUM_NODES = 256;

`include "etm_params.vh"
`include "etm_defs.vh"
`include "etm_whl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;

  input wire ins_empty;
  input wire [INS_W-1:0] ins_head;
  output wire ins_pop;
  input wire result_empty;
  input wire [NODE_W-1:0] result_node;
  input wire [RESULT_W-1:0] result_head;
  input wire result_mark;
  output wire result_pop;
  input wire [$clog2(QUEUE_DEPTH+1)-1:0] wake_count;
  input wire [$clog2(QUEUE_DEPTH+1)-1:0] eval_count;

  input wire [SLOT_W-1:0] cursor_q;
  input wire coarse_due_q;
  input wire [COARSE_W-1:0] coarse_slot_q;
  input wire due_q;
  input wire drain_now_valid;
  input wire [NODE_W-1:0] drain_now_head;
  input wire [NODE_W-1:0] drain_now_tail;
  input wire queued_now_valid;
  input wire drain_at_cursor;
  input wire move_valid_q;
  input wire [LINK_W-1:0] move_head_q;
  input wire [NODE_W-1:0] move_tail_q;
  input wire move_busy;

  input wire unlink_q;
  input wire [NODE_W-1:0] unlink_node_q;
  input wire [SLOT_W-1:0] unlink_slot_q;
  input wire unlink_exact_q;
  input wire [LIST_W-1:0] unlink_list_q;
  input wire do_eval;

  output wire [1:0] issue_detach;

  output reg entry_rd_en;
  output reg [NODE_W-1:0] entry_rd_addr;
  output reg next_rd_en;
  output reg [NODE_W-1:0] next_rd_addr;
  output reg prev_rd_en;
  output reg [NODE_W-1:0] prev_rd_addr;
  output reg head_rd_en;
  output reg [LIST_W-1:0] head_rd_addr;
  output reg tail_rd_en;
  output reg [LIST_W-1:0] tail_rd_addr;

  output reg [3:0] exec_op;
  output reg [NODE_W-1:0] exec_node;
  output reg [SLOT_W-1:0] exec_slot;
  output reg exec_exact;
  output reg exec_cancel;
  output reg exec_retime;
  output reg exec_reinsert;
  output reg [HR_W-1:0] exec_hr;
  output reg [LIST_W-1:0] exec_list;
  output reg [1:0] exec_detach;
  output reg [LIST_W-1:0] exec_detach_list;
  output reg exec_last;
  output reg exec_overtaken;

  // Evaluations out and results not yet back
  reg [OUT_W-1:0] eval_out_q;

  // ==========================================================================
  // Issue conditions
  // ==========================================================================
  wire exec_drain    = (exec_op == OP_DRAIN);
  wire exec_move     = (exec_op == OP_MOVE);
  wire exec_may_wake = exec_drain || (exec_op == OP_RESULT);
  wire exec_may_eval = exec_drain || (exec_op == OP_RESULT);

  wire [FILL_W-1:0] wake_fill   = {1'b0, wake_count} + {{(FILL_W - 1) {1'b0}}, exec_may_wake};
  wire [FILL_W-1:0] eval_fill   = {1'b0, eval_count} + {{(FILL_W - 1) {1'b0}}, exec_may_eval};
  wire [OUT_W:0]    credit_fill = {1'b0, eval_out_q} + {{OUT_W{1'b0}}, exec_may_eval};

  wire wake_room   = wake_fill < QUEUE_LIMIT;
  wire eval_room   = eval_fill < QUEUE_LIMIT;
  wire credit_room = credit_fill < CREDIT_LIMIT;

  // Retime of a listed entry: the insertion reads the entry, its links and
  // flags (held), the unlink reads the list's tail and takes the entry out,
  // and the insertion is issued again to append it at its new time. Nothing
  // else is issued meanwhile, so the lists do not change under it.
  wire exec_retiming = (exec_op == OP_INSERT) && exec_retime;
  wire hold          = exec_retiming;
  wire reinsert      = (exec_op == OP_UNLINK);

  wire can_ins    = init_done && !ins_empty;
  // A result returns its credit, so a result evaluated again needs none
  wire can_result = init_done && !result_empty && wake_room && eval_room;
  wire can_move   = init_done && move_valid_q && !exec_move;
  wire can_drain  = init_done && drain_now_valid && wake_room && eval_room && credit_room;

  reg [3:0] issue_op;

  always @(*) begin
    if (hold) begin
      issue_op = OP_NONE;
    end else if (unlink_q) begin
      issue_op = OP_UNLINK;
    end else if (reinsert || can_ins) begin
      issue_op = OP_INSERT;
    end else if (can_result) begin
      issue_op = OP_RESULT;
    end else if (can_drain) begin
      issue_op = OP_DRAIN;
    end else if (can_move) begin
      issue_op = OP_MOVE;
    end else begin
      issue_op = OP_NONE;
    end
  end

  assign ins_pop    = (issue_op == OP_INSERT) && !reinsert;
  assign result_pop = (issue_op == OP_RESULT);

  // One detach in flight at a time, which also covers the lag of due_q
  wire lists_free  = !hold && (issue_op != OP_INSERT) && (issue_op != OP_RESULT) &&
                     (issue_op != OP_MOVE) && (issue_op != OP_UNLINK);
  wire detach_idle = init_done && lists_free && (exec_detach == DETACH_NONE);
  wire can_coarse  = detach_idle && coarse_due_q && !move_busy;
  wire can_fine    = detach_idle && !coarse_due_q && !queued_now_valid && !drain_at_cursor &&
                     due_q;

  assign issue_detach = can_coarse ? DETACH_COARSE :
                        can_fine ? DETACH_FINE : DETACH_NONE;
  wire [LIST_W-1:0] issue_detach_list = can_coarse ? {1'b1, coarse_slot_q} :
                                                     {1'b0, cursor_q[FINE_W-1:0]};

  // ==========================================================================
  // Issue fields
  // ==========================================================================
  wire [HR_W-1:0]   result_hr    = result_head[SLOT_W+1+:HR_W];
  wire [SLOT_W-1:0] result_slot  = result_head[1+:SLOT_W];
  wire              result_exact = result_head[0];
  wire              result_late  = result_hr[HR_W-1];

  reg [NODE_W-1:0] issue_node;
  reg [SLOT_W-1:0] issue_slot;
  reg              issue_exact;
  reg              issue_cancel;
  reg              issue_retime;
  reg              issue_reinsert;
  reg              issue_last;

  always @(*) begin
    issue_node   = {NODE_W{1'b0}};
    issue_slot   = cursor_q;
    issue_exact  = 1'b0;
    issue_cancel = 1'b0;
    issue_retime = 1'b0;
    issue_last   = 1'b0;
    issue_reinsert = reinsert;
    case (issue_op)
      OP_INSERT: begin
        if (reinsert) begin
          issue_node  = unlink_node_q;
          issue_slot  = unlink_slot_q;
          issue_exact = unlink_exact_q;
        end else begin
          issue_node   = ins_head[SLOT_W+3+:NODE_W];
          issue_slot   = ins_head[3+:SLOT_W];
          issue_exact  = ins_head[2];
          issue_cancel = ins_head[1];
          issue_retime = ins_head[0];
        end
      end
      OP_UNLINK: begin
        issue_node = unlink_node_q;
        issue_slot = unlink_slot_q;
      end
      OP_RESULT: begin
        // A result at or above zero is queued again only when it went stale
        // during its evaluation, and then for the next slot due.
        issue_node  = result_node;
        issue_slot  = result_late ? result_slot : cursor_q;
        issue_exact = result_exact;
      end
      OP_MOVE: begin
        issue_node = move_head_q[NODE_W-1:0];
        issue_slot = move_head_q[NODE_W+:SLOT_W];
        issue_last = (move_head_q[NODE_W-1:0] == move_tail_q);
      end
      OP_DRAIN: begin
        issue_node = drain_now_head;
        issue_last = (drain_now_head == drain_now_tail);
      end
      default: begin
      end
    endcase
  end

  // Slot list of a time: behind the cursor to the cursor slot, within one
  // turn to its fine slot, later to its coarse slot
  wire [SLOT_W-1:0] issue_ahead = issue_slot - cursor_q;

  reg [LIST_W-1:0] issue_list;

  always @(*) begin
    if (issue_op == OP_UNLINK) begin
      issue_list = unlink_list_q;
    end else if (issue_ahead[SLOT_W-1]) begin
      issue_list = {1'b0, cursor_q[FINE_W-1:0]};
    end else if (issue_ahead[SLOT_W-2:FINE_W] == {(SLOT_W - 1 - FINE_W) {1'b0}}) begin
      issue_list = {1'b0, issue_slot[FINE_W-1:0]};
    end else begin
      issue_list = {1'b1, issue_slot[FINE_W+:COARSE_W]};
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================
  always @(*) begin
    entry_rd_en   = (issue_op != OP_NONE);
    entry_rd_addr = issue_node;
    next_rd_en    = (issue_op == OP_MOVE) || (issue_op == OP_DRAIN) || issue_retime;
    next_rd_addr  = issue_node;
    prev_rd_en    = issue_retime;
    prev_rd_addr  = issue_node;
    head_rd_en    = (issue_detach != DETACH_NONE);
    head_rd_addr  = issue_detach_list;
    tail_rd_en    = !lists_free || (issue_detach != DETACH_NONE);
    tail_rd_addr  = lists_free ? issue_detach_list : issue_list;
  end

  // ==========================================================================
  // Second stage registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_op     <= OP_NONE;
      exec_detach <= DETACH_NONE;
    end else begin
      exec_op     <= issue_op;
      exec_detach <= issue_detach;
    end
  end

  always @(posedge clk) begin
    exec_node        <= issue_node;
    exec_slot        <= issue_slot;
    exec_exact       <= issue_exact;
    exec_cancel      <= issue_cancel;
    exec_retime      <= issue_retime;
    exec_reinsert    <= issue_reinsert;
    exec_hr          <= result_hr;
    exec_list        <= issue_list;
    exec_last        <= issue_last;
    exec_overtaken   <= (issue_op == OP_RESULT) && result_mark;
    exec_detach_list <= issue_detach_list;
  end

  // ==========================================================================
  // Evaluation credits
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_out_q <= {OUT_W{1'b0}};
    end else begin
      eval_out_q <= eval_out_q + {{(OUT_W - 1) {1'b0}}, do_eval} -
                    {{(OUT_W - 1) {1'b0}}, (exec_op == OP_RESULT)};
    end
  end

endmodule
