// ============================================================================
// tb_closure_tests.svh : admission order, the pool and the store, a small
// burst on a limited group, and the shadow RAMs' ECC registers
// ============================================================================

  // ==========================================================================
  // Common pieces
  // ==========================================================================
  localparam int REG_SHD_ECC_COUNT = 16'h0278;
  localparam int REG_SHD_ECC_ADDR = 16'h027C;

  // Reads one drop event and checks its reason and queue. The model checks
  // the whole word as well wherever no admission was left open.
  task automatic expect_event(int reason, int queue, string what);
    int value;
    rd(REG_EVENT, value);
    expect_true(value[31] && int'(value[19:16]) == reason && int'(value[15:0]) == queue,
                $sformatf("%s: event %08x, expected reason %0d on queue %0d", what, value, reason,
                          queue));
  endtask

  // Every enqueue sent and decided, with no release in flight
  task automatic settle_enqueues();
    wait_enqueued();
    wait_cycles(32);
  endtask

  function automatic string drop_counts();
    string text = "";
    for (int reason = 1; reason <= 11; reason++)
      if (etm_model_drops(reason) > 0)
        text = {text, $sformatf(" r%0d=%0d", reason, etm_model_drops(reason))};
    return text;
  endfunction

  // ==========================================================================
  // Reason 9 for a normal descriptor, ahead of the dynamic and subscriber
  // checks and behind the queue's static check
  // ==========================================================================
  // Decisions are stopped, so every occupancy is exact. POOL_SIZE 256 and
  // PRIO_RESERVE 64 give normal descriptors a limit of 192, where FREE is 64:
  // queue A holds 64 descriptors and so is at its dynamic limit as well, and
  // subscriber S is at its static maximum. In the order before the change
  // A's descriptor was dropped with QUEUE_DYNAMIC and S's with SUB_STATIC.
  task automatic test_adm_pool_normal();
    int pool = 256;
    int reserve = 64;
    int queue_a = qid(10, NORMAL_CLASS);
    int queue_s = qid(200, NORMAL_CLASS);
    int queue_t = qid(201, NORMAL_CLASS);
    int prio_queue = qid(7, 0);
    int fresh = qid(250, QUEUES_PER_SUBSCRIBER - 1);
    int spread = pool - reserve - 64 - 2 - 1;
    int value;
    start();
    wr(REG_POOL_SIZE, pool);
    wr(REG_PRIO_RESERVE, reserve);
    set_sub(7, .prio(1));
    set_sub(200, .static_max(2));
    set_queue(queue_t, .static_max(1));

    // USED to the normal limit: 64 on A, 2 on S, 1 on T, the rest one a queue
    for (int i = 0; i < 64; i++) enqueue(queue_a, 64 + i);
    enqueue(queue_s, 64);
    enqueue(queue_s, 65);
    enqueue(queue_t, 64);
    for (int i = 0; i < spread; i++) enqueue(qid(20 + i % 128, 2 + i / 128), 100);
    settle_enqueues();
    expect_true(etm_model_drops(9) == 0 && etm_model_used(now()) == pool - reserve,
                $sformatf("fill: USED %0d, drops%s", etm_model_used(now()), drop_counts()));

    // At the limit: FREE is 64, A holds 64 (dynamic limit), S is at its static
    // maximum, T at its static maximum. Priority still goes in.
    enqueue(queue_a, 64);
    enqueue(fresh, 64);
    enqueue(queue_s, 64);
    enqueue(queue_t, 64);
    enqueue(queue_a, 64, 1);
    enqueue(prio_queue, 64);
    enqueue(fresh, 64, 2);
    settle_enqueues();
    expect_event(9, queue_a, "normal at the pool limit and at its dynamic limit");
    expect_event(9, fresh, "normal at the pool limit");
    expect_event(9, queue_s, "normal at the pool limit and its subscriber's static maximum");
    expect_event(6, queue_t, "normal at the pool limit and its queue's static maximum");
    expect_event(9, queue_a, "yellow normal at the pool limit");
    expect_event(9, fresh, "red normal at the pool limit");
    rd(REG_EVENT, value);
    expect_true(value == 0, $sformatf("event %08x left after the six drops", value));
    expect_true(etm_model_admitted(ADM_PRIORITY) == 1, "the priority descriptor was not admitted");

    // With the pool passed, the dynamic check still drops: POOL_SIZE 300 sets
    // the normal limit to 236 and FREE to 107, and a green shift of 1 puts
    // A's dynamic limit at 53
    wr(REG_POOL_SIZE, 300);
    wr(REG_DYN_SHIFT, 32'h211);
    enqueue(queue_a, 64);
    enqueue(fresh, 64);
    settle_enqueues();
    expect_event(7, queue_a, "normal below the pool limit at its dynamic limit");
    rd(REG_EVENT, value);
    expect_true(value == 0, $sformatf("event %08x after a descriptor below both limits", value));

    $display("FIGURE adm_pool_normal pool=%0d dynamic=%0d queue_static=%0d sub_static=%0d",
             etm_model_drops(9), etm_model_drops(7), etm_model_drops(6), etm_model_drops(8));
    expect_true(etm_model_drops(9) == 5 && etm_model_drops(7) == 1 && etm_model_drops(6) == 1 &&
                etm_model_drops(8) == 0,
                $sformatf("drop counts%s", drop_counts()));

    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_enable(1'b1);
    quiet();
    rd(REG_STATUS, value);
    check_path_buckets(queue_a);
  endtask

  // ==========================================================================
  // Reason 9 for a priority descriptor
  // ==========================================================================
  // POOL_SIZE 256, PRIO_RESERVE 64: normal descriptors fill 192, priority
  // ones take the reserve on distinct queues (so FREE stays above their
  // occupancy), then a full pool drops priority descriptors with POOL,
  // where the order before the change gave QUEUE_DYNAMIC because FREE is 0.
  task automatic test_adm_pool_prio();
    int pool = 256;
    int reserve = 64;
    int queue_x = qid(0, 0);
    int sub_limited = 70;
    int normal_fresh = qid(255, NORMAL_CLASS);
    int value;
    int reserve_before;
    start();
    wr(REG_POOL_SIZE, pool);
    wr(REG_PRIO_RESERVE, reserve);
    for (int s = 0; s < 80; s++)
      if (s == sub_limited) set_sub(s, .prio(1), .static_max(0));
      else set_sub(s, .prio(1));

    // Normal descriptors to the normal limit
    for (int i = 0; i < pool - reserve; i++) enqueue(qid(100 + i % 150, 1 + i / 150), 64);
    settle_enqueues();
    enqueue(normal_fresh, 64);
    settle_enqueues();
    expect_event(9, normal_fresh, "normal at the pool limit");
    reserve_before = etm_model_admitted(ADM_RESERVE);

    // The reserve: 3 on X, 57 on distinct queues (FREE 4), one more on X
    // (3 < 4), then X at its dynamic limit (4 >= 3)
    for (int i = 0; i < 3; i++) enqueue(queue_x, 64);
    for (int s = 1; s <= 57; s++) enqueue(qid(s, 0), 64);
    enqueue(queue_x, 64);
    enqueue(queue_x, 64);
    settle_enqueues();
    expect_event(7, queue_x, "priority in the reserve at its dynamic limit");

    // Three more fill the pool, FREE is 0: every priority drop is POOL
    for (int s = 58; s <= 60; s++) enqueue(qid(s, 0), 64);
    enqueue(qid(61, 0), 64);
    enqueue(queue_x, 64);
    enqueue(normal_fresh, 64);
    enqueue(qid(sub_limited, 0), 64);
    enqueue(qid(62, 0), 64, 1);
    settle_enqueues();
    expect_event(9, qid(61, 0), "priority on an empty queue with the pool full");
    expect_event(9, queue_x, "priority at its dynamic limit with the pool full");
    expect_event(9, normal_fresh, "normal with the pool full");
    expect_event(9, qid(sub_limited, 0), "priority at its subscriber's maximum with the pool full");
    expect_event(9, qid(62, 0), "yellow priority with the pool full");
    rd(REG_EVENT, value);
    expect_true(value == 0, $sformatf("event %08x left", value));
    expect_true(etm_model_used(now()) == pool,
                $sformatf("USED %0d with the reserve taken", etm_model_used(now())));

    $display("FIGURE adm_pool_prio reserve_admitted=%0d priority_pool=%0d priority_dynamic=%0d normal_pool=%0d",
             etm_model_admitted(ADM_RESERVE) - reserve_before, etm_model_drops_priority(9),
             etm_model_drops_priority(7), etm_model_drops(9) - etm_model_drops_priority(9));
    expect_true(etm_model_admitted(ADM_RESERVE) - reserve_before == reserve,
                $sformatf("%0d priority descriptors admitted into the reserve of %0d",
                          etm_model_admitted(ADM_RESERVE) - reserve_before, reserve));
    expect_true(etm_model_drops_priority(9) == 4 && etm_model_drops_priority(7) == 1,
                $sformatf("priority drops: pool %0d, dynamic %0d", etm_model_drops_priority(9),
                          etm_model_drops_priority(7)));

    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_enable(1'b1);
    quiet();
    rd(REG_STATUS, value);
    check_path_buckets(queue_x);
  endtask

  // ==========================================================================
  // Reason 10: a full store under a pool above it
  // ==========================================================================
  // POOL_SIZE is the number of descriptors plus 100, so a full store leaves
  // FREE at 100 and USED below both pool limits. Descriptors that pass every
  // earlier check are dropped with NO_DESCRIPTOR, a queue at its dynamic
  // limit with QUEUE_DYNAMIC and a subscriber at its maximum with SUB_STATIC.
  // With POOL_SIZE back at the store, the full store drops with POOL. The
  // store is then drained and filled again to the last descriptor, so every
  // descriptor is back on the free list.
  task automatic fill_store(int count);
    int queues[$];
    for (int s = 8; s < NUM_SUBSCRIBERS; s++)
      for (int c = 1; c < QUEUES_PER_SUBSCRIBER; c++) queues.push_back(qid(s, c));
    for (int i = 0; i < count; i++) begin
      enqueue(queues[i % queues.size()], 64 + i % 64);
      if (enq_fifo.size() > 64) wait_cycles(64);
    end
  endtask

  task automatic test_adm_no_descriptor();
    int deep = qid(3, NORMAL_CLASS);
    int limited = qid(4, NORMAL_CLASS);
    int prio_queue = qid(5, 0);
    int fresh = qid(6, NORMAL_CLASS);
    int value;
    int drops_before;
    start();
    wr(REG_POOL_SIZE, NUM_DESCRIPTORS + 100);
    wr(REG_PRIO_RESERVE, 64);
    set_sub(4, .static_max(4));
    set_sub(5, .prio(1));

    for (int i = 0; i < 150; i++) enqueue(deep, 64);
    for (int i = 0; i < 4; i++) enqueue(limited, 64);
    fill_store(NUM_DESCRIPTORS - 154);
    wait_enqueued(4 * NUM_DESCRIPTORS + 10000);
    wait_cycles(32);
    expect_true(etm_model_drops(7) + etm_model_drops(9) + etm_model_drops(10) == 0 &&
                etm_model_used(now()) == NUM_DESCRIPTORS,
                $sformatf("fill: USED %0d, drops%s", etm_model_used(now()), drop_counts()));

    enqueue(fresh, 64);
    enqueue(prio_queue, 64);
    enqueue(deep, 64);
    enqueue(qid(4, 2), 64);
    enqueue(fresh, 64, 1);
    settle_enqueues();
    expect_event(10, fresh, "normal with the store full under a larger pool");
    expect_event(10, prio_queue, "priority with the store full under a larger pool");
    expect_event(7, deep, "queue at its dynamic limit with the store full");
    expect_event(8, qid(4, 2), "subscriber at its maximum with the store full");
    expect_event(10, fresh, "yellow normal with the store full");

    wr(REG_POOL_SIZE, NUM_DESCRIPTORS);
    enqueue(fresh, 64);
    enqueue(prio_queue, 64);
    settle_enqueues();
    expect_event(9, fresh, "normal with the store full and the pool at the store");
    expect_event(9, prio_queue, "priority with the store full and the pool at the store");
    rd(REG_EVENT, value);
    expect_true(value == 0, $sformatf("event %08x left", value));
    $display("FIGURE adm_no_descriptor no_descriptor=%0d priority_no_descriptor=%0d dynamic=%0d sub_static=%0d pool=%0d",
             etm_model_drops(10), etm_model_drops_priority(10), etm_model_drops(7),
             etm_model_drops(8), etm_model_drops(9));
    expect_true(etm_model_drops(10) == 3 && etm_model_drops_priority(10) == 1 &&
                etm_model_drops(7) == 1 && etm_model_drops(8) == 1 && etm_model_drops(9) == 2,
                $sformatf("drop counts%s", drop_counts()));

    // Drain, then fill every descriptor again
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 20);
    set_enable(1'b1);
    quiet();
    rd(REG_STATUS, value);
    set_enable(1'b0);
    wr(REG_POOL_SIZE, NUM_DESCRIPTORS + 100);
    drops_before = etm_model_drops(10) + etm_model_drops(7) + etm_model_drops(9);
    fill_store(NUM_DESCRIPTORS);
    wait_enqueued(4 * NUM_DESCRIPTORS + 10000);
    wait_cycles(32);
    value = etm_model_used(now());
    $display("FIGURE adm_no_descriptor_refill used=%0d of %0d", value, NUM_DESCRIPTORS);
    expect_true(value == NUM_DESCRIPTORS &&
                etm_model_drops(10) + etm_model_drops(7) + etm_model_drops(9) == drops_before,
                $sformatf("refill after the drain: USED %0d, drops%s", value, drop_counts()));
    enqueue(fresh, 64);
    settle_enqueues();
    expect_event(10, fresh, "normal with the refilled store full");
    set_enable(1'b1);
    quiet();
    rd(REG_STATUS, value);
  endtask

  // ==========================================================================
  // Free-list exhaustion with priority traffic arriving
  // ==========================================================================
  // POOL_SIZE is the store and PRIO_RESERVE 256, so normal descriptors stop
  // at 3,840 of 4,096. The store is filled with normal descriptors while
  // decisions are stopped. Then, with decisions running on a slow port,
  // normal and priority descriptors arrive together: the priority ones are
  // served first, so the normal backlog stays and every normal arrival is
  // dropped with POOL, while priority arrivals keep being admitted into the
  // reserve. With the port paused the priority arrivals take the whole
  // store, the free list runs dry, and they are dropped with POOL too. The
  // port is then sped up while normal descriptors keep arriving: the store
  // drains, normal arrivals are admitted again, and after the drain every
  // descriptor is taken once more. The model decides every enqueue and every
  // scheduling decision.
  task automatic test_adm_exhaustion_prio();
    int reserve = 256;
    int normal_limit = NUM_DESCRIPTORS - reserve;
    int normal_queues[$];
    int prio_drops_before;
    int normal_admitted_before;
    int reserve_before;
    int normal_drops_before;
    int busy_reserve;
    int busy_normal_drops;
    int busy_normal_admitted;
    int full_prio_drops;
    int drain_normal_admitted;
    int full_used;
    int value;
    start();
    wr(REG_PRIO_RESERVE, reserve);
    wr(REG_DYN_SHIFT, 0);
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) set_sub(s, .prio(1));
    for (int s = 0; s < NUM_SUBSCRIBERS; s++)
      for (int c = 1; c < QUEUES_PER_SUBSCRIBER; c++) normal_queues.push_back(qid(s, c));

    // Normal descriptors to the limit and past it, decisions stopped
    for (int i = 0; i < normal_limit + 64; i++) begin
      enqueue(normal_queues[i % normal_queues.size()], 64);
      if (enq_fifo.size() > 64) wait_cycles(64);
    end
    wait_enqueued(4 * NUM_DESCRIPTORS + 10000);
    wait_cycles(32);
    expect_true(etm_model_used(now()) == normal_limit && etm_model_drops(9) == 64,
                $sformatf("fill: USED %0d, drops%s", etm_model_used(now()), drop_counts()));

    // Both classes arrive while a slow port drains the store, priority first:
    // 4 bytes a cycle is one 84-byte release in 21 cycles
    set_port(0, 16'h0400, 1024);
    prio_drops_before = etm_model_drops_priority(9);
    normal_drops_before = etm_model_drops(9) - prio_drops_before;
    normal_admitted_before = etm_model_admitted(ADM_NORMAL);
    reserve_before = etm_model_admitted(ADM_RESERVE);
    set_enable(1'b1);
    for (int i = 0; i < 900; i++) begin
      if (i % 3 == 0) enqueue(qid($urandom_range(NUM_SUBSCRIBERS - 1), 0), 64);
      else enqueue(normal_queues[$urandom_range(normal_queues.size() - 1)], 64);
      wait_cycles(4);
    end
    settle_enqueues();
    busy_reserve = etm_model_admitted(ADM_RESERVE) - reserve_before;
    busy_normal_drops = etm_model_drops(9) - etm_model_drops_priority(9) - normal_drops_before;
    busy_normal_admitted = etm_model_admitted(ADM_NORMAL) - normal_admitted_before;

    // The port paused: priority arrivals take the rest of the store
    port_pause[0] <= 1'b1;
    wait_cycles(64);
    for (int i = 0; i < reserve + 64; i++) enqueue(qid(i % NUM_SUBSCRIBERS, 0), 64);
    settle_enqueues();
    full_prio_drops = etm_model_drops_priority(9) - prio_drops_before;
    full_used = etm_model_used(now());
    expect_true(full_used == NUM_DESCRIPTORS || full_used < 0,
                $sformatf("USED %0d with the port paused under priority arrivals", full_used));

    // With no free descriptor left, every drop is POOL for both classes,
    // whatever the queue's dynamic limit (FREE is 0): the event FIFO is
    // emptied and then holds exactly these drops
    for (int i = 0; i < 40; i++) begin
      rd(REG_EVENT, value);
      if (value == 0) break;
    end
    wr(REG_EVENT_LOST, 0);
    for (int i = 0; i < 12; i++)
      if (i % 3 == 2) enqueue(normal_queues[i], 64);
      else enqueue(qid(i, 0), 64, i % 2);
    settle_enqueues();
    for (int i = 0; i < 12; i++)
      expect_event(9, i % 3 == 2 ? normal_queues[i] : qid(i, 0),
                   i % 3 == 2 ? "normal with the store full" : "priority with the store full");
    rd(REG_EVENT, value);
    expect_true(value == 0, $sformatf("event %08x left with the store full", value));

    // The store drains on a fast port while normal descriptors keep arriving
    normal_admitted_before = etm_model_admitted(ADM_NORMAL);
    set_port(0, PORT_RATE_MAX, 1 << 20);
    port_pause[0] <= 1'b0;
    for (int i = 0; i < 1200; i++) begin
      enqueue(normal_queues[$urandom_range(normal_queues.size() - 1)], 64);
      wait_cycles(8);
    end
    settle_enqueues();
    drain_normal_admitted = etm_model_admitted(ADM_NORMAL) - normal_admitted_before;
    quiet();
    rd(REG_STATUS, value);

    $display("FIGURE adm_exhaustion_busy reserve_admitted=%0d normal_pool_drops=%0d normal_admitted=%0d",
             busy_reserve, busy_normal_drops, busy_normal_admitted);
    $display("FIGURE adm_exhaustion_full priority_pool_drops=%0d used=%0d", full_prio_drops,
             full_used);
    $display("FIGURE adm_exhaustion_drain normal_admitted=%0d of 1200", drain_normal_admitted);
    expect_true(busy_reserve > 100,
                $sformatf("only %0d priority descriptors admitted into the reserve", busy_reserve));
    expect_true(busy_normal_drops > 400 && busy_normal_admitted < busy_normal_drops / 4,
                $sformatf("normal arrivals at the limit: %0d dropped, %0d admitted",
                          busy_normal_drops, busy_normal_admitted));
    expect_true(full_prio_drops > 0, "no priority descriptor dropped with the store full");
    expect_true(drain_normal_admitted > 900,
                $sformatf("only %0d of 1200 normal arrivals admitted as the store drained",
                          drain_normal_admitted));

    // The free list has recovered: every descriptor is taken once more,
    // normal ones to the limit and priority ones into the reserve
    set_enable(1'b0);
    normal_drops_before = etm_model_drops(9);
    for (int i = 0; i < normal_limit; i++) begin
      enqueue(normal_queues[i % normal_queues.size()], 64);
      if (enq_fifo.size() > 64) wait_cycles(64);
    end
    for (int s = 0; s < reserve; s++) enqueue(qid(s % NUM_SUBSCRIBERS, 0), 64);
    wait_enqueued(4 * NUM_DESCRIPTORS + 10000);
    wait_cycles(32);
    value = etm_model_used(now());
    $display("FIGURE adm_exhaustion_refill used=%0d of %0d", value, NUM_DESCRIPTORS);
    expect_true(value == NUM_DESCRIPTORS && etm_model_drops(9) == normal_drops_before,
                $sformatf("refill after the drain: USED %0d, drops%s", value, drop_counts()));
    set_enable(1'b1);
    quiet();
    rd(REG_STATUS, value);
    check_path_buckets(qid(0, 0));
  endtask

  // ==========================================================================
  // Small burst on a limited group
  // ==========================================================================
  // Sixteen subscribers of group 0 are backlogged with 64-byte packets on a
  // port at its highest rate. The group has a peak burst of 16,384 bytes,
  // below the 18,000 or so that consecutive picks need, and its peak rate is
  // set first to 60 Gb/s and then to 80 Gb/s, above the 67 Gb/s that every
  // other slot carries. Each rate is measured over a window after the burst
  // has been spent, against the rate of its code.
  longint group_window_bytes = 0;
  bit     group_window_open = 1'b0;

  always @(posedge clk)
    if (group_window_open && deq_tvalid && deq_tready)
      group_window_bytes += etm_model_last_debit();

  task automatic group_rate_window(string name, real gbps_set, int warm, int window,
                                  output real error);
    int     code = rate(gbps(gbps_set));
    real    target = etm_model_rate_value(code);
    real    measured;
    longint start_cycle;
    set_group(0, 0, code, 0, burst(16384), 12'hFFF, 1);
    wait_cycles(warm);
    group_window_bytes = 0;
    start_cycle = now();
    group_window_open = 1'b1;
    wait_cycles(window);
    group_window_open = 1'b0;
    measured = real'(group_window_bytes) / real'(now() - start_cycle);
    error = error_percent(measured, target);
    $display("%s: %0d bytes in %0d cycles, %0.4f bytes/cycle against %0.4f (%0.2f Gb/s)", name,
             group_window_bytes, now() - start_cycle, measured, target,
             target * 8.0 * 400.0e6 / 1.0e9);
  endtask

  // At 60 Gb/s the burst drains only at the difference between every other
  // slot (21 bytes a cycle) and the rate (18.75), so the window starts
  // 10,000 cycles after the write, when the 16,384 bytes are spent.
  task automatic test_small_burst_limited_group();
    int  window = packets(10000);
    real error_60;
    real error_80;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20);
    for (int s = 0; s < 16; s++) add_feed(qid(s, NORMAL_CLASS), 12, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(500);
    group_rate_window("60 Gb/s", 60.0, 10000, window, error_60);
    figure("small_burst_group_rate_60g", error_60, "%", 0.5, 1'b0);
    group_rate_window("80 Gb/s", 80.0, 2000, window, error_80);
    figure("small_burst_group_rate_80g", error_80, "%", 0.5, 1'b0);
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 16; s += 5) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  // ==========================================================================
  // Shadow RAMs' ECC status through the registers
  // ==========================================================================
  // Bits are flipped in the stored shadow words of the three levels. The
  // expected counts and captured address come from the planted errors: one
  // corrected error for each single flip, found once by the scrubber and
  // written back, the first one captured with its level; an uncorrectable
  // word found by every scrub pass and by a read of its entry, captured in
  // place of a corrected one and never replaced by one.
  localparam int SHADOW_CODE_W = SHD_W + 8;

  task automatic flip_shadow(int level, int index, int bit_index);
    case (level)
      0: dut.u_cfg.u_shadow.u_queue_ram.u_ram.g_flops.mem[index][bit_index] ^= 1'b1;
      1: dut.u_cfg.u_shadow.u_sub_ram.u_ram.g_flops.mem[index][bit_index] ^= 1'b1;
      default: dut.u_cfg.u_shadow.u_group_ram.u_ram.g_flops.mem[index][bit_index] ^= 1'b1;
    endcase
  endtask

  function automatic bit [127:0] shadow_word(int level, int index);
    case (level)
      0: return 128'(dut.u_cfg.u_shadow.u_queue_ram.u_ram.g_flops.mem[index]);
      1: return 128'(dut.u_cfg.u_shadow.u_sub_ram.u_ram.g_flops.mem[index]);
      default: return 128'(dut.u_cfg.u_shadow.u_group_ram.u_ram.g_flops.mem[index]);
    endcase
  endfunction

  function automatic int shadow_addr(int level, int index);
    return (level << 28) | index;
  endfunction

  task automatic plant_shadow(int level, int index, int flips);
    flip_shadow(level, index, $urandom_range(0, SHD_W - 1));
    if (flips == 2) flip_shadow(level, index, SHD_W + $urandom_range(0, 4));
    etm_model_ecc_plant(ECC_TBL_CFG_SHADOW, shadow_addr(level, index), flips);
    if (flips == 2) etm_model_shadow_fault(level, index);
  endtask

  // Longer than a scrub pass of the largest shadow RAM, the queue level's,
  // which reads a word in every cycle without a table access
  task automatic shadow_pass();
    wait_cycles(2 * NUM_QUEUES + 200);
    etm_model_ecc_settled(ECC_TBL_CFG_SHADOW);
  endtask

  // Finds of an uncorrectable group word since its plant: one in every pass
  // of the group RAM, NUM_GROUPS cycles while idle, a few more cycles with
  // the table accesses of the test, plus the reads of its entry
  longint bad_since = 0;

  function automatic int bad_finds_max(int reads);
    return int'((now() + 32 - bad_since) / NUM_GROUPS) + 1 + reads;
  endfunction

  function automatic int bad_finds_min(int reads);
    int passes = int'((now() - bad_since) / (NUM_GROUPS + 64)) - 1;
    return (passes > 1 ? passes : 1) + reads;
  endfunction

  task automatic expect_shadow_ecc(int corrected, int uncorr_min, int uncorr_max, int addr_word,
                                   string what);
    int count;
    int addr;
    rd(REG_SHD_ECC_COUNT, count);
    rd(REG_SHD_ECC_ADDR, addr);
    $display("FIGURE shadow_ecc_registers %s count=%08x addr=%08x", what, count, addr);
    expect_true(int'(count[15:0]) == corrected &&
                int'(count[31:16]) >= uncorr_min && int'(count[31:16]) <= uncorr_max,
                $sformatf("%s: SHD_ECC_COUNT %08x, expected %0d corrected and %0d to %0d uncorrectable",
                          what, count, corrected, uncorr_min, uncorr_max));
    expect_true(addr == addr_word,
                $sformatf("%s: SHD_ECC_ADDR %08x, expected %08x", what, addr, addr_word));
  endtask

  task automatic test_shadow_ecc_registers();
    int           queue = qid(2, NORMAL_CLASS);
    int           sub_index = 5;
    int           queue_index = NUM_QUEUES - 3;
    int           group_index = NUM_GROUPS - 7;
    int           bad_group = 9;
    int           resp;
    int           value;
    logic [127:0] entry;
    start();
    set_port(2, PORT_RATE_MAX, 1 << 20);
    set_group(2, 2);
    set_sub(2, 2, .peak(rate(gbps(1.0))), .peak_burst(burst(256)));
    add_feed(queue, 6, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    for (int level = 0; level < 3; level++)
      shadow_write(level, level == 0 ? queue_index : level == 1 ? sub_index : group_index,
                   rate(gbps(2.0)), 0, burst(4096), 12'hFFF, 3);
    shadow_write(LVL_GROUP, bad_group, rate(gbps(3.0)), 0, burst(8192), 12'hFFF, 2);

    // Nothing planted: both registers read 0
    expect_shadow_ecc(0, 0, 0, 0, "clean");

    // A single flip in a subscriber word: counted once, captured, corrected
    plant_shadow(LVL_SUB, sub_index, 1);
    shadow_pass();
    expect_shadow_ecc(1, 0, 0, 32'h8000_0000 | shadow_addr(LVL_SUB, sub_index), "subscriber single");
    expect_true(ecc_ref_clean(shadow_word(LVL_SUB, sub_index), SHD_W),
                "subscriber shadow word not written back");
    rd(REG_INT_STATUS, value);
    expect_true(value[INT_ECC_CORR] && !value[INT_ECC_UNCORR],
                $sformatf("INT_STATUS %08x after a corrected shadow error", value));
    wr(REG_INT_STATUS, 1 << INT_ECC_CORR);

    // Queue and group words: counted, the first capture stays
    plant_shadow(LVL_QUEUE, queue_index, 1);
    plant_shadow(LVL_GROUP, group_index, 1);
    shadow_pass();
    expect_shadow_ecc(3, 0, 0, 32'h8000_0000 | shadow_addr(LVL_SUB, sub_index), "three singles");
    expect_true(ecc_ref_clean(shadow_word(LVL_QUEUE, queue_index), SHD_W) &&
                ecc_ref_clean(shadow_word(LVL_GROUP, group_index), SHD_W),
                "queue or group shadow word not written back");
    table_read(TBL_QUEUE_SHADOW, queue_index, entry);
    table_read(TBL_GROUP_SHADOW, group_index, entry);

    // A write of SHD_ECC_ADDR is refused, a write of SHD_ECC_COUNT clears
    reg_write(REG_SHD_ECC_ADDR, 0, 4'hF, resp);
    expect_true(resp == 2, "write of SHD_ECC_ADDR not refused");
    wr(REG_SHD_ECC_COUNT, 32'h1234);
    expect_shadow_ecc(0, 0, 0, 0, "cleared");

    // An uncorrectable group word: found by every pass, captured with bit 30
    bad_since = now();
    plant_shadow(LVL_GROUP, bad_group, 2);
    shadow_pass();
    expect_shadow_ecc(0, bad_finds_min(0), bad_finds_max(0),
                      32'hC000_0000 | shadow_addr(LVL_GROUP, bad_group), "group double");
    rd(REG_INT_STATUS, value);
    expect_true(value[INT_ECC_UNCORR], $sformatf("INT_STATUS %08x after an uncorrectable shadow error", value));

    // A corrected error afterwards is counted and does not replace it
    plant_shadow(LVL_QUEUE, queue_index, 1);
    shadow_pass();
    expect_shadow_ecc(1, bad_finds_min(0), bad_finds_max(0),
                      32'hC000_0000 | shadow_addr(LVL_GROUP, bad_group), "single after the double");

    // A read of the bad entry reports it and counts it again; a shadow
    // write repairs it, and after a clear nothing is found any more
    table_read(TBL_GROUP_SHADOW, bad_group, entry);
    rd(REG_TBL_STATUS, value);
    expect_true(value[TBL_RESULT_W:1] == TBL_ECC_ERROR,
                $sformatf("TBL_STATUS %08x after a read of the bad shadow word", value));
    expect_shadow_ecc(1, bad_finds_min(1), bad_finds_max(1),
                      32'hC000_0000 | shadow_addr(LVL_GROUP, bad_group), "after the read");
    shadow_write(LVL_GROUP, bad_group, rate(gbps(3.0)), 0, burst(8192), 12'hFFF, 2);
    wr(REG_SHD_ECC_COUNT, 0);
    shadow_pass();
    expect_shadow_ecc(0, 0, 0, 0, "repaired");
    expect_true(ecc_ref_clean(shadow_word(LVL_GROUP, bad_group), SHD_W),
                "group shadow word not clean after its write");
    commit(LVL_GROUP, bad_group);
    wait_commits(value);
    rd(REG_SHD_STATUS, value);
    expect_true(!value[SHD_ERROR_BIT], $sformatf("SHD_STATUS %08x after the repaired commit", value));
    table_read(TBL_GROUP_CFG, bad_group, entry);
    expect_true(entry[TE_PRATE_LSB+:16] == rate(gbps(3.0)),
                $sformatf("group peak rate %04x after the commit", entry[TE_PRATE_LSB+:16]));
    feeding = 1'b0;
    quiet();
    check_path_buckets(queue);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_closure_test(string name);
    case (name)
      "adm_pool_normal": test_adm_pool_normal();
      "adm_pool_prio": test_adm_pool_prio();
      "adm_no_descriptor": test_adm_no_descriptor();
      "adm_exhaustion_prio": test_adm_exhaustion_prio();
      "small_burst_limited_group": test_small_burst_limited_group();
      "shadow_ecc_registers": test_shadow_ecc_registers();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
