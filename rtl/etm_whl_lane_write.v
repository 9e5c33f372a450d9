// ============================================================================
// etm_whl_lane_write.v : wheel lane table writes
// ============================================================================

module etm_whl_lane_write (
    init_done,
    init_index_q,
    exec_op,
    exec_node,
    exec_slot,
    exec_exact,
    exec_cancel,
    exec_reinsert,
    exec_list,
    exec_detach_list,
    entry_word,
    tail_epoch,
    tail_valid,
    tail_node,
    pending,
    stale_seen,
    trusted,
    exec_plain,
    retime_result,
    reinsert,
    do_append,
    do_drop,
    do_wake,
    do_redo,
    do_unlink,
    do_detach,
    relink_head,
    relink_prev,
    unlink_node_q,
    unlink_slot_q,
    unlink_exact_q,
    unlink_list_q,
    unlink_prev_q,
    unlink_next_q,
    entry_wr_en,
    entry_wr_addr,
    entry_wr_data,
    next_wr_en,
    next_wr_addr,
    next_wr_data,
    prev_wr_en,
    prev_wr_addr,
    prev_wr_data,
    head_wr_en,
    head_wr_addr,
    head_wr_data,
    tail_wr_en,
    tail_wr_addr,
    tail_wr_data
);

  parameter integer NUM_NODES = 256;

`include "etm_params.vh"
`include "etm_defs.vh"
`include "etm_whl_defs.vh"

  input wire init_done;
  input wire [INIT_W-1:0] init_index_q;

  input wire [3:0] exec_op;
  input wire [NODE_W-1:0] exec_node;
  input wire [SLOT_W-1:0] exec_slot;
  input wire exec_exact;
  input wire exec_cancel;
  input wire exec_reinsert;
  input wire [LIST_W-1:0] exec_list;
  input wire [LIST_W-1:0] exec_detach_list;

  input wire [ENTRY_W-1:0] entry_word;
  input wire tail_epoch;
  input wire tail_valid;
  input wire [NODE_W-1:0] tail_node;

  input wire pending;
  input wire stale_seen;
  input wire trusted;
  input wire exec_plain;
  input wire retime_result;
  input wire reinsert;
  input wire do_append;
  input wire do_drop;
  input wire do_wake;
  input wire do_redo;
  input wire do_unlink;
  input wire do_detach;
  input wire relink_head;
  input wire relink_prev;

  input wire [NODE_W-1:0] unlink_node_q;
  input wire [SLOT_W-1:0] unlink_slot_q;
  input wire unlink_exact_q;
  input wire [LIST_W-1:0] unlink_list_q;
  input wire [PREV_W-1:0] unlink_prev_q;
  input wire [LINK_W-1:0] unlink_next_q;

  output reg entry_wr_en;
  output reg [NODE_W-1:0] entry_wr_addr;
  output reg [ENTRY_W-1:0] entry_wr_data;
  output reg next_wr_en;
  output reg [NODE_W-1:0] next_wr_addr;
  output reg [LINK_W-1:0] next_wr_data;
  output reg prev_wr_en;
  output reg [NODE_W-1:0] prev_wr_addr;
  output reg [PREV_W-1:0] prev_wr_data;
  output reg head_wr_en;
  output reg [LIST_W-1:0] head_wr_addr;
  output reg [LINK_W-1:0] head_wr_data;
  output reg tail_wr_en;
  output reg [LIST_W-1:0] tail_wr_addr;
  output reg [TAIL_W-1:0] tail_wr_data;

  // ==========================================================================
  // Unlink neighbours
  // ==========================================================================
  wire              prev_valid  = unlink_prev_q[NODE_W];
  wire [NODE_W-1:0] prev_node   = unlink_prev_q[NODE_W-1:0];
  wire [NODE_W-1:0] next_node   = unlink_next_q[NODE_W-1:0];
  wire              unlink_tail = (tail_node == unlink_node_q);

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

endmodule
