// ============================================================================
// tb_whl.sv : timing wheel testbench with reference model
// ============================================================================

module tb_whl_bench #(
    parameter int NODES = 256
);

  localparam int    HR_W      = 26;
  localparam int    KINDS     = 2;
  localparam int    ENTRIES   = NODES * KINDS;
  localparam int    GUARD     = 48;
  localparam longint FINE     = 16;
  localparam longint FINE_SPAN   = 65536;
  localparam longint COARSE_SPAN = 64'd1 << 28;

  // ==========================================================================
  // Clock, time and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  longint            abs_now;
  logic [31:0]       now;
  logic [1:0]        ins_valid;
  logic [15:0]       ins_node;
  logic [31:0]       ins_ptime;
  logic              ins_pexact;
  logic [31:0]       ins_ctime;
  logic              ins_cexact;
  logic              touch_valid;
  logic [15:0]       touch_node;
  logic              eval_valid;
  logic              eval_ready;
  logic [15:0]       eval_node;
  logic              eval_kind;
  logic              evres_valid;
  logic [15:0]       evres_node;
  logic              evres_kind;
  logic [HR_W-1:0]   evres_hr;
  logic [31:0]       evres_time;
  logic              evres_exact;
  logic              evres_stale;
  logic              notice_valid;
  logic [15:0]       notice_node;
  logic              wake_valid;
  logic              wake_ready;
  logic [15:0]       wake_node;
  logic              wake_kind;
  logic [HR_W-1:0]   wake_hr;
  logic              init_done;

  etm_whl #(
      .NUM_NODES(NODES)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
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
      .evres_hr   (evres_hr),
      .evres_time (evres_time),
      .evres_exact (evres_exact),
      .evres_stale (evres_stale),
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
  // Reference model
  // ==========================================================================
  // Per entry (node x 2 + kind): pending, stale, exact, the time of its list
  // position, the true time its bucket is back at zero, and evaluation state.
  bit     m_pend      [ENTRIES];
  bit     m_stale     [ENTRIES];
  bit     m_exact     [ENTRIES];
  longint m_pos       [ENTRIES];
  longint m_due       [ENTRIES];
  longint m_true      [ENTRIES];
  bit     m_eval      [ENTRIES];
  bit     m_sent      [ENTRIES];
  bit     m_expect    [ENTRIES];
  bit     m_retimed   [ENTRIES];
  bit     m_cancel    [ENTRIES];
  int     m_expect_hr [ENTRIES];
  longint m_order     [ENTRIES];

  typedef struct {
    int     entry;
    longint send_at;
  } result_t;

  result_t results[$];

  int     errors = 0;
  int     checks = 0;
  int     wakes = 0;
  int     evals = 0;
  int     inserts = 0;
  int     stales = 0;
  int     positives = 0;
  int     negatives = 0;
  int     touches = 0;
  longint last_retime = -100;
  int     cancels = 0;
  longint worst_late = 0;
  longint order_seen[KINDS];
  longint order_count = 0;
  bit     check_order = 0;

  // Settings
  string  mode;
  int     ops;
  int     ready_pct;
  int     slack;
  int     gap;
  int     hold;
  int     every;
  int     jitter;
  longint watchdog;
  int     notice_pct;
  int     notices = 0;
  longint start_time;
  longint noticed_at[NODES];

  function automatic void fail(string text);
    errors++;
    $error("%s (now %0d)", text, abs_now);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      fail(text);
    end
  endfunction

  function automatic int entry_of(int node, int kind);
    return node * KINDS + kind;
  endfunction

  // A request may reach a pending entry only while the wheel surely still
  // holds it: not yet due, or out for evaluation with no result sent.
  // A cancelled entry leaves without a trace at its drain, so the model lets
  // it go once the drain is surely over.
  function automatic void settle(int e);
    if (m_pend[e] && m_cancel[e] && !m_eval[e] && !m_expect[e] &&
        m_due[e] + FINE + slack < abs_now) begin
      m_pend[e]   = 0;
      m_cancel[e] = 0;
    end
  endfunction

  function automatic bit may_request(int e);
    settle(e);
    if (!m_pend[e]) return 1;
    if (m_expect[e]) return 0;
    if (m_eval[e]) return !m_sent[e];
    return m_pos[e] > abs_now + GUARD;
  endfunction

  function automatic void model_request(int e, longint at, bit exact, longint truth);
    m_cancel[e] = 0;
    if (!m_pend[e]) begin
      m_pend[e]  = 1;
      m_stale[e] = 0;
      m_exact[e] = exact;
      m_pos[e]   = at;
      m_due[e]   = (at > abs_now) ? at : abs_now;
      m_true[e]  = truth;
      m_order[e] = order_count++;
      inserts++;
    end else begin
      m_stale[e] = 1;
      m_true[e]  = truth;
      stales++;
    end
  endfunction

  // A rate write moves a pending entry to its new time. One out for
  // evaluation is evaluated again once its result is back.
  function automatic void model_retime(int e, longint at, bit exact, longint truth);
    if (!m_pend[e] || m_cancel[e]) return;
    if (m_eval[e]) begin
      m_retimed[e] = 1;
      m_true[e]    = truth;
      return;
    end
    m_stale[e] = 0;
    m_exact[e] = exact;
    m_pos[e]   = at;
    m_due[e]   = (at > abs_now) ? at : abs_now;
    m_true[e]  = truth;
    m_order[e] = order_count++;
  endfunction

  function automatic longint late_limit(int e);
    return m_due[e] + FINE + slack;
  endfunction

  function automatic void model_wake(int node, int kind, logic [HR_W-1:0] hr);
    int e = entry_of(node, kind);
    wakes++;
    check(node < NODES, $sformatf("wake for node %0d out of range", node));
    if (node >= NODES) return;
    check(m_pend[e], $sformatf("wake for node %0d kind %0d, which is not pending", node, kind));
    check(!m_cancel[e], $sformatf("wake for node %0d kind %0d after its cancel", node, kind));
    if (!m_pend[e]) return;
    if (m_expect[e]) begin
      check(int'($signed(hr)) == m_expect_hr[e],
            $sformatf("wake node %0d kind %0d headroom %0d, expected %0d", node, kind,
                      $signed(hr), m_expect_hr[e]));
    end else begin
      check(hr == '0, $sformatf("trusted wake node %0d kind %0d headroom %0d", node, kind,
                                $signed(hr)));
      check(!m_stale[e] && m_exact[e] && !m_eval[e],
            $sformatf("wake for node %0d kind %0d that needed an evaluation", node, kind));
      check(abs_now >= m_pos[e], $sformatf("wake node %0d kind %0d early, due %0d", node, kind,
                                           m_pos[e]));
      check(abs_now <= late_limit(e), $sformatf("wake node %0d kind %0d late, due %0d", node,
                                                kind, m_pos[e]));
      if (abs_now - m_due[e] > worst_late) worst_late = abs_now - m_due[e];
      if (check_order) begin
        check(m_order[e] > order_seen[kind],
              $sformatf("wake node %0d kind %0d out of insertion order", node, kind));
        order_seen[kind] = m_order[e];
      end
    end
    m_pend[e]   = 0;
    m_expect[e] = 0;
  endfunction

  function automatic void model_eval(int node, int kind, int delay);
    int e = entry_of(node, kind);
    result_t r;
    evals++;
    check(node < NODES, $sformatf("evaluation for node %0d out of range", node));
    if (node >= NODES) return;
    check(m_pend[e] && !m_eval[e] && !m_expect[e] && !m_cancel[e],
          $sformatf("evaluation of node %0d kind %0d not expected", node, kind));
    check(m_stale[e] || !m_exact[e],
          $sformatf("evaluation of trusted node %0d kind %0d", node, kind));
    check(abs_now >= m_pos[e], $sformatf("evaluation of node %0d kind %0d early, due %0d", node,
                                         kind, m_pos[e]));
    check(abs_now <= late_limit(e), $sformatf("evaluation of node %0d kind %0d late, due %0d",
                                              node, kind, m_pos[e]));
    m_eval[e]  = 1;
    m_sent[e]  = 0;
    m_stale[e] = 0;
    r.entry    = e;
    r.send_at  = abs_now + delay;
    results.push_back(r);
  endfunction

  // ==========================================================================
  // Token engine stand-in
  // ==========================================================================
  // The result refills the bucket to the evaluation cycle: at or above zero
  // once the true time has passed, otherwise negative with that time.
  task automatic send_result(int e);
    longint at;
    int hr;
    evres_valid <= 1'b1;
    evres_node  <= 16'(e / KINDS);
    evres_kind  <= 1'(e % KINDS);
    m_eval[e] = 0;
    m_sent[e] = 1;
    if (m_cancel[e]) begin
      // Dropped by the wheel whatever it says
      evres_hr    <= HR_W'(-1);
      evres_time  <= now + 32'd100;
      evres_exact <= 1'b1;
      m_pend[e]    = 0;
      m_cancel[e]  = 0;
      m_retimed[e] = 0;
    end else if (m_retimed[e]) begin
      // Computed before the write: the wheel evaluates the entry again
      evres_hr    <= HR_W'(-1);
      evres_time  <= now + 32'd100;
      evres_exact <= 1'b1;
      m_retimed[e] = 0;
      m_stale[e]   = 1;
      m_pos[e]     = abs_now;
      m_due[e]     = abs_now;
    end else if (abs_now >= m_true[e]) begin
      hr = $urandom_range(400, 0);
      evres_hr    <= HR_W'(hr);
      evres_time  <= now;
      evres_exact <= 1'b1;
      positives++;
      if (m_stale[e]) begin
        m_pos[e] = abs_now;
        m_due[e] = abs_now;
      end else begin
        m_expect[e]    = 1;
        m_expect_hr[e] = hr;
      end
    end else begin
      hr = -int'($urandom_range(5000, 1));
      at = m_true[e];
      m_exact[e] = 1;
      if (at - abs_now > COARSE_SPAN) begin
        at = abs_now + COARSE_SPAN;
        m_exact[e] = 0;
      end
      evres_hr    <= HR_W'(hr);
      evres_time  <= 32'(at);
      evres_exact <= m_exact[e];
      m_pos[e] = at;
      m_due[e] = (at > abs_now) ? at : abs_now;
      negatives++;
    end
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  // Wait time drawn for the mode
  function automatic longint draw_wait();
    int pick = $urandom_range(99, 0);
    case (mode)
      "coarse": begin
        if (pick < 20) return $urandom_range(65535, 0);
        return 65536 + longint'($urandom_range(3 * 65536, 0));
      end
      "sustained": return hold + $urandom_range(jitter, 0);
      default: begin
        if (pick < 10) return -longint'($urandom_range(4000, 0));
        if (pick < 25) return $urandom_range(64, 0);
        if (pick < 90) return $urandom_range(65535, 0);
        return 65536 + longint'($urandom_range(65536, 0));
      end
    endcase
  endfunction

  // One insertion request of both, one or no kinds for a node, or the
  // retime of a rate write
  task automatic request(int node, bit [1:0] kinds, bit allow_inexact, bit retime = 1'b0);
    longint at   [KINDS];
    longint truth[KINDS];
    bit     exact[KINDS];
    for (int k = 0; k < KINDS; k++) begin
      at[k]    = abs_now + draw_wait();
      truth[k] = at[k];
      exact[k] = 1;
      if (mode == "coarse" && $urandom_range(49, 0) == 0) begin
        // Wait beyond the coarse span, cut to it
        at[k]    = abs_now + COARSE_SPAN - $urandom_range(1 << 20, 0);
        truth[k] = at[k] + $urandom_range(1 << 20, 0);
        exact[k] = 0;
      end else if (allow_inexact && $urandom_range(9, 0) == 0) begin
        // Cut wait: evaluated when drained, true time somewhat later
        exact[k] = 0;
        truth[k] = at[k] + $urandom_range(200000, 0);
      end
      if (!kinds[k]) continue;
      if (retime) model_retime(entry_of(node, k), at[k], exact[k], truth[k]);
      else model_request(entry_of(node, k), at[k], exact[k], truth[k]);
    end
    touch_valid <= retime;
    touch_node  <= 16'(node);
    ins_valid  <= kinds;
    ins_node   <= 16'(node);
    ins_ptime  <= 32'(at[0]);
    ins_pexact <= exact[0] && kinds[0];
    ins_ctime  <= 32'(at[1]);
    ins_cexact <= exact[1] && kinds[1];
  endtask

  // A node is not requested again soon after a notice, because a trusted
  // entry that drains within ten cycles of its node's notice is evaluated.
  function automatic bit node_free(int node, bit [1:0] kinds);
    if (abs_now - noticed_at[node] <= 16) return 0;
    for (int k = 0; k < KINDS; k++) begin
      if (kinds[k] && !may_request(entry_of(node, k))) return 0;
    end
    return 1;
  endfunction

  function automatic bit node_idle(int node);
    return !m_pend[entry_of(node, 0)] && !m_pend[entry_of(node, 1)];
  endfunction

  // Earliest time the wheel still owes something
  function automatic longint next_event();
    longint soonest = abs_now + COARSE_SPAN;
    for (int e = 0; e < ENTRIES; e++) begin
      settle(e);
      if (m_pend[e]) begin
        if (m_eval[e] || m_expect[e]) return abs_now;
        if (m_pos[e] < soonest) soonest = m_pos[e];
      end
    end
    return soonest;
  endfunction

  function automatic int pending_count();
    int n = 0;
    for (int e = 0; e < ENTRIES; e++) n += m_pend[e];
    return n;
  endfunction

  function automatic void dump_pending();
    int shown = 0;
    for (int e = 0; e < ENTRIES && shown < 8; e++) begin
      if (m_pend[e] && (m_eval[e] || m_expect[e] || m_pos[e] <= abs_now)) begin
        $display("pending node %0d kind %0d: due %0d stale %0b exact %0b eval %0b sent %0b expect %0b",
                 e / KINDS, e % KINDS, m_pos[e], m_stale[e], m_exact[e], m_eval[e], m_sent[e],
                 m_expect[e]);
        shown++;
      end
    end
  endfunction


  // ==========================================================================
  // Release notices against wake-ups
  // ==========================================================================
  // A wake-up computed before a release of its node is withheld from the
  // notice cycle on. It is dropped when it has left its entry, and evaluated
  // again while the entry is pending.
  task automatic tick();
    @(negedge clk);
    ins_valid    <= '0;
    ins_pexact   <= 1'b0;
    ins_cexact   <= 1'b0;
    touch_valid  <= 1'b0;
    evres_valid  <= 1'b0;
    evres_stale  <= 1'b0;
    notice_valid <= 1'b0;
    abs_now++;
    now <= 32'(abs_now);
    #1;
  endtask

  task automatic insert_one(int node, int kind, longint at, bit exact);
    ins_valid  <= 2'(1 << kind);
    ins_node   <= 16'(node);
    ins_ptime  <= 32'(at);
    ins_ctime  <= 32'(at);
    ins_pexact <= exact && kind == 0;
    ins_cexact <= exact && kind == 1;
  endtask

  task automatic notice(int node);
    notice_valid <= 1'b1;
    notice_node  <= 16'(node);
  endtask

  task automatic answer(int node, int kind, int hr, bit overtaken);
    evres_valid <= 1'b1;
    evres_node  <= 16'(node);
    evres_kind  <= 1'(kind);
    evres_hr    <= HR_W'(hr);
    evres_time  <= now;
    evres_exact <= 1'b1;
    evres_stale <= overtaken;
  endtask

  // Runs until an evaluation or wake-up of the node leaves, or the limit
  task automatic next_out(int node, int kind, int limit, output bit woke, output bit evaluated,
                          output int hr);
    woke = 0;
    evaluated = 0;
    hr = 0;
    for (int c = 0; c < limit && !woke && !evaluated; c++) begin
      if (c > 0) tick();
      #1;
      if (wake_valid && wake_ready && int'(wake_node) == node && int'(wake_kind) == kind) begin
        woke = 1;
        hr   = int'($signed(wake_hr));
      end
      if (eval_valid && eval_ready && int'(eval_node) == node && int'(eval_kind) == kind) begin
        evaluated = 1;
      end
    end
  endtask

  // Inexact entry evaluated to a result at or above zero, its wake-up held
  // by the scheduler
  task automatic held_result(int node, int kind, int hr);
    bit woke, evaluated;
    int seen;
    wake_ready <= 1'b0;
    eval_ready <= 1'b1;
    insert_one(node, kind, abs_now + 40, 1'b0);
    next_out(node, kind, 400, woke, evaluated, seen);
    check(evaluated, $sformatf("node %0d: inexact entry not evaluated", node));
    repeat (3) tick();
    answer(node, kind, hr, 1'b0);
    repeat (12) tick();
    check(wake_valid && int'(wake_node) == node && int'(wake_kind) == kind,
          $sformatf("node %0d: wake-up not presented", node));
  endtask

  task automatic notice_cases();
    bit woke, evaluated;
    int hr;

    // Notice in the cycle the wake-up would be taken: withheld, then dropped
    held_result(3, 1, 7);
    notice(3);
    wake_ready <= 1'b1;
    #1;
    check(!wake_valid || int'(wake_node) != 3, "same cycle: wake-up not withheld");
    tick();
    next_out(3, 1, 200, woke, evaluated, hr);
    check(!woke && !evaluated, "same cycle: a wake-up or evaluation after the notice");

    // Take one cycle before the notice: the wake-up goes
    held_result(4, 1, 9);
    wake_ready <= 1'b1;
    #1;
    check(wake_valid && int'(wake_node) == 4 && int'($signed(wake_hr)) == 9,
          "take before notice: wake-up not taken");
    tick();
    notice(4);
    next_out(4, 1, 200, woke, evaluated, hr);
    check(!woke && !evaluated, "take before notice: a second wake-up or evaluation");

    // Notice one cycle before the take: the wake-up is dropped, and a new
    // insertion finds no pending entry
    held_result(5, 0, 11);
    notice(5);
    tick();
    wake_ready <= 1'b1;
    next_out(5, 0, 200, woke, evaluated, hr);
    check(!woke && !evaluated, "notice before take: wake-up not dropped");
    insert_one(5, 0, abs_now + 64, 1'b1);
    next_out(5, 0, 400, woke, evaluated, hr);
    check(woke && hr == 0, "notice before take: later entry not trusted");

    // Result of an overtaken evaluation: evaluated again
    wake_ready <= 1'b1;
    insert_one(6, 1, abs_now + 40, 1'b0);
    next_out(6, 1, 400, woke, evaluated, hr);
    check(evaluated, "overtaken result: entry not evaluated");
    tick();
    notice(6);
    repeat (3) tick();
    answer(6, 1, 5, 1'b1);
    next_out(6, 1, 400, woke, evaluated, hr);
    check(evaluated && !woke, "overtaken result: not evaluated again");
    repeat (2) tick();
    answer(6, 1, 3, 1'b0);
    next_out(6, 1, 400, woke, evaluated, hr);
    check(woke && hr == 3, $sformatf("overtaken result: wake-up headroom %0d, expected 3", hr));

    // Result in the wheel when the notice comes: evaluated again
    wake_ready <= 1'b1;
    insert_one(7, 0, abs_now + 40, 1'b0);
    next_out(7, 0, 400, woke, evaluated, hr);
    check(evaluated, "noticed result: entry not evaluated");
    repeat (2) tick();
    answer(7, 0, 8, 1'b0);
    tick();
    notice(7);
    next_out(7, 0, 400, woke, evaluated, hr);
    check(evaluated && !woke, "noticed result: not evaluated again");
    repeat (2) tick();
    answer(7, 0, 2, 1'b0);
    next_out(7, 0, 400, woke, evaluated, hr);
    check(woke && hr == 2, $sformatf("noticed result: wake-up headroom %0d, expected 2", hr));

    // Trusted entry drained just after a notice: evaluated instead
    begin
      longint due = (abs_now / FINE + 8) * FINE;
      insert_one(8, 1, due, 1'b1);
      while (abs_now < due - 1) tick();
      notice(8);
      next_out(8, 1, 400, woke, evaluated, hr);
      check(evaluated && !woke, "noticed trusted entry: not evaluated");
      repeat (2) tick();
      answer(8, 1, 0, 1'b0);
      next_out(8, 1, 400, woke, evaluated, hr);
      check(woke && hr == 0, "noticed trusted entry: no wake-up after its evaluation");
    end

    // The same entry a turn later, noticed well before it is due: trusted
    begin
      longint due = (abs_now / FINE + 8) * FINE;
      insert_one(8, 1, due, 1'b1);
      notice(8);
      next_out(8, 1, 400, woke, evaluated, hr);
      check(woke && !evaluated && hr == 0, "early notice: trusted entry not woken");
    end
  endtask

  // ==========================================================================
  // Cancels from releases that leave a bucket at or above zero
  // ==========================================================================
  int woken_count[ENTRIES];
  int evaluated_count[ENTRIES];

  always @(posedge clk) begin
    if (rst_n && wake_valid && wake_ready && int'(wake_node) < NODES) begin
      woken_count[entry_of(int'(wake_node), int'(wake_kind))]++;
    end
    if (rst_n && eval_valid && eval_ready && int'(eval_node) < NODES) begin
      evaluated_count[entry_of(int'(eval_node), int'(eval_kind))]++;
    end
  end

  function automatic int outputs_of(int node, int kind);
    return woken_count[entry_of(node, kind)] + evaluated_count[entry_of(node, kind)];
  endfunction

  task automatic cancel_one(int node, int kind);
    ins_valid  <= '0;
    ins_node   <= 16'(node);
    ins_pexact <= kind == 0;
    ins_cexact <= kind == 1;
  endtask

  task automatic answer_at(int node, int kind, int hr, longint at);
    answer(node, kind, hr, 1'b0);
    evres_time <= 32'(at);
  endtask

  task automatic cancel_cases();
    bit     woke, evaluated;
    int     hr;
    longint due;
    wake_ready <= 1'b1;
    eval_ready <= 1'b1;

    // Trusted entry cancelled before its time: nothing leaves, and the
    // node's next entry is trusted again
    due = (abs_now / FINE + 20) * FINE;
    insert_one(9, 1, due, 1'b1);
    repeat (4) tick();
    cancel_one(9, 1);
    next_out(9, 1, 600, woke, evaluated, hr);
    check(!woke && !evaluated, "cancelled trusted entry: woken or evaluated");
    insert_one(9, 1, abs_now + 80, 1'b1);
    next_out(9, 1, 400, woke, evaluated, hr);
    check(woke && !evaluated && hr == 0, "after a cancel: new entry not woken");

    // Peak entry cancelled, its committed entry kept
    due = (abs_now / FINE + 20) * FINE;
    insert_one(10, 0, due, 1'b1);
    tick();
    insert_one(10, 1, due + 32, 1'b1);
    repeat (3) tick();
    cancel_one(10, 0);
    next_out(10, 1, 600, woke, evaluated, hr);
    check(woke && hr == 0 && abs_now >= due + 32, "committed entry lost by a peak cancel");
    repeat (100) tick();
    check(outputs_of(10, 0) == 0, "cancelled peak entry: woken or evaluated");

    // Cancel while out for evaluation: the result at or above zero is
    // dropped
    insert_one(11, 1, abs_now + 40, 1'b0);
    next_out(11, 1, 400, woke, evaluated, hr);
    check(evaluated, "cancel in evaluation: entry not evaluated");
    tick();
    cancel_one(11, 1);
    repeat (4) tick();
    answer(11, 1, 6, 1'b0);
    next_out(11, 1, 400, woke, evaluated, hr);
    check(!woke && !evaluated, "cancel in evaluation: result woken");

    // Cancel while out for evaluation: a negative result is dropped too
    insert_one(12, 0, abs_now + 40, 1'b0);
    next_out(12, 0, 400, woke, evaluated, hr);
    check(evaluated, "cancel before a negative result: entry not evaluated");
    tick();
    cancel_one(12, 0);
    repeat (4) tick();
    answer_at(12, 0, -30, abs_now + 200);
    next_out(12, 0, 800, woke, evaluated, hr);
    check(!woke && !evaluated, "cancel before a negative result: entry kept");

    // Cancelled, then a release below zero again: the entry is stale and is
    // evaluated at its old time
    due = (abs_now / FINE + 20) * FINE;
    insert_one(13, 1, due, 1'b1);
    repeat (2) tick();
    cancel_one(13, 1);
    repeat (2) tick();
    insert_one(13, 1, due + 400, 1'b1);
    next_out(13, 1, 600, woke, evaluated, hr);
    check(evaluated && !woke && abs_now >= due, "cancelled then inserted: not evaluated");
    repeat (2) tick();
    answer_at(13, 1, -12, due + 400);
    next_out(13, 1, 800, woke, evaluated, hr);
    check(woke && hr == 0 && abs_now >= due + 400, "cancelled then inserted: no wake-up");

    // Cancel of a node without an entry changes nothing
    cancel_one(14, 0);
    tick();
    insert_one(14, 0, abs_now + 60, 1'b1);
    next_out(14, 0, 400, woke, evaluated, hr);
    check(woke && hr == 0, "cancel without an entry: next entry not woken");
  endtask

  // ==========================================================================
  // Retimes from rate writes
  // ==========================================================================
  task automatic retime_one(int node, int kind, longint at, bit exact);
    touch_valid <= 1'b1;
    touch_node  <= 16'(node);
    insert_one(node, kind, at, exact);
  endtask

  // Runs until the time, and checks that nothing of the entry left before
  task automatic quiet_until(int node, int kind, longint at, string what);
    int seen = outputs_of(node, kind);
    while (abs_now < at) tick();
    check(outputs_of(node, kind) == seen, $sformatf("%s: out before %0d", what, at));
  endtask

  // Expects a trusted wake-up of the entry within a slot and the drain of
  // the slot list of its time
  task automatic expect_wake(int node, int kind, longint at, string what);
    bit woke, evaluated;
    int hr;
    quiet_until(node, kind, at - 1, what);
    next_out(node, kind, int'(FINE) + 64, woke, evaluated, hr);
    check(woke && !evaluated && hr == 0 && abs_now >= at,
          $sformatf("%s: woken %0b evaluated %0b at %0d, due %0d", what, woke, evaluated, abs_now,
                    at));
  endtask

  task automatic retime_cases();
    longint base;
    longint later;
    bit     woke, evaluated;
    int     hr;
    wake_ready <= 1'b1;
    eval_ready <= 1'b1;

    // Raised and lowered within the fine span
    base = abs_now;
    insert_one(20, 0, base + 3000, 1'b1);
    repeat (10) tick();
    retime_one(20, 0, base + 600, 1'b1);
    tick();
    expect_wake(20, 0, base + 600, "fine raise");
    base = abs_now;
    insert_one(21, 1, base + 600, 1'b1);
    repeat (10) tick();
    retime_one(21, 1, base + 3000, 1'b1);
    tick();
    expect_wake(21, 1, base + 3000, "fine lower");

    // Raised and lowered in the coarse span, and across the two spans
    base = abs_now;
    insert_one(22, 1, base + 200000, 1'b1);
    repeat (10) tick();
    retime_one(22, 1, base + 5000, 1'b1);
    tick();
    expect_wake(22, 1, base + 5000, "coarse raise");
    base = abs_now;
    insert_one(23, 0, base + 70000, 1'b1);
    repeat (10) tick();
    retime_one(23, 0, base + 250000, 1'b1);
    tick();
    expect_wake(23, 0, base + 250000, "coarse lower");
    base = abs_now;
    insert_one(24, 0, base + 1000, 1'b1);
    repeat (10) tick();
    retime_one(24, 0, base + 100000, 1'b1);
    tick();
    expect_wake(24, 0, base + 100000, "fine to coarse");

    // From rate zero, an entry cut at the coarse span, and back to it
    base = abs_now;
    insert_one(25, 0, base + COARSE_SPAN, 1'b0);
    repeat (10) tick();
    retime_one(25, 0, base + 3000, 1'b1);
    tick();
    expect_wake(25, 0, base + 3000, "from rate zero");
    base = abs_now;
    insert_one(26, 1, base + 900, 1'b1);
    repeat (10) tick();
    retime_one(26, 1, base + COARSE_SPAN, 1'b0);
    tick();
    quiet_until(26, 1, base + 300000, "to rate zero");

    // Head, middle and tail of one slot list, then an append behind them
    base = (abs_now / FINE + 400) * FINE;
    for (int n = 30; n < 34; n++) begin
      insert_one(n, 0, base, 1'b1);
      tick();
    end
    retime_one(31, 0, base + 5000, 1'b1);
    tick();
    retime_one(30, 0, base + 6000, 1'b1);
    tick();
    retime_one(33, 0, base + 7000, 1'b1);
    tick();
    insert_one(34, 0, base, 1'b1);
    tick();
    expect_wake(32, 0, base, "list: entry left in place");
    next_out(34, 0, 4, woke, evaluated, hr);
    check(woke && hr == 0, "list: entry appended after the unlinks not woken");
    expect_wake(31, 0, base + 5000, "list: middle");
    expect_wake(30, 0, base + 6000, "list: head");
    expect_wake(33, 0, base + 7000, "list: tail");

    // Out for evaluation: the old result is evaluated again
    insert_one(40, 1, abs_now + 40, 1'b0);
    next_out(40, 1, 400, woke, evaluated, hr);
    check(evaluated, "in evaluation: entry not evaluated");
    tick();
    later = abs_now + 2000;
    retime_one(40, 1, later, 1'b1);
    repeat (4) tick();
    answer_at(40, 1, -30, abs_now + 9000);
    next_out(40, 1, 100, woke, evaluated, hr);
    check(evaluated && !woke, "in evaluation: old result not evaluated again");
    repeat (2) tick();
    answer_at(40, 1, -5, later);
    expect_wake(40, 1, later, "in evaluation: new time");

    // Committed rate written to zero, and a node without an entry
    base = abs_now;
    insert_one(41, 1, base + 800, 1'b1);
    repeat (4) tick();
    touch_valid <= 1'b1;
    touch_node  <= 16'd41;
    cancel_one(41, 1);
    tick();
    retime_one(42, 0, base + 300, 1'b1);
    tick();
    quiet_until(41, 1, base + 2000, "retimed to rate zero");
    check(outputs_of(42, 0) == 0, "retime without an entry: output");

    // Release and write of one node one to three cycles apart, both orders
    for (int offset = 1; offset <= 3; offset++) begin
      base = abs_now;
      insert_one(50 + offset, 0, base + 900, 1'b1);
      repeat (offset) tick();
      retime_one(50 + offset, 0, base + 400, 1'b1);
      tick();
      expect_wake(50 + offset, 0, base + 400, $sformatf("insert then retime, %0d cycles", offset));
      base = abs_now;
      insert_one(60 + offset, 1, base + 500, 1'b1);
      repeat (20) tick();
      retime_one(60 + offset, 1, base + 700, 1'b1);
      repeat (offset) tick();
      insert_one(60 + offset, 1, base + 1500, 1'b1);
      tick();
      quiet_until(60 + offset, 1, base + 699, "retime then insert");
      next_out(60 + offset, 1, int'(FINE) + 64, woke, evaluated, hr);
      check(evaluated && abs_now >= base + 700,
            $sformatf("retime then insert, %0d cycles: not evaluated at the retimed time", offset));
      repeat (2) tick();
      answer_at(60 + offset, 1, -3, base + 1500);
      expect_wake(60 + offset, 1, base + 1500, "retime then insert: result");
    end

    // Retime of the last entry of a slot list that is being drained: it is
    // due, and is evaluated with the new rates when its turn comes
    base = (abs_now / FINE + 300) * FINE;
    for (int n = 150; n < 230; n++) begin
      insert_one(n, 1, base, 1'b1);
      tick();
    end
    while (abs_now < base + 12) tick();
    retime_one(229, 1, base + 3000, 1'b1);
    next_out(229, 1, 400, woke, evaluated, hr);
    check(evaluated && !woke, "retime in a draining slot: not evaluated");
    repeat (2) tick();
    answer_at(229, 1, -40, base + 3000);
    expect_wake(229, 1, base + 3000, "retime in a draining slot: result");
    for (int n = 150; n < 229; n++) begin
      check(woken_count[entry_of(n, 1)] == 1, $sformatf("draining slot: node %0d not woken", n));
    end

    // Retime during a migration: a full coarse slot is moved to the fine
    // wheel half a turn ahead, and its last entry is retimed meanwhile
    begin
      int     head;
      longint turn  = FINE_SPAN;
      longint slot0 = (abs_now / turn + 3) * turn + 100 * FINE;
      longint start = (slot0 / turn) * turn - turn / 2;
      for (int n = 100; n < 250; n++) begin
        insert_one(n, 0, slot0 + longint'(n - 100) * FINE, 1'b1);
        tick();
      end
      while (abs_now < start + 20) tick();
      later = abs_now + 300;
      retime_one(249, 0, later, 1'b1);
      tick();

      // The entry behind the head of the chain, which the chain reaches
      // while the retime is on its way
      repeat (16) tick();
      head = int'(u_dut.g_lane[0].u_lane.move_head_q[$clog2(NODES)-1:0]) + 1;
      check(u_dut.g_lane[0].u_lane.move_valid_q && head > 100 && head < 240,
            "retime in migration: chain not under way");
      retime_one(head, 0, later + 40, 1'b1);
      tick();
      expect_wake(249, 0, later, "retime in migration");
      expect_wake(head, 0, later + 40, "retime at the head of the migration");
      expect_wake(248, 0, slot0 + 148 * FINE, "migration: neighbour kept");
    end
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================
  longint cycle = 0;
  longint step_until = 0;
  int     issued = 0;
  int     next_node = 0;
  bit     stimulus_done = 0;
  longint far_count = 0;
  longint batch_at = 0;
  int     batch_offset;
  int     batch_kinds;

  // Waits of the requests made right after initialization, per kind: in
  // the first fine turn, at its half and its end, beyond it, and already due
  localparam int INIT_REQUESTS = 12;
  localparam longint INIT_WAIT[KINDS][INIT_REQUESTS] = '{
    '{1911, 3000, 9300, -40, 64, 1064, 32768, 65436, 68536, 98304, 131572, 6429},
    '{2500, 5985, 12000, 0, 16, 4490, 40000, 61000, 70000, 100000, 140000, 3736}
  };

  task automatic stimulus();
    int node;
    bit [1:0] kinds;
    case (mode)
      "init": begin
        // Both kinds of one node every few cycles from the first cycle of
        // INIT_DONE, each woken in time with nothing else pending
        if (issued < INIT_REQUESTS) begin
          if (cycle % every == 0) begin
            node = (issued * 5417 + 3) % NODES;
            for (int k = 0; k < KINDS; k++) begin
              model_request(entry_of(node, k), abs_now + INIT_WAIT[k][issued], 1'b1,
                            abs_now + INIT_WAIT[k][issued]);
            end
            ins_valid  <= 2'b11;
            ins_node   <= 16'(node);
            ins_ptime  <= 32'(abs_now + INIT_WAIT[0][issued]);
            ins_ctime  <= 32'(abs_now + INIT_WAIT[1][issued]);
            ins_pexact <= 1'b1;
            ins_cexact <= 1'b1;
            issued++;
          end
        end else begin
          stimulus_done = 1;
        end
      end
      "sameslot": begin
        // Every node, both kinds, due in one fine slot; once all have woken,
        // a second batch due in one slot beyond the fine span
        if (issued == NODES && pending_count() != 0) begin
          // Start of a turn two ahead, so the batch is inserted long before its
          // coarse slot is first migrated
          batch_at = (abs_now / FINE_SPAN + 2) * FINE_SPAN + batch_offset;
        end else if (issued < 2 * NODES) begin
          if (issued == 0) batch_at = abs_now + 2 * NODES + 3000;
          node = issued % NODES;
          for (int k = 0; k < batch_kinds; k++) model_request(entry_of(node, k), batch_at, 1'b1, batch_at);
          ins_valid  <= (batch_kinds == 1) ? 2'b01 : 2'b11;
          ins_node   <= 16'(node);
          ins_ptime  <= 32'(batch_at);
          ins_ctime  <= 32'(batch_at);
          ins_pexact <= 1'b1;
          ins_cexact <= batch_kinds > 1;
          issued++;
        end else begin
          stimulus_done = 1;
        end
      end
      "sustained": begin
        // One release every slot (or as set), both kinds parked
        if (issued < ops) begin
          if (cycle % every == 0) begin
            for (int tries = 0; tries < 8; tries++) begin
              node = $urandom_range(NODES - 1, 0);
              if (node_idle(node)) begin
                request(node, 2'b11, 1'b0);
                issued++;
                break;
              end
            end
          end
        end else begin
          stimulus_done = 1;
        end
      end
      default: begin
        if (issued < ops) begin
          if ($urandom_range(gap - 1, 0) == 0) begin
            node  = $urandom_range(NODES - 1, 0);
            kinds = 2'($urandom_range(3, 1));
            if (mode == "stale" && $urandom_range(3, 0) == 0) begin
              // Retime after a rate change: new times, earlier or later. The
              // token engine takes at least eleven cycles for each write.
              if (node_free(node, 2'b11) && abs_now >= last_retime + 12) begin
                request(node, 2'b11, 1'b1, 1'b1);
                last_retime = abs_now;
                touches++;
              end
            end else if (mode == "stale" && $urandom_range(7, 0) == 0) begin
              // A release that leaves the buckets of these kinds at or above zero
              if (node_free(node, kinds)) begin
                for (int k = 0; k < KINDS; k++) begin
                  if (kinds[k] && m_pend[entry_of(node, k)]) begin
                    m_cancel[entry_of(node, k)] = 1;
                    cancels++;
                  end
                end
                ins_valid  <= '0;
                ins_node   <= 16'(node);
                ins_pexact <= kinds[0];
                ins_cexact <= kinds[1];
              end
            end else if (node_free(node, kinds)) begin
              request(node, kinds, mode != "fine");
              issued++;
            end
          end
        end else begin
          stimulus_done = 1;
        end
      end
    endcase
  endtask

  initial begin
    longint soonest;
    int     step;

    if (!$value$plusargs("mode=%s", mode)) mode = "fine";
    if (!$value$plusargs("ops=%d", ops)) ops = 2000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("slack=%d", slack)) slack = 64;
    if (!$value$plusargs("gap=%d", gap)) gap = 4;
    if (!$value$plusargs("offset=%d", batch_offset)) batch_offset = 1000;
    if (!$value$plusargs("hold=%d", hold)) hold = 3000;
    if (!$value$plusargs("every=%d", every)) every = 2;
    if (!$value$plusargs("start=%d", start_time)) start_time = 0;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    if (!$value$plusargs("notices=%d", notice_pct)) notice_pct = 0;
    for (int n = 0; n < NODES; n++) noticed_at[n] = -1000;
    for (int k = 0; k < KINDS; k++) order_seen[k] = -1;
    check_order = (mode == "sameslot");
    if (!$value$plusargs("kinds=%d", batch_kinds)) batch_kinds = KINDS;
    if (mode == "sameslot") begin
      // A full slot drains at one entry per cycle
      slack = slack + batch_kinds * NODES;
    end
    if (mode == "stale") begin
      // Stale entries are re-queued behind the cursor and may wait a slot more
      slack = slack + 32;
    end

    for (int e = 0; e < ENTRIES; e++) begin
      m_pend[e]   = 0;
      m_stale[e]  = 0;
      m_exact[e]  = 1;
      m_pos[e]    = 0;
      m_due[e]    = 0;
      m_true[e]   = 0;
      m_eval[e]   = 0;
      m_sent[e]   = 0;
      m_expect[e] = 0;
      m_order[e]  = 0;
      m_retimed[e] = 0;
      m_cancel[e]  = 0;
    end

    abs_now     = start_time;
    now         = 32'(start_time);
    ins_valid   = '0;
    ins_node    = '0;
    ins_ptime   = '0;
    ins_pexact  = 1'b0;
    ins_ctime   = '0;
    ins_cexact  = 1'b0;
    touch_valid = 1'b0;
    touch_node  = '0;
    evres_valid = 1'b0;
    evres_node  = '0;
    evres_kind  = 1'b0;
    evres_hr    = '0;
    evres_time  = '0;
    evres_exact = 1'b0;
    evres_stale = 1'b0;
    notice_valid = 1'b0;
    notice_node = '0;
    wake_ready  = 1'b0;
    eval_ready  = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (mode == "notice" || mode == "cancel" || mode == "retime") begin
      while (!init_done) tick();
      if (mode == "notice") notice_cases();
      else if (mode == "cancel") cancel_cases();
      else retime_cases();
      $display("whl %s: %0d checks", mode, checks);
      if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
      else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $finish;
    end

    // Time counts from the cycle after reset, as the time base does
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > watchdog) begin
        dump_pending();
        $fatal(1, "watchdog: %0d cycles, %0d entries pending, next event %0d", cycle,
               pending_count(), next_event());
      end

      ins_valid   <= '0;
      ins_pexact  <= 1'b0;
      ins_cexact  <= 1'b0;
      touch_valid <= 1'b0;
      evres_valid <= 1'b0;

      // Scheduler side: wake-ups
      wake_ready <= ($urandom_range(99, 0) < ready_pct);
      #1;
      if (wake_valid && wake_ready) begin
        model_wake(int'(wake_node), int'(wake_kind), wake_hr);
      end

      // Token engine side: evaluations and results
      eval_ready <= ($urandom_range(99, 0) < ready_pct);
      #1;
      if (eval_valid && eval_ready) begin
        model_eval(int'(eval_node), int'(eval_kind), $urandom_range(40, 1));
      end

      // Requests before results: the wheel applies them in that order
      if (init_done && !stimulus_done) begin
        stimulus();
      end

      // Notices of nodes that the wheel does not hold change nothing
      notice_valid <= 1'b0;
      if (init_done && !stimulus_done && $urandom_range(99, 0) < notice_pct) begin
        int node = $urandom_range(NODES - 1, 0);
        if (node_idle(node)) begin
          notice_valid      <= 1'b1;
          notice_node       <= 16'(node);
          noticed_at[node] = abs_now;
          notices++;
        end
      end
      if (results.size() > 0 && results[0].send_at <= abs_now) begin
        send_result(results.pop_front().entry);
      end

      // Skip idle stretches several cycles at a time
      step = 1;
      if (init_done && cycle % 64 == 0) begin
        soonest = next_event();
        step_until = soonest - 4096;
        if (stimulus_done && soonest >= abs_now + COARSE_SPAN - 64) begin
          break;
        end
      end
      // A sustained run keeps real time, because migrations it leaves
      // behind are not seen by the model.
      if (stimulus_done && results.size() == 0 && abs_now < step_until &&
          mode != "sustained") begin
        step = 6;
      end
      now     <= 32'(abs_now + step);
      abs_now = abs_now + step;

      // Far entries never come due within the run
      if (stimulus_done && cycle % 64 == 0 && next_event() > abs_now + 8 * FINE_SPAN) begin
        break;
      end
    end

    // Nothing lost: every entry still pending is due well after now
    for (int e = 0; e < ENTRIES; e++) begin
      settle(e);
      if (m_pend[e]) begin
        far_count++;
        check(!m_eval[e] && !m_expect[e] && m_pos[e] > abs_now,
              $sformatf("node %0d kind %0d still pending, due %0d", e / KINDS, e % KINDS,
                        m_pos[e]));
      end
    end
    check(wakes > 0, "no wake-up seen");
    if (mode == "stale") begin
      check(stales > 0 && positives > 0 && negatives > 0 && touches > 0 && cancels > 0,
            $sformatf("stale mix not reached: %0d stale, %0d positive, %0d negative, %0d touch, %0d cancel",
                      stales, positives, negatives, touches, cancels));
    end
    if (mode == "sameslot") begin
      check(wakes == 2 * batch_kinds * NODES, $sformatf("%0d wakes for %0d entries", wakes,
                                                    2 * batch_kinds * NODES));
    end
    if (notice_pct > 0) begin
      check(notices > 0, "no notice sent");
    end
    if (mode == "sustained") begin
      check(wakes == 2 * issued, $sformatf("%0d wakes for %0d requests", wakes, 2 * issued));
    end
    if (mode == "init") begin
      check(issued == INIT_REQUESTS && wakes == 2 * issued,
            $sformatf("%0d wakes for %0d requests", wakes, 2 * issued));
    end

    $display("whl %s: %0d cycles, %0d inserts, %0d stale marks, %0d wakes, %0d evaluations",
             mode, cycle, inserts, stales, wakes, evals);
    $display("whl %s: %0d positive and %0d negative results, %0d touches, %0d far entries",
             mode, positives, negatives, touches, far_count);
    $display("whl %s: trusted wake-ups at most %0d cycles after their time, %0d notices", mode,
             worst_late, notices);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule

module tb_whl_256;
  tb_whl_bench #(.NODES(256)) u_bench ();
endmodule

module tb_whl_4k;
  tb_whl_bench #(.NODES(4096)) u_bench ();
endmodule

module tb_whl_64k;
  tb_whl_bench #(.NODES(65536)) u_bench ();
endmodule
