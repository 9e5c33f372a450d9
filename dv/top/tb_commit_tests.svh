// ============================================================================
// tb_commit_tests.svh : committed turns and headroom after rate writes
// ============================================================================

  // ==========================================================================
  // Committed turns of siblings
  // ==========================================================================
  // Every committed node holds tokens from reset on and is written before
  // CTRL.ENABLE, so the scheduler can learn them from the write alone. Each
  // queue holds one packet length, so one packet a turn gives each of n
  // nodes 1,000/n of any 1,000 releases within one turn. The tolerance of
  // 10% of 1,000/n (14 releases at n = 7) leaves room for a turn lost at a
  // list re-entry, while a starved node gets none at all. PORT_QUANTUM is
  // above the length, so no queue spends a decision on its deficit.
  //
  // So that no group learns its committed tokens from an early release of
  // its own, the other groups get their backlog only after the first
  // group's releases have begun. Each group has two subscribers, and the
  // first group's are 64 deep, so that its lists never empty while the
  // feeder fills the others.
  function automatic longint node_releases(int node, int nodes, bit groups);
    longint count = 0;
    for (int k = 0; k < (groups ? 2 : 1); k++) begin
      int queue = qid(node + k * nodes, NORMAL_CLASS);
      if (release_count.exists(queue)) count += release_count[queue];
    end
    return count;
  endfunction

  task automatic committed_starve(string name, int nodes, bit groups, int committed);
    int     length = $urandom_range(64, 4063);
    int     window = packets(1000);
    longint counted[int];
    real    share = real'(window) / real'(nodes);
    real    worst = 0.0;
    start();
    set_port(0, 16'h2000, 16384, 20, 4096);
    for (int i = 0; i < nodes; i++) begin
      if (groups) begin
        set_group(i, 0, .committed(committed));
        set_sub(i, i);
        set_sub(i + nodes, i);
      end else begin
        set_sub(i, 0, .committed(committed));
      end
    end
    for (int s = 0; s < (groups ? 2 * nodes : nodes); s++) begin
      if (groups && s % nodes != 0) continue;
      for (int k = 0; k < (groups ? 64 : 16); k++) enqueue(qid(s, NORMAL_CLASS), length);
      add_feed(qid(s, NORMAL_CLASS), groups ? 64 : 16, length, length);
    end
    wait_enqueued();
    set_enable(1'b1);
    feeding = 1'b1;
    if (groups) begin
      wait_releases(50);
      for (int s = 0; s < 2 * nodes; s++)
        if (s % nodes != 0) add_feed(qid(s, NORMAL_CLASS), 16, length, length);
    end

    wait_releases(window, 2000000);
    for (int i = 0; i < nodes; i++) counted[i] = node_releases(i, nodes, groups);
    wait_releases(2 * window, 2000000);
    for (int i = 0; i < nodes; i++) begin
      longint got = node_releases(i, nodes, groups) - counted[i];
      real error = error_percent(real'(got), share);
      $display("%s %0d: %0d of the last %0d releases, %0d bytes each", groups ? "group" : "subscriber",
               i, got, window, length);
      if (error > worst) worst = error;
    end
    figure(name, worst, "%", 10.0, 1'b0);
    feeding = 1'b0;
    quiet();
    for (int i = 0; i < nodes; i++) check_path_buckets(qid(i, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Committed rate raised under load
  // ==========================================================================
  // Subscriber 1 holds a committed rate of 10 Gb/s less c with the largest
  // burst, so the committed list of group 0 is never empty. Subscriber 0 has
  // no committed rate until it is given c, and the two committed rates then
  // fill the port. Its rate is measured from its eighth release after the
  // write, past its 4,096-byte burst, over 400,000 cycles (about 0.4% per
  // packet at 2.5 Gb/s).
  task automatic committed_raise(bit shadow);
    int     starved = qid(0, NORMAL_CLASS);
    int     other = qid(1, NORMAL_CLASS);
    real    target = gbps(shadow ? 5.0 : 2.5);
    int     applied;
    longint earlier;
    longint written;
    start();
    set_port(0, 16'h0320, 16384, 20);
    set_sub(1, 0, .committed(rate(gbps(10.0) - target)));
    add_feed(starved, 12, 1000, 1500);
    add_feed(other, 12, 64, 1000);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_cycles(8000);
    earlier = release_count.exists(starved) ? release_count[starved] : 0;
    $display("subscriber 0 before the write: %0d releases", earlier);

    if (shadow) begin
      shadow_write(LVL_SUB, 0, 16'hFFFF, rate(target), 12'hFFF, burst(4096), 1);
      commit(LVL_SUB, 0);
      wait_commits(applied);
    end else begin
      set_sub(0, 0, .committed(rate(target)), .committed_burst(burst(4096)));
    end
    written = release_bytes.exists(starved) ? release_bytes[starved] : 0;
    warmup_queue[starved] = int'(earlier) + 8;
    wait_cycles(80000);
    $display("subscriber 0: %0d bytes in the 80,000 cycles after the write",
             (release_bytes.exists(starved) ? release_bytes[starved] : 0) - written);
    wait_cycles(packets(400000) - 80000);
    figure(shadow ? "committed_raise_shadow" : "committed_raise_direct",
           error_percent(measured_rate(starved), target), "%", 2.0, 1'b0);
    feeding = 1'b0;
    quiet();
    check_path_buckets(starved);
    check_path_buckets(other);
  endtask

  // ==========================================================================
  // Peak rate and burst lowered under traffic
  // ==========================================================================
  // Group 1 on port 0 has three subscribers whose queues are topped up to
  // five descriptors now and then. Each step writes the old shaping of one
  // node, lets traffic run, and lowers the node's peak rate and burst, once
  // while its queues are busy and once after they have drained, so that the
  // latest release may have returned the top headroom of an unlimited rate.
  // The model checks every pick recorded after the write against the peak
  // bucket less the debits in flight.
  bit lower_topping = 1'b0;

  task automatic lower_topper();
    fork
      forever begin
        wait_cycles($urandom_range(100, 600));
        if (lower_topping) begin
          for (int s = 0; s < 3; s++) begin
            int queue = qid(s, NORMAL_CLASS);
            if (!backlog.exists(queue)) backlog[queue] = 0;
            while (backlog[queue] < 5) enqueue(queue, $urandom_range(64, 1500));
          end
        end
      end
    join_none
  endtask

  task automatic lower_shaping(bit shadow, int level, int index, int peak, int peak_burst);
    int applied;
    if (shadow) begin
      shadow_write(level, index, peak, 0, peak_burst, 12'hFFF, 1);
      commit(level, index);
      wait_commits(applied);
    end else begin
      case (level)
        LVL_QUEUE: set_queue(index, peak, 0, peak_burst);
        LVL_SUB: set_sub(index, 1, .peak(peak), .peak_burst(peak_burst));
        default: set_group(index, 0, peak, 0, peak_burst);
      endcase
    end
  endtask

  task automatic lower_step(bit shadow, int level, int index, int old_peak, int old_burst,
                            int new_peak, int new_burst, bit idle);
    int waited = 0;
    lower_shaping(1'b0, level, index, old_peak, old_burst);
    lower_topping = 1'b1;
    wait_cycles($urandom_range(3000, 5000));
    if (idle) begin
      lower_topping = 1'b0;
      while (etm_model_outstanding(now()) > 0 && waited < 200000) begin
        wait_cycles(16);
        waited += 16;
      end
      wait_cycles($urandom_range(20));
    end
    lower_shaping(shadow, level, index, new_peak, new_burst);
    lower_topping = 1'b1;
    wait_cycles($urandom_range(6000, 8000));
  endtask

  task automatic peak_lower(bit shadow);
    int     unlimited = 16'hFFFF;
    int     levels[3] = '{LVL_GROUP, LVL_SUB, LVL_QUEUE};
    int     nodes[3] = '{1, 0, qid(1, NORMAL_CLASS)};
    longint lowest = longint'(1) << 40;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20, 20);
    set_group(1, 0);
    for (int s = 0; s < 3; s++) set_sub(s, 1);
    set_enable(1'b1);
    lower_topper();

    for (int pass = 0; pass < 2; pass++) begin
      bit idle = pass == 1;
      lower_step(shadow, LVL_GROUP, 1, unlimited, 12'hFFF, rate(9.8), burst(722), idle);
      lower_step(shadow, LVL_GROUP, 1, rate(40.0), burst(49152), rate(9.8), burst(722), idle);
      lower_shaping(1'b0, LVL_GROUP, 1, unlimited, 12'hFFF);
      lower_step(shadow, LVL_SUB, 0, unlimited, 12'hFFF, rate(5.0), burst(600), idle);
      lower_step(shadow, LVL_QUEUE, qid(1, NORMAL_CLASS), rate(20.0), burst(32768), rate(5.0),
                 burst(512), idle);
      lower_shaping(1'b0, LVL_SUB, 0, unlimited, 12'hFFF);
      lower_shaping(1'b0, LVL_QUEUE, qid(1, NORMAL_CLASS), unlimited, 12'hFFF);
    end
    lower_topping = 1'b0;

    for (int i = 0; i < 3; i++) begin
      longint margin = etm_model_stat(levels[i], nodes[i], STAT_WRITE_MARGIN);
      longint picks = etm_model_stat(levels[i], nodes[i], STAT_WRITE_PICKS);
      $display("level %0d node %0d: %0d picks checked after rate writes, lowest margin %0d bytes",
               levels[i], nodes[i], picks, margin);
      expect_true(picks > 0, $sformatf("no pick of level %0d node %0d checked after its writes",
                                       levels[i], nodes[i]));
      if (picks > 0 && margin < lowest) lowest = margin;
    end
    figure(shadow ? "peak_lower_shadow" : "peak_lower_direct", real'(lowest), "bytes", 0.0, 1'b1);
    quiet();
    for (int s = 0; s < 3; s++) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Peak bucket from a rate or burst write on
  // ==========================================================================
  // Each round gives the node its old shaping, lets it drain and refill,
  // then lowers its peak rate and burst close to a burst of arrivals on the
  // three subscribers of group 1. The arrivals start from 25 cycles before
  // to 5 cycles after the write's cycle K as the previous round of its kind
  // found it, so that the first picks fall around the cycles in which the
  // scheduler learns the write. One round in four writes first and lets the
  // arrivals follow a few hundred cycles later. The model holds every pick
  // of the written node to its peak bucket less its debits in flight,
  // except the decisions in flight when the write takes effect. Where the
  // node held a committed rate, the write sets it to zero and no later pick
  // may be served on committed tokens at that node.
  typedef struct {
    int level;
    int index;
    int old_peak;
    int old_burst;
    int new_peak;
    int new_burst;
    bit shadow;
    int committed;
  } clamp_step_t;

  int clamp_lead[2] = '{40, 20};

  // A written subscriber or queue gets its five first, so that it is picked
  // in consecutive slots
  task automatic clamp_arrivals(clamp_step_t step);
    int written = -1;
    if (step.level == LVL_SUB) written = qid(step.index, NORMAL_CLASS);
    if (step.level == LVL_QUEUE) written = step.index;
    if (written >= 0)
      for (int k = 0; k < 5; k++) enqueue(written, $urandom_range(64, 1500));
    for (int k = 0; k < 5; k++)
      for (int s = 0; s < 3; s++)
        if (qid(s, NORMAL_CLASS) != written)
          enqueue(qid(s, NORMAL_CLASS), $urandom_range(64, 1500));
  endtask

  task automatic clamp_settle(int limit);
    int waited = 0;
    while (etm_model_outstanding(now()) > 0 && waited < limit) begin
      wait_cycles(16);
      waited += 16;
    end
    expect_true(waited < limit, $sformatf("group 1 not drained within %0d cycles", limit));
  endtask

  // Old shaping with its committed rate, or the new one with none
  task automatic clamp_shaping(clamp_step_t step, bit old);
    int peak = old ? step.old_peak : step.new_peak;
    int peak_burst = old ? step.old_burst : step.new_burst;
    int committed = old ? step.committed : 0;
    case (step.level)
      LVL_QUEUE: set_queue(step.index, peak, committed, peak_burst);
      LVL_SUB: set_sub(step.index, 1, .peak(peak), .committed(committed), .peak_burst(peak_burst));
      default: set_group(step.index, 0, peak, committed, peak_burst);
    endcase
  endtask

  // Direct write, or the commit of a shadow entry written beforehand
  task automatic clamp_write(clamp_step_t step, output longint issued);
    int applied;
    issued = now();
    if (step.shadow) begin
      commit(step.level, step.index);
      wait_commits(applied);
    end else begin
      clamp_shaping(step, 1'b0);
    end
  endtask

  task automatic clamp_round(clamp_step_t step);
    longint issued = 0;
    longint applied;
    int     offset = clamp_lead[step.shadow] + $urandom_range(0, 30) - 25;
    clamp_shaping(step, 1'b1);
    wait_cycles($urandom_range(1300, 1800));
    if (step.shadow)
      shadow_write(step.level, step.index, step.new_peak, 0, step.new_burst, 12'hFFF, 1);
    if ($urandom_range(3) == 0) begin
      clamp_write(step, issued);
      wait_cycles($urandom_range(100, 400));
      clamp_arrivals(step);
    end else if (offset < 0) begin
      clamp_arrivals(step);
      wait_cycles(-offset);
      clamp_write(step, issued);
    end else begin
      fork
        clamp_write(step, issued);
        begin
          wait_cycles(offset);
          clamp_arrivals(step);
        end
      join
    end
    clamp_settle(40000);

    applied = etm_model_stat(step.level, step.index, STAT_CLAMP_K);
    if (applied > issued) clamp_lead[step.shadow] = int'(applied - issued);
  endtask

  task automatic peak_clamp(string name, clamp_step_t steps[$], int rounds);
    longint lowest = longint'(1) << 40;
    longint checked = 0;
    longint early = 0;
    longint zero = 0;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20, 20);
    set_group(1, 0);
    for (int s = 0; s < 3; s++) set_sub(s, 1);
    set_enable(1'b1);
    etm_model_set_write_check(3, 1);

    for (int round = 0; round < rounds; round++) clamp_round(steps[round % steps.size()]);
    lower_shaping(1'b0, LVL_GROUP, 1, 16'hFFFF, 12'hFFF);

    foreach (steps[i]) begin
      bit seen = 1'b0;
      for (int j = 0; j < i; j++)
        if (steps[j].level == steps[i].level && steps[j].index == steps[i].index) seen = 1'b1;
      if (!seen) begin
        longint margin = etm_model_stat(steps[i].level, steps[i].index, STAT_CLAMP_MARGIN);
        longint picks = etm_model_stat(steps[i].level, steps[i].index, STAT_CLAMP_PICKS);
        longint close = etm_model_stat(steps[i].level, steps[i].index, STAT_CLAMP_EARLY);
        longint exempt = etm_model_stat(steps[i].level, steps[i].index, STAT_CLAMP_EXEMPT);
        $display("level %0d node %0d: %0d picks checked from its writes on (%0d within 16 cycles,",
                 steps[i].level, steps[i].index, picks, close);
        $display("  %0d in flight and exempt), lowest margin %0d bytes", exempt, margin);
        checked += picks;
        early += close;
        zero += etm_model_stat(steps[i].level, steps[i].index, STAT_CLAMP_ZERO);
        if (picks > 0 && margin < lowest) lowest = margin;
      end
    end
    $display("clamps that lowered a value: %0d group returns, %0d group headroom returns,",
             etm_model_discipline(DISC_CLAMP_RETURN), etm_model_discipline(DISC_CLAMP_HEADROOM));
    $display("  %0d group wake-ups, %0d subscriber-level reads",
             etm_model_discipline(DISC_CLAMP_WAKE), etm_model_discipline(DISC_CLAMP_READ));
    foreach (steps[i])
      expect_true(etm_model_discipline(steps[i].level == LVL_GROUP ? DISC_CLAMP_RETURN :
                                       DISC_CLAMP_READ) > 0,
                  $sformatf("no clamp of level %0d lowered a value", steps[i].level));

    // A zero committed rate with an unlimited peak leaves only the committed check
    if (steps[0].committed != 0) begin
      $display("%0d picks checked for committed service after a zero committed rate", zero);
      expect_true(zero >= rounds, $sformatf("%0d picks checked in %0d rounds", zero, rounds));
    end else begin
      expect_true(checked >= rounds, $sformatf("%0d picks checked in %0d rounds", checked, rounds));
      expect_true(early > 0, "no pick checked within 16 cycles of a write");
      figure(name, real'(lowest), "bytes", 0.0, 1'b1);
    end
    quiet();
    for (int s = 0; s < 3; s++) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  task automatic run_peak_clamp(string name);
    int          unlimited = 16'hFFFF;
    int          queue = qid(1, NORMAL_CLASS);
    clamp_step_t steps[$];
    case (name)
      "peak_clamp_group_direct":
        steps.push_back('{LVL_GROUP, 1, unlimited, 12'hFFF, rate(9.8), burst(722), 1'b0, 0});
      "peak_clamp_group_shadow":
        steps.push_back('{LVL_GROUP, 1, unlimited, 12'hFFF, rate(9.8), burst(722), 1'b1, 0});
      "peak_clamp_sub_shadow":
        steps.push_back('{LVL_SUB, 0, unlimited, 12'hFFF, rate(5.0), burst(600), 1'b1, 0});
      "peak_clamp_queue_direct":
        steps.push_back('{LVL_QUEUE, queue, unlimited, 12'hFFF, rate(5.0), burst(512), 1'b0, 0});
      "peak_clamp_burst_lower": begin
        steps.push_back('{LVL_GROUP, 1, rate(40.0), burst(49152), rate(9.8), burst(722), 1'b0, 0});
        steps.push_back('{LVL_SUB, 0, rate(20.0), burst(32768), rate(5.0), burst(600), 1'b1, 0});
        steps.push_back('{LVL_QUEUE, queue, rate(20.0), burst(32768), rate(5.0), burst(512), 1'b0, 0});
        steps.push_back('{LVL_GROUP, 1, rate(40.0), burst(49152), rate(9.8), burst(722), 1'b1, 0});
        steps.push_back('{LVL_SUB, 0, rate(20.0), burst(32768), rate(5.0), burst(600), 1'b0, 0});
        steps.push_back('{LVL_QUEUE, queue, rate(20.0), burst(32768), rate(5.0), burst(512), 1'b1, 0});
      end
      "peak_clamp_committed_zero": begin
        steps.push_back('{LVL_GROUP, 1, unlimited, 12'hFFF, unlimited, 12'hFFF, 1'b0, rate(30.0)});
        steps.push_back('{LVL_SUB, 0, unlimited, 12'hFFF, unlimited, 12'hFFF, 1'b1, rate(30.0)});
        steps.push_back('{LVL_QUEUE, queue, unlimited, 12'hFFF, unlimited, 12'hFFF, 1'b0, rate(30.0)});
        steps.push_back('{LVL_GROUP, 1, unlimited, 12'hFFF, unlimited, 12'hFFF, 1'b1, rate(30.0)});
        steps.push_back('{LVL_SUB, 0, unlimited, 12'hFFF, unlimited, 12'hFFF, 1'b0, rate(30.0)});
        steps.push_back('{LVL_QUEUE, queue, unlimited, 12'hFFF, unlimited, 12'hFFF, 1'b1, rate(30.0)});
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
    peak_clamp(name, steps, packets(36));
  endtask

  task automatic run_commit_test(string name);
    case (name)
      "committed_starve_4subs": committed_starve(name, 4, 1'b0, 16'hFFFF);
      "committed_starve_7subs": committed_starve(name, 7, 1'b0, rate(48.0));
      "committed_starve_groups": committed_starve(name, 5, 1'b1, 16'hFFFF);
      "committed_raise_direct": committed_raise(1'b0);
      "committed_raise_shadow": committed_raise(1'b1);
      "peak_lower_direct": peak_lower(1'b0);
      "peak_lower_shadow": peak_lower(1'b1);
      "peak_clamp_group_direct", "peak_clamp_group_shadow", "peak_clamp_sub_shadow",
          "peak_clamp_queue_direct", "peak_clamp_burst_lower", "peak_clamp_committed_zero":
        run_peak_clamp(name);
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
