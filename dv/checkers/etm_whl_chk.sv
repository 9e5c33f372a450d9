// ============================================================================
// etm_whl_chk.sv : wheel list integrity and no-early checker
// ============================================================================

module etm_whl_chk #(
    parameter int NUM_NODES   = 256,
    parameter int NODE_W      = 8,
    parameter int SLOT_W      = 28,
    parameter int LIST_W      = 13,
    parameter int ENTRY_W     = 3,
    parameter int PENDING_BIT = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic [SLOT_W-1:0]  now_slot,
    input logic [3:0]         exec_op,
    input logic [NODE_W-1:0]  exec_node,
    input logic [SLOT_W-1:0]  exec_slot,
    input logic [LIST_W-1:0]  exec_list,
    input logic               exec_last,
    input logic [1:0]         exec_detach,
    input logic [LIST_W-1:0]  exec_detach_list,
    input logic               tail_valid,
    input logic               do_append,
    input logic               do_wake,
    input logic               do_eval,
    input logic               do_drop,
    input logic               do_unlink,
    input logic               do_relink,
    input logic               entry_wr_en,
    input logic [NODE_W-1:0]  entry_wr_addr,
    input logic [ENTRY_W-1:0] entry_wr_data,
    input logic               notice_valid,
    input logic [NODE_W-1:0]  notice_node,
    input logic               wake_valid,
    input logic               wake_ready,
    input logic [NODE_W-1:0]  wake_node
);

  localparam int LISTS = 1 << LIST_W;

  localparam logic [3:0] OP_INSERT   = 4'd1;
  localparam logic [3:0] OP_UNLINK   = 4'd2;
  localparam logic [3:0] OP_RESULT   = 4'd3;
  localparam logic [3:0] OP_MOVE     = 4'd4;
  localparam logic [3:0] OP_DRAIN    = 4'd5;

  localparam logic [1:0] DETACH_FINE   = 2'd1;
  localparam logic [1:0] DETACH_COARSE = 2'd2;

  // Where an entry is
  localparam logic [1:0] AT_NONE = 2'd0;
  localparam logic [1:0] AT_LIST = 2'd1;
  localparam logic [1:0] AT_MOVE = 2'd2;
  localparam logic [1:0] AT_EVAL = 2'd3;

  logic [1:0]        where    [NUM_NODES];
  logic [LIST_W-1:0] list_of  [NUM_NODES];
  logic [SLOT_W-1:0] slot_of  [NUM_NODES];
  logic              pending  [NUM_NODES];
  int                length   [LISTS];

  // Detached fine lists in drain order
  int                drain_left[$];
  logic [LIST_W-1:0] drain_list[$];
  int                move_left;
  logic [LIST_W-1:0] move_list;
  int                sweep;

  // Cycle of each node's last notice and of its last wake-up push
  longint            cycle_count;
  longint            noticed_at[NUM_NODES];
  longint            pushed_at [NUM_NODES];

  // Shadow state starts empty after every reset, as the wheel does
  task automatic clear_shadow();
    for (int i = 0; i < NUM_NODES; i++) begin
      where[i]   = AT_NONE;
      list_of[i] = '0;
      slot_of[i] = '0;
      pending[i] = 1'b0;
    end
    for (int i = 0; i < LISTS; i++) begin
      length[i] = 0;
    end
    for (int i = 0; i < NUM_NODES; i++) begin
      noticed_at[i] = -1;
      pushed_at[i]  = -1;
    end
    cycle_count = 0;
    drain_left.delete();
    drain_list.delete();
    move_left  = 0;
    move_list  = '0;
    sweep      = 0;
  endtask

  initial clear_shadow();

  always @(negedge rst_n) clear_shadow();

  function automatic logic early(input logic [SLOT_W-1:0] slot);
    logic [SLOT_W-1:0] margin;
    margin = now_slot - slot;
    return margin[SLOT_W-1];
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      // Pops follow the detached chain
      if (exec_op == OP_DRAIN || exec_op == OP_MOVE) begin
        if (where[exec_node] != AT_LIST) begin
          $error("whl: popped node %0d is not in a list", exec_node);
        end
        if (exec_op == OP_DRAIN && drain_left.size() == 0) begin
          $error("whl: node %0d drained with no list detached", exec_node);
        end else if (exec_op == OP_DRAIN) begin
          if (list_of[exec_node] != drain_list[0]) begin
            $error("whl: node %0d drained from list %0d, queued in %0d", exec_node, drain_list[0],
                   list_of[exec_node]);
          end
          drain_left[0]--;
          if (exec_last != (drain_left[0] == 0)) begin
            $error("whl: drain chain of list %0d ends with %0d entries left", drain_list[0],
                   drain_left[0]);
          end
          if (exec_last) begin
            void'(drain_left.pop_front());
            void'(drain_list.pop_front());
          end
          if (early(slot_of[exec_node])) begin
            $error("whl: node %0d drained before its slot", exec_node);
          end
          where[exec_node] = (do_wake || do_drop) ? AT_NONE : AT_EVAL;
        end else begin
          if (list_of[exec_node] != move_list) begin
            $error("whl: node %0d migrated from list %0d, queued in %0d", exec_node, move_list,
                   list_of[exec_node]);
          end
          move_left--;
          if (exec_last != (move_left == 0)) begin
            $error("whl: migration chain of list %0d ends with %0d entries left", move_list,
                   move_left);
          end
          where[exec_node] = AT_MOVE;
        end
      end

      // Detach takes the whole list
      if (exec_detach == DETACH_FINE || exec_detach == DETACH_COARSE) begin
        if (tail_valid != (length[exec_detach_list] != 0)) begin
          $error("whl: list %0d detached with %0d entries, tail valid %0b", exec_detach_list,
                 length[exec_detach_list], tail_valid);
        end
        if (exec_detach == DETACH_FINE && tail_valid) begin
          drain_left.push_back(length[exec_detach_list]);
          drain_list.push_back(exec_detach_list);
          if (drain_left.size() > 2) begin
            $error("whl: more than two fine lists detached");
          end
        end else if (tail_valid) begin
          if (move_left != 0) begin
            $error("whl: coarse list %0d detached during a migration", exec_detach_list);
          end
          move_left = length[exec_detach_list];
          move_list = exec_detach_list;
        end
        length[exec_detach_list] = 0;
      end

      // Unlink takes a listed entry out of its list, and a relink gives an
      // entry in the migration chain its new slot
      if (do_unlink) begin
        if (where[exec_node] != AT_LIST) begin
          $error("whl: node %0d unlinked while not in a list", exec_node);
        end else if (length[list_of[exec_node]] == 0) begin
          $error("whl: node %0d unlinked from empty list %0d", exec_node, list_of[exec_node]);
        end else begin
          length[list_of[exec_node]]--;
        end
        where[exec_node] = AT_NONE;
      end
      if (do_relink) begin
        if (where[exec_node] != AT_LIST || move_left == 0 || list_of[exec_node] != move_list) begin
          $error("whl: node %0d relinked outside the migration chain", exec_node);
        end
        slot_of[exec_node] = exec_slot;
      end
      if ((do_unlink || do_relink) && exec_op != OP_UNLINK) begin
        $error("whl: unlink outside its operation");
      end

      // Results come back only for evaluated entries
      if (exec_op == OP_RESULT && where[exec_node] != AT_EVAL) begin
        $error("whl: result for node %0d, which is not being evaluated", exec_node);
      end
      if (exec_op == OP_RESULT && (do_wake || do_drop)) begin
        where[exec_node] = AT_NONE;
      end
      if (do_drop && (do_wake || do_eval || do_append)) begin
        $error("whl: cancelled node %0d woken, evaluated or appended", exec_node);
      end

      // Each entry in at most one list
      if (do_append) begin
        if ((exec_op == OP_INSERT && where[exec_node] != AT_NONE) ||
            (exec_op == OP_RESULT && where[exec_node] != AT_EVAL) ||
            (exec_op == OP_MOVE && where[exec_node] != AT_MOVE)) begin
          $error("whl: node %0d appended to list %0d while held elsewhere (%0d)", exec_node, exec_list,
                 where[exec_node]);
        end
        where[exec_node]   = AT_LIST;
        list_of[exec_node] = exec_list;
        slot_of[exec_node] = exec_slot;
        length[exec_list]++;
      end

      if (do_eval && exec_op != OP_DRAIN && exec_op != OP_RESULT) begin
        $error("whl: evaluation outside a drain or result");
      end
    end

    if (rst_n && entry_wr_en) begin
      pending[entry_wr_addr] = entry_wr_data[PENDING_BIT];
    end

    // A wake-up pushed before a notice of its node is not taken in or after
    // the notice cycle
    if (rst_n) begin
      if (wake_valid && wake_ready && notice_valid && notice_node == wake_node) begin
        $error("whl: wake-up of node %0d taken in its notice cycle", wake_node);
      end
      if (wake_valid && wake_ready && noticed_at[wake_node] > pushed_at[wake_node]) begin
        $error("whl: wake-up of node %0d pushed in cycle %0d taken after its notice in %0d",
               wake_node, pushed_at[wake_node], noticed_at[wake_node]);
      end
      if (do_wake) pushed_at[exec_node] = cycle_count;
      if (notice_valid) noticed_at[notice_node] = cycle_count;
      cycle_count++;
    end

    // Pending entries and list contents agree, one node per cycle
    if (rst_n && init_done) begin
      if (pending[sweep] != (where[sweep] != AT_NONE)) begin
        $error("whl: node %0d pending %0b but held at %0d", sweep, pending[sweep], where[sweep]);
      end
      sweep = (sweep == NUM_NODES - 1) ? 0 : sweep + 1;
    end
  end

endmodule

bind etm_whl_lane etm_whl_chk #(
    .NUM_NODES  (NUM_NODES),
    .NODE_W     (NODE_W),
    .SLOT_W     (SLOT_W),
    .LIST_W     (LIST_W),
    .ENTRY_W    (ENTRY_W),
    .PENDING_BIT(PENDING_BIT)
) u_whl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .now_slot        (now_slot),
    .exec_op         (exec_op),
    .exec_node       (exec_node),
    .exec_slot       (exec_slot),
    .exec_list       (exec_list),
    .exec_last       (exec_last),
    .exec_detach     (exec_detach),
    .exec_detach_list(exec_detach_list),
    .tail_valid      (tail_valid),
    .do_append       (do_append),
    .do_wake         (do_wake),
    .do_eval         (do_eval),
    .do_drop         (do_drop),
    .do_unlink       (do_unlink),
    .do_relink       (relink_head || relink_prev),
    .entry_wr_en     (entry_wr_en),
    .entry_wr_addr   (entry_wr_addr),
    .entry_wr_data   (entry_wr_data),
    .notice_valid    (notice_valid),
    .notice_node     (notice_node),
    .wake_valid      (wake_valid),
    .wake_ready      (wake_ready),
    .wake_node       (wake_node)
);

module etm_whl_queue_chk #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
                                   push |-> count < COUNT_W'(DEPTH))
    else $error("wheel queue push while full");

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
    else $error("wheel queue pop while empty");

endmodule

bind etm_whl_queue etm_whl_queue_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_queue_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .count(count)
);

module etm_whl_fifo_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             pop,
    input logic             empty,
    input logic             full,
    input logic [WIDTH-1:0] pop_data,
    input logic [WIDTH-1:0] next_data,
    input logic             next_empty
);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
    else $error("wheel FIFO push while full");

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
    else $error("wheel FIFO pop while empty");

  // The next head is what the FIFO shows a cycle later
  a_next_empty : assert property (@(posedge clk) disable iff (!rst_n) next_empty |=> empty)
    else $error("wheel FIFO next empty flag wrong");

  a_next_head : assert property (@(posedge clk) disable iff (!rst_n)
                                 !next_empty |=> !empty && pop_data == $past(next_data))
    else $error("wheel FIFO next head wrong");

endmodule

bind etm_whl_fifo etm_whl_fifo_chk #(
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .empty     (empty),
    .full      (full),
    .pop_data  (pop_data),
    .next_data (next_data),
    .next_empty(next_empty)
);
