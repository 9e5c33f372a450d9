// ============================================================================
// etm_fv_whl_inv.sv : strengthening invariants of the wheel induction
// ============================================================================

// Lemma terms feed either the proof or the simulation branch.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_whl_inv #(
    parameter integer NUM_NODES = 4
) (
    input wire clk,
    input wire rst_n
);

  `include "etm_params.vh"
  `include "etm_defs.vh"
  `include "etm_whl_defs.vh"

  localparam integer PEND_DEPTH = 8;
  localparam [3:0] OP_LIMIT = OP_DRAIN;

`ifndef FORMAL
  integer checks;
  integer failures;

  initial begin
    checks   = 0;
    failures = 0;
  end
`endif

  // ==========================================================================
  // Harness evaluation line
  // ==========================================================================
  // Entries of the harness's pending results, by kind and node
  reg [3:0] pend_count[0:1][0:NUM_NODES-1];
  reg [3:0] pend_total[0:1];
  reg       pend_ok;
  integer   p;
  integer   kind_index;
  integer   node_index;

  always @(*) begin
    for (kind_index = 0; kind_index < 2; kind_index = kind_index + 1) begin
      pend_total[kind_index] = 4'd0;
      for (node_index = 0; node_index < NUM_NODES; node_index = node_index + 1) begin
        pend_count[kind_index][node_index] = 4'd0;
      end
    end
    for (p = 0; p < PEND_DEPTH; p = p + 1) begin
      if ({1'b0, 3'(3'(p) - etm_fv_whl.pend_head_q)} < etm_fv_whl.pend_count_q) begin
        pend_count[etm_fv_whl.pend_q[p][NODE_W]][etm_fv_whl.pend_q[p][NODE_W-1:0]] =
            pend_count[etm_fv_whl.pend_q[p][NODE_W]][etm_fv_whl.pend_q[p][NODE_W-1:0]] + 4'd1;
        pend_total[etm_fv_whl.pend_q[p][NODE_W]] = pend_total[etm_fv_whl.pend_q[p][NODE_W]] + 4'd1;
      end
    end
    pend_ok = (etm_fv_whl.pend_count_q <= PEND_DEPTH) &&
              (etm_fv_whl.pend_tail_q == etm_fv_whl.pend_head_q + etm_fv_whl.pend_count_q[2:0]);
  end

  // The registered request shows the head of the lane it picked
  wire [1:0]        lane_offer = {!u_dut.g_lane[1].u_lane.u_eval_queue.empty,
                                    !u_dut.g_lane[0].u_lane.u_eval_queue.empty};
  wire [NODE_W-1:0] lane_head[0:1];

  assign lane_head[0] = u_dut.g_lane[0].u_lane.u_eval_queue.pop_data;
  assign lane_head[1] = u_dut.g_lane[1].u_lane.u_eval_queue.pop_data;

  wire merge_ok = (u_dut.eval_valid_q == |lane_offer) &&
                  (!u_dut.eval_valid_q ||
                   (lane_offer[u_dut.eval_pick_q] &&
                    (u_dut.eval_node_q == lane_head[u_dut.eval_pick_q])));

  // Both lanes leave their sweep together
  wire sweep_ok = (u_dut.g_lane[0].u_lane.init_done == u_dut.g_lane[1].u_lane.init_done) &&
                  (u_dut.g_lane[0].u_lane.init_index_q == u_dut.g_lane[1].u_lane.init_index_q);

  // ==========================================================================
  // Lanes
  // ==========================================================================
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_lane
`define LANE u_dut.g_lane[k].u_lane

      // ----------------------------------------------------------------------
      // Tables and shadow
      // ----------------------------------------------------------------------
      wire [ENTRY_W-1:0] entry[0:NUM_NODES-1];
      wire [LINK_W-1:0]  next[0:NUM_NODES-1];
      wire [PREV_W-1:0]  prev[0:NUM_NODES-1];
      wire [LINK_W-1:0]  head[0:LISTS-1];
      wire [TAIL_W-1:0]  tail[0:LISTS-1];
      wire [NUM_NODES-1:0] listed = `LANE.u_fv_chk.listed_q;
      wire [NUM_NODES-1:0] evaluating = `LANE.u_fv_chk.evaluating_q;

      genvar g;
      for (g = 0; g < NUM_NODES; g = g + 1) begin : g_node
        assign entry[g] = `LANE.u_tables.u_entry_ram.g_flops.mem[g];
        assign next[g]  = `LANE.u_tables.u_next_ram.g_flops.mem[g];
        assign prev[g]  = `LANE.u_tables.u_prev_ram.g_flops.mem[g];
      end
      for (g = 0; g < LISTS; g = g + 1) begin : g_list
        assign head[g] = `LANE.u_tables.u_head_ram.g_flops.mem[g];
        assign tail[g] = `LANE.u_tables.u_tail_ram.g_flops.mem[g];
      end

      wire [3:0]        op = `LANE.exec_op;
      wire [NODE_W-1:0] op_node = `LANE.exec_node;
      wire [1:0]        detach = `LANE.exec_detach;
      wire              init_done = `LANE.init_done;

      // ----------------------------------------------------------------------
      // Lists of the chains
      // ----------------------------------------------------------------------
      // The chain registers hold nodes only, so the list each chain was
      // detached from is followed here.
      reg [LIST_W-1:0] drain_list_q;
      reg [LIST_W-1:0] queued_list_q;
      reg [LIST_W-1:0] move_list_q;

      always @(posedge clk) begin
        if (`LANE.u_chain.exec_turn) begin
          drain_list_q <= queued_list_q;
        end
        if (`LANE.u_chain.drain_fill && !`LANE.u_chain.drain_now_valid) begin
          drain_list_q <= `LANE.exec_detach_list;
        end else if (`LANE.u_chain.drain_fill) begin
          queued_list_q <= `LANE.exec_detach_list;
        end
        if (detach == DETACH_COARSE && `LANE.tail_valid) begin
          move_list_q <= `LANE.exec_detach_list;
        end
      end

      // ----------------------------------------------------------------------
      // Entries
      // ----------------------------------------------------------------------
      reg l_entry;
      integer n;

      always @(*) begin
        l_entry = 1'b1;
        for (n = 0; n < NUM_NODES; n = n + 1) begin
          if (!entry[n][PENDING_BIT] && entry[n] != {ENTRY_W{1'b0}}) l_entry = 1'b0;
          if (entry[n][PENDING_BIT] != (listed[n] || evaluating[n])) l_entry = 1'b0;
          if (listed[n] && evaluating[n]) l_entry = 1'b0;
          if (entry[n][LISTED_BIT] != listed[n]) l_entry = 1'b0;
        end
      end

      // ----------------------------------------------------------------------
      // Lists and chains
      // ----------------------------------------------------------------------
      // A list with a valid tail is the walk from its head through the next
      // words to its tail. Every member is listed with the list and its
      // epoch, its previous word names the member behind_node it, and each link
      // carries the slot of the member it leads to. A chain is the same walk
      // from the chain's head, with members whose epoch is no longer their
      // list's.
      reg l_lists;
      reg [NUM_NODES-1:0] in_list;
      reg [NUM_NODES-1:0] in_drain;
      reg [NUM_NODES-1:0] in_queued;
      reg [NUM_NODES-1:0] in_move;
      reg [NUM_NODES-1:0] walked;
      reg [NODE_W-1:0]    at_node;
      reg [NODE_W-1:0]    behind_node;
      reg                 reached;
      integer             list_index;
      integer             step;

      always @(*) begin
        l_lists   = 1'b1;
        in_list   = {NUM_NODES{1'b0}};
        in_drain  = {NUM_NODES{1'b0}};
        in_queued = {NUM_NODES{1'b0}};
        in_move   = {NUM_NODES{1'b0}};

        // Slot lists
        for (list_index = 0; list_index < LISTS; list_index = list_index + 1) begin
          if (tail[list_index][NODE_W]) begin
            walked  = {NUM_NODES{1'b0}};
            reached = 1'b0;
            at_node = head[list_index][NODE_W-1:0];
            behind_node  = {NODE_W{1'b0}};
            if (head[list_index][NODE_W+:SLOT_W] != `LANE.u_fv_chk.due_q[at_node]) l_lists = 1'b0;
            for (step = 0; step < NUM_NODES; step = step + 1) begin
              if (!reached) begin
                if (walked[at_node]) l_lists = 1'b0;
                walked[at_node] = 1'b1;
                if (!entry[at_node][LISTED_BIT] ||
                    entry[at_node][LIST_W-1:0] != LIST_W'(list_index) ||
                    entry[at_node][EPOCH_BIT] != tail[list_index][NODE_W+1]) begin
                  l_lists = 1'b0;
                end
                if (step == 0 && prev[at_node][NODE_W]) l_lists = 1'b0;
                if (step != 0 && prev[at_node] != {1'b1, behind_node}) l_lists = 1'b0;
                if (at_node == tail[list_index][NODE_W-1:0]) begin
                  reached = 1'b1;
                end else begin
                  if (next[at_node][NODE_W+:SLOT_W] !=
                      `LANE.u_fv_chk.due_q[next[at_node][NODE_W-1:0]]) begin
                    l_lists = 1'b0;
                  end
                  behind_node  = at_node;
                  at_node = next[at_node][NODE_W-1:0];
                end
              end
            end
            if (!reached) l_lists = 1'b0;
            in_list = in_list | walked;
          end
        end

        // Drain chain
        if (`LANE.u_chain.drain_valid_q) begin
          walked  = {NUM_NODES{1'b0}};
          reached = 1'b0;
          at_node = `LANE.u_chain.drain_head_q;
          for (step = 0; step < NUM_NODES; step = step + 1) begin
            if (!reached) begin
              if (walked[at_node]) l_lists = 1'b0;
              walked[at_node] = 1'b1;
              if (at_node == `LANE.u_chain.drain_tail_q) begin
                reached = 1'b1;
              end else begin
                at_node = next[at_node][NODE_W-1:0];
              end
            end
          end
          if (!reached) l_lists = 1'b0;
          in_drain = walked;
        end

        // Queued chain
        if (`LANE.u_chain.queued_valid_q) begin
          walked  = {NUM_NODES{1'b0}};
          reached = 1'b0;
          at_node = `LANE.u_chain.queued_head_q;
          for (step = 0; step < NUM_NODES; step = step + 1) begin
            if (!reached) begin
              if (walked[at_node]) l_lists = 1'b0;
              walked[at_node] = 1'b1;
              if (at_node == `LANE.u_chain.queued_tail_q) begin
                reached = 1'b1;
              end else begin
                at_node = next[at_node][NODE_W-1:0];
              end
            end
          end
          if (!reached) l_lists = 1'b0;
          in_queued = walked;
        end

        // Migration chain, whose links keep their slots and previous words
        if (`LANE.u_chain.move_valid_q) begin
          walked  = {NUM_NODES{1'b0}};
          reached = 1'b0;
          at_node = `LANE.u_chain.move_head_q[NODE_W-1:0];
          behind_node  = {NODE_W{1'b0}};
          if (`LANE.u_chain.move_head_q[NODE_W+:SLOT_W] != `LANE.u_fv_chk.due_q[at_node]) begin
            l_lists = 1'b0;
          end
          for (step = 0; step < NUM_NODES; step = step + 1) begin
            if (!reached) begin
              if (walked[at_node]) l_lists = 1'b0;
              walked[at_node] = 1'b1;
              if (step != 0 && prev[at_node] != {1'b1, behind_node}) l_lists = 1'b0;
              if (at_node == `LANE.u_chain.move_tail_q) begin
                reached = 1'b1;
              end else begin
                if (next[at_node][NODE_W+:SLOT_W] !=
                    `LANE.u_fv_chk.due_q[next[at_node][NODE_W-1:0]]) begin
                  l_lists = 1'b0;
                end
                behind_node  = at_node;
                at_node = next[at_node][NODE_W-1:0];
              end
            end
          end
          if (!reached) l_lists = 1'b0;
          in_move = walked;
        end

        // Chains come from lists detached since, and never two from one list
        for (n = 0; n < NUM_NODES; n = n + 1) begin
          if (in_drain[n] && (entry[n][LIST_W-1:0] != drain_list_q || !entry[n][LISTED_BIT] ||
                              tail[drain_list_q][NODE_W+1] == entry[n][EPOCH_BIT])) begin
            l_lists = 1'b0;
          end
          if (in_queued[n] && (entry[n][LIST_W-1:0] != queued_list_q || !entry[n][LISTED_BIT] ||
                               tail[queued_list_q][NODE_W+1] == entry[n][EPOCH_BIT])) begin
            l_lists = 1'b0;
          end
          if (in_move[n] && (entry[n][LIST_W-1:0] != move_list_q || !entry[n][LISTED_BIT] ||
                             tail[move_list_q][NODE_W+1] == entry[n][EPOCH_BIT])) begin
            l_lists = 1'b0;
          end
        end
        if (`LANE.u_chain.drain_valid_q && drain_list_q[LIST_W-1]) l_lists = 1'b0;
        if (`LANE.u_chain.queued_valid_q && (queued_list_q[LIST_W-1] || !`LANE.u_chain.drain_valid_q ||
                                             queued_list_q == drain_list_q)) begin
          l_lists = 1'b0;
        end
        if (`LANE.u_chain.move_valid_q && !move_list_q[LIST_W-1]) l_lists = 1'b0;

        // Every listed entry is in exactly one list or chain
        for (n = 0; n < NUM_NODES; n = n + 1) begin
          if (listed[n] != (in_list[n] || in_drain[n] || in_queued[n] || in_move[n])) begin
            l_lists = 1'b0;
          end
          if (4'(in_list[n]) + 4'(in_drain[n]) + 4'(in_queued[n]) + 4'(in_move[n]) > 4'd1) begin
            l_lists = 1'b0;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Second stage
      // ----------------------------------------------------------------------
      // Words read at issue are the current words of the tables, and each
      // operation fits the state it was issued from.
      wire reads_next = (op == OP_MOVE) || (op == OP_DRAIN) || ((op == OP_INSERT) && `LANE.exec_retime);
      wire reads_tail = (op == OP_INSERT) || (op == OP_RESULT) || (op == OP_MOVE) || (op == OP_UNLINK);
      wire [FINE_W-1:0] detached_fine = `LANE.cursor_q[FINE_W-1:0] - 1'b1;

      wire l_read =
          (op == OP_NONE || `LANE.entry_word === entry[op_node]) &&
          (!reads_next || `LANE.next_word === next[op_node]) &&
          (!(op == OP_INSERT && `LANE.exec_retime) || `LANE.prev_word === prev[op_node]) &&
          (!reads_tail || `LANE.tail_word === tail[`LANE.exec_list]) &&
          (detach == DETACH_NONE ||
           (`LANE.tail_word === tail[`LANE.exec_detach_list] &&
            `LANE.head_word === head[`LANE.exec_detach_list]));

      wire l_stage =
          (op <= OP_LIMIT) && (detach != 2'd3) &&
          (detach == DETACH_NONE || op == OP_NONE || op == OP_DRAIN) &&
          (detach != DETACH_FINE || `LANE.exec_detach_list == {1'b0, detached_fine}) &&
          (detach != DETACH_COARSE || `LANE.exec_detach_list[LIST_W-1]) &&
          (op != OP_DRAIN || (`LANE.u_chain.drain_valid_q && `LANE.u_chain.drain_head_q == op_node &&
                              `LANE.exec_last == (op_node == `LANE.u_chain.drain_tail_q))) &&
          (op != OP_MOVE || (`LANE.u_chain.move_valid_q &&
                             `LANE.u_chain.move_head_q == {`LANE.exec_slot, op_node} &&
                             `LANE.exec_last == (op_node == `LANE.u_chain.move_tail_q))) &&
          (!`LANE.exec_reinsert || op == OP_INSERT) &&
          (!(op == OP_INSERT && `LANE.exec_retime) || (!`LANE.unlink_q && !`LANE.exec_reinsert)) &&
          (!`LANE.unlink_q || (op == OP_NONE && detach == DETACH_NONE)) &&
          (op != OP_UNLINK || (!`LANE.unlink_q && detach == DETACH_NONE &&
                               `LANE.exec_node == `LANE.unlink_node_q &&
                               `LANE.exec_slot == `LANE.unlink_slot_q &&
                               `LANE.exec_list == `LANE.unlink_list_q)) &&
          (!(`LANE.unlink_q || op == OP_UNLINK) ||
           (entry[`LANE.unlink_node_q][LISTED_BIT] &&
            entry[`LANE.unlink_node_q][LIST_W-1:0] == `LANE.unlink_list_q &&
            entry[`LANE.unlink_node_q][EPOCH_BIT] == `LANE.unlink_epoch_q &&
            prev[`LANE.unlink_node_q] === `LANE.unlink_prev_q &&
            next[`LANE.unlink_node_q] === `LANE.unlink_next_q));

      // ----------------------------------------------------------------------
      // Evaluations
      // ----------------------------------------------------------------------
      // A node out for evaluation is in exactly one place: the evaluation
      // queue, the harness's line, the result queue or the second stage.
      // The credits count them.
      reg l_eval;
      reg [5:0] out_count;
      reg [5:0] place_count;
      integer slot_index;

      always @(*) begin
        l_eval = (`LANE.u_eval_queue.count_q <= QUEUE_DEPTH) &&
                 (`LANE.u_eval_queue.wr_ptr_q ==
                  `LANE.u_eval_queue.rd_ptr_q + `LANE.u_eval_queue.count_q[1:0]) &&
                 (`LANE.u_result_queue.count_q <= EVAL_CREDITS) &&
                 (`LANE.u_result_queue.wr_ptr_q ==
                  `LANE.u_result_queue.rd_ptr_q + `LANE.u_result_queue.count_q[1:0]) &&
                 (`LANE.u_issue.eval_out_q <= EVAL_CREDITS) &&
                 (op != OP_DRAIN || `LANE.u_issue.eval_out_q < EVAL_CREDITS) &&
                 (!(op == OP_DRAIN || op == OP_RESULT) || `LANE.u_eval_queue.count_q < QUEUE_DEPTH);
        out_count = 6'(`LANE.u_eval_queue.count_q) + 6'(pend_total[k]) +
                    6'(`LANE.u_result_queue.count_q) + 6'(op == OP_RESULT);
        if (6'(`LANE.u_issue.eval_out_q) != out_count) l_eval = 1'b0;
        for (n = 0; n < NUM_NODES; n = n + 1) begin
          place_count = 6'(pend_count[k][n]) + 6'(op == OP_RESULT && op_node == NODE_W'(n));
          for (slot_index = 0; slot_index < QUEUE_DEPTH; slot_index = slot_index + 1) begin
            if (2'(2'(slot_index) - `LANE.u_eval_queue.rd_ptr_q) < `LANE.u_eval_queue.count_q &&
                `LANE.u_eval_queue.slot_q[slot_index] == NODE_W'(n)) begin
              place_count = place_count + 6'd1;
            end
          end
          for (slot_index = 0; slot_index < EVAL_CREDITS; slot_index = slot_index + 1) begin
            if (2'(2'(slot_index) - `LANE.u_result_queue.rd_ptr_q) < `LANE.u_result_queue.count_q &&
                `LANE.u_result_queue.node_q[slot_index] == NODE_W'(n)) begin
              place_count = place_count + 6'd1;
            end
          end
          if (place_count != 6'(evaluating[n])) l_eval = 1'b0;
        end
      end

      // ----------------------------------------------------------------------
      // Sweep
      // ----------------------------------------------------------------------
      reg l_sweep;

      always @(*) begin
        l_sweep = 1'b1;
        if (!init_done) begin
          if (op != OP_NONE || detach != DETACH_NONE || `LANE.unlink_q || listed != 0 ||
              evaluating != 0 || `LANE.u_chain.drain_valid_q || `LANE.u_chain.queued_valid_q ||
              `LANE.u_chain.move_valid_q || `LANE.u_eval_queue.count_q != 0 ||
              `LANE.u_result_queue.count_q != 0 || `LANE.u_issue.eval_out_q != 0 ||
              `LANE.u_ins_queue.count_q != 0) begin
            l_sweep = 1'b0;
          end
          for (n = 0; n < NUM_NODES; n = n + 1) begin
            if (n < `LANE.init_index_q && entry[n] != {ENTRY_W{1'b0}}) l_sweep = 1'b0;
          end
          for (n = 0; n < LISTS; n = n + 1) begin
            if (n < `LANE.init_index_q && tail[n] != {TAIL_W{1'b0}}) l_sweep = 1'b0;
          end
        end
      end

`ifdef FORMAL
      always @(*) begin
        if (rst_n) begin
          inv_sweep : assert (init_done || l_sweep);
          inv_entry : assert (!init_done || l_entry);
          inv_lists : assert (!init_done || l_lists);
          inv_read : assert (l_read);
          inv_stage : assert (l_stage);
          inv_eval : assert (l_eval);
        end
      end
`else
      a_inv_sweep : assert property (@(posedge clk) disable iff (!rst_n) init_done || l_sweep)
      else begin failures++; $error("a_inv_sweep: lane %0d: state set during the sweep", k); end
      a_inv_entry : assert property (@(posedge clk) disable iff (!rst_n) !init_done || l_entry)
      else begin failures++; $error("a_inv_entry: lane %0d: entry word off the shadow", k); end
      a_inv_lists : assert property (@(posedge clk) disable iff (!rst_n) !init_done || l_lists)
      else begin failures++; $error("a_inv_lists: lane %0d: list or chain links broken", k); end
      a_inv_read : assert property (@(posedge clk) disable iff (!rst_n) l_read)
      else begin failures++; $error("a_inv_read: lane %0d: second stage read an old word", k); end
      a_inv_stage : assert property (@(posedge clk) disable iff (!rst_n) l_stage)
      else begin failures++; $error("a_inv_stage: lane %0d: operation off its issue state", k); end
      a_inv_eval : assert property (@(posedge clk) disable iff (!rst_n) l_eval)
      else begin failures++; $error("a_inv_eval: lane %0d: evaluations miscounted", k); end
`endif

      // ----------------------------------------------------------------------
      // Premise of the epoch bit
      // ----------------------------------------------------------------------
      // The cursor does not detach the list of the drain chain again. The
      // lane stops its cursor on the drain chain's own slot, which it keeps
      // beside the chain, so the lemma ties those slots to the lists above.
      wire l_slots =
          (!`LANE.u_chain.drain_valid_q || `LANE.u_chain.drain_slot_q == drain_list_q[FINE_W-1:0]) &&
          (!`LANE.u_chain.queued_valid_q || `LANE.u_chain.queued_slot_q == queued_list_q[FINE_W-1:0]);

      wire [LIST_W-1:0] drain_now_list = `LANE.u_chain.exec_turn ? queued_list_q : drain_list_q;
      wire revisit = (`LANE.issue_detach == DETACH_FINE) && `LANE.drain_now_valid &&
                     (drain_now_list == {1'b0, `LANE.cursor_q[FINE_W-1:0]});

`ifdef FORMAL
      always @(*) begin
        if (rst_n) begin
          inv_slots : assert (l_slots);
          premise_revisit : assert (!revisit);
        end
      end
`else
      a_inv_slots : assert property (@(posedge clk) disable iff (!rst_n) l_slots)
      else begin failures++; $error("a_inv_slots: lane %0d: chain slot off its list", k); end
      a_premise_revisit : assert property (@(posedge clk) disable iff (!rst_n) !revisit)
      else begin failures++; $error("a_premise_revisit: lane %0d: drain chain's list detached again", k); end
`endif
`undef LANE
    end
  endgenerate

  wire l_harness = pend_ok && merge_ok && sweep_ok &&
                   (u_dut.g_lane[0].u_lane.init_done || etm_fv_whl.pend_count_q == 0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      inv_harness : assert (l_harness);
    end
  end
`else
  always @(posedge clk) begin
    if (rst_n) checks <= checks + 17;
  end

  a_inv_harness : assert property (@(posedge clk) disable iff (!rst_n) l_harness)
  else begin failures++; $error("a_inv_harness: evaluation line or merge off"); end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind etm_fv_whl etm_fv_whl_inv #(
    .NUM_NODES(NUM_NODES)
) u_inv (
    .clk  (clk),
    .rst_n(rst_n)
);
