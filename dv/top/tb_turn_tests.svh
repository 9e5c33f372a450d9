// ============================================================================
// tb_turn_tests.svh : DRR turns and list entries at the top level
// ============================================================================

  // ==========================================================================
  // Own feeder
  // ==========================================================================
  // Each queue of turn_queues is topped up to turn_depth. With turn_jumbo set,
  // one descriptor in ten is 9,216 bytes and the others 64 to 1,500, and
  // otherwise every descriptor is turn_size bytes. With turn_round_robin set,
  // one descriptor is offered per slot to the next queue in turn, whatever its
  // backlog. The enqueue FIFO limit lets this feeder go ahead of the common one.
  int turn_queues[$];
  int turn_depth = 0;
  int turn_next = 0;
  int turn_size = 64;
  int turn_fifo_limit = 2;
  bit turn_feeding = 1'b0;
  bit turn_jumbo = 1'b0;
  bit turn_round_robin = 1'b0;

  function automatic int turn_length();
    if (!turn_jumbo) return turn_size;
    return $urandom_range(9) == 0 ? 9216 : $urandom_range(1500, 64);
  endfunction

  // With turn_jumbo_queue set, that queue takes only 9,216-byte packets and
  // the others one in twenty
  int turn_jumbo_queue = -1;

  function automatic int turn_length_of(int queue);
    if (turn_jumbo_queue < 0) return turn_length();
    if (queue == turn_jumbo_queue) return 9216;
    return $urandom_range(19) == 0 ? 9216 : $urandom_range(1500, 64);
  endfunction

  always @(posedge clk) begin
    if (!in_reset && model_live) windows_count();
    if (!in_reset && model_live && turn_feeding && enq_fifo.size() < turn_fifo_limit && turn_queues.size() > 0) begin
      for (int i = 0; i < turn_queues.size(); i++) begin
        automatic int queue = turn_queues[turn_next];
        turn_next = (turn_next + 1) % turn_queues.size();
        if (!backlog.exists(queue)) backlog[queue] = 0;
        if (turn_round_robin || backlog[queue] < turn_depth) begin
          void'(push_descriptor(queue, turn_length_of(queue)));
          break;
        end
      end
    end
  end

  task automatic turn_stop();
    turn_feeding = 1'b0;
    turn_jumbo_queue = -1;
    turn_queues.delete();
    turn_next = 0;
    turn_fifo_limit = 2;
  endtask

  // A rule of the discipline that the test must reach
  task automatic turn_reached(string name, int what);
    int count = etm_model_discipline(what);
    $display("FIGURE turn_rule %s %0d", name, count);
    expect_true(count > 0, $sformatf("rule %s never applied", name));
  endtask

  // Releases per slot over a window of cycles
  task automatic turn_slot_use(string name, int cycles);
    longint first = releases;
    wait_cycles(cycles);
    figure(name, real'(releases - first) / (real'(cycles) / 2.0), "releases/slot", 0.999, 1'b1);
  endtask

  // ==========================================================================
  // Group DRR among groups of one port
  // ==========================================================================
  // Five groups with one subscriber and one queue each share port 0 in the
  // excess band. The port budget holds the port to about 0.6 of the slots,
  // so the groups take turns in picks one slot apart. A group whose quantum
  // is below about two packets shows a second quantum in a round at once.
  localparam int TURN_GROUPS = 5;

  task automatic test_turn_group_fairness(int unit);
    int     weights[TURN_GROUPS] = '{1, 8, 6, 3, 1};
    int     window = packets(10000);
    int     warm = 2000;
    int     port_rate = 16'hFFFF;
    int     weight_sum = 0;
    longint start_bytes[TURN_GROUPS];
    longint gained[TURN_GROUPS];
    longint total = 0;
    longint first_decisions;
    longint first_spent;
    longint first_cycle;
    real    worst = 0.0;
    void'($value$plusargs("PORT_RATE=%d", port_rate));
    start();
    set_port(0, port_rate, 1 << 20, 20, unit);
    for (int g = 0; g < TURN_GROUPS; g++) begin
      set_group(g, 0, 16'hFFFF, 0, 12'hFFF, 12'hFFF, weights[g]);
      set_sub(g, g);
      turn_queues.push_back(qid(g, NORMAL_CLASS));
      weight_sum += weights[g];
    end
    turn_depth = 24;
    turn_jumbo = 1'b1;
    turn_feeding = 1'b1;
    set_enable(1'b1);
    wait_releases(warm, 4000000);
    for (int g = 0; g < TURN_GROUPS; g++) start_bytes[g] = release_bytes[qid(g, NORMAL_CLASS)];
    first_decisions = decisions;
    first_spent = spent_decisions;
    first_cycle = now();
    wait_releases(warm + window, 4000000);

    // Shares of the window
    for (int g = 0; g < TURN_GROUPS; g++) begin
      gained[g] = release_bytes[qid(g, NORMAL_CLASS)] - start_bytes[g];
      total += gained[g];
    end
    for (int g = 0; g < TURN_GROUPS; g++) begin
      real share = real'(gained[g]) / real'(total);
      real error = error_percent(share, real'(weights[g]) / real'(weight_sum));
      $display("group %0d weight %0d share %0.4f error %0.2f %%", g, weights[g], share, error);
      if (error > worst) worst = error;
    end
    $display("slots with a decision %0.3f, spent %0d of %0d", real'(decisions - first_decisions) /
             (real'(now() - first_cycle) / 2.0), spent_decisions - first_spent,
             decisions - first_decisions);
    figure($sformatf("group_fairness_q%0d", unit), worst, "%", 2.0, 1'b0);
    turn_reached("repeat_pick", DISC_REPEAT_PICK);
    turn_stop();
    quiet();
    for (int g = 0; g < TURN_GROUPS; g++) check_path_buckets(qid(g, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Group DRR over every window of 10,000 releases
  // ==========================================================================
  // The five groups of the test above, each queue filled to 24 descriptors
  // before the enable, committed rates zero with a 256-byte committed burst.
  // The debit bytes of each group are summed from the releases themselves
  // and taken at every 500th release. Every window of 10,000 consecutive
  // releases that starts at a multiple of 500 from the 500th to the 10,500th
  // must give every group its weight share of the bytes within 2%.
  localparam int WINDOW_STEP       = 500;
  localparam int WINDOW_LENGTH     = 10000;
  localparam int WINDOW_FIRST      = 500;
  localparam int WINDOW_LAST_START = 10500;
  localparam int WINDOW_OVERHEAD   = 20;

  bit     windows_counting = 1'b0;
  longint windows_releases = 0;
  longint windows_bytes[TURN_GROUPS];
  longint windows_marks[$][TURN_GROUPS];

  // Counted in the feeder's process, because a process of its own would move
  // the random streams of every other test
  function automatic void windows_count();
    if (!windows_counting || !deq_tvalid || !deq_tready) return;
    for (int g = 0; g < TURN_GROUPS; g++)
      if (int'(deq_tdata[47:32]) == qid(g, NORMAL_CLASS))
        windows_bytes[g] += longint'(deq_tdata[61:48]) + WINDOW_OVERHEAD;
    windows_releases++;
    if (windows_releases % WINDOW_STEP == 0) windows_marks.push_back(windows_bytes);
  endfunction

  task automatic test_turn_group_windows(int unit, bit jumbo_group = 1'b0);
    int  weights[TURN_GROUPS] = '{1, 8, 6, 3, 1};
    int  port_rate = 16'hFFFF;
    int  weight_sum = 0;
    int  last = WINDOW_LAST_START + WINDOW_LENGTH;
    int  missed = 0;
    real worst = 0.0;
    int  worst_start = 0;
    int  worst_group = 0;
    void'($value$plusargs("PORT_RATE=%d", port_rate));
    start();

    // The jumbo variant leaves PORT_BURST at its reset value, where the budget
    // already stands, so its budget does not depend on the cycle in which the
    // rate write takes effect within its response window
    if (jumbo_group) begin
      wr(REG_PORT_BASE + REG_PORT_RATE, port_rate);
      wr(REG_PORT_BASE + REG_PORT_QUANTUM, unit);
    end
    else set_port(0, port_rate, 1 << 20, WINDOW_OVERHEAD, unit);
    for (int g = 0; g < TURN_GROUPS; g++) begin
      set_group(g, 0, 16'hFFFF, 0, 12'hFFF, 0, weights[g]);
      set_sub(g, g);
      turn_queues.push_back(qid(g, NORMAL_CLASS));
      weight_sum += weights[g];
    end
    turn_depth = 24;
    turn_jumbo = 1'b1;
    if (jumbo_group) turn_jumbo_queue = qid(0, NORMAL_CLASS);
    foreach (turn_queues[i])
      for (int k = 0; k < turn_depth; k++) enqueue(turn_queues[i], turn_length_of(turn_queues[i]));
    wait_enqueued();
    windows_bytes = '{default: 0};
    windows_releases = 0;
    windows_marks.delete();
    windows_counting = 1'b1;
    turn_feeding = 1'b1;
    set_enable(1'b1);
    wait_releases(last, 4000000);
    windows_counting = 1'b0;
    expect_true(windows_marks.size() >= last / WINDOW_STEP,
                $sformatf("%0d releases counted of %0d", windows_releases, last));

    // Shares of every window
    for (int start_release = WINDOW_FIRST; start_release <= WINDOW_LAST_START &&
         (start_release + WINDOW_LENGTH) / WINDOW_STEP <= windows_marks.size();
         start_release += WINDOW_STEP) begin
      int     first = start_release / WINDOW_STEP - 1;
      int     final_mark = (start_release + WINDOW_LENGTH) / WINDOW_STEP - 1;
      longint total = 0;
      real    window_worst = 0.0;
      int     window_group = 0;
      string  line = "";
      for (int g = 0; g < TURN_GROUPS; g++)
        total += windows_marks[final_mark][g] - windows_marks[first][g];
      for (int g = 0; g < TURN_GROUPS; g++) begin
        real share = real'(windows_marks[final_mark][g] - windows_marks[first][g]) / real'(total);
        real signed_error = (share / (real'(weights[g]) / real'(weight_sum)) - 1.0) * 100.0;
        real error = signed_error < 0.0 ? -signed_error : signed_error;
        line = {line, $sformatf(" %s%0.3f", signed_error < 0.0 ? "" : "+", signed_error)};
        if (error > window_worst) begin
          window_worst = error;
          window_group = g;
        end
      end
      if (window_worst > 2.0) missed++;
      $display("window %0d to %0d: errors %%%s, worst group %0d", start_release,
               start_release + WINDOW_LENGTH, line, window_group);
      if (window_worst > worst) begin
        worst = window_worst;
        worst_start = start_release;
        worst_group = window_group;
      end
    end
    $display("worst window %0d to %0d, group %0d; %0d window(s) above 2%%", worst_start,
             worst_start + WINDOW_LENGTH, worst_group, missed);
    figure($sformatf("group_fairness_windows%s_q%0d", jumbo_group ? "_jumbo" : "", unit), worst, "%",
           2.0, 1'b0);
    turn_stop();
    quiet();
    for (int g = 0; g < TURN_GROUPS; g++) check_path_buckets(qid(g, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Rate of a jumbo-frame node after its wake-ups
  // ==========================================================================
  // One group, subscriber and queue on port 0, with the group or the queue
  // shaped to 25 Gb/s and a 512-byte peak burst, drain 40 descriptors of
  // 9,216 bytes. Every release parks the shaped node well below zero, so the
  // next release depends on its wake-up alone. The rate is taken from the
  // fourth release to the last.
  task automatic test_turn_wake_rate(bit shape_group);
    int  queue = qid(1, NORMAL_CLASS);
    real target = 7.8125;
    int  count = 40;
    start();
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 20, 20, 256);
    if (shape_group) begin
      set_group(1, 0, rate(target), 0, burst(512));
      set_sub(1, 1);
    end else begin
      set_group(1, 0);
      set_sub(1, 1);
      set_queue(queue, rate(target), 0, burst(512));
    end
    for (int i = 0; i < count; i++) enqueue(queue, 9216);
    wait_enqueued();
    warmup_releases = 4;
    trace_queue = queue;
    set_enable(1'b1);
    quiet();
    expect_true(release_count.exists(queue) && release_count[queue] == count,
                $sformatf("%0d of %0d descriptors released", release_count.exists(queue) ?
                          release_count[queue] : 0, count));
    $display("spent decisions %0d for %0d releases", spent_decisions, releases);
    figure(shape_group ? "wake_turns_group_rate" : "wake_turns_queue_rate",
           error_percent(measured_rate(queue), target), "%", 0.5, 1'b0);
    if (shape_group) turn_reached("alone_group", DISC_ALONE_GROUP);
    else turn_reached("alone_queue", DISC_ALONE_QUEUE);
    check_path_buckets(queue);
  endtask

  // ==========================================================================
  // Slots beside a subscriber of 1,500-byte packets
  // ==========================================================================
  // Subscriber 0 with 1,500-byte packets is alone in group 1, beside group 2
  // with 200 backlogged subscribers of 64-byte packets, either unshaped or
  // shaped to 5 Gb/s with a 2,048-byte peak burst.
  task automatic test_turn_wake_slot_use(bit shaped);
    int subs = 200;
    int queue = qid(0, NORMAL_CLASS);
    int first;
    start();
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 20, 20, 256);
    set_group(1, 0);
    set_group(2, 0);
    if (shaped) set_sub(0, 1, .peak(rate(gbps(5.0))), .peak_burst(burst(2048)));
    else set_sub(0, 1);
    for (int s = 1; s <= subs; s++) set_sub(s, 2);

    // Subscriber 0 is topped up ahead of the common feeder
    turn_queues.push_back(queue);
    turn_depth = 8;
    turn_size = 1500;
    turn_fifo_limit = 4;
    for (int s = 1; s <= subs; s++) add_feed(qid(s, NORMAL_CLASS), 4, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    turn_feeding = 1'b1;
    wait_releases(2000);
    first = release_count.exists(queue) ? release_count[queue] : 0;
    warmup_queue[queue] = first + 2;
    turn_slot_use(shaped ? "wake_turns_slot_use" : "wake_turns_slot_use_unshaped", packets(20000));
    $display("subscriber 0: %0d releases in the window, %0.4f bytes a cycle",
             release_count[queue] - first, measured_rate(queue));
    turn_reached("alone_sub", DISC_ALONE_SUB);
    turn_reached("alone_queue", DISC_ALONE_QUEUE);
    feeding = 1'b0;
    turn_stop();
    quiet();
    check_path_buckets(queue);
    check_path_buckets(qid(subs, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Group share of a parking jumbo-frame group
  // ==========================================================================
  // Group 1 (weight 1) with 9,216-byte packets is shaped to 6 Gb/s with a
  // 512-byte burst, so it parks after every packet, beside group 2 (weight
  // 8) with 64-byte packets on a 10 Gb/s port. Its peak does not bind, so
  // it must get 1/9 of the bytes. The window runs between two releases of
  // group 1, so that it holds whole turns.
  int     turn_watch = -1;
  int     turn_watch_count = 0;
  int     turn_watch_first = 0;
  int     turn_watch_last = 0;
  longint turn_other_bytes = 0;
  longint turn_other_start = 0;
  longint turn_other_end = 0;

  always @(posedge clk) begin
    if (!in_reset && model_live && deq_tvalid && deq_tready && turn_watch >= 0) begin
      if (int'(deq_tdata[47:32]) == turn_watch) begin
        turn_watch_count++;
        if (turn_watch_count == turn_watch_first) turn_other_start = turn_other_bytes;
        if (turn_watch_count == turn_watch_last) turn_other_end = turn_other_bytes;
      end else begin
        turn_other_bytes += longint'(deq_tdata[61:48]) + 20;
      end
    end
  end

  task automatic test_turn_group_fairness_parking();
    int  jumbo = qid(1, NORMAL_CLASS);
    int  count = packets(20);
    real share;
    start();
    set_port(0, 16'h0320, 16384, 20, 256);
    set_group(1, 0, rate(gbps(6.0)), 0, burst(512), 12'hFFF, 1);
    set_group(2, 0, 16'hFFFF, 0, 12'hFFF, 12'hFFF, 8);
    set_sub(1, 1);
    set_sub(2, 2);
    turn_watch = jumbo;
    turn_watch_first = 3;
    turn_watch_last = 3 + count;
    add_feed(jumbo, 4, 9216, 9216);
    add_feed(qid(2, NORMAL_CLASS), 24, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    while (turn_watch_count < turn_watch_last) begin
      wait_cycles(1000);
      if (now() > 2500000) begin
        expect_true(0, $sformatf("only %0d releases of group 1", turn_watch_count));
        break;
      end
    end
    share = real'(count) * 9236.0 / (real'(count) * 9236.0 + real'(turn_other_end - turn_other_start));
    $display("group 1: %0d packets, group 2: %0d bytes, share of group 1 %0.4f", count,
             turn_other_end - turn_other_start, share);
    figure("group_fairness_parking", error_percent(share, 1.0 / 9.0), "%", 2.0, 1'b0);
    turn_watch = -1;
    feeding = 1'b0;
    quiet();
    check_path_buckets(jumbo);
  endtask

  // ==========================================================================
  // DRR turns across a park
  // ==========================================================================
  // Node A holds one queue of 9,216-byte packets kept at 4 descriptors and
  // parks after every packet. Its sibling B holds one queue of 64-byte
  // packets per subscriber, each kept at 32. Port 0 runs at 31.25 bytes a
  // cycle with PORT_QUANTUM 256 and no committed rate. Every queue is full
  // before the enable, so A is never alone at its level. The window runs
  // from A's second release to its last, so that it cuts no frame of A.
  localparam int PARK_PORT_RATE   = 16'h1F40;
  localparam int PARK_JUMBO_DEPTH = 4;
  localparam int PARK_SMALL_DEPTH = 32;
  localparam int PARK_JUMBO_DEBIT = 9236;

  int park_siblings[$];
  int park_held[int];
  int park_least = 0;
  bit park_sampling = 1'b0;

  // Descriptors of B's queues between enqueue and release, fewest per slot
  always @(posedge clk) begin
    if (!in_reset && model_live) begin
      if (enq_tvalid && enq_tready && park_held.exists(int'(enq_tdata[47:32])))
        park_held[int'(enq_tdata[47:32])]++;
      if (deq_tvalid && deq_tready && park_held.exists(int'(deq_tdata[47:32])))
        park_held[int'(deq_tdata[47:32])]--;
      if (park_sampling && now() % 2 == 0)
        foreach (park_siblings[i])
          if (park_held[park_siblings[i]] < park_least) park_least = park_held[park_siblings[i]];
    end
  end

  function automatic int park_option(string name, int fallback);
    int value;
    return $value$plusargs({name, "=%d"}, value) ? value : fallback;
  endfunction

  // Fills every queue, enables and runs until release last of A
  task automatic park_run(int jumbo, int queues[$], int last);
    longint first_spent;
    set_port(0, PARK_PORT_RATE, 16384, 20, 256);
    park_held.delete();
    foreach (queues[i]) park_held[queues[i]] = 0;
    for (int i = 0; i < PARK_JUMBO_DEPTH; i++) enqueue(jumbo, 9216);
    foreach (queues[i]) for (int k = 0; k < PARK_SMALL_DEPTH; k++) enqueue(queues[i], 64);
    wait_enqueued();
    add_feed(jumbo, PARK_JUMBO_DEPTH, 9216, 9216);
    foreach (queues[i]) add_feed(queues[i], PARK_SMALL_DEPTH, 64, 64);
    park_siblings = queues;
    park_least = PARK_SMALL_DEPTH;
    warmup_queue[jumbo] = 2;
    turn_watch = jumbo;
    turn_watch_count = 0;
    turn_watch_first = 2;
    turn_watch_last = last;
    turn_other_bytes = 0;
    set_enable(1'b1);
    feeding = 1'b1;
    while (turn_watch_count < 2) @(posedge clk);
    park_sampling = 1'b1;
    first_spent = spent_decisions;
    while (turn_watch_count < last) begin
      @(posedge clk);
      if (now() > 2500000) begin
        expect_true(0, $sformatf("only %0d releases of A", turn_watch_count));
        break;
      end
    end
    @(posedge clk);
    park_sampling = 1'b0;
    $display("A: releases %0d to %0d, %0.4f bytes a cycle; B: %0d bytes; %0d spent decisions",
             turn_watch_first, last, measured_rate(jumbo), turn_other_end - turn_other_start,
             spent_decisions - first_spent);
    $display("fewest descriptors of a queue of B in the window: %0d", park_least);
    expect_true(park_least > 0, "a queue of B ran empty in the window");
  endtask

  task automatic park_finish(int jumbo, int queues[$]);
    turn_watch = -1;
    feeding = 1'b0;
    quiet();
    check_path_buckets(jumbo);
    check_path_buckets(queues[queues.size() - 1]);
  endtask

  // Share of A's bytes over the frames of the window
  function automatic real park_share(int frames);
    real own = real'(frames) * real'(PARK_JUMBO_DEBIT);
    return own / (own + real'(turn_other_end - turn_other_start));
  endfunction

  // Group A of weight WEIGHT_A, limited to 25 Gb/s with a 640-byte peak
  // burst, beside group B of weight WEIGHT_B with SIBLINGS subscribers. A's
  // weight share is above its peak rate, so its peak bucket alone holds it.
  task automatic test_park_group_rate();
    int  weight_a = park_option("WEIGHT_A", 1);
    int  weight_b = park_option("WEIGHT_B", 2);
    int  siblings = park_option("SIBLINGS", 1);
    int  jumbo = qid(1, NORMAL_CLASS);
    int  queues[$];
    real target = 7.8125;
    real measured;
    start();
    set_group(1, 0, rate(target), 0, burst(640), 12'hFFF, weight_a);
    set_group(2, 0, 16'hFFFF, 0, 12'hFFF, 12'hFFF, weight_b);
    set_sub(1, 1);
    for (int s = 2; s < 2 + siblings; s++) begin
      set_sub(s, 2);
      queues.push_back(qid(s, NORMAL_CLASS));
    end
    park_run(jumbo, queues, 40);
    measured = measured_rate(jumbo);
    $display("A weight %0d, B weight %0d with %0d subscribers: rate %0.4f against %0.4f (%0.2f %%)",
             weight_a, weight_b, siblings, measured, target, (measured - target) / target * 100.0);
    figure("park_group_rate", error_percent(measured, target), "%", 0.5, 1'b0);
    park_finish(jumbo, queues);
  endtask

  // Group A of weight 1, limited to 18.75 bytes a cycle with a 1,024-byte
  // peak burst, beside group B of weight 8 with SIBLINGS subscribers. Its
  // peak rate is above its weight share, so it must get 1/9 of the bytes.
  task automatic test_park_group_share();
    int  siblings = park_option("SIBLINGS", 1);
    int  jumbo = qid(1, NORMAL_CLASS);
    int  queues[$];
    real share;
    start();
    set_group(1, 0, rate(18.75), 0, burst(1024), 12'hFFF, 1);
    set_group(2, 0, 16'hFFFF, 0, 12'hFFF, 12'hFFF, 8);
    set_sub(1, 1);
    for (int s = 2; s < 2 + siblings; s++) begin
      set_sub(s, 2);
      queues.push_back(qid(s, NORMAL_CLASS));
    end
    park_run(jumbo, queues, 24);
    share = park_share(turn_watch_last - turn_watch_first);
    $display("A: share %0.4f against %0.4f with %0d subscribers in B", share, 1.0 / 9.0, siblings);
    figure("park_group_share", error_percent(share, 1.0 / 9.0), "%", 2.0, 1'b0);
    park_finish(jumbo, queues);
  endtask

  // Subscribers A (weight 1, limited to 18.75 bytes a cycle with a
  // 1,024-byte peak burst) and B (weight 8) in one unlimited group
  task automatic test_park_sub_share();
    int  jumbo = qid(1, NORMAL_CLASS);
    int  queues[$];
    real share;
    start();
    set_group(1, 0);
    set_sub(1, 1, .peak(rate(18.75)), .peak_burst(burst(1024)), .weight(1));
    set_sub(2, 1, .weight(8));
    queues.push_back(qid(2, NORMAL_CLASS));
    park_run(jumbo, queues, 24);
    share = park_share(turn_watch_last - turn_watch_first);
    $display("A: share %0.4f against %0.4f", share, 1.0 / 9.0);
    figure("park_sub_share", error_percent(share, 1.0 / 9.0), "%", 2.0, 1'b0);
    park_finish(jumbo, queues);
  endtask

  // Subscriber A (weight 4, limited to 25 Gb/s) beside subscriber B (weight
  // 8) in one unlimited group, with a peak burst of BURST bytes. A's weight
  // share is above its peak rate. The 0.5% rate limit applies from a burst
  // of A's rate times 40 cycles plus the time the port takes to send B's
  // quantum and largest debit, so a smaller burst prints the figure
  // without checking it.
  task automatic test_park_sub_burst();
    int  peak_burst = park_option("BURST", 846);
    int  jumbo = qid(1, NORMAL_CLASS);
    int  queues[$];
    int  code;
    int  held_bytes;
    real target = 7.8125;
    real sibling_time = real'(8 * 256 + 84) / 31.25;
    real least = target * (40.0 + sibling_time);
    real measured;
    start();
    code = burst(peak_burst);
    held_bytes = (256 + (code & 8'hFF)) << (code >> 8);
    set_group(1, 0);
    set_sub(1, 1, .peak(rate(target)), .peak_burst(code), .weight(4));
    set_sub(2, 1, .weight(8));
    queues.push_back(qid(2, NORMAL_CLASS));
    park_run(jumbo, queues, 40);
    measured = measured_rate(jumbo);
    $display("A: peak burst %0d bytes (code %03h), least burst %0.1f bytes", held_bytes, code, least);
    $display("A: rate %0.4f against %0.4f (%0.2f %%)", measured, target,
             (measured - target) / target * 100.0);
    if (real'(held_bytes) >= least) begin
      figure("park_sub_burst_sibling", error_percent(measured, target), "%", 0.5, 1'b0);
    end else begin
      $display("FIGURE park_sub_burst_sibling_%0d %0.4f %% not checked, burst below %0.1f bytes",
               held_bytes, error_percent(measured, target), least);
    end
    park_finish(jumbo, queues);
  endtask

  // ==========================================================================
  // Commits of committed rates under full load
  // ==========================================================================
  // Every subscriber of group 0 holds two 64-byte descriptors at the enable,
  // then one 64-byte enqueue per slot goes round robin over them. Every 50
  // cycles a random subscriber gets a shadow entry with a committed rate and
  // is committed, so subscribers move between the committed and the excess
  // list under load.
  bit turn_committing = 1'b0;
  int turn_commits = 0;

  task automatic turn_commit_loop();
    while (turn_committing) begin
      longint next = now() + 50;
      int     s = $urandom_range(NUM_SUBSCRIBERS - 1);
      int     peak = $urandom_range(11) == 0 ? 16'hFFFF : rate(1.0 + 0.001 * $urandom_range(10000));
      int     committed = rate(0.5 + 0.001 * $urandom_range(5000));
      shadow_write(LVL_SUB, s, peak, committed, burst($urandom_range(46 * 1024, 16 * 1024)),
                   burst($urandom_range(20000, 256)), $urandom_range(8));
      commit(LVL_SUB, s);
      turn_commits++;
      if (now() < next) wait_cycles(int'(next - now()));
    end
  endtask

  task automatic test_turn_commit_lists();
    int     applied;
    longint first_spent;
    start();
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 20, 20, 256);
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) begin
      enqueue(qid(s, NORMAL_CLASS), 64);
      enqueue(qid(s, NORMAL_CLASS), 64);
      turn_queues.push_back(qid(s, NORMAL_CLASS));
    end
    wait_enqueued();
    turn_round_robin = 1'b1;
    turn_feeding = 1'b1;
    set_enable(1'b1);
    turn_committing = 1'b1;
    fork
      turn_commit_loop();
    join_none
    wait_cycles(2000);
    first_spent = spent_decisions;
    turn_slot_use("commit_lists_slot_use", packets(20000));
    $display("commits issued %0d, spent decisions in the window %0d", turn_commits,
             spent_decisions - first_spent);
    turn_reached("unlink", DISC_UNLINK);
    turn_committing = 1'b0;
    wait fork;
    wait_commits(applied);
    turn_stop();
    quiet();
    for (int s = 0; s < NUM_SUBSCRIBERS; s += 51) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  task automatic run_turn_test(string name);
    if (!$value$plusargs("PACKETS=%d", packets_option)) packets_option = 0;
    case (name)
      "turn_group_fairness_q1500": test_turn_group_fairness(1500);
      "turn_group_fairness_q256": test_turn_group_fairness(256);
      "turn_group_windows_q256": test_turn_group_windows(256);
      "turn_group_windows_q1500": test_turn_group_windows(1500);
      "turn_group_windows_jumbo_q256": test_turn_group_windows(256, 1'b1);
      "turn_wake_group_rate": test_turn_wake_rate(1'b1);
      "turn_wake_queue_rate": test_turn_wake_rate(1'b0);
      "turn_wake_slot_use": test_turn_wake_slot_use(1'b1);
      "turn_wake_slot_use_unshaped": test_turn_wake_slot_use(1'b0);
      "turn_group_fairness_parking": test_turn_group_fairness_parking();
      "turn_commit_lists": test_turn_commit_lists();
      "turn_park_group_rate": test_park_group_rate();
      "turn_park_group_share": test_park_group_share();
      "turn_park_sub_share": test_park_sub_share();
      "turn_park_sub_burst": test_park_sub_burst();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
