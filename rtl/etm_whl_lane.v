// ============================================================================
// etm_whl_lane.v : fine and coarse wheel of one wake-up kind
// ============================================================================

module etm_whl_lane (
    clk,
    rst_n,
    now_slot,
    ins_valid,
    ins_node,
    ins_time,
    ins_exact,
    ins_cancel,
    ins_retime,
    evres_valid,
    evres_node,
    evres_hr,
    evres_time,
    evres_exact,
    evres_stale,
    notice_valid,
    notice_node,
    wake_valid,
    wake_ready,
    wake_node,
    wake_hr,
    eval_valid,
    eval_ready,
    eval_node,
    init_done
);

  parameter integer NUM_NODES = 256;

`include "etm_params.vh"
`include "etm_defs.vh"

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam integer NODE_W      = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam integer CYCLE_BITS  = $clog2(FINE_SLOT_CYCLES);
  localparam integer FINE_W      = $clog2(FINE_SLOTS);
  localparam integer COARSE_W    = $clog2(COARSE_SLOTS);
  localparam integer SLOT_W      = TIME_W - CYCLE_BITS;
  localparam integer LISTS       = FINE_SLOTS + COARSE_SLOTS;
  localparam integer LIST_W      = $clog2(LISTS);
  localparam integer INIT_COUNT  = (LISTS > NUM_NODES) ? LISTS : NUM_NODES;
  localparam integer INIT_W      = $clog2(INIT_COUNT);
  localparam integer INIT_LAST_I = INIT_COUNT - 1;
  localparam [INIT_W:0] INIT_LAST  = INIT_LAST_I[INIT_W:0];
  localparam [INIT_W:0] INIT_NODES = NUM_NODES[INIT_W:0];

  // Entry word: pending, stale, exact, cancelled, retimed, listed, the
  // epoch of its list when appended, and that list
  localparam integer ENTRY_W     = LIST_W + 7;
  localparam integer PENDING_BIT = LIST_W + 6;
  localparam integer STALE_BIT   = LIST_W + 5;
  localparam integer EXACT_BIT   = LIST_W + 4;
  localparam integer CANCEL_BIT  = LIST_W + 3;
  localparam integer RETIME_BIT  = LIST_W + 2;
  localparam integer LISTED_BIT  = LIST_W + 1;
  localparam integer EPOCH_BIT   = LIST_W;

  // Link word in the head and next tables: due slot, node
  localparam integer LINK_W      = SLOT_W + NODE_W;

  // Previous word: valid, node. Tail word: list epoch, valid, node.
  localparam integer PREV_W      = NODE_W + 1;
  localparam integer TAIL_W      = NODE_W + 2;

  localparam integer QUEUE_DEPTH  = 4;

  // A retime holds the issue stage for three cycles, and requests may arrive
  // in consecutive cycles meanwhile.
  localparam integer INS_DEPTH    = 8;
  localparam integer EVAL_CREDITS = 4;
  localparam integer OUT_W        = $clog2(EVAL_CREDITS + 1);
  localparam integer FILL_W       = $clog2(QUEUE_DEPTH + 1) + 1;
  localparam [FILL_W-1:0] QUEUE_LIMIT  = QUEUE_DEPTH[FILL_W-1:0];
  localparam [OUT_W:0]    CREDIT_LIMIT = EVAL_CREDITS[OUT_W:0];

  // Notices kept for drains. A release's insertion request is issued eleven
  // cycles after its notice, and a drain issued up to then misses it. The
  // notice of the release that made the entry is always older.
  localparam integer NOTICE_DEPTH = 11;

  localparam [3:0] OP_NONE     = 4'd0;
  localparam [3:0] OP_INSERT   = 4'd1;
  localparam [3:0] OP_UNLINK   = 4'd2;
  localparam [3:0] OP_RESULT   = 4'd3;
  localparam [3:0] OP_MOVE     = 4'd4;
  localparam [3:0] OP_DRAIN    = 4'd5;

  // Detach, issued beside any operation that leaves the slot tables free
  localparam [1:0] DETACH_NONE   = 2'd0;
  localparam [1:0] DETACH_FINE   = 2'd1;
  localparam [1:0] DETACH_COARSE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [SLOT_W-1:0] now_slot;

  input wire ins_valid;
  input wire [NODE_W-1:0] ins_node;
  input wire [TIME_W-1:0] ins_time;
  input wire ins_exact;
  input wire ins_cancel;
  input wire ins_retime;

  input wire evres_valid;
  input wire [NODE_W-1:0] evres_node;
  input wire [HR_W-1:0] evres_hr;
  input wire [TIME_W-1:0] evres_time;
  input wire evres_exact;
  input wire evres_stale;

  input wire notice_valid;
  input wire [NODE_W-1:0] notice_node;

  output wire wake_valid;
  input wire wake_ready;
  output wire [NODE_W-1:0] wake_node;
  output wire [HR_W-1:0] wake_hr;

  output wire eval_valid;
  input wire eval_ready;
  output wire [NODE_W-1:0] eval_node;

  output reg init_done;

  // Second stage
  reg [3:0]          exec_op;
  reg [NODE_W-1:0]   exec_node;
  reg [SLOT_W-1:0]   exec_slot;
  reg                exec_exact;
  reg                exec_cancel;
  reg                exec_retime;
  reg                exec_reinsert;
  reg [HR_W-1:0]     exec_hr;
  reg [LIST_W-1:0]   exec_list;
  reg [1:0]          exec_detach;
  reg [LIST_W-1:0]   exec_detach_list;
  reg                exec_last;
  reg                exec_overtaken;

  // Retime held between its reads and the unlink
  reg                unlink_q;
  reg [NODE_W-1:0]   unlink_node_q;
  reg [SLOT_W-1:0]   unlink_slot_q;
  reg                unlink_exact_q;
  reg [LIST_W-1:0]   unlink_list_q;
  reg                unlink_epoch_q;
  reg [PREV_W-1:0]   unlink_prev_q;
  reg [LINK_W-1:0]   unlink_next_q;
  wire               relink_head;

  // ==========================================================================
  // Input queues
  // ==========================================================================
  // A time is kept as its fine slot number rounded up, modulo 2^28.
  wire [SLOT_W-1:0] ins_slot   = ins_time[CYCLE_BITS+:SLOT_W] +
                                 {{(SLOT_W - 1) {1'b0}}, |ins_time[CYCLE_BITS-1:0]};
  wire [SLOT_W-1:0] evres_slot = evres_time[CYCLE_BITS+:SLOT_W] +
                                 {{(SLOT_W - 1) {1'b0}}, |evres_time[CYCLE_BITS-1:0]};

  // A result pushed in its node's notice cycle is not marked by the queue
  wire evres_noticed = notice_valid && (notice_node == evres_node);

  localparam integer INS_W    = NODE_W + SLOT_W + 3;
  localparam integer RESULT_W = HR_W + SLOT_W + 1;

  wire                             unused_ins_full;
  wire                             unused_eval_full;
  wire [$clog2(INS_DEPTH+1)-1:0]   unused_ins_count;
  wire [$clog2(EVAL_CREDITS+1)-1:0] unused_result_count;

  wire                ins_pop;
  wire [INS_W-1:0]    ins_head;
  wire                ins_empty;
  wire                result_pop;
  wire [NODE_W-1:0]   result_node;
  wire [RESULT_W-1:0] result_head;
  wire                result_mark;
  wire                result_empty;

  etm_fifo #(
      .DEPTH(INS_DEPTH),
      .WIDTH(INS_W)
  ) u_ins_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ins_valid || ins_cancel),
      .push_data({ins_node, ins_slot, ins_exact, ins_cancel, ins_retime}),
      .pop      (ins_pop),
      .pop_data (ins_head),
      .empty    (ins_empty),
      .full     (unused_ins_full),
      .count    (unused_ins_count)
  );

  // Sized by the evaluation credits, so it never overflows.
  etm_whl_queue #(
      .DEPTH (EVAL_CREDITS),
      .NODE_W(NODE_W),
      .DATA_W(RESULT_W)
  ) u_result_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .notice_valid(notice_valid),
      .notice_node (notice_node),
      .push        (evres_valid),
      .push_node   (evres_node),
      .push_data   ({evres_hr, evres_slot, evres_exact}),
      .push_mark   (evres_stale || evres_noticed),
      .pop         (result_pop),
      .pop_node    (result_node),
      .pop_data    (result_head),
      .pop_mark    (result_mark),
      .empty       (result_empty),
      .count       (unused_result_count)
  );

  // ==========================================================================
  // Output queues
  // ==========================================================================
  wire                             wake_push;
  wire [HR_W-1:0]                  wake_push_hr;
  wire                             wake_empty;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] wake_count;
  wire                             wake_mark;
  wire                             eval_push;
  wire                             eval_empty;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] eval_count;

  // A wake-up marked by a later release is dropped before it is taken. The
  // release's own headroom and insertion request stand in for it.
  etm_whl_queue #(
      .DEPTH (QUEUE_DEPTH),
      .NODE_W(NODE_W),
      .DATA_W(HR_W)
  ) u_wake_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .notice_valid(notice_valid),
      .notice_node (notice_node),
      .push        (wake_push),
      .push_node   (exec_node),
      .push_data   (wake_push_hr),
      .push_mark   (1'b0),
      .pop         ((wake_valid && wake_ready) || (!wake_empty && wake_mark)),
      .pop_node    (wake_node),
      .pop_data    (wake_hr),
      .pop_mark    (wake_mark),
      .empty       (wake_empty),
      .count       (wake_count)
  );

  etm_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(NODE_W)
  ) u_eval_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (eval_push),
      .push_data(exec_node),
      .pop      (eval_valid && eval_ready),
      .pop_data (eval_node),
      .empty    (eval_empty),
      .full     (unused_eval_full),
      .count    (eval_count)
  );

  // A notice withdraws the wake-up in its own cycle as well
  wire wake_noticed = notice_valid && (notice_node == wake_node);

  assign wake_valid = !wake_empty && !wake_mark && !wake_noticed;
  assign eval_valid = !eval_empty;

  // ==========================================================================
  // Tables
  // ==========================================================================
  reg                 entry_rd_en;
  reg  [NODE_W-1:0]   entry_rd_addr;
  reg                 entry_wr_en;
  reg  [NODE_W-1:0]   entry_wr_addr;
  reg  [ENTRY_W-1:0]  entry_wr_data;

  reg                 next_rd_en;
  reg  [NODE_W-1:0]   next_rd_addr;
  reg                 next_wr_en;
  reg  [NODE_W-1:0]   next_wr_addr;
  reg  [LINK_W-1:0]   next_wr_data;

  reg                 prev_rd_en;
  reg  [NODE_W-1:0]   prev_rd_addr;
  reg                 prev_wr_en;
  reg  [NODE_W-1:0]   prev_wr_addr;
  reg  [PREV_W-1:0]   prev_wr_data;

  reg                 head_rd_en;
  reg  [LIST_W-1:0]   head_rd_addr;
  reg                 head_wr_en;
  reg  [LIST_W-1:0]   head_wr_addr;
  reg  [LINK_W-1:0]   head_wr_data;

  reg                 tail_rd_en;
  reg  [LIST_W-1:0]   tail_rd_addr;
  reg                 tail_wr_en;
  reg  [LIST_W-1:0]   tail_wr_addr;
  reg  [TAIL_W-1:0]   tail_wr_data;

  wire [ENTRY_W-1:0] entry_word;
  wire [LINK_W-1:0]  next_word;
  wire [PREV_W-1:0]  prev_word;
  wire [LINK_W-1:0]  head_word;
  wire [TAIL_W-1:0]  tail_word;

  etm_whl_tables #(
      .NUM_NODES(NUM_NODES),
      .LISTS    (LISTS),
      .ENTRY_W  (ENTRY_W),
      .LINK_W   (LINK_W)
  ) u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_rd_en  (entry_rd_en),
      .entry_rd_addr(entry_rd_addr),
      .entry_wr_en  (entry_wr_en),
      .entry_wr_addr(entry_wr_addr),
      .entry_wr_data(entry_wr_data),
      .entry_word   (entry_word),
      .next_rd_en   (next_rd_en),
      .next_rd_addr (next_rd_addr),
      .next_wr_en   (next_wr_en),
      .next_wr_addr (next_wr_addr),
      .next_wr_data (next_wr_data),
      .next_word    (next_word),
      .prev_rd_en   (prev_rd_en),
      .prev_rd_addr (prev_rd_addr),
      .prev_wr_en   (prev_wr_en),
      .prev_wr_addr (prev_wr_addr),
      .prev_wr_data (prev_wr_data),
      .prev_word    (prev_word),
      .head_rd_en   (head_rd_en),
      .head_rd_addr (head_rd_addr),
      .head_wr_en   (head_wr_en),
      .head_wr_addr (head_wr_addr),
      .head_wr_data (head_wr_data),
      .head_word    (head_word),
      .tail_rd_en   (tail_rd_en),
      .tail_rd_addr (tail_rd_addr),
      .tail_wr_en   (tail_wr_en),
      .tail_wr_addr (tail_wr_addr),
      .tail_wr_data (tail_wr_data),
      .tail_word    (tail_word)
  );

  wire              tail_epoch = tail_word[NODE_W+1];
  wire              tail_valid = tail_word[NODE_W];
  wire [NODE_W-1:0] tail_node  = tail_word[NODE_W-1:0];

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================
  reg [INIT_W-1:0] init_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= {INIT_W{1'b0}};
      init_done    <= 1'b0;
    end else if (!init_done) begin
      init_index_q <= init_index_q + 1'b1;
      if ({1'b0, init_index_q} == INIT_LAST) begin
        init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cursor and chains
  // ==========================================================================
  wire [SLOT_W-1:0]   cursor_q;
  wire                coarse_due_q;
  wire [COARSE_W-1:0] coarse_slot_q;
  wire                due_q;
  wire                drain_now_valid;
  wire [NODE_W-1:0]   drain_now_head;
  wire [NODE_W-1:0]   drain_now_tail;
  wire                queued_now_valid;
  wire                move_valid_q;
  wire [LINK_W-1:0]   move_head_q;
  wire [NODE_W-1:0]   move_tail_q;
  wire                move_busy;
  wire [1:0]          issue_detach;

  wire exec_drain = (exec_op == OP_DRAIN);
  wire exec_move  = (exec_op == OP_MOVE);

  etm_whl_chain #(
      .NUM_NODES(NUM_NODES)
  ) u_chain (
      .clk                (clk),
      .rst_n              (rst_n),
      .now_slot           (now_slot),
      .issue_detach_fine  (issue_detach == DETACH_FINE),
      .issue_detach_coarse(issue_detach == DETACH_COARSE),
      .exec_detach_fine   (exec_detach == DETACH_FINE),
      .exec_detach_coarse (exec_detach == DETACH_COARSE),
      .exec_drain         (exec_drain),
      .exec_move          (exec_move),
      .exec_last          (exec_last),
      .relink_valid       (relink_head),
      .relink_slot        (unlink_slot_q),
      .tail_valid         (tail_valid),
      .head_word          (head_word),
      .tail_node          (tail_node),
      .next_word          (next_word),
      .cursor_q           (cursor_q),
      .coarse_due_q       (coarse_due_q),
      .coarse_slot_q      (coarse_slot_q),
      .due_q              (due_q),
      .drain_now_valid    (drain_now_valid),
      .drain_now_head     (drain_now_head),
      .drain_now_tail     (drain_now_tail),
      .queued_now_valid   (queued_now_valid),
      .move_valid_q       (move_valid_q),
      .move_head_q        (move_head_q),
      .move_tail_q        (move_tail_q),
      .move_busy          (move_busy)
  );

  // Evaluations out and results not yet back
  reg [OUT_W-1:0] eval_out_q;

  // ==========================================================================
  // Issue conditions
  // ==========================================================================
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
  wire can_fine    = detach_idle && !coarse_due_q && !queued_now_valid && due_q;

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
  // Releases seen since a wake-up was computed
  // ==========================================================================
  // A result is overtaken when a release of its node was noticed after its
  // evaluation. A trusted entry is evaluated instead when its node was
  // noticed while the release's insertion request may still be on its way.
  reg              notice_seen_q[1:NOTICE_DEPTH];
  reg [NODE_W-1:0] notice_node_q[1:NOTICE_DEPTH];
  reg              notice_recent;
  integer          k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 1; k <= NOTICE_DEPTH; k = k + 1) begin
        notice_seen_q[k] <= 1'b0;
      end
    end else begin
      notice_seen_q[1] <= notice_valid;
      for (k = 2; k <= NOTICE_DEPTH; k = k + 1) begin
        notice_seen_q[k] <= notice_seen_q[k-1];
      end
    end
  end

  always @(posedge clk) begin
    notice_node_q[1] <= notice_node;
    for (k = 2; k <= NOTICE_DEPTH; k = k + 1) begin
      notice_node_q[k] <= notice_node_q[k-1];
    end
  end

  always @(*) begin
    notice_recent = 1'b0;
    for (k = 1; k <= NOTICE_DEPTH; k = k + 1) begin
      if (notice_seen_q[k] && (notice_node_q[k] == exec_node)) begin
        notice_recent = 1'b1;
      end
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
  // Second stage decisions
  // ==========================================================================
  wire              pending    = entry_word[PENDING_BIT];
  wire              stale      = entry_word[STALE_BIT];
  wire              exact      = entry_word[EXACT_BIT];
  wire              cancelled  = entry_word[CANCEL_BIT];
  wire              retimed    = entry_word[RETIME_BIT];
  wire              listed     = entry_word[LISTED_BIT];
  wire              exec_late  = exec_hr[HR_W-1];

  // A drain or result overtaken by a release counts as stale. The notice of
  // the issue cycle is the first one kept.
  wire exec_noticed = notice_valid && (notice_node == exec_node);
  wire prev_noticed = notice_seen_q[1] && (notice_node_q[1] == exec_node);
  wire overtaken    = ((exec_op == OP_RESULT) && (exec_overtaken || prev_noticed)) ||
                      (exec_drain && notice_recent) || exec_noticed;
  wire stale_seen   = stale || overtaken;

  wire trusted   = pending && !stale_seen && exact;
  wire live      = pending && !cancelled;
  wire exec_plain = (exec_op == OP_INSERT) && !exec_cancel && !exec_retime;

  // A cancelled entry leaves at its drain or result without a wake-up. A
  // result computed before a retime is evaluated again at once.
  wire do_drop   = (exec_drain || (exec_op == OP_RESULT)) && pending && cancelled;
  wire do_redo   = (exec_op == OP_RESULT) && live && retimed;
  wire do_append = (exec_plain && !pending) ||
                   ((exec_op == OP_RESULT) && live && !retimed && (exec_late || stale_seen)) ||
                   exec_move;
  wire do_wake   = (exec_drain && trusted && !cancelled) ||
                   ((exec_op == OP_RESULT) && live && !retimed && !exec_late && !stale_seen);
  wire do_eval   = (exec_drain && !trusted && !cancelled) || do_redo;
  wire do_detach = (exec_detach != DETACH_NONE) && tail_valid;

  // Retime outcomes: a listed entry is unlinked and appended again, one out
  // for evaluation is evaluated again when its result returns.
  wire retime_live   = exec_retiming && !exec_cancel && live;
  wire unlink_start  = retime_live && listed;
  wire retime_result = retime_live && !listed;

  // Unlink, in the cycle after the tail of the entry's list was read. A list
  // detached since the entry was appended has another epoch, and then the
  // entry is in a chain: in the migration chain its link gets the new slot,
  // in a drain chain it is due now and is evaluated.
  wire              in_list      = tail_valid && (tail_epoch == unlink_epoch_q);
  wire              prev_valid   = unlink_prev_q[NODE_W];
  wire [NODE_W-1:0] prev_node    = unlink_prev_q[NODE_W-1:0];
  wire [NODE_W-1:0] next_node    = unlink_next_q[NODE_W-1:0];
  wire              unlink_tail  = (tail_node == unlink_node_q);
  wire              in_migration = unlink_list_q[LIST_W-1];
  wire              do_unlink    = reinsert && in_list;
  assign relink_head = reinsert && !in_list && in_migration && move_valid_q &&
                       (move_head_q[NODE_W-1:0] == unlink_node_q);
  wire              relink_prev  = reinsert && !in_list && in_migration && !relink_head &&
                                   prev_valid;

  assign wake_push    = do_wake;
  assign wake_push_hr = (exec_op == OP_RESULT) ? exec_hr : {HR_W{1'b0}};
  assign eval_push    = do_eval;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlink_q <= 1'b0;
    end else begin
      unlink_q <= unlink_start;
    end
  end

  always @(posedge clk) begin
    if (unlink_start) begin
      unlink_node_q  <= exec_node;
      unlink_slot_q  <= exec_slot;
      unlink_exact_q <= exec_exact;
      unlink_list_q  <= entry_word[LIST_W-1:0];
      unlink_epoch_q <= entry_word[EPOCH_BIT];
      unlink_prev_q  <= prev_word;
      unlink_next_q  <= next_word;
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================
  // Word of an entry appended to the list of this operation
  wire [ENTRY_W-1:0] appended = {1'b1, stale_seen && (exec_op == OP_RESULT), exec_exact,
                                 3'b001, tail_epoch, exec_list};

  always @(*) begin
    entry_wr_en   = 1'b0;
    entry_wr_addr = exec_node;
    entry_wr_data = entry_word;
    next_wr_en    = 1'b0;
    next_wr_addr  = tail_node;
    next_wr_data  = {exec_slot, exec_node};
    prev_wr_en    = 1'b0;
    prev_wr_addr  = exec_node;
    prev_wr_data  = {tail_valid, tail_node};
    head_wr_en    = 1'b0;
    head_wr_addr  = exec_list;
    head_wr_data  = {exec_slot, exec_node};
    tail_wr_en    = 1'b0;
    tail_wr_addr  = exec_list;
    tail_wr_data  = {tail_epoch, 1'b1, exec_node};

    if (!init_done) begin
      entry_wr_en   = ({1'b0, init_index_q} < INIT_NODES);
      entry_wr_addr = init_index_q[NODE_W-1:0];
      entry_wr_data = {ENTRY_W{1'b0}};
      tail_wr_en    = 1'b1;
      tail_wr_addr  = init_index_q[LIST_W-1:0];
      tail_wr_data  = {TAIL_W{1'b0}};
    end else begin
      // Entry state
      case (exec_op)
        OP_INSERT: begin
          if (exec_cancel) begin
            entry_wr_en = pending;
            entry_wr_data[CANCEL_BIT] = 1'b1;
          end else if (!pending) begin
            entry_wr_en   = exec_plain || exec_reinsert;
            entry_wr_data = appended;
          end else if (retime_result) begin
            entry_wr_en = 1'b1;
            entry_wr_data[RETIME_BIT] = 1'b1;
          end else if (exec_plain && !exec_reinsert) begin
            entry_wr_en = 1'b1;
            entry_wr_data[STALE_BIT]  = 1'b1;
            entry_wr_data[CANCEL_BIT] = 1'b0;
          end
        end
        OP_RESULT: begin
          entry_wr_en = pending;
          if (do_drop || do_wake) begin
            entry_wr_data = {ENTRY_W{1'b0}};
          end else if (do_redo) begin
            entry_wr_data[STALE_BIT]  = 1'b0;
            entry_wr_data[RETIME_BIT] = 1'b0;
          end else begin
            entry_wr_data = appended;
          end
        end
        OP_MOVE: begin
          entry_wr_en = 1'b1;
          entry_wr_data[LISTED_BIT:0] = {1'b1, tail_epoch, exec_list};
        end
        OP_DRAIN: begin
          entry_wr_en = 1'b1;
          entry_wr_data[STALE_BIT]  = 1'b0;
          entry_wr_data[RETIME_BIT] = 1'b0;
          entry_wr_data[LISTED_BIT] = 1'b0;
          if (trusted || do_drop) begin
            entry_wr_data = {ENTRY_W{1'b0}};
          end
        end
        OP_UNLINK: begin
          entry_wr_en = 1'b1;
          if (do_unlink) begin
            entry_wr_data = {ENTRY_W{1'b0}};
          end else if (relink_head || relink_prev) begin
            entry_wr_data[STALE_BIT] = 1'b0;
            entry_wr_data[EXACT_BIT] = unlink_exact_q;
          end else begin
            entry_wr_data[STALE_BIT] = 1'b1;
          end
        end
        default: begin
        end
      endcase

      // List append, unlink or detach, never two in one cycle
      if (do_append) begin
        tail_wr_en = 1'b1;
        next_wr_en = tail_valid;
        head_wr_en = !tail_valid;
        prev_wr_en = 1'b1;
      end else if (reinsert) begin
        next_wr_addr = prev_node;
        next_wr_data = unlink_next_q;
        head_wr_addr = unlink_list_q;
        head_wr_data = unlink_next_q;
        prev_wr_addr = next_node;
        prev_wr_data = unlink_prev_q;
        tail_wr_addr = unlink_list_q;
        tail_wr_data = {tail_epoch, prev_valid, prev_node};
        if (do_unlink) begin
          next_wr_en = prev_valid;
          head_wr_en = !prev_valid;
          tail_wr_en = unlink_tail;
          prev_wr_en = !unlink_tail;
        end
        if (relink_prev) begin
          next_wr_en   = 1'b1;
          next_wr_data = {unlink_slot_q, unlink_node_q};
        end
      end else if (do_detach) begin
        tail_wr_en   = 1'b1;
        tail_wr_addr = exec_detach_list;
        tail_wr_data = {!tail_epoch, 1'b0, tail_node};
      end
    end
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
