// ============================================================================
// etm_fv_whl_chk.sv : wheel entry conservation and timing properties
// ============================================================================

// Property terms feed either the proof or the simulation branch, so some
// are unused in each, and the counters sample the reset on the clock.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_whl_chk #(
    parameter integer NUM_NODES = 4,
    parameter integer NODE_W    = 2,
    parameter integer SLOT_W    = 28,
    parameter integer BEHIND    = 3
) (
    input wire              clk,
    input wire              rst_n,
    input wire [SLOT_W-1:0] now_slot,
    input wire [SLOT_W-1:0] cursor,
    input wire [       3:0] op,
    input wire [NODE_W-1:0] node,
    input wire [SLOT_W-1:0] slot,
    input wire              pending,
    input wire              stale,
    input wire              exact,
    input wire              cancelled,
    input wire              cancel_op,
    input wire              retimed,
    input wire              retime_op,
    input wire              unlink,
    input wire              relink,
    input wire              late
);

  // Operation codes of the second stage
  localparam [3:0] OP_INSERT = 4'd1;
  localparam [3:0] OP_UNLINK = 4'd2;
  localparam [3:0] OP_RESULT = 4'd3;
  localparam [3:0] OP_MOVE   = 4'd4;
  localparam [3:0] OP_DRAIN  = 4'd5;

  // ==========================================================================
  // Shadow entries
  // ==========================================================================
  // An entry is listed from its append to its drain, and evaluating from an
  // untrusted drain to its result.
  reg [NUM_NODES-1:0] listed_q;
  reg [NUM_NODES-1:0] evaluating_q;
  reg [SLOT_W-1:0] due_q[0:NUM_NODES-1];
  integer n;

  wire reads = (op == OP_INSERT) || (op == OP_UNLINK) || (op == OP_RESULT) || (op == OP_DRAIN) ||
               (op == OP_MOVE);
  wire trusted = pending && !stale && exact;
  wire append = ((op == OP_INSERT) && !cancel_op && !retime_op && !pending) ||
                ((op == OP_RESULT) && pending && !cancelled && !retimed && (late || stale));

  // A result computed before a retime is evaluated again
  wire redo = (op == OP_RESULT) && pending && !cancelled && retimed;
  wire [SLOT_W-1:0] lead = now_slot - due_q[node];

  // A time already behind the cursor goes to the cursor slot
  wire [SLOT_W-1:0] ahead = slot - cursor;
  wire [SLOT_W-1:0] listed_slot = ahead[SLOT_W-1] ? cursor : slot;
  reg [SLOT_W-1:0] list_slot_q[0:NUM_NODES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q     <= {NUM_NODES{1'b0}};
      evaluating_q <= {NUM_NODES{1'b0}};
      for (n = 0; n < NUM_NODES; n = n + 1) begin
        due_q[n]       <= {SLOT_W{1'b0}};
        list_slot_q[n] <= {SLOT_W{1'b0}};
      end
    end else begin
      if (op == OP_RESULT) begin
        evaluating_q[node] <= redo;
      end
      if (unlink) begin
        listed_q[node] <= 1'b0;
      end
      if (relink) begin
        due_q[node]       <= slot;
        list_slot_q[node] <= listed_slot;
      end
      if (op == OP_MOVE) begin
        list_slot_q[node] <= listed_slot;
      end
      if (append) begin
        listed_q[node]    <= 1'b1;
        due_q[node]       <= slot;
        list_slot_q[node] <= listed_slot;
      end
      // A cancelled entry leaves at its drain
      if (op == OP_DRAIN) begin
        listed_q[node]     <= 1'b0;
        evaluating_q[node] <= !trusted && !cancelled;
      end
    end
  end

  // Entries the cursor has passed without draining them
  reg passed;
  reg [SLOT_W-1:0] behind;

  always @(*) begin
    passed = 1'b0;
    for (n = 0; n < NUM_NODES; n = n + 1) begin
      behind = cursor - list_slot_q[n];
      if (listed_q[n] && !behind[SLOT_W-1] && behind > SLOT_W'(BEHIND)) begin
        passed = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire pending_matches = !reads || (pending == (listed_q[node] || evaluating_q[node]));
  wire drain_listed = (op != OP_DRAIN && op != OP_MOVE) || listed_q[node];
  wire append_once = !append || !listed_q[node];
  wire never_early = (op != OP_DRAIN) || !lead[SLOT_W-1];
  wire move_keeps_time = (op != OP_MOVE) || (slot == due_q[node]);
  wire result_expected = (op != OP_RESULT) || evaluating_q[node];
  wire unlink_listed = !(unlink || relink) || ((op == OP_UNLINK) && listed_q[node]);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      p_pending_matches : assert (pending_matches);
      p_drain_listed : assert (drain_listed);
      p_append_once : assert (append_once);
`ifndef ETM_FV_WHL_UNTIMED
      p_never_early : assert (never_early);
      p_not_passed : assert (!passed);
`endif
      p_move_keeps_time : assert (move_keeps_time);
      p_unlink_listed : assert (unlink_listed);
    end
  end
`else
  integer checks;
  integer failures;

  initial begin
    checks   = 0;
    failures = 0;
  end

  always @(posedge clk) begin
    if (rst_n) checks <= checks + reads + (op == OP_MOVE) + append + (op == OP_RESULT);
  end

  a_pending_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads |-> pending == (listed_q[node] || evaluating_q[node]))
  else begin
    failures++;
    $error("a_pending_matches: node %0d: pending bit %0d, listed %0d, evaluating %0d",
           node, pending,
              listed_q[node], evaluating_q[node]);
  end

  a_drain_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      op == OP_DRAIN || op == OP_MOVE |-> listed_q[node])
  else begin
    failures++;
    $error("a_drain_listed: node %0d drained or moved without being listed", node);
  end

  a_append_once :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> !listed_q[node])
  else begin
    failures++;
    $error("a_append_once: node %0d appended to a second list", node);
  end

  a_never_early :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_DRAIN |-> !lead[SLOT_W-1])
  else begin
    failures++;
    $error("a_never_early: node %0d drained in slot %0d before its slot %0d",
           node, now_slot, due_q[node]);
  end

  a_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n) !passed)
  else begin
    failures++;
    $error("a_not_passed: cursor at slot %0d passed a listed entry", cursor);
  end

  a_unlink_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink || relink |-> op == OP_UNLINK && listed_q[node])
  else begin
    failures++;
    $error("a_unlink_listed: node %0d unlinked or relinked without being listed", node);
  end

  a_move_keeps_time :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_MOVE |-> slot == due_q[node])
  else begin
    failures++;
    $error("a_move_keeps_time: node %0d moved with slot %0d instead of %0d",
           node, slot, due_q[node]);
  end
`endif

  // Results only follow evaluations, which the harness guarantees
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      p_result_expected : assert (result_expected);
    end
  end
`else
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_RESULT |-> evaluating_q[node])
  else begin
    failures++;
    $error("a_result_expected: node %0d: result without an evaluation out", node);
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind etm_whl_lane etm_fv_whl_chk #(
    .NUM_NODES(NUM_NODES),
    .NODE_W   (NODE_W),
    .SLOT_W   (SLOT_W)
) u_fv_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .now_slot (now_slot),
    .cursor   (cursor_q),
    .op       (exec_op),
    .node     (exec_node),
    .slot     (exec_slot),
    .pending  (pending),
    .stale    (stale_seen),
    .exact    (exact),
    .cancelled(cancelled),
    .cancel_op(exec_cancel),
    .retimed  (retimed),
    .retime_op(exec_retime),
    .unlink   (do_unlink),
    .relink   (relink_head || relink_prev),
    .late     (exec_late)
);
