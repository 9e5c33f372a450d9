// ============================================================================
// tb_shadow_tests.svh : shadow table and commit tests
// ============================================================================

  // ==========================================================================
  // Shadow helpers
  // ==========================================================================
  task automatic shadow_write(int level, int index, int peak, int committed, int peak_burst,
                              int committed_burst, int weight);
    int resp;
    table_write(TBL_QUEUE_SHADOW + level, index,
                shaping(peak, committed, peak_burst, committed_burst, weight), resp);
    expect_true(resp == 0, $sformatf("shadow write of level %0d node %0d refused", level, index));
  endtask

  task automatic commit(int level, int index);
    int resp;
    reg_write(REG_SHD_COMMIT, (level << SHD_LEVEL_LSB) | index, 4'hF, resp);
    expect_true(resp == 0, $sformatf("commit of level %0d node %0d refused", level, index));
  endtask

  // Polls SHD_STATUS until every commit is applied, returns the applied count
  task automatic wait_commits(output int applied);
    int value = 1;
    int polls = 0;
    while (value[SHD_QUEUED_LSB+:SHD_QUEUED_W] != 0) begin
      rd(REG_SHD_STATUS, value);
      polls++;
      if (polls > 5000) begin
        expect_true(0, "commit queue never drained");
        break;
      end
    end
    applied = value[SHD_APPLIED_LSB+:SHD_APPLIED_W];
  endtask

  // Debit bytes released on a queue in a window of cycles
  longint window_queue = -1;
  longint window_start = 0;
  longint window_end = 0;
  longint window_bytes = 0;
  longint window_first = -1;
  longint window_last = -1;
  longint window_first_bytes = 0;

  always @(posedge clk) begin
    if (deq_tvalid && deq_tready && int'(deq_tdata[47:32]) == window_queue &&
        now() > window_start && now() <= window_end) begin
      window_bytes += etm_model_last_debit();
      if (window_first < 0) window_first = now();
      else window_first_bytes += etm_model_last_debit();
      window_last = now();
    end
  end

  // Cycles from the start of a commit's shadow read to the end of its write
  longint commit_begin = 0;
  longint commit_longest = 0;
  longint commit_cycles = 0;
  longint commit_count = 0;

  always @(posedge clk) begin
    if (dut.u_cfg.u_commit.state_q == 3'd0 && dut.u_cfg.u_commit.queue_any &&
        !dut.u_cfg.seq_busy && !dut.u_cfg.seq_start)
      commit_begin = now();
    if (dut.u_cfg.u_commit.pop) begin
      commit_count++;
      commit_cycles += now() - commit_begin;
      if (now() - commit_begin > commit_longest) commit_longest = now() - commit_begin;
    end
  end

  task automatic open_window(int queue, longint cycles);
    window_queue = queue;
    window_start = now();
    window_end = now() + cycles;
    window_bytes = 0;
    window_first = -1;
    window_last = -1;
    window_first_bytes = 0;
  endtask

  // ==========================================================================
  // Commits under full traffic
  // ==========================================================================
  // Every subscriber is backlogged with 64-byte packets while queues and
  // subscribers, and with groups set the one group above them, are rewritten
  // and committed without pause. Peak rates stay above the subscribers'
  // shares. With +DIRECT the same entries are written to the configuration
  // tables instead, for comparison.
  task automatic shadow_full_traffic(bit groups, bit committed_rates);
    longint first;
    longint window = packets(40000);
    longint finish;
    int     issued = 0;
    int     applied = 0;
    int     subs = NUM_SUBSCRIBERS < 256 ? NUM_SUBSCRIBERS : 256;
    bit     direct = $test$plusargs("DIRECT");
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20);
    for (int s = 0; s < subs; s++) add_feed(qid(s, NORMAL_CLASS), 12, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(3000);
    first = releases;
    finish = now() + window;
    while (now() < finish) begin
      int level = $urandom_range(groups ? 2 : 1);
      int s = $urandom_range(subs - 1);
      int index = level == LVL_QUEUE ? qid(s, NORMAL_CLASS) : level == LVL_SUB ? s : 0;
      int peak = level == LVL_GROUP ? 16'hFFFF : rate(gbps(40.0 + $urandom_range(40)));
      int committed = committed_rates ? rate(gbps(0.1 * $urandom_range(1, 20))) : 0;
      int peak_burst = burst($urandom_range(16384, 131072));
      int committed_burst = burst($urandom_range(4096, 65536));
      int weight = $urandom_range(1, 8);
      if (direct) begin
        case (level)
          LVL_QUEUE: set_queue(index, peak, committed, peak_burst, committed_burst, weight);
          LVL_SUB: set_sub(index, 0, 0, 0, peak, committed, peak_burst, committed_burst, weight);
          default: set_group(index, 0, peak, committed, peak_burst, committed_burst, weight);
        endcase
      end else begin
        shadow_write(level, index, peak, committed, peak_burst, committed_burst, weight);
        commit(level, index);
        if ($urandom_range(3) == 0) commit(level, index);
      end
      issued++;
    end
    figure(committed_rates ? "shadow_slot_use_committed" : groups ? "shadow_slot_use_group" :
           "shadow_slot_use",
           real'(releases - first) / (real'(window) / 2.0), "releases/slot", 0.999, 1'b1);
    wait_commits(applied);
    $display("shadow commits issued in the window: %0d or more, applied in all: %0d", issued,
             applied);
    if (!direct) expect_true(applied >= issued, "fewer commits applied than issued");
    $display("FIGURE shadow_commit_cycles mean %0.1f longest %0d over %0d commits",
             commit_count > 0 ? real'(commit_cycles) / real'(commit_count) : 0.0, commit_longest,
             commit_count);
    expect_true(commit_longest <= 400, "a commit took more than 400 cycles");
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < subs; s += 37) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  task automatic test_shadow_full_traffic();
    shadow_full_traffic(1'b0, 1'b0);
  endtask

  task automatic test_shadow_full_traffic_group();
    shadow_full_traffic(1'b1, 1'b0);
  endtask

  task automatic test_shadow_full_traffic_committed();
    shadow_full_traffic(1'b0, 1'b1);
  endtask

  // ==========================================================================
  // Small burst on an unlimited group
  // ==========================================================================
  // The one group above every backlogged subscriber keeps its unlimited peak
  // rate and is committed a 1,024-byte burst, below the 16,765 bytes that a
  // pick holds at the group until its debit is known.
  task automatic test_shadow_small_group_burst();
    longint first;
    longint window = packets(20000);
    int     applied;
    int     subs = NUM_SUBSCRIBERS < 256 ? NUM_SUBSCRIBERS : 256;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20);
    for (int s = 0; s < subs; s++) add_feed(qid(s, NORMAL_CLASS), 12, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(3000);

    shadow_write(LVL_GROUP, 0, 16'hFFFF, 0, burst(1024), burst(1024), 1);
    commit(LVL_GROUP, 0);
    wait_commits(applied);
    wait_cycles(1000);

    first = releases;
    wait_cycles(int'(window));
    figure("small_group_burst_slot_use", real'(releases - first) / (real'(window) / 2.0),
           "releases/slot", 0.999, 1'b1);
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < subs; s += 37) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Commit while the port is paused
  // ==========================================================================
  task automatic test_shadow_long_pause();
    int     queue = qid(2, NORMAL_CLASS);
    int     applied;
    real    new_rate = gbps(2.0);
    int     new_burst = 1024;
    longint earlier;
    longint after_bytes;
    real    allowed;
    start();
    set_group(1, 1);
    set_sub(2, 1, .peak(rate(gbps(1.0))), .peak_burst(burst(4096)));
    set_enable(1'b1);
    add_feed(queue, 40, 64, 64);
    feeding = 1'b1;
    wait_cycles(20000);
    port_pause[1] <= 1'b1;
    wait_cycles(packets(60000) / 2);
    shadow_write(LVL_SUB, 2, rate(new_rate), 0, burst(new_burst), 12'hFFF, 3);
    commit(LVL_SUB, 2);
    wait_commits(applied);
    check_buckets(LVL_SUB, 2);
    wait_cycles(packets(60000) / 2);
    earlier = release_bytes[queue];
    port_pause[1] <= 1'b0;
    wait_cycles(2000);
    after_bytes = release_bytes[queue] - earlier;
    allowed = real'(new_burst) + new_rate * 2000.0 + 9216.0;
    figure("shadow_resumed_burst", real'(after_bytes), "bytes", allowed, 1'b0);
    wait_cycles(10000);
    feeding = 1'b0;
    quiet();
    check_path_buckets(queue);
  endtask

  // ==========================================================================
  // Weights committed under load
  // ==========================================================================
  // Excess shares follow the new weights once the commits have been applied.
  task automatic shares(longint count, int weights[4], output real worst);
    longint start_bytes[4];
    longint gained[4];
    longint total = 0;
    longint mark = releases;
    int     weight_sum = 0;
    worst = 0.0;
    foreach (weights[s]) weight_sum += weights[s];
    for (int s = 0; s < 4; s++) start_bytes[s] = release_bytes[qid(s, NORMAL_CLASS)];
    wait_releases(mark + count, 4000000);
    for (int s = 0; s < 4; s++) begin
      gained[s] = release_bytes[qid(s, NORMAL_CLASS)] - start_bytes[s];
      total += gained[s];
    end
    for (int s = 0; s < 4; s++) begin
      real share = real'(gained[s]) / real'(total);
      real error = error_percent(share, real'(weights[s]) / real'(weight_sum));
      $display("subscriber %0d weight %0d share %0.4f", s, weights[s], share);
      if (error > worst) worst = error;
    end
  endtask

  task automatic test_shadow_weights();
    int  old_weights[4] = '{1, 2, 3, 4};
    int  new_weights[4] = '{4, 3, 2, 1};
    int  applied;
    real worst;
    start();
    set_port(0, 16'h0FA0, 1 << 20, 20, 256);
    for (int s = 0; s < 4; s++) begin
      set_sub(s, 0, .weight(old_weights[s]));
      add_feed(qid(s, NORMAL_CLASS), 12, 64, 64);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(400);
    shares(packets(10000), old_weights, worst);
    figure("shadow_share_before", worst, "%", 2.0, 1'b0);
    for (int s = 0; s < 4; s++) shadow_write(LVL_SUB, s, 16'hFFFF, 0, 12'hFFF, 12'hFFF, new_weights[s]);
    for (int s = 0; s < 4; s++) commit(LVL_SUB, s);
    wait_commits(applied);
    wait_releases(releases + 400);
    shares(packets(10000), new_weights, worst);
    figure("shadow_share_after", worst, "%", 2.0, 1'b0);
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 4; s++) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Rate of a node after a commit
  // ==========================================================================
  // 10 Mb/s to 1 Gb/s and back. The 1 Gb/s window starts at the commit, so a
  // wake-up still timed at the old rate shows as lost bytes. The 10 Mb/s
  // window runs from the first release after the commit, because the tokens
  // held at the change (up to the burst) are a large part of its few packets.
  // The 1 Gb/s window holds about 62,500 debit bytes, so one packet's 84 bytes
  // are 0.13 % of it and a wake-up late by a 10 Mb/s interval loses 13 %. The
  // 10 Mb/s window holds six releases 26,880 cycles apart, timed to the slot.
  task automatic test_shadow_rate_change();
    int     queue = qid(2, NORMAL_CLASS);
    real    slow = gbps(0.01);
    real    fast = gbps(1.0);
    int     applied;
    longint fast_window = packets(200000);
    longint slow_window = packets(150000);
    real    measured;
    start();
    set_port(2, PORT_RATE_MAX, 1 << 20);
    set_group(2, 2);
    set_sub(2, 2, .peak(rate(slow)), .peak_burst(burst(256)));
    add_feed(queue, 6, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(4, 400000);

    shadow_write(LVL_SUB, 2, rate(fast), 0, burst(256), 12'hFFF, 1);
    commit(LVL_SUB, 2);
    wait_commits(applied);
    open_window(queue, fast_window);
    wait_cycles(int'(fast_window) + 1);
    measured = real'(window_bytes) / real'(fast_window);
    $display("1 Gb/s window: %0d bytes in %0d cycles, first release %0d cycles after the commit",
             window_bytes, fast_window, window_first - window_start);
    figure("shadow_rate_1g", error_percent(measured, fast), "%", 0.5, 1'b0);

    shadow_write(LVL_SUB, 2, rate(slow), 0, burst(256), 12'hFFF, 1);
    commit(LVL_SUB, 2);
    wait_commits(applied);
    open_window(queue, slow_window);
    wait_cycles(int'(slow_window) + 1);
    measured = window_last > window_first ?
               real'(window_first_bytes) / real'(window_last - window_first) : 0.0;
    $display("10 Mb/s window: %0d bytes from %0d to %0d", window_first_bytes, window_first,
             window_last);
    figure("shadow_rate_10m", error_percent(measured, slow), "%", 0.5, 1'b0);
    feeding = 1'b0;
    quiet();
    check_path_buckets(queue);
  endtask

  // ==========================================================================
  // Commit of a shadow word with an uncorrectable error
  // ==========================================================================
  // Two flipped bits in the exponent of the stored peak rate (1 Gb/s) would
  // make it about 1,280 bytes per cycle. The commit must leave the active
  // entry alone, so the queue keeps its 1 Gb/s.
  task automatic flip_sub_shadow(int sub, int bit_index);
    dut.u_cfg.u_shadow.u_sub_ram.u_ram.g_flops.mem[sub][bit_index] =
        !dut.u_cfg.u_shadow.u_sub_ram.u_ram.g_flops.mem[sub][bit_index];
  endtask

  task automatic test_shadow_ecc_commit();
    int           queue = qid(2, NORMAL_CLASS);
    real          fast = gbps(1.0);
    int           applied;
    int           value;
    int           count;
    longint       fast_window = packets(200000);
    real          measured;
    logic [127:0] entry;
    start();
    set_port(2, PORT_RATE_MAX, 1 << 20);
    set_group(2, 2);
    set_sub(2, 2, .peak(rate(fast)), .peak_burst(burst(256)));
    add_feed(queue, 6, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(4, 400000);

    shadow_write(LVL_SUB, 2, rate(fast), 0, burst(256), 12'hFFF, 1);
    etm_model_fault_planted();
    etm_model_shadow_fault(LVL_SUB, 2);
    flip_sub_shadow(2, SHD_PRATE_LSB + 13);
    flip_sub_shadow(2, SHD_PRATE_LSB + 14);
    commit(LVL_SUB, 2);
    wait_commits(applied);
    rd(REG_SHD_STATUS, value);
    expect_true(value[SHD_ERROR_BIT], $sformatf("SHD_STATUS %08x: ERROR not set", value));
    rd(REG_SHD_ERROR, value);
    expect_true(value == ((LVL_SUB << SHD_LEVEL_LSB) | 2), $sformatf("SHD_ERROR %08x", value));
    if (ECC_TABLES > ECC_TBL_CFG_SHADOW) begin
      rd(REG_ECC_BASE + 8 * ECC_TBL_CFG_SHADOW + REG_ECC_COUNT, value);
      count = value[31:16];
    end else begin
      count = int'(dut.u_cfg.shd_ecc_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W]);
    end
    expect_true(count >= 1, "uncorrectable shadow word not counted");
    table_read(TBL_SUB_CFG, 2, entry);
    expect_true(entry[TE_PRATE_LSB+:16] == rate(fast),
                $sformatf("active peak rate %04x after the refused commit", entry[TE_PRATE_LSB+:16]));
    table_read(TBL_SUB_SHADOW, 2, entry);
    rd(REG_TBL_STATUS, value);
    expect_true(value[TBL_RESULT_W:1] == TBL_ECC_ERROR,
                $sformatf("TBL_STATUS %08x after a read of the bad shadow word", value));

    open_window(queue, fast_window);
    wait_cycles(int'(fast_window) + 1);
    measured = real'(window_bytes) / real'(fast_window);
    $display("1 Gb/s window after the refused commit: %0d bytes in %0d cycles", window_bytes,
             fast_window);
    figure("shadow_ecc_rate_1g", error_percent(measured, fast), "%", 0.5, 1'b0);

    // Rewritten and committed again, the node commits normally; ERROR stays
    // until SHD_STATUS is written
    shadow_write(LVL_SUB, 2, rate(fast), 0, burst(256), 12'hFFF, 1);
    commit(LVL_SUB, 2);
    wait_commits(applied);
    rd(REG_SHD_STATUS, value);
    expect_true(value[SHD_ERROR_BIT], "ERROR cleared by a later commit");
    wr(REG_SHD_STATUS, 0);
    rd(REG_SHD_STATUS, value);
    expect_true(!value[SHD_ERROR_BIT], "ERROR not cleared by a write");
    feeding = 1'b0;
    quiet();
    check_path_buckets(queue);
  endtask

  task automatic run_shadow_test(string name);
    case (name)
      "shadow_full_traffic": test_shadow_full_traffic();
      "shadow_full_traffic_group": test_shadow_full_traffic_group();
      "shadow_full_traffic_committed": test_shadow_full_traffic_committed();
      "shadow_small_group_burst": test_shadow_small_group_burst();
      "shadow_long_pause": test_shadow_long_pause();
      "shadow_weights": test_shadow_weights();
      "shadow_rate_change": test_shadow_rate_change();
      "shadow_ecc_commit": test_shadow_ecc_commit();
      default: run_closure_test(name);
    endcase
  endtask
