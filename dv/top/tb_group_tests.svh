// ============================================================================
// tb_group_tests.svh : group level with many groups and ports
// ============================================================================

  // ==========================================================================
  // Group picks
  // ==========================================================================
  localparam int GROUPS_ALL = 512;
  localparam int BAND_EXCESS_CODE = 3;

  typedef struct {
    longint cycle;
    int     port;
    int     group;
    int     band;
    int     debit;
    bit     committed;
  } group_pick_t;

  group_pick_t group_picks[$];
  bit          group_logging = 1'b0;
  longint      group_moved[GROUPS_ALL];
  longint      group_wakes[GROUPS_ALL];

  always @(posedge clk) begin
    if (in_reset) begin
      for (int g = 0; g < GROUPS_ALL; g++) begin
        group_moved[g] = 0;
        group_wakes[g] = 0;
      end
    end else if (model_live) begin
      if (dut.sch_mon_valid && !dut.sch_mon_spent) begin
        group_pick_t pick;
        pick.cycle = now();
        pick.port = int'(dut.sch_mon_data[DEC_PORT_LSB+:2]);
        pick.group = int'(dut.sch_mon_data[DEC_GROUP_LSB+:9]);
        pick.band = int'(dut.sch_mon_data[DEC_GBAND_LSB+:2]);
        pick.debit = int'(dut.sch_mon_data[DEC_DEBIT_LSB+:DEBIT_W]);
        pick.committed = dut.sch_mon_data[DEC_CFLAG_LSB+2];
        group_moved[pick.group]++;
        if (group_logging) group_picks.push_back(pick);
      end
      if (dut.whl_sch_wake_valid[LVL_GROUP] && dut.sch_whl_wake_ready[LVL_GROUP])
        group_wakes[int'(dut.whl_sch_wake_node[LVL_GROUP])]++;
    end
  end

  // ==========================================================================
  // Common pieces
  // ==========================================================================
  function automatic int group_backlog(int queues[$]);
    int total = 0;
    foreach (queues[i]) if (backlog.exists(queues[i])) total += backlog[queues[i]];
    return total;
  endfunction

  // Between two turns of one group that stays in the excess band, every other
  // group that stays there takes one turn, whatever the order of the turns.
  // The shares are therefore taken from the start of a turn of the first
  // measured group to the start of its first turn after at least count
  // excess packets of the port. A turn starts at an excess pick of the group
  // whose excess pick before it on the port was of another group.
  function automatic void group_round_window(int port, int groups[$], longint from_cycle,
                                             int count, ref longint bytes[int],
                                             output int packets_seen, output int rounds,
                                             output longint first_cycle, output longint last_cycle);
    int  last = -1;
    bit  open = 1'b0;
    bit  measured[int];
    foreach (groups[i]) begin
      measured[groups[i]] = 1'b1;
      bytes[groups[i]] = 0;
    end
    packets_seen = 0;
    rounds = 0;
    first_cycle = -1;
    last_cycle = -1;
    foreach (group_picks[i]) begin
      group_pick_t pick = group_picks[i];
      if (pick.port != port || pick.band != BAND_EXCESS_CODE) continue;
      if (pick.group == groups[0] && last >= 0 && last != groups[0] &&
          pick.cycle >= from_cycle) begin
        if (!open) begin
          open = 1'b1;
          first_cycle = pick.cycle;
        end else begin
          rounds++;
          if (packets_seen >= count) begin
            last_cycle = pick.cycle;
            return;
          end
        end
      end
      last = pick.group;
      if (open) begin
        packets_seen++;
        if (measured.exists(pick.group)) bytes[pick.group] += pick.debit;
      end
    end
  endfunction

  // Worst share error of the groups against their weights, in percent
  task automatic group_fairness_figure(string name, int port, int groups[$], int weights[$],
                                       longint from_cycle, int count);
    longint bytes[int];
    longint total = 0;
    int     weight_sum = 0;
    int     packets_seen;
    int     rounds;
    longint first_cycle;
    longint last_cycle;
    real    worst = 100.0;
    group_round_window(port, groups, from_cycle, count, bytes, packets_seen, rounds, first_cycle,
                       last_cycle);
    foreach (groups[i]) begin
      total += bytes[groups[i]];
      weight_sum += weights[i];
    end
    if (last_cycle < 0 || total == 0) begin
      expect_true(0, $sformatf("%s: no window of whole rounds with %0d packets (%0d seen)", name,
                               count, packets_seen));
    end else begin
      worst = 0.0;
      foreach (groups[i]) begin
        real share = real'(bytes[groups[i]]) / real'(total);
        real error = error_percent(share, real'(weights[i]) / real'(weight_sum));
        if (error > worst) worst = error;
        $display("%s: group %0d weight %0d bytes %0d share %0.5f error %0.3f %%", name,
                 groups[i], weights[i], bytes[groups[i]], share, error);
      end
      $display("%s: port %0d, %0d rounds from cycle %0d to %0d, %0d packets of %0d groups", name,
               port, rounds, first_cycle, last_cycle, packets_seen, groups.size());
    end
    if ($test$plusargs("DUMP"))
      foreach (group_picks[i])
        if (group_picks[i].port == port && group_picks[i].cycle >= from_cycle &&
            group_picks[i].cycle < from_cycle + 6000)
          $display("DUMP %0d g %0d band %0d debit %0d", group_picks[i].cycle, group_picks[i].group,
                   group_picks[i].band, group_picks[i].debit);
    figure(name, worst, "%", 2.0, 1'b0);
  endtask

  // Wait for count moved decisions of one port from a cycle on
  task automatic group_wait_picks(int port, longint first, int count, int limit);
    forever begin
      int seen = 0;
      for (int i = group_picks.size() - 1; i >= 0 && group_picks[i].cycle >= first; i--)
        if (group_picks[i].port == port) seen++;
      if (seen >= count) return;
      wait_cycles(1000);
      if (now() - first > limit) begin
        expect_true(0, $sformatf("only %0d decisions on port %0d in %0d cycles", seen, port,
                                 limit));
        return;
      end
    end
  endtask

  // Every queue filled to depth before the enable, because the enqueue
  // stream takes no more than one descriptor a slot and cannot get ahead of
  // a port that dequeues in every slot
  task automatic group_prefill(int queues[$], int depth, int length);
    for (int k = 0; k < depth; k++) foreach (queues[i]) enqueue(queues[i], length);
    wait_enqueued(4 * depth * queues.size() + 10000);
  endtask

  function automatic void group_decisions_exact(int least);
    expect_true(etm_model_discipline(DISC_EXACT) >= least,
                $sformatf("only %0d decisions checked exactly, %0d expected",
                          etm_model_discipline(DISC_EXACT), least));
  endfunction

  // ==========================================================================
  // Groups in every block of 16
  // ==========================================================================
  // One subscriber per group, eight groups in each block of 16 at offsets
  // that move from block to block, so that every group number bit is used.
  // The groups are spread over the four ports, with committed, peak-limited
  // and priority nodes and mixed weights, under random bursts.
  function automatic int block_group(int sub);
    int block = sub / 8;
    return block * 16 + (2 * (sub % 8) + block) % 16;
  endfunction

  function automatic int block_length();
    int pick = $urandom_range(99);
    if (pick < 70) return $urandom_range(64, 256);
    if (pick < 96) return $urandom_range(257, 1500);
    return $urandom_range(8000, 9200);
  endfunction

  task automatic test_group_blocks();
    int subs = NUM_SUBSCRIBERS < 256 ? NUM_SUBSCRIBERS : 256;
    int count = packets(3000);
    int served_blocks = 0;
    start();
    for (int p = 0; p < 4; p++) set_port(p, .quantum(256));
    for (int s = 0; s < subs; s++) begin
      int g = block_group(s);
      set_group(g, (g + g / 16) % 4, g % 5 == 2 ? rate(gbps(4.0)) : 16'hFFFF,
                g % 3 == 0 ? rate(gbps(0.5)) : 0, burst(20000), burst(4096), 1 + g % 4);
      set_sub(s, g, s % 6 == 0, (s % 5) - 2, .weight(1 + s % 3));
    end
    set_enable(1'b1);
    deq_ready_pct = 95;
    for (int i = 0; i < count; i++) begin
      int s = $urandom_range(subs - 1);
      int size = $urandom_range(1, 5);
      for (int j = 0; j < size; j++)
        enqueue(qid(s, $urandom_range(QUEUES_PER_SUBSCRIBER - 1)), block_length());
      if (enq_fifo.size() > 48) wait_cycles($urandom_range(20, 120));
      while (etm_model_outstanding(now()) > NUM_DESCRIPTORS / 4) wait_cycles(100);
      if (i % 500 == 250) begin
        int p = $urandom_range(3);
        port_pause[p] <= 1'b1;
        wait_cycles($urandom_range(200, 1500));
        port_pause[p] <= 1'b0;
      end
    end
    wait_drained(2000000);
    wait_cycles(200);

    // Every group served, and every block with its eight groups
    for (int b = 0; b < subs / 8; b++) begin
      int served = 0;
      for (int k = 0; k < 16; k++) if (group_moved[16 * b + k] > 0) served++;
      if (served == 8) served_blocks++;
      else $display("block %0d: %0d of 8 groups served", b, served);
    end
    $display("FIGURE group_blocks_served %0d of %0d", served_blocks, subs / 8);
    expect_true(served_blocks == subs / 8, "a block of 16 groups without all its groups served");
    group_decisions_exact(count);
    for (int s = 0; s < subs; s += 37) check_path_buckets(qid(s, s));
  endtask

  // ==========================================================================
  // Groups of the four ports interleaved
  // ==========================================================================
  // Sixty-four groups, two in every block of 16, with the port changing from
  // one group number to the next in no fixed order. Each holds one subscriber
  // of 64-byte packets, kept backlogged, with weights 1 to 4, on four 25 Gb/s
  // ports. The shares of the groups of each port are checked on their own.
  localparam int PORT_GROUPS = 64;

  function automatic int spread_group(int i);
    return 8 * i + (3 * i) % 8;
  endfunction

  task automatic test_group_ports_interleaved();
    int     count = packets(10000);
    int     groups[4][$];
    int     weights[4][$];
    longint from_cycle;
    start();
    for (int p = 0; p < 4; p++) set_port(p, 16'h07D0, 16384, 20, 256);
    for (int i = 0; i < PORT_GROUPS; i++) begin
      int g = spread_group(i);
      int p = (i % 4 + i / 4) % 4;
      int w = 1 + (i * 3 + i / 8) % 4;
      set_group(g, p, .weight(w));
      set_sub(i, g);
      groups[p].push_back(g);
      weights[p].push_back(w);
      turn_queues.push_back(qid(i, NORMAL_CLASS));
    end
    group_prefill(turn_queues, 32, 64);
    turn_depth = 32;
    turn_size = 64;
    turn_feeding = 1'b1;
    group_logging = 1'b1;
    set_enable(1'b1);
    wait_releases(2000, 400000);
    from_cycle = now();
    for (int p = 0; p < 4; p++) group_wait_picks(p, from_cycle, count + count / 5, 4000000);
    for (int p = 0; p < 4; p++)
      group_fairness_figure($sformatf("group_ports_fairness_p%0d", p), p, groups[p], weights[p],
                            from_cycle, count);
    group_logging = 1'b0;
    turn_stop();
    quiet();
    group_decisions_exact(4 * count);
    for (int i = 0; i < PORT_GROUPS; i += 21) check_path_buckets(qid(i, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Fairness among many groups of one port
  // ==========================================================================
  // Thirty-two groups, one in every block of 16, with weights 1 to 4, each
  // with one subscriber of backlogged 64-byte packets. In 4x25G mode port 0
  // is unlimited, so every slot carries a decision and the slot use is
  // checked beside the shares. In 1x100G mode the port fields are spread over
  // the four ports, port 0 runs at 100 Gb/s and only the shares are checked.
  localparam int MANY_GROUPS = 32;

  task automatic test_group_fairness_many();
    int     count = packets(10000);
    bit     mode_100g = $test$plusargs("MODE_100G");
    int     groups[$];
    int     weights[$];
    longint from_cycle;
    start();

    // The port mode is set while the block holds no descriptor
    set_enable(1'b0, mode_100g);
    if (mode_100g) set_port(0, 16'h1F40, 16384, 20, 256);
    else set_port(0, PORT_RATE_MAX, 1 << 20, 20, 256);
    for (int i = 0; i < MANY_GROUPS; i++) begin
      int g = 16 * i + (7 * i) % 16;
      int w = 1 + (3 * i + i / 4) % 4;
      set_group(g, mode_100g ? i % 4 : 0, .weight(w));
      set_sub(i, g);
      groups.push_back(g);
      weights.push_back(w);
      turn_queues.push_back(qid(i, NORMAL_CLASS));
    end
    group_prefill(turn_queues, 32, 64);
    turn_depth = 32;
    turn_size = 64;
    turn_fifo_limit = 4;
    turn_feeding = 1'b1;
    group_logging = 1'b1;
    set_enable(1'b1, mode_100g);
    wait_releases(2000, 400000);
    from_cycle = now();
    if (mode_100g) group_wait_picks(0, from_cycle, count + count / 5, 4000000);
    else turn_slot_use("group_many_slot_use", 2 * (count + count / 5));
    group_fairness_figure(mode_100g ? "group_many_fairness_100g" : "group_many_fairness", 0,
                          groups, weights, from_cycle, count);
    group_logging = 1'b0;
    turn_stop();
    quiet();
    group_decisions_exact(count);
    for (int i = 0; i < MANY_GROUPS; i += 9) check_path_buckets(qid(i, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Committed and excess bands across many groups
  // ==========================================================================
  // Ten groups on each 25 Gb/s port, interleaved over the group numbers, six
  // with a committed rate of 0.6 bytes a cycle and four with none, weights 1
  // to 4, one subscriber each of backlogged 64-byte packets. The committed
  // service of each committed group, taken from the committed flag of the
  // group level in its decisions, must hold its committed rate, and the
  // groups without a committed rate, which are always in the excess band,
  // must share by weight among themselves.
  localparam int BAND_GROUPS = 40;

  task automatic test_group_bands();
    int     count = packets(10000);
    int     window = 300000;
    int     committed_code = rate(0.6);
    real    committed_rate = etm_model_rate_value(committed_code);
    int     excess[4][$];
    int     excess_weights[4][$];
    int     committed_groups[$];
    longint from_cycle;
    longint to_cycle;
    longint committed_bytes[int];
    real    worst = 0.0;
    start();
    for (int p = 0; p < 4; p++) set_port(p, 16'h07D0, 16384, 20, 256);
    for (int i = 0; i < BAND_GROUPS; i++) begin
      int  g = 12 * i + (5 * i) % 12;
      int  p = (i % 4 + i / 4) % 4;
      int  w = 1 + (i * 7 / 3) % 4;
      bit  has_committed = (i / 4) % 5 < 3;
      set_group(g, p, 16'hFFFF, has_committed ? committed_code : 0, 12'hFFF, burst(4096), w);
      set_sub(i, g);
      if (has_committed) begin
        committed_groups.push_back(g);
        committed_bytes[g] = 0;
      end else begin
        excess[p].push_back(g);
        excess_weights[p].push_back(w);
      end
      turn_queues.push_back(qid(i, NORMAL_CLASS));
    end
    foreach (excess[p])
      $display("port %0d: %0d groups without a committed rate", p, excess[p].size());
    group_prefill(turn_queues, 32, 64);
    turn_depth = 32;
    turn_size = 64;
    turn_feeding = 1'b1;
    group_logging = 1'b1;
    set_enable(1'b1);
    wait_cycles(20000);
    from_cycle = now();
    wait_cycles(window);
    to_cycle = now();

    // Committed service of each committed group over the window
    foreach (group_picks[i])
      if (group_picks[i].cycle >= from_cycle && group_picks[i].cycle < to_cycle &&
          group_picks[i].committed && committed_bytes.exists(group_picks[i].group))
        committed_bytes[group_picks[i].group] += group_picks[i].debit;
    foreach (committed_groups[i]) begin
      int  g = committed_groups[i];
      real measured = real'(committed_bytes[g]) / real'(to_cycle - from_cycle);
      real error = error_percent(measured, committed_rate);
      if (error > worst) worst = error;
      if (error > 0.25)
        $display("group %0d: committed %0.5f bytes a cycle against %0.5f (%0.3f %%)", g, measured,
                 committed_rate, error);
    end
    $display("%0d committed groups over %0d cycles", committed_groups.size(), window);
    figure("group_bands_committed_rate", worst, "%", 0.5, 1'b0);
    for (int p = 0; p < 4; p++)
      group_fairness_figure($sformatf("group_bands_excess_fairness_p%0d", p), p, excess[p],
                            excess_weights[p], from_cycle, count);
    group_logging = 1'b0;
    turn_stop();
    quiet();
    group_decisions_exact(window / 4);
    for (int i = 0; i < BAND_GROUPS; i += 13) check_path_buckets(qid(i, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Groups that park and wake beside backlogged groups
  // ==========================================================================
  // In 1x100G mode, eight groups of weight 8 with 1,500-byte packets
  // are held by peak rates of 0.75 to 1.75 bytes a cycle, below their weight
  // share, so they park and are woken while sixteen unlimited groups of
  // 64-byte packets (weights 1 to 4) take the other slots. Each peak burst
  // covers the rate times 40 cycles plus the time the port takes to send the
  // quantum and largest debit of every other group, so each parking group
  // must hold its rate within 0.5%. The unlimited groups share by weight.
  localparam int PARK_GROUPS = 8;
  localparam int BUSY_GROUPS = 16;

  task automatic test_group_park_wake();
    int     count = packets(10000);
    int     window = 300000;
    real    port_rate = 31.25;
    real    sibling_time = 0.0;
    int     codes[PARK_GROUPS];
    int     busy[$];
    int     busy_weights[$];
    int     busy_queues[$];
    longint from_cycle;
    real    worst = 0.0;
    start();
    set_enable(1'b0, 1'b1);
    set_port(0, 16'h1F40, 16384, 20, 256);

    // Time the port takes for the quantum and largest debit of every group
    for (int i = 0; i < BUSY_GROUPS; i++)
      sibling_time += real'(256 * (1 + i % 4) + 84) / port_rate;
    sibling_time += real'(PARK_GROUPS - 1) * real'(256 * 8 + 1520) / port_rate;

    for (int i = 0; i < PARK_GROUPS; i++) begin
      int  g = 64 * i + 3 + (5 * i) % 16;
      real peak = 0.75 + 1.0 * real'(i) / real'(PARK_GROUPS - 1);
      int  least = int'(peak * (40.0 + sibling_time)) + 1;
      codes[i] = rate(peak);
      set_group(g, 0, codes[i], 0, burst(least + least / 4), 12'hFFF, 8);
      set_sub(i, g);
      add_feed(qid(i, NORMAL_CLASS), 3, 1500, 1500);
      warmup_queue[qid(i, NORMAL_CLASS)] = 6;
      $display("group %0d: peak %0.4f bytes a cycle, burst at least %0d bytes", g,
               etm_model_rate_value(codes[i]), least);
    end
    for (int i = 0; i < BUSY_GROUPS; i++) begin
      int g = 32 * i + 20 + (11 * i) % 12;
      set_group(g, 0, .weight(1 + i % 4));
      set_sub(PARK_GROUPS + i, g);
      busy.push_back(g);
      busy_weights.push_back(1 + i % 4);
      busy_queues.push_back(qid(PARK_GROUPS + i, NORMAL_CLASS));
      add_feed(qid(PARK_GROUPS + i, NORMAL_CLASS), 32, 64, 64);
    end
    group_prefill(busy_queues, 32, 64);
    group_logging = 1'b1;
    set_enable(1'b1, 1'b1);
    feeding = 1'b1;
    wait_cycles(20000);
    from_cycle = now();
    wait_cycles(window);
    feeding = 1'b0;

    for (int i = 0; i < PARK_GROUPS; i++) begin
      int  queue = qid(i, NORMAL_CLASS);
      int  g = 64 * i + 3 + (5 * i) % 16;
      real target = etm_model_rate_value(codes[i]);
      real error = error_percent(measured_rate(queue), target);
      $display("group %0d: rate %0.5f against %0.5f (%0.3f %%), %0d wake-ups", g,
               measured_rate(queue), target, error, group_wakes[g]);
      expect_true(group_wakes[g] > 10, $sformatf("group %0d woken only %0d times", g,
                                                 group_wakes[g]));
      if (error > worst) worst = error;
    end
    figure("group_park_wake_rate", worst, "%", 0.5, 1'b0);
    group_fairness_figure("group_park_wake_fairness", 0, busy, busy_weights, from_cycle, count);
    group_logging = 1'b0;
    quiet();
    group_decisions_exact(window / 4);
    check_path_buckets(qid(0, NORMAL_CLASS));
    check_path_buckets(qid(PARK_GROUPS - 1, NORMAL_CLASS));
    check_path_buckets(qid(PARK_GROUPS + BUSY_GROUPS - 1, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Port field and weight written on idle groups
  // ==========================================================================
  // Two sets of sixteen groups, spread over the group numbers, take turns.
  // While one set is backlogged on the four ports, every group of the other
  // set has drained and is idle, and gets a new port and weight, which must
  // be accepted. The weights of the busy set are written as well. Both sets
  // then run together for 15,000 cycles, and every rewritten group must be
  // served in them. Only normal classes are fed, because a backlogged
  // priority queue may hold a port's normal work back for good.
  localparam int IDLE_SET = 16;
  localparam int IDLE_PHASES = 6;

  function automatic int idle_group(int set, int i);
    return 32 * i + 7 * set + (3 * i) % 7;
  endfunction

  task automatic idle_feed(int set);
    feeds.delete();
    for (int i = 0; i < IDLE_SET; i++)
      add_feed(qid(set * IDLE_SET + i, NORMAL_CLASS + $urandom_range(QUEUES_PER_SUBSCRIBER - 1 -
                                                                     NORMAL_CLASS)), 6, 64, 1500);
  endtask

  task automatic test_group_idle_rewrite();
    int     port_of[2][IDLE_SET];
    int     weight_of[2][IDLE_SET];
    int     queues[2][$];
    int     accepted = 0;
    int     resp;
    start();
    for (int p = 0; p < 4; p++) set_port(p, 16'h07D0, 16384, 20, 256);
    for (int set = 0; set < 2; set++)
      for (int i = 0; i < IDLE_SET; i++) begin
        int g = idle_group(set, i);
        port_of[set][i] = (i + set) % 4;
        weight_of[set][i] = 1 + (i + 2 * set) % 4;
        set_group(g, port_of[set][i], .weight(weight_of[set][i]));
        set_sub(set * IDLE_SET + i, g, i % 4 == 0);
        for (int k = 0; k < QUEUES_PER_SUBSCRIBER; k++)
          queues[set].push_back(qid(set * IDLE_SET + i, k));
      end
    set_enable(1'b1);
    for (int phase = 0; phase < IDLE_PHASES; phase++) begin
      int busy = phase % 2;
      int idle = 1 - busy;
      int waited = 0;
      longint served_before[IDLE_SET];

      // Busy set backlogged, idle set drained
      idle_feed(busy);
      feeding = 1'b1;
      while (group_backlog(queues[idle]) > 0) begin
        wait_cycles(100);
        waited += 100;
        if (waited > 400000) begin
          expect_true(0, $sformatf("set %0d not drained in phase %0d", idle, phase));
          break;
        end
      end
      wait_cycles(300);

      // New port and weight of every idle group, weights of the busy groups
      for (int i = 0; i < IDLE_SET; i++) begin
        int g = idle_group(idle, i);
        port_of[idle][i] = (port_of[idle][i] + 1 + i % 3) % 4;
        weight_of[idle][i] = 1 + $urandom_range(7);
        group_write(g, port_of[idle][i], 16'hFFFF, 0, 12'hFFF, 12'hFFF, weight_of[idle][i], resp);
        expect_true(resp == 0, $sformatf("port write of idle group %0d refused (BRESP %0d)", g,
                                         resp));
        if (resp == 0) accepted++;
        if (i % 4 == phase % 4) begin
          int b = idle_group(busy, i);
          weight_of[busy][i] = 1 + $urandom_range(7);
          group_write(b, port_of[busy][i], 16'hFFFF, 0, 12'hFFF, 12'hFFF, weight_of[busy][i],
                      resp);
          expect_true(resp == 0, $sformatf("weight write of busy group %0d refused", b));
        end
      end

      // Both sets backlogged for a while, then the busy set alone
      for (int i = 0; i < IDLE_SET; i++)
        add_feed(qid(idle * IDLE_SET + i, NORMAL_CLASS), 4, 64, 512);
      for (int i = 0; i < IDLE_SET; i++) served_before[i] = group_moved[idle_group(idle, i)];
      wait_cycles(15000);
      for (int i = 0; i < IDLE_SET; i++)
        expect_true(group_moved[idle_group(idle, i)] > served_before[i],
                    $sformatf("group %0d never served after its port write",
                              idle_group(idle, i)));
    end
    feeding = 1'b0;
    quiet();
    $display("FIGURE group_idle_port_writes %0d accepted", accepted);
    group_decisions_exact(5000);
    for (int i = 0; i < 2 * IDLE_SET; i += 7) check_path_buckets(qid(i, NORMAL_CLASS));
  endtask

  task automatic run_group_test(string name);
    if (!$value$plusargs("PACKETS=%d", packets_option)) packets_option = 0;
    case (name)
      "group_blocks": test_group_blocks();
      "group_ports_interleaved": test_group_ports_interleaved();
      "group_fairness_many": test_group_fairness_many();
      "group_bands": test_group_bands();
      "group_park_wake": test_group_park_wake();
      "group_idle_rewrite": test_group_idle_rewrite();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
