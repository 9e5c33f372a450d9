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
    wake_present,
    wake_valid,
    wake_ready,
    wake_node,
    wake_hr,
    eval_ready,
    eval_next_valid,
    eval_next_node,
    init_done
);

  parameter integer NUM_NODES = 256;

`include "etm_params.vh"
`include "etm_defs.vh"
`include "etm_whl_defs.vh"

  // A retime holds the issue stage for three cycles, and requests may arrive
  // in consecutive cycles meanwhile.
  localparam integer INS_DEPTH    = 8;

  // Notices kept for drains. A release's insertion request is issued eleven
  // cycles after its notice, and a drain issued up to then misses it. The
  // notice of the release that made the entry is always older.
  localparam integer NOTICE_DEPTH = 11;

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

  output wire wake_present;
  output wire wake_valid;
  input wire wake_ready;
  output wire [NODE_W-1:0] wake_node;
  output wire [HR_W-1:0] wake_hr;

  input wire eval_ready;
  output wire eval_next_valid;
  output wire [NODE_W-1:0] eval_next_node;

  output reg init_done;

  // Second stage
  wire [3:0]         exec_op;
  wire [NODE_W-1:0]  exec_node;
  wire [SLOT_W-1:0]  exec_slot;
  wire               exec_exact;
  wire               exec_cancel;
  wire               exec_retime;
  wire               exec_reinsert;
  wire [HR_W-1:0]    exec_hr;
  wire [LIST_W-1:0]  exec_list;
  wire [1:0]         exec_detach;
  wire [LIST_W-1:0]  exec_detach_list;
  wire               exec_last;
  wire               exec_overtaken;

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


  wire                             unused_ins_full;
  wire                             unused_eval_full;
  wire [NODE_W-1:0]                unused_eval_head;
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

  // The wheel's port takes the request from the next head, registered
  wire eval_valid;
  wire eval_next_empty;

  etm_whl_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(NODE_W)
  ) u_eval_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (eval_push),
      .push_data (exec_node),
      .pop       (eval_valid && eval_ready),
      .pop_data  (unused_eval_head),
      .empty     (eval_empty),
      .full      (unused_eval_full),
      .count     (eval_count),
      .next_data (eval_next_node),
      .next_empty(eval_next_empty)
  );

  // A notice withdraws the wake-up in its own cycle as well
  wire wake_noticed = notice_valid && (notice_node == wake_node);

  assign wake_present = !wake_empty && !wake_mark;
  assign wake_valid   = wake_present && !wake_noticed;
  assign eval_valid      = !eval_empty;
  assign eval_next_valid = !eval_next_empty;

  // ==========================================================================
  // Tables
  // ==========================================================================
  wire                entry_rd_en;
  wire [NODE_W-1:0]   entry_rd_addr;
  wire                entry_wr_en;
  wire [NODE_W-1:0]   entry_wr_addr;
  wire [ENTRY_W-1:0]  entry_wr_data;

  wire                next_rd_en;
  wire [NODE_W-1:0]   next_rd_addr;
  wire                next_wr_en;
  wire [NODE_W-1:0]   next_wr_addr;
  wire [LINK_W-1:0]   next_wr_data;

  wire                prev_rd_en;
  wire [NODE_W-1:0]   prev_rd_addr;
  wire                prev_wr_en;
  wire [NODE_W-1:0]   prev_wr_addr;
  wire [PREV_W-1:0]   prev_wr_data;

  wire                head_rd_en;
  wire [LIST_W-1:0]   head_rd_addr;
  wire                head_wr_en;
  wire [LIST_W-1:0]   head_wr_addr;
  wire [LINK_W-1:0]   head_wr_data;

  wire                tail_rd_en;
  wire [LIST_W-1:0]   tail_rd_addr;
  wire                tail_wr_en;
  wire [LIST_W-1:0]   tail_wr_addr;
  wire [TAIL_W-1:0]   tail_wr_data;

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
  wire                drain_at_cursor;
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
      .init_done          (init_done),
      .now_slot           (now_slot),
      .issue_detach_fine  (issue_detach == DETACH_FINE),
      .issue_detach_coarse(issue_detach == DETACH_COARSE),
      .exec_detach_fine   (exec_detach == DETACH_FINE),
      .exec_detach_coarse (exec_detach == DETACH_COARSE),
      .exec_drain         (exec_drain),
      .exec_move          (exec_move),
      .exec_last          (exec_last),
      .exec_detach_slot   (exec_detach_list[FINE_W-1:0]),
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
      .drain_at_cursor    (drain_at_cursor),
      .move_valid_q       (move_valid_q),
      .move_head_q        (move_head_q),
      .move_tail_q        (move_tail_q),
      .move_busy          (move_busy)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  wire do_eval;

  etm_whl_lane_issue #(
      .NUM_NODES(NUM_NODES)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .ins_empty       (ins_empty),
      .ins_head        (ins_head),
      .ins_pop         (ins_pop),
      .result_empty    (result_empty),
      .result_node     (result_node),
      .result_head     (result_head),
      .result_mark     (result_mark),
      .result_pop      (result_pop),
      .wake_count      (wake_count),
      .eval_count      (eval_count),
      .cursor_q        (cursor_q),
      .coarse_due_q    (coarse_due_q),
      .coarse_slot_q   (coarse_slot_q),
      .due_q           (due_q),
      .drain_now_valid (drain_now_valid),
      .drain_now_head  (drain_now_head),
      .drain_now_tail  (drain_now_tail),
      .queued_now_valid(queued_now_valid),
      .drain_at_cursor (drain_at_cursor),
      .move_valid_q    (move_valid_q),
      .move_head_q     (move_head_q),
      .move_tail_q     (move_tail_q),
      .move_busy       (move_busy),
      .unlink_q        (unlink_q),
      .unlink_node_q   (unlink_node_q),
      .unlink_slot_q   (unlink_slot_q),
      .unlink_exact_q  (unlink_exact_q),
      .unlink_list_q   (unlink_list_q),
      .do_eval         (do_eval),
      .issue_detach    (issue_detach),
      .entry_rd_en     (entry_rd_en),
      .entry_rd_addr   (entry_rd_addr),
      .next_rd_en      (next_rd_en),
      .next_rd_addr    (next_rd_addr),
      .prev_rd_en      (prev_rd_en),
      .prev_rd_addr    (prev_rd_addr),
      .head_rd_en      (head_rd_en),
      .head_rd_addr    (head_rd_addr),
      .tail_rd_en      (tail_rd_en),
      .tail_rd_addr    (tail_rd_addr),
      .exec_op         (exec_op),
      .exec_node       (exec_node),
      .exec_slot       (exec_slot),
      .exec_exact      (exec_exact),
      .exec_cancel     (exec_cancel),
      .exec_retime     (exec_retime),
      .exec_reinsert   (exec_reinsert),
      .exec_hr         (exec_hr),
      .exec_list       (exec_list),
      .exec_detach     (exec_detach),
      .exec_detach_list(exec_detach_list),
      .exec_last       (exec_last),
      .exec_overtaken  (exec_overtaken)
  );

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
  // Second stage decisions
  // ==========================================================================
  wire              pending    = entry_word[PENDING_BIT];
  wire              stale      = entry_word[STALE_BIT];
  wire              exact      = entry_word[EXACT_BIT];
  wire              cancelled  = entry_word[CANCEL_BIT];
  wire              retimed    = entry_word[RETIME_BIT];
  wire              listed     = entry_word[LISTED_BIT];
  wire              exec_late  = exec_hr[HR_W-1];

  wire exec_retiming = (exec_op == OP_INSERT) && exec_retime;
  wire reinsert      = (exec_op == OP_UNLINK);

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
  assign do_eval = (exec_drain && !trusted && !cancelled) || do_redo;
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
  etm_whl_lane_write #(
      .NUM_NODES(NUM_NODES)
  ) u_write (
      .init_done       (init_done),
      .init_index_q    (init_index_q),
      .exec_op         (exec_op),
      .exec_node       (exec_node),
      .exec_slot       (exec_slot),
      .exec_exact      (exec_exact),
      .exec_cancel     (exec_cancel),
      .exec_reinsert   (exec_reinsert),
      .exec_list       (exec_list),
      .exec_detach_list(exec_detach_list),
      .entry_word      (entry_word),
      .tail_epoch      (tail_epoch),
      .tail_valid      (tail_valid),
      .tail_node       (tail_node),
      .pending         (pending),
      .stale_seen      (stale_seen),
      .trusted         (trusted),
      .exec_plain      (exec_plain),
      .retime_result   (retime_result),
      .reinsert        (reinsert),
      .do_append       (do_append),
      .do_drop         (do_drop),
      .do_wake         (do_wake),
      .do_redo         (do_redo),
      .do_unlink       (do_unlink),
      .do_detach       (do_detach),
      .relink_head     (relink_head),
      .relink_prev     (relink_prev),
      .unlink_node_q   (unlink_node_q),
      .unlink_slot_q   (unlink_slot_q),
      .unlink_exact_q  (unlink_exact_q),
      .unlink_list_q   (unlink_list_q),
      .unlink_prev_q   (unlink_prev_q),
      .unlink_next_q   (unlink_next_q),
      .entry_wr_en     (entry_wr_en),
      .entry_wr_addr   (entry_wr_addr),
      .entry_wr_data   (entry_wr_data),
      .next_wr_en      (next_wr_en),
      .next_wr_addr    (next_wr_addr),
      .next_wr_data    (next_wr_data),
      .prev_wr_en      (prev_wr_en),
      .prev_wr_addr    (prev_wr_addr),
      .prev_wr_data    (prev_wr_data),
      .head_wr_en      (head_wr_en),
      .head_wr_addr    (head_wr_addr),
      .head_wr_data    (head_wr_data),
      .tail_wr_en      (tail_wr_en),
      .tail_wr_addr    (tail_wr_addr),
      .tail_wr_data    (tail_wr_data)
  );

endmodule
