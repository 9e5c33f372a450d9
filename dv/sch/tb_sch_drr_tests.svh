// ============================================================================
// tb_sch_drr_tests.svh : DRR turns of groups and woken nodes
// ============================================================================

  // ==========================================================================
  // Group shares with a quantum below two packets
  // ==========================================================================
  // Four groups of weights 1, 8, 6 and 3 on port 0, each with one subscriber
  // and one queue, a quantum unit of 1,536 bytes and packets of 64 to 1,500
  // bytes with one in ten of 9,216. Every excess pick of a group is followed
  // by a pick of the same group one slot later, which must be charged to
  // the group's next turn. With a fifth group of weight 1 and a unit of 256
  // bytes every group owes rounds after most turns, and all of them often
  // owe at once, so the idle passes must free them in the pointer's order.
  task automatic test_drr_group_share(input int unit, input int count);
    int     weights[5] = '{1, 8, 6, 3, 1};
    int     weight_sum;
    longint total;
    longint packets;

    weight_sum = 0;
    setup_port(0, 20, unit);
    for (int g = 0; g < count; g++) begin
      weight_sum += weights[g];
      setup_group(1 + g, 0, weights[g]);
      setup_sub(1 + g, 1 + g, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(1 + g));
    end
    cfg_enable <= 1'b1;

    len_mode   = 3;
    len_min    = 64;
    len_max    = 1500;
    keep_depth = 24;
    fill_keep();
    wait_cycles(2000);
    start_measure();
    wait_cycles(60000);
    stop_measure();

    total   = 0;
    packets = meas_decisions;
    for (int g = 0; g < count; g++) total += meas_bytes[drr_queue(1 + g)];
    check(packets >= 10000, $sformatf("group shares over %0d packets, 10,000 needed", packets));
    for (int g = 0; g < count; g++) begin
      real share;
      real expected;
      share    = ratio(meas_bytes[drr_queue(1 + g)], total);
      expected = real'(weights[g]) / real'(weight_sum);
      $display("FIGURE drr_group_share weight %0d share=%0.4f expected=%0.4f error=%0.2f%%", weights[g], share,
               expected, 100.0 * (share / expected - 1.0));
      check(share >= 0.98 * expected && share <= 1.02 * expected,
            $sformatf("group of weight %0d: share %0.4f, expected %0.4f within 2%%", weights[g], share, expected));
    end
    drain(80000);
  endtask

  // ==========================================================================
  // A parked node is served at its wake-up
  // ==========================================================================
  // One node of the path of queue 1 is shaped to 7.8125 bytes a cycle with a
  // 512-byte peak burst and sends 9,216-byte packets with a 256-byte
  // quantum unit, so every release leaves its bucket some 8,700 bytes below
  // zero and the node parks. The wake-up must find the path ready: no DRR
  // skip at any level, the pick within a fixed delay of the wake-up, and the
  // rate kept.
  task automatic test_drr_wake(input int level, input int limit);
    int     queue;
    int     node;
    real    rate;
    real    interval;
    longint worst;

    queue = drr_queue(1);
    node  = (level == 0) ? queue : 1;
    rate  = 7.8125;
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    set_rates(level, node, rate, 512, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;
    prime(queue);

    len_mode       = 0;
    len_fixed      = 9216;
    keep_depth     = 4;
    pick_log_queue = queue;
    wake_log_level = level;
    wake_log_node  = node;
    keep_q.push_back(queue);
    wait_cycles(4000);
    pick_log.delete();
    wake_log.delete();
    start_measure();
    wait_cycles(36000);
    stop_measure();

    // Delay from each wake-up to the next pick
    worst = 0;
    foreach (wake_log[i]) begin
      longint pick;
      pick = -1;
      foreach (pick_log[k]) if (pick < 0 && pick_log[k] > wake_log[i]) pick = pick_log[k];
      if (pick >= 0 && pick - wake_log[i] > worst) worst = pick - wake_log[i];
    end
    interval = real'(pick_log[pick_log.size() - 1] - pick_log[0]) / real'(pick_log.size() - 1);
    $display("FIGURE drr_wake level %0d wake_ups=%0d picks=%0d spent=%0d worst_delay=%0d interval=%0.1f ideal=%0.1f",
             level, wake_log.size(), pick_log.size(), meas_spent, worst, interval, (9216.0 + 20.0) / rate);
    check(wake_log.size() >= 20, $sformatf("%0d wake-ups of the shaped node", wake_log.size()));
    check(meas_spent == 0, $sformatf("%0d decisions spent beside a single path", meas_spent));
    check(worst <= limit, $sformatf("pick %0d cycles after a wake-up, at most %0d expected", worst, limit));
    check(interval <= 1.005 * (9216.0 + 20.0) / rate,
          $sformatf("%0.1f cycles between picks, the rate allows %0.1f", interval, (9216.0 + 20.0) / rate));
    pick_log_queue = -1;
    wake_log_level = -1;
    drain(40000);
  endtask

  // ==========================================================================
  // A node left alone at its level
  // ==========================================================================
  // Classes 1 and 2 of subscriber 1 and class 1 of subscriber 2 share group
  // 1, and class 1 of subscriber 3 is in group 2 on the same port, with
  // packets of 2,000 to 9,216 bytes and a 256-byte quantum unit, so their
  // deficits are mostly below zero. Class 1 of subscriber 1 has the most
  // backlog and is left alone at every level when the others drain. It must
  // then move a descriptor in every decision. New backlog for the others
  // then meets the deficits that the lone nodes left.
  task automatic test_drr_alone();
    int     lone;
    int     others[3];
    longint waited;

    lone   = 1 * QPS + 1;
    others = '{1 * QPS + 2, 2 * QPS + 1, 3 * QPS + 1};
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    setup_sub(3, 2, 1'b0, 0, 1);
    cfg_enable <= 1'b1;
    prime(lone);
    foreach (others[k]) prime(others[k]);
    cfg_enable <= 1'b0;
    len_mode = 1;
    len_min  = 2000;
    len_max  = 9216;
    for (int i = 0; i < 16; i++) begin
      enqueue(lone, next_len());
      if (i < 4) foreach (others[k]) enqueue(others[k], next_len());
    end
    while (enq_q.size() > 0) @(posedge clk);
    wait_cycles(LIST_DELAY);
    cfg_enable <= 1'b1;

    waited = 0;
    while ((backlog[others[0]].size() > 0 || backlog[others[1]].size() > 0 ||
            backlog[others[2]].size() > 0 || enq_q.size() > 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(backlog[lone].size() >= 6, $sformatf("%0d descriptors of the lone queue left when the others drained",
                                                backlog[lone].size()));
    wait_cycles(8);
    start_measure();
    waited = 0;
    while (backlog[lone].size() > 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    stop_measure();
    $display("FIGURE drr_alone moved=%0d spent=%0d", meas_decisions, meas_spent);
    check(meas_decisions >= 5 && meas_spent == 0,
          $sformatf("lone queue: %0d moved and %0d spent decisions", meas_decisions, meas_spent));

    // Siblings again, beside the deficits that the lone node left
    for (int i = 0; i < 6; i++) begin
      enqueue(lone, next_len());
      foreach (others[k]) enqueue(others[k], next_len());
    end
    drain(40000);
  endtask

  // ==========================================================================
  // Class turn across owed group rounds
  // ==========================================================================
  // Groups 1 and 2 of weight 1 share port 0, each with one subscriber whose
  // classes 1 and 2 are backlogged with 1,500-byte packets under a 256-byte
  // quantum unit. Every pick leaves both the group and the queue deficit
  // below zero, so the class pointer moves at every pick and each group owes
  // rounds after its turn while the other takes the slots. The classes must
  // share evenly.
  task automatic test_drr_skip_turn();
    int     queues[$];
    longint total;

    setup_port(0, 20, 256);
    for (int g = 0; g < 2; g++) begin
      setup_group(1 + g, 0, 1);
      setup_sub(1 + g, 1 + g, 1'b0, 0, 1);
      for (int c = 1; c <= 2; c++) queues.push_back((1 + g) * QPS + c);
    end
    foreach (queues[i]) keep_q.push_back(queues[i]);
    cfg_enable <= 1'b1;

    len_mode   = 0;
    len_fixed  = 1500;
    keep_depth = 8;
    fill_keep();
    wait_cycles(1000);
    start_measure();
    wait_cycles(20000);
    stop_measure();

    // Even class shares within each subscriber
    check(model_owed_raises > 0, "no owed rounds of the groups");
    for (int g = 0; g < 2; g++) begin
      total = meas_bytes[queues[2 * g]] + meas_bytes[queues[2 * g + 1]];
      for (int c = 0; c < 2; c++) begin
        real share;
        share = ratio(meas_bytes[queues[2 * g + c]], total);
        $display("FIGURE drr_skip_turn sub %0d class %0d share=%0.4f", 1 + g, 1 + c, share);
        check(total > 0 && share >= 0.45 && share <= 0.55,
              $sformatf("subscriber %0d class %0d: share %0.4f of %0d bytes, 0.5 expected", 1 + g, 1 + c,
                        share, total));
      end
    end
    drain(40000);
  endtask

  // ==========================================================================
  // A node that parks after every packet is held to its weight
  // ==========================================================================
  // Node A (9,216-byte packets, parking after each when its peak rate is
  // given) and node B are two subscribers of one group, or two classes of
  // one subscriber, with a 256-byte quantum unit and no wire overhead. A's
  // debt after each packet is many turns of B, longer than its park. Over
  // whole turns of A, A must take its weight share of the bytes within 2%.
  task automatic test_drr_park_share(input int level, input int weight_a, input real peak_a,
                                     input int weight_b, input int len_b, input int frames);
    int     qa;
    int     qb;
    int     base;
    longint start;
    real    share;
    real    expected;

    setup_port(0, 0, 256);
    setup_group(1, 0, 1);
    if (level == 1) begin
      setup_sub(1, 1, 1'b0, 0, weight_a);
      setup_sub(2, 1, 1'b0, 0, weight_b);
      qa = drr_queue(1);
      qb = drr_queue(2);
    end else begin
      setup_sub(1, 1, 1'b0, 0, 1);
      qa = 1 * QPS + 1;
      qb = 1 * QPS + 2;
      write_queue(qa, weight_a);
      write_queue(qb, weight_b);
    end
    if (peak_a > 0.0) set_rates(level, (level == 1) ? 1 : qa, peak_a, 1024, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;
    prime(qa);

    len_of[qa]     = 9216;
    len_of[qb]     = len_b;
    keep_depth     = 8;
    keep_q.push_back(qa);
    keep_q.push_back(qb);
    fill_keep();
    pick_log_queue = qa;
    pick_log.delete();

    // Whole turns of A, after the run of picks that an unshaped A makes
    // alone before B's first notices reach the scheduler
    start = cycle;
    while (pick_log.size() < ((peak_a > 0.0) ? 2 : 12) && cycle - start < 200000) @(posedge clk);
    start_measure();
    base = pick_log.size();
    while (pick_log.size() < base + frames && cycle - start < 1000000) @(posedge clk);
    stop_measure();

    expected = real'(weight_a) / real'(weight_a + weight_b);
    share    = ratio(meas_bytes[qa], meas_bytes[qa] + meas_bytes[qb]);
    $display("FIGURE drr_park_share level %0d frames=%0d packets=%0d spent=%0d share=%0.4f expected=%0.4f error=%0.2f%%",
             level, pick_log.size() - base, meas_decisions, meas_spent, share, expected,
             100.0 * (share / expected - 1.0));
    check(pick_log.size() == base + frames, $sformatf("%0d turns of node A", pick_log.size() - base));
    check(meas_decisions >= 10000 || len_b == 9216,
          $sformatf("share over %0d packets, 10,000 needed", meas_decisions));
    check(share >= 0.98 * expected && share <= 1.02 * expected,
          $sformatf("node A of weight %0d beside weight %0d: share %0.4f, expected %0.4f within 2%%", weight_a,
                    weight_b, share, expected));
    pick_log_queue = -1;
    keep_q.delete();
    drain(80000);
  endtask

  // ==========================================================================
  // A class served alone keeps its place in the round
  // ==========================================================================
  // Class 1 (weight 8, 1,500-byte packets) stays backlogged beside class 2
  // (weight 40, 9,216-byte packets, 600 bytes a cycle with a 20,000-byte
  // peak burst), with a 256-byte quantum unit. Class 2 never ends a turn in
  // debt and parks when its burst is spent, so class 1 is the only candidate
  // while it is parked, and the deficit that class 1 carries into its turns
  // beside class 2 is its deficit after the debit raised by whole quanta.
  // Every decision is checked against the model, and both classes must
  // move.
  task automatic test_drr_queue_remainder();
    int q1;
    int q2;

    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    q1 = 1 * QPS + 1;
    q2 = 1 * QPS + 2;
    write_queue(q1, 8);
    write_queue(q2, 40);
    set_rates(0, q2, 600.0, 20000, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;
    prime(q2);

    len_of[q1] = 1500;
    len_of[q2] = 9216;
    keep_depth = 8;
    keep_q.push_back(q1);
    keep_q.push_back(q2);
    fill_keep();
    start_measure();
    wait_cycles(20000);
    stop_measure();

    $display("FIGURE drr_queue_remainder packets=%0d spent=%0d bytes_1=%0d bytes_2=%0d", meas_decisions,
             meas_spent, meas_bytes[q1], meas_bytes[q2]);
    check(meas_bytes[q1] >= 100 * 1520 && meas_bytes[q2] >= 100 * 9236,
          $sformatf("%0d and %0d bytes of the two classes, 100 packets each expected", meas_bytes[q1],
                    meas_bytes[q2]));
    keep_q.delete();
    drain(80000);
  endtask

  // ==========================================================================
  // Zero debits end a turn
  // ==========================================================================
  // Subscriber 1 has an adjustment of -128 bytes and no wire overhead, so its
  // 128-byte packets of class 1 debit 0, beside its class 2 of 1,500-byte
  // packets and subscriber 2 of 64-byte packets, with a 256-byte quantum
  // unit and weights 1. A zero debit lowers a deficit by one, so class 1 and
  // subscriber 1 end their turns after 256 such packets and every node
  // moves. Every decision is checked against the model.
  task automatic test_drr_sub_zero_debit();
    int q1;
    int q2;
    int q3;

    setup_port(0, 0, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, -128, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    q1 = 1 * QPS + 1;
    q2 = 1 * QPS + 2;
    q3 = drr_queue(2);
    cfg_enable <= 1'b1;

    len_of[q1] = 128;
    len_of[q2] = 1500;
    len_of[q3] = 64;
    keep_depth = 8;
    keep_q.push_back(q1);
    keep_q.push_back(q2);
    keep_q.push_back(q3);
    fill_keep();
    start_measure();
    wait_cycles(30000);
    stop_measure();

    $display("FIGURE drr_sub_zero_debit packets=%0d spent=%0d bytes_2=%0d bytes_3=%0d", meas_decisions, meas_spent,
             meas_bytes[q2], meas_bytes[q3]);
    check(meas_bytes[q2] >= 5 * 1372, $sformatf("%0d bytes of class 2 beside zero debits", meas_bytes[q2]));
    check(meas_bytes[q3] >= 5 * 64, $sformatf("%0d bytes of subscriber 2 beside zero debits", meas_bytes[q3]));
    keep_q.delete();
    drain(80000);
  endtask

  // ==========================================================================
  // Two subscribers in debt in a parked group
  // ==========================================================================
  // Two subscribers of weight 1 share a group shaped to 2 bytes a cycle with
  // a 1,024-byte peak burst, with 9,216-byte packets and a 256-byte quantum
  // unit. The group parks after every packet and both subscribers are soon
  // in debt in the excess list, so each repays one quantum at each of its
  // turns, a spent decision, at most 36 for each packet (9,236 / 256). The
  // subscribers must share evenly and the group must keep its rate.
  task automatic test_drr_debt_group();
    int     qa;
    int     qb;
    int     base;
    longint start;
    longint first;
    real    rate;

    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    qa = drr_queue(1);
    qb = drr_queue(2);
    set_rates(2, 1, 2.0, 1024, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;
    prime(qa);

    len_of[qa]     = 9216;
    len_of[qb]     = 9216;
    keep_depth     = 4;
    pick_log_queue = qa;
    keep_q.push_back(qa);
    keep_q.push_back(qb);
    pick_log.delete();

    // Whole pairs of packets, from a pick of A to the sixteenth after it
    start = cycle;
    while (pick_log.size() < 3 && cycle - start < 200000) @(posedge clk);
    start_measure();
    base  = pick_log.size();
    first = pick_log[base - 1];
    while (pick_log.size() < base + 16 && cycle - start < 400000) @(posedge clk);
    stop_measure();

    rate = real'(meas_bytes[qa] + meas_bytes[qb]) / real'(pick_log[pick_log.size() - 1] - first);
    $display("FIGURE drr_debt_group packets=%0d spent=%0d spent_per_packet=%0.2f rate=%0.4f setting=2.0000 error=%0.2f%%",
             meas_decisions, meas_spent, real'(meas_spent) / real'(meas_decisions), rate,
             100.0 * (rate / 2.0 - 1.0));
    check(pick_log.size() == base + 16, $sformatf("%0d packets of A", pick_log.size() - base));
    check(meas_bytes[qb] == meas_bytes[qa], $sformatf("%0d bytes of B against %0d of A, equal weights",
                                                      meas_bytes[qb], meas_bytes[qa]));
    check(meas_spent <= 36 * meas_decisions,
          $sformatf("%0d decisions spent for %0d packets, at most 36 each", meas_spent, meas_decisions));
    check(rate >= 0.995 * 2.0 && rate <= 1.005 * 2.0,
          $sformatf("group rate %0.4f bytes a cycle, 2.0 within 0.5%%", rate));
    pick_log_queue = -1;
    keep_q.delete();
    drain(80000);
  endtask

  // ==========================================================================
  // A parking group beside a sibling
  // ==========================================================================
  // Group 1 of weight 1 sends 9,216-byte packets through a peak bucket with a
  // small burst, so it parks after every packet, and group 2 beside it sends
  // 64-byte packets under a 256-byte quantum unit. Group 1 owes some 35
  // rounds after each packet, and the rounds of group 2 must pass them while
  // group 1 is parked. With a peak rate below its weight share group 1 must
  // hold its rate, and above it, its weight share.
  task automatic test_drr_owed(input bit rate_held, input real rate, input int burst, input int weight);
    int     lone;
    int     other;
    real    interval;
    real    share;
    real    expected;

    lone  = drr_queue(1);
    other = drr_queue(2);
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, weight);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 2, 1'b0, 0, 1);
    set_rates(2, 1, rate, burst, 0.0, MAX_BURST);
    queue_len[lone]  = 9216;
    queue_len[other] = 64;
    keep_depth       = 4;
    pick_log_queue   = lone;
    keep_q.push_back(lone);
    keep_q.push_back(other);
    fill_keep();
    wait_cycles(LIST_DELAY);
    cfg_enable <= 1'b1;

    wait_cycles(4000);
    pick_log.delete();
    start_measure();
    wait_cycles(rate_held ? 36000 : 24000);
    stop_measure();

    interval = real'(pick_log[pick_log.size() - 1] - pick_log[0]) / real'(pick_log.size() - 1);
    share    = ratio(meas_bytes[lone], meas_bytes[lone] + meas_bytes[other]);
    expected = 1.0 / real'(1 + weight);
    $display("FIGURE drr_owed weight %0d picks=%0d interval=%0.1f rate=%0.4f share=%0.4f expected_share=%0.4f decisions=%0d spent=%0d",
             weight, pick_log.size(), interval, 9236.0 / interval, share, expected, meas_decisions, meas_spent);
    check(pick_log.size() >= 20, $sformatf("%0d picks of the parking group", pick_log.size()));
    check(model_owed_raises > 0, "no owed rounds of the groups");
    if (rate_held) begin
      check(9236.0 / interval >= 0.995 * rate && 9236.0 / interval <= 1.005 * rate,
            $sformatf("parking group at %0.4f bytes a cycle, %0.4f within 0.5%% expected", 9236.0 / interval,
                      rate));
    end else begin
      check(share >= 0.98 * expected && share <= 1.02 * expected,
            $sformatf("parking group: share %0.4f, expected %0.4f within 2%%", share, expected));
    end
    pick_log_queue = -1;
    queue_len.delete();
    drain(40000);
    if (rate_held) path_need(PATH_FREE_WHILE_PARKED, 10);
  endtask

  // ==========================================================================
  // Every group of the port owes rounds
  // ==========================================================================
  // Groups 1 and 2 of weights 1 and 2 send 9,216-byte packets under a
  // 256-byte quantum unit, so after their turns both owe rounds and the
  // port's excess band is empty. Idle passes must then free them in the order
  // of their debts, and the weight shares must hold.
  task automatic test_drr_owed_idle();
    int  queues[2];
    real share;
    real expected;

    queues = '{drr_queue(1), drr_queue(2)};
    setup_port(0, 20, 256);
    for (int g = 0; g < 2; g++) begin
      setup_group(1 + g, 0, 1 + g);
      setup_sub(1 + g, 1 + g, 1'b0, 0, 1);
      keep_q.push_back(queues[g]);
    end
    len_mode   = 0;
    len_fixed  = 9216;
    keep_depth = 4;
    fill_keep();
    wait_cycles(LIST_DELAY);
    cfg_enable <= 1'b1;

    wait_cycles(2000);
    start_measure();
    wait_cycles(40000);
    stop_measure();

    for (int g = 0; g < 2; g++) begin
      share    = ratio(meas_bytes[queues[g]], meas_bytes[queues[0]] + meas_bytes[queues[1]]);
      expected = real'(1 + g) / 3.0;
      $display("FIGURE drr_owed_idle weight %0d share=%0.4f expected=%0.4f decisions=%0d", 1 + g, share, expected,
               meas_decisions);
      check(share >= 0.98 * expected && share <= 1.02 * expected,
            $sformatf("group of weight %0d: share %0.4f, expected %0.4f within 2%%", 1 + g, share, expected));
    end
    check(meas_spent == 0, $sformatf("%0d decisions spent on owed rounds", meas_spent));
    drain(40000);
    path_need(PATH_IDLE_FREE, 100);
  endtask

  // ==========================================================================
  // Owed rounds under repeat picks and passes
  // ==========================================================================
  // Three groups on port 0 with mixed lengths up to 9,216 bytes and a 256-byte
  // quantum unit, two of them shaped with small bursts, so that turns end
  // with a hand-over to the next group, or with a repeat pick that raises the
  // owed count while the other groups owe, pick passes meet the
  // late update of their group, and debts are paid while a group is parked.
  task automatic test_drr_owed_mixed();
    setup_port(0, 20, 256);
    for (int g = 1; g <= 3; g++) begin
      setup_group(g, 0, g);
      setup_sub(g, g, 1'b0, 0, 1);
      setup_sub(3 + g, g, 1'b0, 0, 2);
      keep_q.push_back(drr_queue(g));
      keep_q.push_back(drr_queue(3 + g));
    end
    set_rates(2, 2, 12.0, 2000, 0.0, MAX_BURST);
    set_rates(2, 3, 16.0, 4000, 0.0, MAX_BURST);
    len_mode      = 1;
    len_min       = 64;
    len_max       = 9216;
    keep_depth    = 6;
    rel_delay_max = 8;
    tok_delay_max = 6;
    cfg_enable <= 1'b1;
    wait_cycles(100000);
    drain(60000);
    path_need(PATH_HAND_OVER, 100);
    path_need(PATH_REPEAT_RAISE, 10);
    path_need(PATH_PASS_BESIDE_UPDATE, 10);
    path_need(PATH_FREE_WHILE_PARKED, 20);
    path_need(PATH_ROTATE_UNDER_PICK, 10);
    path_need(PATH_IDLE_AFTER_PICK, 10);
  endtask

  // ==========================================================================
  // Packets that debit nothing
  // ==========================================================================
  // Group 1 sends packets of 64 to 128 bytes through a subscriber with an
  // adjustment of -128 on a port without overhead, so every debit is zero,
  // beside group 2 with 1,500-byte packets under a 256-byte quantum unit,
  // which owes rounds after each of its turns. A zero debit is charged as one
  // byte, so the turns of group 1 end and group 2 is served.
  task automatic test_drr_zero_debit();
    int zero;
    int other;

    zero  = drr_queue(1);
    other = drr_queue(2);
    setup_port(0, 0, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, 1);
    setup_sub(1, 1, 1'b0, -128, 1);
    setup_sub(2, 2, 1'b0, 0, 1);
    queue_len[other] = 1500;
    len_mode         = 1;
    len_min          = 64;
    len_max          = 128;
    keep_depth       = 6;
    keep_q.push_back(zero);
    keep_q.push_back(other);
    cfg_enable <= 1'b1;

    wait_cycles(2000);
    start_measure();
    wait_cycles(30000);
    stop_measure();
    $display("FIGURE drr_zero_debit other_bytes=%0d decisions=%0d owed_raises=%0d", meas_bytes[other],
             meas_decisions, model_owed_raises);
    check(meas_bytes[other] >= 5 * 1500, $sformatf("group 2 carried %0d bytes beside zero debits",
                                                    meas_bytes[other]));
    check(model_owed_raises > 0, "no owed rounds of the groups");
    queue_len.delete();
    drain(40000);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_drr_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "drr_group_share":  test_drr_group_share(1536, 4);
      "drr_group_share_q256": test_drr_group_share(256, 5);
      "drr_wake_group":   test_drr_wake(2, 8);
      "drr_wake_queue":   test_drr_wake(0, 12);
      "drr_alone":        test_drr_alone();
      "drr_skip_turn":    test_drr_skip_turn();
      "drr_park_share_sub":   test_drr_park_share(1, 1, 18.75, 8, 64, 12);
      "drr_park_share_queue": test_drr_park_share(0, 1, 18.75, 8, 64, 12);
      "drr_queue_weights":    test_drr_park_share(0, 1, 0.0, 8, 9216, 60);
      "drr_queue_park_beside": test_drr_park_share(0, 1, 600.0, 1, 1500, 1400);
      "drr_debt_group":   test_drr_debt_group();
      "drr_queue_remainder":  test_drr_queue_remainder();
      "drr_sub_zero_debit": test_drr_sub_zero_debit();
      "drr_owed_rate":    test_drr_owed(1'b1, 7.8125, 640, 2);
      "drr_owed_share":   test_drr_owed(1'b0, 18.75, 1024, 3);
      "drr_owed_idle":    test_drr_owed_idle();
      "drr_owed_mixed":   test_drr_owed_mixed();
      "drr_zero_debit":   test_drr_zero_debit();
      default:            found = 1'b0;
    endcase
  endtask
