// ============================================================================
// tb_tests.svh : directed and random top-level tests
// ============================================================================

  // ==========================================================================
  // Common pieces
  // ==========================================================================
  localparam int NORMAL_CLASS = QUEUES_PER_SUBSCRIBER > 1 ? 1 : 0;
  localparam int PORT_RATE_MAX = 16'hFFFF;

  int packets_option;

  function automatic int qid(int sub, int class_index);
    return sub * QUEUES_PER_SUBSCRIBER + (class_index % QUEUES_PER_SUBSCRIBER);
  endfunction

  function automatic int rate(real bytes_per_cycle);
    return etm_model_rate_code(bytes_per_cycle);
  endfunction

  function automatic int burst(int bytes);
    return etm_model_burst_code(bytes);
  endfunction

  function automatic int packets(int fallback);
    return packets_option > 0 ? packets_option : fallback;
  endfunction

  // Rate of a queue from its warm-up mark to its last release, bytes per cycle
  function automatic real measured_rate(int queue);
    if (!mark_time.exists(queue) || release_last[queue] <= mark_time[queue]) return 0.0;
    return real'(release_bytes[queue] - mark_bytes[queue]) /
           real'(release_last[queue] - mark_time[queue]);
  endfunction

  // Releases per slot between two traced releases
  function automatic real slot_use(int first, int last);
    if (trace_times.size() <= last) return 0.0;
    return 2.0 * real'(last - first) / real'(trace_times[last] - trace_times[first]);
  endfunction

  function automatic real error_percent(real value, real target);
    real error = (value - target) / target * 100.0;
    return error < 0.0 ? -error : error;
  endfunction

  task automatic quiet(int cycles = 200);
    wait_drained();
    wait_cycles(cycles);
  endtask

  task automatic check_path_buckets(int queue);
    int sub = queue / QUEUES_PER_SUBSCRIBER;
    logic [127:0] entry;
    check_buckets(LVL_QUEUE, queue);
    check_buckets(LVL_SUB, sub);
    table_read(TBL_SUB_CFG, sub, entry);
    check_buckets(LVL_GROUP, int'(entry[TE_GROUP_LSB+:9]));
  endtask

  task automatic read_all_registers();
    int value;
    int addresses[$] = '{REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_MAX_LEN, REG_POOL_SIZE,
                         REG_PRIO_RESERVE, REG_DYN_SHIFT, REG_INT_STATUS, REG_INT_ENABLE,
                         REG_EVENT, REG_EVENT_LOST, REG_DROP_INVALID, REG_TIME, REG_TBL_CMD,
                         REG_TBL_INDEX, REG_TBL_STATUS, REG_TBL_DATA0, REG_TBL_DATA1,
                         REG_TBL_DATA2, REG_TBL_DATA3};
    foreach (addresses[i]) rd(addresses[i], value);
    for (int p = 0; p < 4; p++)
      for (int r = 0; r < 16; r += 4) rd(REG_PORT_BASE + 16 * p + r, value);
  endtask

  // Wait for a number of releases, with a limit
  task automatic wait_releases(longint count, int limit = 500000);
    int waited = 0;
    while (releases < count) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        expect_true(0, $sformatf("only %0d of %0d releases after %0d cycles", releases, count,
                                 limit));
        return;
      end
    end
  endtask

  // Send one probe and wait for it to leave
  task automatic probe(int queue, int length = 64);
    longint earlier = latency_count.exists(queue) ? latency_count[queue] : 0;
    int waited = 0;
    enqueue(queue, length);
    while (!latency_count.exists(queue) || latency_count[queue] == earlier) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        expect_true(0, $sformatf("probe on queue %0d never left", queue));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Smoke: reset values and one packet through
  // ==========================================================================
  task automatic test_smoke();
    logic [127:0] entry;
    int value;
    int queue = qid(0, NORMAL_CLASS);
    start();
    read_all_registers();
    table_read(TBL_QUEUE_CFG, queue, entry);
    table_read(TBL_SUB_CFG, 0, entry);
    table_read(TBL_GROUP_CFG, 0, entry);
    check_path_buckets(queue);
    set_enable(1'b1);
    enqueue(queue, 64);
    quiet();
    check_path_buckets(queue);
    expect_true(releases == 1, $sformatf("%0d releases for one packet", releases));
    rd(REG_STATUS, value);
  endtask

  // ==========================================================================
  // Registers and table commands
  // ==========================================================================
  task automatic test_registers();
    int resp;
    int value;
    logic [127:0] entry;
    int rw[$] = '{REG_MAX_LEN, REG_POOL_SIZE, REG_PRIO_RESERVE, REG_DYN_SHIFT, REG_INT_ENABLE,
                  REG_TBL_INDEX, REG_TBL_DATA0, REG_TBL_DATA1, REG_TBL_DATA2, REG_TBL_DATA3};
    int ro[$] = '{REG_ID, REG_BUILD, REG_STATUS, REG_EVENT, REG_TIME, REG_TBL_STATUS, REG_SHD_ERROR};
    int unmapped[$] = '{16'h0038, 16'h007C, 16'h008C, 16'h00AC, 16'h00FC, 16'h0140, 16'h1000,
                        16'hFFFC};
    start();
    read_all_registers();

    // Read-write registers with random strobes
    for (int round = 0; round < 4; round++) begin
      foreach (rw[i]) begin
        reg_write(rw[i], $urandom, round == 0 ? 4'hF : $urandom_range(15), resp);
        rd(rw[i], value);
      end
      for (int p = 0; p < 4; p++)
        for (int r = 0; r < 16; r += 4) begin
          reg_write(REG_PORT_BASE + 16 * p + r, $urandom, round == 0 ? 4'hF : $urandom_range(15),
                    resp);
          rd(REG_PORT_BASE + 16 * p + r, value);
        end
    end
    wr(REG_MAX_LEN, 9216);
    wr(REG_POOL_SIZE, NUM_DESCRIPTORS);
    wr(REG_PRIO_RESERVE, 0);
    wr(REG_DYN_SHIFT, 32'h210);
    wr(REG_INT_ENABLE, 0);
    for (int p = 0; p < 4; p++) set_port(p);

    // Quantum floor
    reg_write(REG_PORT_BASE + REG_PORT_QUANTUM, 255, 4'hF, resp);
    reg_write(REG_PORT_BASE + 16 + REG_PORT_QUANTUM, 0, 4'hF, resp);
    rd(REG_PORT_BASE + REG_PORT_QUANTUM, value);

    // Read-only and unmapped addresses
    foreach (ro[i]) begin
      reg_write(ro[i], $urandom, 4'hF, resp);
      rd(ro[i], value);
    end
    foreach (unmapped[i]) begin
      reg_write(unmapped[i], $urandom, 4'hF, resp);
      rd(unmapped[i], value);
    end

    // Write-to-clear counters and interrupt status
    wr(REG_EVENT_LOST, 1);
    wr(REG_DROP_INVALID, 0);
    rd(REG_INT_STATUS, value);
    wr(REG_INT_ENABLE, 32'h20);
    wait_cycles(4);
    expect_true(irq === 1'b1, "irq low with INIT_DONE pending and enabled");
    wr(REG_INT_STATUS, 32'h20);
    wait_cycles(4);
    expect_true(irq === 1'b0, "irq high after INT_STATUS was cleared");
    rd(REG_INT_STATUS, value);
    wr(REG_INT_ENABLE, 0);

    // Port mode changes
    reg_write(REG_CTRL, 2, 4'hF, resp);
    reg_write(REG_CTRL, 3, 4'hF, resp);
    reg_write(REG_CTRL, 1, 4'hF, resp);
    reg_write(REG_CTRL, 2, 4'hF, resp);
    reg_write(REG_CTRL, 0, 4'hF, resp);
    rd(REG_CTRL, value);

    // Table command errors
    table_read(6, 0, entry);
    table_read(7, 0, entry);
    table_read(8, 0, entry);
    table_read(9, 0, entry, 1'b1);
    table_read(15, 0, entry);
    table_write(TBL_SUB_STATS, 0, '1, resp);
    table_write(TBL_QUEUE_BUCKET, 0, '1, resp);
    table_read(TBL_QUEUE_CFG, NUM_QUEUES, entry);
    table_read(TBL_SUB_CFG, NUM_SUBSCRIBERS, entry);
    table_read(TBL_GROUP_CFG, NUM_GROUPS, entry);
    table_read(TBL_SUB_BUCKET, NUM_SUBSCRIBERS, entry);
    table_write(TBL_QUEUE_CFG, NUM_QUEUES, '0, resp);
    table_write(TBL_GROUP_CFG, 16'hFFFF, '0, resp);
    rd(REG_TBL_STATUS, value);

    // Random entries written and read back
    for (int i = 0; i < 24; i++) begin
      int table_id = i % 3;
      int limit = table_id == 0 ? NUM_QUEUES : (table_id == 1 ? NUM_SUBSCRIBERS : NUM_GROUPS);
      int index = $urandom_range(limit - 1);
      entry = {$urandom, $urandom, $urandom, $urandom};
      table_write(table_id, index, entry, resp);
      table_read(table_id, index, entry);
      check_buckets(table_id, index);
    end
  endtask

  // ==========================================================================
  // Admission: every drop reason, events, free return
  // ==========================================================================
  task automatic read_events(int count);
    int value;
    for (int i = 0; i < count; i++) rd(REG_EVENT, value);
  endtask

  // Free-return presentation cycle of each dropped handle
  bit     free_timing_on = 1'b0;
  int     free_timing_checked = 0;
  longint free_handshake[int];
  longint free_last_taken = -1;
  bit     free_prev_valid = 1'b0;
  bit     free_prev_taken = 1'b0;

  always @(posedge clk) begin
    longint t;
    longint due;
    int     handle;
    t = now();
    if (in_reset) begin
      free_handshake.delete();
      free_last_taken = -1;
      free_prev_valid = 1'b0;
      free_prev_taken = 1'b0;
    end else begin
      if (enq_tvalid && enq_tready) free_handshake[int'(enq_tdata[31:0])] = t;

      handle = int'(free_tdata);
      if (free_timing_on && free_tvalid && (!free_prev_valid || free_prev_taken) &&
          free_handshake.exists(handle)) begin
        due = free_handshake[handle] + 4;
        if (free_last_taken + 1 > due) due = free_last_taken + 1;
        expect_true(t == due, $sformatf("free-return handle %08x presented in cycle %0d, due in %0d",
                                        handle, t, due));
        free_timing_checked++;
        free_handshake.delete(handle);
      end

      if (free_tvalid && free_tready) free_last_taken = t;
      free_prev_valid = free_tvalid;
      free_prev_taken = free_tvalid && free_tready;
    end
  end

  // TBL_CMD write response against its bound of 57 cycles, plus two cycles
  // for each slot in which the scheduler does not serve its waiting access
  bit     command_timing_on = 1'b0;
  int     command_timing_checked = 0;
  longint command_timing_most = 0;
  longint command_aw = -1;
  longint command_w = -1;
  longint command_b_taken = -1;
  int     command_held = 0;
  bit     command_prev_bvalid = 1'b0;

  always @(posedge clk) begin
    longint t;
    longint from;
    longint cycles;
    t = now();
    if (in_reset) begin
      command_aw = -1;
      command_w = -1;
      command_b_taken = -1;
      command_held = 0;
      command_prev_bvalid = 1'b0;
    end else begin
      if (awvalid && awready) command_aw = (awaddr == 16'(REG_TBL_CMD)) ? t : -1;
      if (wvalid && wready) command_w = t;
      if (dut.u_sch.u_act.phase && dut.u_sch.u_act.sch_init_done &&
          dut.u_sch.u_act.cfg_tbl_valid && !dut.u_sch.u_act.cfg_active &&
          !dut.u_sch.u_act.cfg_wait && !dut.u_sch.u_act.cfg_start)
        command_held++;

      if (bvalid && !command_prev_bvalid && command_aw >= 0) begin
        from = command_aw;
        if (command_w > from) from = command_w;
        if (command_b_taken > from) from = command_b_taken;
        cycles = t - from - 2 * command_held;
        if (command_timing_on) begin
          expect_true(cycles <= 57, $sformatf(
                      "TBL_CMD answered %0d cycles after its handshake, %0d slots held",
                      t - from, command_held));
          command_timing_checked++;
          if (cycles > command_timing_most) command_timing_most = cycles;
        end
        command_aw = -1;
      end

      if (bvalid && bready) begin
        command_b_taken = t;
        command_held = 0;
      end
      command_prev_bvalid = bvalid;
    end
  end

  task automatic test_admission();
    int value;
    int resp;
    int stalled = 0;
    int q = qid(2, NORMAL_CLASS);
    start();
    free_ready_pct = 80;
    free_timing_on = 1'b1;

    // Static checks
    enqueue(NUM_QUEUES, 64);
    enqueue(16'hFFFF, 64);
    enqueue(q, 0);
    wr(REG_MAX_LEN, 1000);
    enqueue(q, 1001);
    enqueue(q, 1000);
    enqueue(q, 64, 3);
    enqueue(q, 64, 2);
    set_queue(qid(3, NORMAL_CLASS), .enable(0));
    enqueue(qid(3, NORMAL_CLASS), 64);
    wait_enqueued();
    wait_cycles(64);
    read_events(8);
    rd(REG_DROP_INVALID, value);
    wr(REG_MAX_LEN, 9216);

    // Queue static maximum
    set_queue(qid(4, NORMAL_CLASS), .static_max(3));
    for (int i = 0; i < 5; i++) enqueue(qid(4, NORMAL_CLASS), 100 + i);

    // Dynamic threshold, per color
    wr(REG_DYN_SHIFT, 32'hA93);
    for (int i = 0; i < 12; i++) enqueue(qid(5, NORMAL_CLASS), 64, i % 3);
    wait_enqueued();
    wait_cycles(64);
    read_events(16);
    wr(REG_DYN_SHIFT, 32'h210);

    // Subscriber static maximum over two queues
    set_sub(6, .static_max(4));
    for (int i = 0; i < 6; i++) enqueue(qid(6, i), 64);
    wait_enqueued();
    wait_cycles(64);
    read_events(4);

    // Event FIFO overflow
    for (int i = 0; i < 20; i++) enqueue(NUM_QUEUES + i, 64);
    wait_enqueued();
    wait_cycles(64);
    rd(REG_EVENT_LOST, value);
    rd(REG_INT_STATUS, value);
    read_events(17);
    wr(REG_EVENT_LOST, 0);
    wr(REG_INT_STATUS, 32'h3);

    // Free-return backpressure holds the enqueue stream
    free_ready_pct = 0;
    for (int i = 0; i < 64; i++) enqueue(16'hFFFF, 64);
    for (int i = 0; i < 400; i++) begin
      @(posedge clk);
      if (enq_tvalid && !enq_tready) stalled++;
    end
    expect_true(stalled > 0, "enqueue TREADY stayed high with the free-return stream stalled");
    free_ready_pct = 60;
    wait_enqueued();
    wait_cycles(200);
    read_events(16);
    wr(REG_EVENT_LOST, 0);
    wr(REG_DROP_INVALID, 0);

    // Pool and priority reserve
    wr(REG_POOL_SIZE, 64);
    wr(REG_PRIO_RESERVE, 8);
    set_sub(7, .prio(1));
    for (int i = 0; i < 70; i++) enqueue(qid(8 + i % 32, NORMAL_CLASS), 64);
    for (int i = 0; i < 12; i++) enqueue(qid(7, 0), 64);
    wait_enqueued();
    wait_cycles(64);
    read_events(16);
    wr(REG_EVENT_LOST, 0);

    // Descriptor store exhausted while the pool still allows more
    wr(REG_POOL_SIZE, 17'h1FFFF);
    for (int i = 0; i < NUM_DESCRIPTORS; i++)
      enqueue(qid(8 + i % (NUM_SUBSCRIBERS - 8), NORMAL_CLASS + i % 2), 64);
    for (int i = 0; i < 6; i++) enqueue(qid(7, 0), 64);
    wait_enqueued(4 * NUM_DESCRIPTORS + 10000);
    wait_cycles(64);
    expect_true(etm_model_drops(10) > 0, "no descriptor was refused for an empty store");
    wr(REG_POOL_SIZE, NUM_DESCRIPTORS);

    // Drain everything
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_enable(1'b1);
    quiet();
    rd(REG_STATUS, value);
    check_path_buckets(qid(7, 0));
    check_path_buckets(qid(9, NORMAL_CLASS));
    for (int reason = 1; reason <= 10; reason++)
      $display("drops with reason %0d: %0d", reason, etm_model_drops(reason));
    $display("free-return handles timed: %0d", free_timing_checked);
    expect_true(free_timing_checked > 0, "no free-return handle was timed");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  int random_subs;
  int random_prio[int];
  int random_adjust[int];

  task automatic random_config(int subs);
    random_subs = subs;
    for (int p = 0; p < 4; p++)
      set_port(p, .quantum(256 * $urandom_range(1, 4)));
    for (int g = 0; g < 16; g++) begin
      int shaped = $urandom_range(3) == 0;
      set_group(g, g % 4, shaped ? rate(gbps(8.0)) : 16'hFFFF, 0, burst(32768), burst(32768),
                $urandom_range(1, 4));
    end
    for (int s = 0; s < subs; s++) begin
      int kind = $urandom_range(3);
      int peak = kind == 0 ? rate(gbps(2.0)) : (kind == 1 ? rate(gbps(5.0)) : 16'hFFFF);
      int committed = $urandom_range(1) ? rate(gbps(1.0)) : 0;
      random_prio[s] = $urandom_range(1);
      random_adjust[s] = $urandom_range(16) - 8;
      set_sub(s, s % 16, random_prio[s], random_adjust[s], peak, committed,
              burst($urandom_range(4096, 65536)), burst(8192), $urandom_range(1, 4));
    end
    for (int i = 0; i < subs / 4; i++) begin
      int s = $urandom_range(subs - 1);
      set_queue(qid(s, $urandom_range(QUEUES_PER_SUBSCRIBER - 1)),
                $urandom_range(1) ? rate(gbps(1.5)) : 16'hFFFF, 0, burst(16384), burst(16384),
                $urandom_range(1, 3));
    end
  endtask

  task automatic random_traffic(int count, int long_packets);
    for (int i = 0; i < count; i++) begin
      int choice = $urandom_range(99);
      int sub = $urandom_range(random_subs - 1);
      int length = $urandom_range(1) ? $urandom_range(64, 256) : $urandom_range(64, 1500);
      int color = $urandom_range(99) < 80 ? 0 : $urandom_range(2);
      if (long_packets && $urandom_range(19) == 0) length = $urandom_range(8000, 9196);
      if (choice == 0) enqueue(NUM_QUEUES + $urandom_range(100), 64);
      else if (choice == 1) enqueue(qid(sub, 0), 0);
      else if (choice == 2) enqueue(qid(sub, 0), 64, 3);
      else enqueue(qid(sub, $urandom_range(QUEUES_PER_SUBSCRIBER - 1)), length, color);
      if (enq_fifo.size() > 64) wait_cycles(64);
      if ($urandom_range(299) == 0) begin
        int p = $urandom_range(3);
        port_pause[p] <= 1'b1;
        wait_cycles($urandom_range(100, 2000));
        port_pause[p] <= 1'b0;
      end
    end
  endtask

  task automatic peak_bound_figure(int subs);
    longint worst = 0;
    for (int s = 0; s < subs; s++)
      if (etm_model_stat(LVL_SUB, s, STAT_PEAK_EXCESS) > worst)
        worst = etm_model_stat(LVL_SUB, s, STAT_PEAK_EXCESS);
    for (int g = 0; g < NUM_GROUPS; g++)
      if (etm_model_stat(LVL_GROUP, g, STAT_PEAK_EXCESS) > worst)
        worst = etm_model_stat(LVL_GROUP, g, STAT_PEAK_EXCESS);
    for (int q = 0; q < subs * QUEUES_PER_SUBSCRIBER; q++)
      if (etm_model_stat(LVL_QUEUE, q, STAT_PEAK_EXCESS) > worst)
        worst = etm_model_stat(LVL_QUEUE, q, STAT_PEAK_EXCESS);
    figure("peak_bound", real'(worst), "bytes", 9216.0, 1'b0);
  endtask

  task automatic test_random();
    int subs = NUM_SUBSCRIBERS < 64 ? NUM_SUBSCRIBERS : 64;
    start();
    etm_model_set_band_check(256);
    random_config(subs);
    set_enable(1'b1);
    enq_valid_pct = 80;
    deq_ready_pct = 85;
    free_ready_pct = 70;
    random_traffic(packets(3000), 1);
    quiet();
    for (int s = 0; s < subs; s += 3) check_path_buckets(qid(s, s));
    peak_bound_figure(subs);
  endtask

  // Rate and burst writes on subscribers that carry traffic
  task automatic test_config_under_traffic();
    int subs = 16;
    start();
    command_timing_on = 1'b1;
    random_config(subs);
    set_enable(1'b1);
    deq_ready_pct = 90;
    fork
      random_traffic(packets(1200), 0);
      for (int i = 0; i < 12; i++) begin
        int s = $urandom_range(subs - 1);
        wait_cycles($urandom_range(300, 1500));
        set_sub(s, s % 16, random_prio[s], random_adjust[s], rate(gbps(0.5 + $urandom_range(8))),
                $urandom_range(1) ? rate(gbps(0.5)) : 0, burst($urandom_range(2048, 32768)),
                burst(4096), $urandom_range(1, 4));
      end
    join
    quiet();
    for (int s = 0; s < subs; s += 3) check_path_buckets(qid(s, s));
    $display("FIGURE table_command_cycles %0d in %0d commands", command_timing_most,
             command_timing_checked);
    expect_true(command_timing_checked > 0, "no table command was timed");
  endtask

  task automatic test_randinit();
    int subs = 16;
    start();
    random_config(subs);
    set_enable(1'b1);
    deq_ready_pct = 70;
    free_ready_pct = 70;
    random_traffic(packets(600), 0);
    quiet();
    for (int s = 0; s < subs; s += 2) check_path_buckets(qid(s, s));
  endtask

  // ==========================================================================
  // Reset in mid-traffic, access in the first cycle after reset
  // ==========================================================================
  task automatic first_cycle_read();
    int     value;
    longint start_cycle = now() + 1;
    arvalid <= 1'b1;
    araddr <= REG_TIME;
    forever begin
      @(posedge clk);
      if (arvalid && arready) break;
    end
    arvalid <= 1'b0;
    rready <= 1'b1;
    forever begin
      @(posedge clk);
      if (rvalid && rready) break;
    end
    value = rdata;
    rready <= 1'b0;
    expect_true(start_cycle == 0, $sformatf("read offered in cycle %0d after reset", start_cycle));
    note(etm_model_reg_read(REG_TIME, value, int'(rresp), start_cycle, now()),
         "TIME read in the first cycle after reset");
  endtask

  task automatic test_reset();
    int queue = qid(1, NORMAL_CLASS);
    for (int round = 0; round < 2; round++) begin
      start();
      random_config(8);
      set_enable(1'b1);
      deq_ready_pct = round == 0 ? 90 : 10;
      free_ready_pct = 50;
      random_traffic(300, 0);
      wait_cycles($urandom_range(50, 400));
    end

    // Reset with traffic in flight, then a read in the first cycle
    apply_reset(5);
    first_cycle_read();

    // An enqueue already offered when TREADY first rises
    enq_fifo.push_back({2'b00, 14'd64, queue[15:0], next_handle});
    handle_queue[next_handle] = queue;
    next_handle++;
    while (!enq_tready) @(posedge clk);
    @(posedge clk);
    expect_true(enq_fifo.size() == 0, "enqueue offered before TREADY rose was not taken first");
    wait_init();
    set_enable(1'b1);
    random_traffic(200, 0);
    quiet();
    check_path_buckets(queue);
  endtask

  // ==========================================================================
  // Corner cases
  // ==========================================================================
  // One subscriber dequeued on consecutive slots, with forwarding in its lane
  task automatic test_consecutive_slots();
    int queue = qid(0, NORMAL_CLASS);
    int count = packets(600);
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_sub(0, .peak(rate(30.0)), .peak_burst(burst(4096)));
    for (int i = 0; i < count; i++) enqueue(queue, 64);
    wait_enqueued();
    trace_queue = queue;
    set_enable(1'b1);
    quiet();
    figure("consecutive_slot_use", slot_use(20, 120), "releases/slot", 0.999, 1'b1);
    check_path_buckets(queue);
  endtask

  // Wake-up beyond the fine wheel span of 65,536 cycles
  task automatic test_wake_beyond_fine();
    int     queue = qid(1, NORMAL_CLASS);
    real    bytes_per_cycle = 0.008;
    longint late = 0;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_sub(1, .peak(rate(bytes_per_cycle)), .peak_burst(burst(256)));
    set_enable(1'b1);
    trace_queue = queue;

    // Both waits stay about 15% beyond the fine span of 65,536 cycles. The
    // first repays 840 bytes less the 256-byte burst and the second 580 bytes,
    // each with the 20-byte overhead.
    enqueue(queue, 840);
    wait_releases(1);
    wait_cycles(100);
    enqueue(queue, 580);
    enqueue(queue, 580);
    for (int i = 1; i < 3; i++) begin
      longint bucket = etm_model_bucket(LVL_SUB, 1, 0);
      longint ready = trace_times[i-1] +
          longint'($ceil(real'(-bucket) / 256.0 / etm_model_rate_value(rate(bytes_per_cycle))));
      expect_true(ready - trace_times[i-1] > 65536, "the wait is within the fine span");
      wait_releases(i + 1, 400000);
      if (trace_times.size() > i && trace_times[i] - ready > late) late = trace_times[i] - ready;
    end
    figure("wake_lateness", real'(late), "cycles", 200.0, 1'b0);
    quiet();
    check_path_buckets(queue);
  endtask

  // ==========================================================================
  // Wake-ups soon after initialization
  // ==========================================================================
  // Right after INIT_DONE one queue, one subscriber and one group, each on a
  // port of its own, are shaped to rate code 0xA166 (about 4.70 bytes a
  // cycle) with a 256-byte peak burst, and each path is sent a 9,216-byte
  // and a 64-byte packet. The first packet parks the shaped node for about
  // 1,900 cycles, so its wake-up falls due within a few thousand cycles of
  // the end of initialization, before a wheel that started at slot 0 would
  // have caught up with the time base on a 65,536-queue build.
  localparam int WAKE_INIT_RATE = 16'hA166;

  // Cycles from a release that left the peak bucket at value (1/256 bytes)
  // to the first cycle in which the truncated refill brings it back to zero
  function automatic longint zero_wait(longint value, int code);
    int     exponent = (code >> 11) & 5'h1F;
    longint mantissa = 2048 + (code & 11'h7FF);
    longint low = 0;
    longint high = 1;
    if (value >= 0) return 0;
    while (refill_units(mantissa, exponent, high) < -value) high *= 2;
    while (high - low > 1) begin
      longint middle = (low + high) / 2;
      if (refill_units(mantissa, exponent, middle) >= -value) high = middle;
      else low = middle;
    end
    return high;
  endfunction

  function automatic longint refill_units(longint mantissa, int exponent, longint cycles);
    int shift = exponent - 21;
    return shift >= 0 ? (mantissa * cycles) <<< shift : (mantissa * cycles) >>> -shift;
  endfunction

  task automatic test_wake_after_init();
    string  names[3] = '{"queue", "subscriber", "group"};
    int     levels[3] = '{LVL_QUEUE, LVL_SUB, LVL_GROUP};
    int     subs[3] = '{15429 % NUM_SUBSCRIBERS, 4454 % NUM_SUBSCRIBERS, 6619 % NUM_SUBSCRIBERS};
    int     groups[3] = '{49, 366, 391};
    int     queues[3];
    int     nodes[3];
    longint zero[3];
    longint wait_time[3];
    bit     parked[3] = '{0, 0, 0};
    longint init_time;
    longint limit;
    start();
    init_time = now();

    // One shaped node per level, the rest of each path unlimited
    for (int i = 0; i < 3; i++) begin
      queues[i] = qid(subs[i], 0);
      nodes[i] = i == 0 ? queues[i] : i == 1 ? subs[i] : groups[i];
      if (i == 2) set_group(groups[i], i, WAKE_INIT_RATE, 0, 0);
      else set_group(groups[i], i);
      if (i == 1) set_sub(subs[i], groups[i], .peak(WAKE_INIT_RATE), .peak_burst(0));
      else set_sub(subs[i], groups[i]);
      if (i == 0) set_queue(queues[i], WAKE_INIT_RATE, 0, 0);
    end
    for (int p = 0; p < 4; p++) wr(REG_PORT_BASE + 16 * p + REG_PORT_RATE, PORT_RATE_MAX);
    set_enable(1'b1);
    for (int i = 0; i < 3; i++) begin
      enqueue(queues[i], 9216);
      enqueue(queues[i], 64);
    end
    $display("INIT_DONE seen at %0d, traffic offered from %0d", init_time, now());

    // Zero time of each peak bucket after its 9,216-byte release
    limit = now() + 20000;
    while (!(parked[0] && parked[1] && parked[2]) && now() < limit) begin
      @(posedge clk);
      for (int i = 0; i < 3; i++) begin
        if (!parked[i] && release_count.exists(queues[i])) begin
          longint bucket = etm_model_bucket(levels[i], nodes[i], 0);
          parked[i] = 1'b1;
          expect_true(bucket == (256 - 9236) * 256, $sformatf(
                      "%s %0d: peak bucket %0d/256 bytes after its first release, expected %0d",
                      names[i], nodes[i], bucket, 256 - 9236));
          wait_time[i] = zero_wait(bucket, WAKE_INIT_RATE);
          zero[i] = release_first[queues[i]] + wait_time[i];
          $display("%s %0d: released at %0d, peak bucket back at zero at %0d", names[i],
                   nodes[i], release_first[queues[i]], zero[i]);
        end
      end
    end
    foreach (parked[i])
      expect_true(parked[i], $sformatf("%s %0d: first packet not released", names[i], nodes[i]));

    // The 64-byte packet leaves within 40 cycles plus 1/2,048 of the wait
    limit = now() + 40000;
    while (now() < limit) begin
      bit done = 1'b1;
      foreach (queues[i]) if (!release_count.exists(queues[i]) || release_count[queues[i]] < 2)
        done = 1'b0;
      if (done) break;
      wait_cycles(16);
    end
    for (int i = 0; i < 3; i++) begin
      real allowed = 40.0 + real'(wait_time[i]) / 2048.0;
      if (!parked[i]) continue;
      if (!release_count.exists(queues[i]) || release_count[queues[i]] < 2) begin
        expect_true(0, $sformatf("%s %0d: 64-byte packet not released by %0d", names[i],
                                 nodes[i], now()));
        continue;
      end
      $display("%s %0d: 64-byte packet released at %0d, %0d cycles after the zero time",
               names[i], nodes[i], release_last[queues[i]], release_last[queues[i]] - zero[i]);
      expect_true(release_last[queues[i]] >= zero[i], $sformatf(
                  "%s %0d: released at %0d, before its peak bucket is back at zero (%0d)",
                  names[i], nodes[i], release_last[queues[i]], zero[i]));
      figure($sformatf("wake_after_init_%s", names[i]), real'(release_last[queues[i]] - zero[i]),
             "cycles", allowed, 1'b0);
    end
    quiet();
    foreach (queues[i]) check_path_buckets(queues[i]);
  endtask

  // Jumbo frames larger than the burst
  task automatic test_jumbo_over_burst();
    int queue = qid(2, NORMAL_CLASS);
    start();
    set_sub(2, .peak(rate(gbps(2.5))), .peak_burst(burst(256)), .committed(rate(gbps(1.0))),
            .committed_burst(burst(256)));
    set_queue(queue, .peak(rate(gbps(5.0))), .peak_burst(burst(512)));
    set_enable(1'b1);
    for (int i = 0; i < 4; i++) begin
      enqueue(queue, 9000 + 50 * i);
      enqueue(queue, 64);
    end
    quiet();
    check_path_buckets(queue);
  endtask

  // Free-list exhaustion with priority traffic arriving
  task automatic test_free_exhaustion();
    int reserve = 64;
    int value;
    start();
    etm_model_set_band_check(256);
    wr(REG_PRIO_RESERVE, reserve);
    for (int g = 0; g < 4; g++) set_group(g, g);
    for (int s = 0; s < 32; s++) set_sub(s, s % 4, 1);
    for (int s = 32; s < 64; s++) set_sub(s, s % 4);
    for (int i = 0; i < NUM_DESCRIPTORS; i++) enqueue(qid(32 + i % 32, NORMAL_CLASS + i % 3), 64);
    wait_enqueued(4 * NUM_DESCRIPTORS + 10000);
    for (int i = 0; i < reserve + 16; i++) enqueue(qid(i % 32, 0), 64);
    wait_enqueued();
    wait_cycles(64);
    expect_true(etm_model_drops(9) > 0, "normal traffic was not held out of the reserve");
    wr(REG_POOL_SIZE, NUM_DESCRIPTORS + 100);
    for (int i = 0; i < 80; i++) enqueue(qid(i % 32, 0), 64);
    wait_enqueued();
    wait_cycles(64);
    expect_true(etm_model_drops(10) > 0, "no priority descriptor met an empty store");
    wr(REG_POOL_SIZE, NUM_DESCRIPTORS);
    read_events(16);

    // Priority leaves ahead of the normal backlog
    for (int s = 0; s < 32; s++) probe_queue[qid(s, 0)] = 1'b1;
    set_enable(1'b1);
    for (int i = 0; i < 20; i++) begin
      wait_cycles($urandom_range(100, 400));
      enqueue(qid(i % 8, 0), 64);
    end
    quiet();
    begin
      longint worst = 0;
      for (int s = 0; s < 32; s++)
        if (latency_max.exists(qid(s, 0)) && latency_max[qid(s, 0)] > worst)
          worst = latency_max[qid(s, 0)];
      figure("exhaustion_prio_latency", real'(worst), "cycles", 1215.0, 1'b0);
    end
    rd(REG_STATUS, value);
  endtask

  // A long pause, after which the burst stays within the bucket
  task automatic test_long_pause();
    int     queue = qid(2, NORMAL_CLASS);
    real    bytes_per_cycle = gbps(1.0);
    int     burst_bytes = 2048;
    longint resume;
    longint earlier;
    longint after_bytes;
    real    allowed;
    start();
    set_group(1, 1);
    set_sub(2, 1, .peak(rate(bytes_per_cycle)), .peak_burst(burst(burst_bytes)));
    set_enable(1'b1);
    add_feed(queue, 40, 64, 64);
    feeding = 1'b1;
    wait_cycles(20000);
    port_pause[1] <= 1'b1;
    wait_cycles(packets(60000));
    earlier = release_bytes[queue];
    port_pause[1] <= 1'b0;
    resume = now();
    wait_cycles(2000);
    after_bytes = release_bytes[queue] - earlier;
    allowed = real'(burst_bytes) + bytes_per_cycle * 2000.0 + 9216.0;
    figure("resumed_burst", real'(after_bytes), "bytes", allowed, 1'b0);
    wait_cycles(10000);
    quiet();
    check_path_buckets(queue);
  endtask

  // ==========================================================================
  // Targets
  // ==========================================================================
  // Slot use with every subscriber backlogged with 64-byte packets
  task automatic test_throughput();
    longint first;
    longint window = packets(10000);
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20);
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) enqueue(qid(s, NORMAL_CLASS), 64);
    wait_enqueued(8 * NUM_SUBSCRIBERS + 10000);
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) enqueue(qid(s, NORMAL_CLASS), 64);
    set_enable(1'b1);
    wait_releases(200);
    first = releases;
    wait_cycles(int'(window));
    figure("throughput", real'(releases - first) / (real'(window) / 2.0), "releases/slot", 0.999,
           1'b1);
    quiet();
  endtask

  task automatic latency_figure(string name, int queue, real target);
    longint worst = latency_max.exists(queue) ? latency_max[queue] : 1000000;
    figure(name, real'(worst), "cycles", target, 1'b0);
    expect_true(latency_count.exists(queue), $sformatf("no probe left queue %0d", queue));
  endtask

  task automatic test_prio_latency_idle();
    int queue = qid(1, 0);
    start();
    set_group(1, 1);
    set_sub(1, 1, 1);
    set_enable(1'b1);
    probe_queue[queue] = 1'b1;
    for (int i = 0; i < packets(50); i++) begin
      probe(queue, $urandom_range(64, 1500));
      wait_cycles($urandom_range(300, 600));
    end
    latency_figure("prio_latency_idle", queue, 32.0);
    quiet();
  endtask

  // Priority probes behind backlogged jumbo traffic on the same port
  task automatic loaded_latency(bit mode_100g, int probe_port, int probes);
    int   queue = qid(1, 0);
    real  port_rate = mode_100g ? 31.25 : 7.8125;
    real  target = $ceil((9216.0 + 20.0) / port_rate) + 32.0;
    if (mode_100g) set_port(0, 16'h1F40);
    for (int g = 0; g < 4; g++) set_group(g, g);
    set_sub(1, probe_port, 1);
    for (int s = 2; s < 10; s++) begin
      set_sub(s, probe_port);
      add_feed(qid(s, NORMAL_CLASS), 3, 9216, 9216);
    end
    for (int s = 10; s < 22; s++) begin
      set_sub(s, s % 4);
      if (s % 4 != probe_port) add_feed(qid(s, NORMAL_CLASS), 8, 64, 64);
    end
    set_enable(1'b1, mode_100g);
    feeding = 1'b1;
    probe_queue[queue] = 1'b1;
    wait_cycles(3000);
    for (int i = 0; i < probes; i++) begin
      probe(queue);
      wait_cycles($urandom_range(200, 2500));
    end
    latency_figure(mode_100g ? "prio_latency_loaded_1x100g" : "prio_latency_loaded_4x25g", queue,
                   target);
    feeding = 1'b0;
    quiet();
  endtask

  task automatic test_prio_latency_loaded();
    start();
    etm_model_set_band_check(64);
    loaded_latency(1'b0, 3, packets(20));
  endtask

  task automatic test_prio_latency_100g();
    start();
    etm_model_set_band_check(64);
    loaded_latency(1'b1, 0, packets(20));
  endtask

  // Long-term rates at 10 Mb/s, 1 Gb/s and 25 Gb/s
  task automatic test_rate_accuracy();
    real targets[3] = '{gbps(0.01), gbps(1.0), gbps(25.0)};
    int  bursts[3] = '{256, 256, 4096};
    string names[3] = '{"rate_10m", "rate_1g", "rate_25g"};
    start();
    warmup_releases = 6;
    warmup_queue[qid(2, NORMAL_CLASS)] = 200;
    for (int i = 0; i < 3; i++) begin
      set_port(i, PORT_RATE_MAX, 1 << 20);
      set_group(i, i);
      set_sub(i, i, .peak(rate(targets[i])), .peak_burst(burst(bursts[i])));
      add_feed(qid(i, NORMAL_CLASS), 6, 64, 64);
    end
    trace_queue = qid(2, NORMAL_CLASS);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_cycles(40000);
    feeds.delete(2);
    begin
      longint gap = 0;
      for (int i = 1; i < trace_times.size(); i++)
        if (trace_times[i] - trace_times[i-1] > gap) gap = trace_times[i] - trace_times[i-1];
      $display("25 Gb/s subscriber: %0d releases, longest gap %0d cycles", trace_times.size(), gap);
    end
    wait_cycles(packets(200000));
    feeding = 1'b0;
    for (int i = 0; i < 3; i++)
      figure(names[i], error_percent(measured_rate(qid(i, NORMAL_CLASS)), targets[i]), "%", 0.5,
             1'b0);
    quiet();
    for (int i = 0; i < 3; i++) check_path_buckets(qid(i, NORMAL_CLASS));
  endtask

  // Peak bound with shaped nodes, jumbo frames and stalls
  task automatic test_peak_bound();
    int subs = 16;
    start();
    for (int g = 0; g < 4; g++) set_group(g, g, rate(gbps(12.0)), 0, burst(16384));
    for (int s = 0; s < subs; s++) begin
      set_sub(s, s % 4, 0, 0, rate(gbps(1.0 + s % 5)), 0, burst(2048 << (s % 4)));
      add_feed(qid(s, NORMAL_CLASS), 4, 64, 9196);
    end
    set_enable(1'b1);
    deq_ready_pct = 90;
    feeding = 1'b1;
    for (int i = 0; i < 8; i++) begin
      wait_cycles(packets(8000));
      deq_ready_pct = i % 2 ? 90 : 0;
    end
    deq_ready_pct = 100;
    feeding = 1'b0;
    quiet();
    peak_bound_figure(subs);
    for (int s = 0; s < subs; s += 5) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  // Excess shares of backlogged siblings against their weights
  task automatic fairness(string name, int len_min, int len_max, int port_rate, int count);
    longint start_bytes[4];
    longint total = 0;
    longint gained[4];
    real    worst = 0.0;
    start();
    set_port(0, port_rate, 1 << 20, 20, 256);
    for (int s = 0; s < 4; s++) begin
      set_sub(s, 0, .weight(s + 1));
      add_feed(qid(s, NORMAL_CLASS), 12, len_min, len_max);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(400);
    for (int s = 0; s < 4; s++) start_bytes[s] = release_bytes[qid(s, NORMAL_CLASS)];
    wait_releases(400 + count, 4000000);
    for (int s = 0; s < 4; s++) begin
      gained[s] = release_bytes[qid(s, NORMAL_CLASS)] - start_bytes[s];
      total += gained[s];
    end
    for (int s = 0; s < 4; s++) begin
      real share = real'(gained[s]) / real'(total);
      real error = error_percent(share, real'(s + 1) / 10.0);
      $display("subscriber %0d weight %0d share %0.4f", s, s + 1, share);
      if (error > worst) worst = error;
    end
    $display("spent decisions %0d of %0d", spent_decisions, decisions);
    figure(name, worst, "%", 2.0, 1'b0);
    feeding = 1'b0;
    quiet();
  endtask

  task automatic test_fairness();
    fairness("fairness_64", 64, 64, 16'h0FA0, packets(10000));
  endtask

  // ==========================================================================
  // Design review findings
  // ==========================================================================
  // DR-1: enqueue against pick on one queue, every depth and slot offset
  task automatic test_dr01();
    int queue = qid(3, NORMAL_CLASS);
    int depths[5] = '{0, 1, 2, 4, 5};
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    foreach (depths[d]) begin
      for (int offset = 0; offset < 16; offset++) begin
        for (int i = 0; i < depths[d]; i++) enqueue(queue, 64 + i);
        wait_enqueued();
        wait_cycles(8);
        fork
          set_enable(1'b1);
          begin
            wait_cycles(offset + 1);
            enqueue(queue, 200 + offset);
            wait_cycles($urandom_range(2));
            enqueue(queue, 300 + offset);
          end
        join
        wait_drained();
        set_enable(1'b0);
        wait_cycles(40);
      end
    end
    check_path_buckets(queue);
  endtask

  // DR-2: one backlogged queue at 64 bytes gets one release per slot
  task automatic test_dr02();
    int queue = qid(4, NORMAL_CLASS);
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    for (int i = 0; i < packets(1200); i++) enqueue(queue, 64);
    wait_enqueued();
    trace_queue = queue;
    set_enable(1'b1);
    quiet();
    figure("single_queue_slot_use", slot_use(100, 1100), "releases/slot", 0.999, 1'b1);
  endtask

  // ==========================================================================
  // Append scrub beside line-rate refills
  // ==========================================================================
  // One class 1 queue of 64-byte packets on the unlimited port 0, kept 32
  // deep by one enqueue a slot and picked in every slot. Its notices and
  // fills read the class 1 append word in every cycle, so the scrubber holds
  // the fills about once in 4,098 cycles. The picks drain the cache to its
  // tail, so a fill taken a slot early makes the queue servable one decision
  // too soon.
  localparam int SCRUB_HOLDS = 6;

  task automatic test_cache_scrub_hold();
    int queue = qid(0, NORMAL_CLASS);
    int held;
    int exact;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    for (int k = 0; k < 32; k++) enqueue(queue, 64);
    wait_enqueued();
    add_feed(queue, 32, 64, 64);
    feeding = 1'b1;
    set_enable(1'b1);
    wait_cycles(SCRUB_HOLDS * 4100);
    feeding = 1'b0;
    quiet();

    held = etm_model_discipline(DISC_SCRUB_HOLD);
    exact = etm_model_discipline(DISC_EXACT);
    $display("FIGURE cache_scrub_hold held=%0d exact=%0d", held, exact);
    expect_true(held >= SCRUB_HOLDS - 1, $sformatf("fills held by the scrub in %0d cycles", held));
    expect_true(exact >= SCRUB_HOLDS * 2000, $sformatf("only %0d decisions checked exactly", exact));
    check_path_buckets(queue);
  endtask

  // Subscribers that park after every packet, all ports at once
  task automatic parking_load(bit with_committed, int window);
    int  subs = NUM_SUBSCRIBERS < 256 ? NUM_SUBSCRIBERS : 256;
    real each = 0.9 * 42.0 / real'(subs);
    real worst = 0.0;
    start();

    // The first bursts of every subscriber queue up behind a port loaded to 90 %
    // and drain in about 20,000 cycles, with the buckets refilling meanwhile.
    // The rate is measured from the 40th release to leave that behind.
    warmup_releases = 40;
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 20);
    for (int g = 0; g < 4; g++) set_group(g, g);
    for (int s = 0; s < subs; s++) begin
      int committed = !with_committed ? 0 : (s % 2 ? rate(each) : rate(each / 2.0));
      set_sub(s, s % 4, 0, 0, rate(each), committed, burst(256), burst(256));
      add_feed(qid(s, NORMAL_CLASS), 3, 64, 64);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_cycles(window);
    feeding = 1'b0;
    for (int s = 0; s < subs; s++) begin
      real error = error_percent(measured_rate(qid(s, NORMAL_CLASS)), each);
      if (error > worst) worst = error;
    end
    figure(with_committed ? "parking_rate_error_committed" : "parking_rate_error", worst, "%",
           0.5, 1'b0);
    quiet();
    for (int s = 0; s < subs; s += 37) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  // DR-3: every subscriber parks on every packet at line rate
  task automatic test_dr03();
    parking_load(1'b0, packets(40000));
  endtask

  // DR-4: a shaped subscriber alone in its group beside an unshaped group
  task automatic test_dr04();
    longint first;
    longint window = packets(20000);
    int shaped = qid(0, NORMAL_CLASS);
    start();
    warmup_releases = 6;
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_group(1, 0);
    set_group(2, 0);
    set_sub(0, 1, .peak(rate(gbps(1.0))), .peak_burst(burst(256)));
    add_feed(shaped, 4, 64, 64);
    for (int s = 1; s < 9; s++) begin
      set_sub(s, 2);
      add_feed(qid(s, NORMAL_CLASS), 8, 64, 64);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(400);
    first = releases;
    wait_cycles(int'(window));
    figure("dr04_slot_use", real'(releases - first) / (real'(window) / 2.0), "releases/slot",
           0.999, 1'b1);
    figure("dr04_shaped_rate", error_percent(measured_rate(shaped), gbps(1.0)), "%", 0.5, 1'b0);
    feeding = 1'b0;
    quiet();
  endtask

  // DR-5: jumbo frames with headroom near one frame
  task automatic test_dr05();
    start();
    for (int s = 0; s < 4; s++) begin
      set_sub(s, 0, .peak(rate(gbps(5.0))), .peak_burst(burst(9216)));
      add_feed(qid(s, NORMAL_CLASS), 3, 8000, 9196);
    end
    set_group(0, 0, rate(gbps(15.0)), 0, burst(9216));
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(48), 2000000);
    feeding = 1'b0;
    quiet();
    peak_bound_figure(4);
    for (int s = 0; s < 4; s++) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  // DR-6: long TREADY stall with a parked subscriber
  task automatic test_dr06();
    int     queue = qid(5, NORMAL_CLASS);
    longint earlier;
    start();
    set_sub(5, .peak(rate(gbps(1.0))), .peak_burst(burst(512)));
    set_enable(1'b1);
    add_feed(queue, 30, 256, 256);
    feeding = 1'b1;
    wait_cycles(10000);
    deq_ready_pct = 0;
    earlier = releases;
    wait_cycles(packets(100000));
    expect_true(releases == earlier, "release during a TREADY stall");
    deq_ready_pct = 100;
    wait_cycles(5000);
    feeding = 1'b0;
    quiet();
    check_path_buckets(queue);
    peak_bound_figure(8);
  endtask

  // ==========================================================================
  // Memory protection
  // ==========================================================================
  // Faults are planted as bit flips in the RAM models. The store's data word
  // is {color, length, handle} in bits 47:0 of the code word, its check bits
  // lie in 53:48 and the overall parity in 54.
  localparam int DATA_CHECK_LSB = 48;

  // Descriptor number of a stored handle, by a search of the data RAM model
  function automatic int desc_of_handle(int handle);
    for (int d = 0; d < NUM_DESCRIPTORS; d++)
      if (dut.u_dsc.u_data_ram.u_ram.g_flops.mem[d][31:0] == handle[31:0]) return d;
    return -1;
  endfunction

  task automatic flip_data(int desc, int bit_index);
    dut.u_dsc.u_data_ram.u_ram.g_flops.mem[desc][bit_index] =
        !dut.u_dsc.u_data_ram.u_ram.g_flops.mem[desc][bit_index];
  endtask

  task automatic flip_fetch_link(int desc, int bit_index);
    dut.u_dsc.u_fetch_link_ram.u_ram.g_flops.mem[desc][bit_index] =
        !dut.u_dsc.u_fetch_link_ram.u_ram.g_flops.mem[desc][bit_index];
  endtask

  // DR-7: no data error flag without memory faults, then a double-bit error
  // in one queued descriptor's data flags its release in TUSER
  task automatic test_dr07();
    int value;
    int queue = qid(2, NORMAL_CLASS);
    int first;
    int bad_desc;
    int fixed_desc;
    start();
    random_config(16);
    set_enable(1'b1);
    random_traffic(packets(400), 0);
    quiet();
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set without a memory fault");
    expect_true(tuser_releases == 0, "TUSER set without a memory fault");
    rd(REG_ECC_BASE + 8 * ECC_TBL_DSC_DATA + REG_ECC_COUNT, value);
    expect_true(value == 0, $sformatf("ECC_COUNT of the data table %08x without a fault", value));

    // The double flip is placed in check bits, so the handle stays intact and
    // the model can follow the queue's order
    start();
    set_enable(1'b0);
    first = next_handle;
    for (int i = 0; i < 8; i++) enqueue(queue, 64 + 8 * i);
    wait_enqueued();
    wait_cycles(50);
    bad_desc = desc_of_handle(first + 2);
    fixed_desc = desc_of_handle(first + 5);
    expect_true(bad_desc >= 0 && fixed_desc >= 0, "queued handles not found in the data RAM");
    etm_model_fault_planted();
    flip_data(bad_desc, DATA_CHECK_LSB + 1);
    flip_data(bad_desc, DATA_CHECK_LSB + 5);
    flip_data(fixed_desc, 7);
    expect_tuser[first + 2] = 1'b1;
    wr(REG_INT_ENABLE, (1 << INT_ECC_CORR) | (1 << INT_ECC_UNCORR));
    set_enable(1'b1);
    quiet();
    expect_true(tuser_releases == 1, $sformatf("%0d releases with TUSER, expected 1", tuser_releases));
    rd(REG_ECC_BASE + 8 * ECC_TBL_DSC_DATA + REG_ECC_COUNT, value);
    expect_true(value[15:0] >= 1 && value[31:16] >= 1,
                $sformatf("data table ECC_COUNT %08x after a single and a double flip", value));
    rd(REG_ECC_BASE + 8 * ECC_TBL_DSC_DATA + REG_ECC_ADDR, value);
    expect_true(value[31] && value[30] && value[15:0] == bad_desc,
                $sformatf("data table ECC_ADDR %08x, descriptor %0d", value, bad_desc));
    rd(REG_INT_STATUS, value);
    expect_true(value[INT_ECC_CORR] && value[INT_ECC_UNCORR] && !value[INT_FATAL],
                $sformatf("INT_STATUS %02x after data errors", value));
    expect_true(irq == 1'b1, "irq low with ECC causes enabled");
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set by a data error");
    // The uncorrectable word stays in the released descriptor, so the
    // scrubber may find it again at once after the clear
    wr(REG_ECC_BASE + 8 * ECC_TBL_DSC_DATA + REG_ECC_COUNT, 0);
    rd(REG_ECC_BASE + 8 * ECC_TBL_DSC_DATA + REG_ECC_COUNT, value);
    expect_true(value[15:0] == 0 && value[31:16] <= 1,
                $sformatf("data table ECC_COUNT %08x after its clear", value));
    rd(REG_ECC_BASE + 8 * ECC_TBL_DSC_DATA + REG_ECC_ADDR, value);
    expect_true(value == 0 || value == (32'hC000_0000 | bad_desc),
                $sformatf("data table ECC_ADDR %08x after its clear", value));
  endtask

  // A double-bit error in a successor pointer stops enqueue and release at
  // once, and a reset recovers the block
  task automatic test_ecc_fatal();
    int     value;
    int     queue_a = qid(3, NORMAL_CLASS);
    int     queue_b = qid(4, NORMAL_CLASS);
    int     first;
    int     bad_desc;
    int     waited;
    int     after_stop;
    int     seen[int];
    start();
    wr(REG_INT_ENABLE, 1 << INT_FATAL);
    set_enable(1'b0);
    first = next_handle;
    for (int i = 0; i < 6; i++) begin
      enqueue(queue_a, 64);
      enqueue(queue_b, 64);
    end
    wait_enqueued();
    wait_cycles(50);

    // Queue A holds handles first, first + 2, ... in order. The third one's
    // successor is made uncorrectable.
    bad_desc = desc_of_handle(first + 4);
    expect_true(bad_desc >= 0, "queued handle not found in the data RAM");
    etm_model_fault_planted();
    flip_fetch_link(bad_desc, 1);
    flip_fetch_link(bad_desc, 3);
    for (int i = 0; i < 40; i++) enqueue(queue_b, 64);
    set_enable(1'b1);
    waited = 0;
    while (!dut.fatal && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(dut.fatal, "pointer error did not stop the block");

    // The model stops here. Only a descriptor already presented may still
    // complete its handshake, and no enqueue is taken.
    model_live = 1'b0;
    deq_ready_drive <= 1'b1;
    after_stop = 0;
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      if (enq_tready) begin
        expect_true(0, "enqueue TREADY high in the fatal state");
        break;
      end
      if (deq_tvalid && deq_tready) after_stop++;
    end
    expect_true(after_stop <= 1, $sformatf("%0d descriptors released after the fatal stop", after_stop));
    expect_true(released_handles.size() > 0, "nothing released before the stop");
    foreach (released_handles[i]) begin
      int handle = released_handles[i];
      expect_true(!seen.exists(handle), $sformatf("handle %08x released twice", handle));
      seen[handle] = 1;
      if (handle_queue[handle] == queue_a)
        expect_true(handle <= first + 4, $sformatf("handle %08x followed from a bad successor", handle));
    end
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b1, "STATUS.FATAL clear in the fatal state");
    rd(REG_INT_STATUS, value);
    expect_true(value[INT_FATAL], "INT_STATUS.FATAL clear in the fatal state");
    expect_true(irq == 1'b1, "irq low in the fatal state");
    rd(REG_ECC_BASE + 8 * ECC_TBL_DSC_FLINK + REG_ECC_ADDR, value);
    expect_true(value[31] && value[30] && value[15:0] == bad_desc,
                $sformatf("fetch link ECC_ADDR %08x, descriptor %0d", value, bad_desc));

    // Reset, a read in its first cycle and an enqueue waiting for TREADY
    apply_reset(5);
    first_cycle_read();
    enq_fifo.push_back({2'b00, 14'd64, queue_a[15:0], next_handle});
    handle_queue[next_handle] = queue_a;
    next_handle++;
    while (!enq_tready) @(posedge clk);
    @(posedge clk);
    expect_true(enq_fifo.size() == 0, "enqueue offered before TREADY rose was not taken first");
    wait_init();
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set after the reset");
    rd(REG_ECC_BASE + 8 * ECC_TBL_DSC_FLINK + REG_ECC_COUNT, value);
    expect_true(value == 0, "ECC counters kept through the reset");
    random_config(8);
    set_enable(1'b1);
    random_traffic(300, 0);
    quiet();
    expect_true(!dut.fatal && tuser_releases == 0, "errors after the recovery");
    expect_true(releases > 200, $sformatf("only %0d releases after the recovery", releases));
  endtask

  // ==========================================================================
  // Memory protection of the token engine and the cache-tail words
  // ==========================================================================
  // Faults are planted in the RAM models of the bucket state and configuration
  // words of every lane (tables 7 to 12) and in the append word and its copy
  // of class 0 (tables 13 and 14). The expected registers come from the
  // model's ledger of planted faults.
  localparam int STATE_BITS = TIME_W + 2 * TOKEN_W;
  localparam int CFG_BITS = 4 * RATE_CODE_W + 2 * BURST_CODE_W;
  localparam int TOK_NODES[3] = '{NUM_QUEUES, NUM_SUBSCRIBERS, NUM_GROUPS};

  // Longest sweep step of a lane at line rate, in cycles: the sweep waits at
  // most 15 cycles, then up to one release and one table operation
  localparam int SWEEP_STEP = 20;

  // Longest scrub wait of an append bank and of its copy per word, in cycles
  localparam int APPEND_STEP = 4099;
  localparam int COPY_STEP = 2;

  function automatic int tok_table(int level, bit cfg);
    return ECC_TBL_TOK_QSTATE + 2 * level + cfg;
  endfunction

  function automatic int table_bits(int table_number);
    if (table_number >= ECC_TBL_SCH_APPEND) return HCACHE_APPEND_W;
    return ((table_number - ECC_TBL_TOK_QSTATE) & 1) ? CFG_BITS : STATE_BITS;
  endfunction

  // Worst scrub pass of a table at this build, in cycles
  function automatic longint pass_cycles(int table_number);
    if (table_number == ECC_TBL_SCH_APPEND) return longint'(NUM_SUBSCRIBERS) * APPEND_STEP;
    if (table_number == ECC_TBL_SCH_APPCPY) return longint'(NUM_SUBSCRIBERS) * COPY_STEP;
    return longint'(TOK_NODES[(table_number - ECC_TBL_TOK_QSTATE) >> 1]) * SWEEP_STEP;
  endfunction

  function automatic bit [127:0] stored_word(int table_number, int addr);
    case (table_number)
      ECC_TBL_TOK_QSTATE: return 128'(dut.u_tok.u_queue_lane.u_state_ram.u_ram.g_flops.mem[addr]);
      ECC_TBL_TOK_QCFG: return 128'(dut.u_tok.u_queue_lane.u_cfg_ram.u_ram.g_flops.mem[addr]);
      ECC_TBL_TOK_SSTATE: return 128'(dut.u_tok.u_sub_lane.u_state_ram.u_ram.g_flops.mem[addr]);
      ECC_TBL_TOK_SCFG: return 128'(dut.u_tok.u_sub_lane.u_cfg_ram.u_ram.g_flops.mem[addr]);
      ECC_TBL_TOK_GSTATE: return 128'(dut.u_tok.u_group_lane.u_state_ram.u_ram.g_flops.mem[addr]);
      ECC_TBL_TOK_GCFG: return 128'(dut.u_tok.u_group_lane.u_cfg_ram.u_ram.g_flops.mem[addr]);
      ECC_TBL_SCH_APPEND: return 128'(dut.u_sch.u_cache.g_bank[0].u_append.u_ram.g_flops.mem[addr]);
      default: return 128'(dut.u_sch.u_cache.g_bank[0].u_append_copy.u_ram.g_flops.mem[addr]);
    endcase
  endfunction

  task automatic flip_word(int table_number, int addr, int bit_index);
    case (table_number)
      ECC_TBL_TOK_QSTATE:
        dut.u_tok.u_queue_lane.u_state_ram.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
      ECC_TBL_TOK_QCFG:
        dut.u_tok.u_queue_lane.u_cfg_ram.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
      ECC_TBL_TOK_SSTATE:
        dut.u_tok.u_sub_lane.u_state_ram.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
      ECC_TBL_TOK_SCFG: dut.u_tok.u_sub_lane.u_cfg_ram.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
      ECC_TBL_TOK_GSTATE:
        dut.u_tok.u_group_lane.u_state_ram.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
      ECC_TBL_TOK_GCFG:
        dut.u_tok.u_group_lane.u_cfg_ram.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
      ECC_TBL_SCH_APPEND:
        dut.u_sch.u_cache.g_bank[0].u_append.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
      default: dut.u_sch.u_cache.g_bank[0].u_append_copy.u_ram.g_flops.mem[addr][bit_index] ^= 1'b1;
    endcase
  endtask

  // Address of a word in its table register: the node, or for the append
  // tables the queue number of the class 0 word of a subscriber
  function automatic int table_addr(int table_number, int index);
    return table_number >= ECC_TBL_SCH_APPEND ? qid(index, 0) : index;
  endfunction

  // One or two bit flips, told to the model. A double flip lands in one data
  // bit and one check bit.
  task automatic plant(int table_number, int index, int flips);
    int width = table_bits(table_number);
    int first = $urandom_range(0, width - 1);
    flip_word(table_number, index, first);
    if (flips == 2) flip_word(table_number, index, width + $urandom_range(0, 4));
    etm_model_ecc_plant(table_number, table_addr(table_number, index), flips);
  endtask

  task automatic check_clean(int table_number, int index);
    expect_true(ecc_ref_clean(stored_word(table_number, index), table_bits(table_number)),
                $sformatf("table %0d word %0d not written back", table_number, index));
  endtask

  // Registers of every table against the model
  task automatic read_ecc_registers();
    int value;
    for (int t = 0; t < ECC_TABLES; t++) begin
      rd(REG_ECC_BASE + 8 * t + REG_ECC_COUNT, value);
      rd(REG_ECC_BASE + 8 * t + REG_ECC_ADDR, value);
    end
  endtask

  task automatic settle_tables(int first_table, int last_table);
    longint longest = 0;
    for (int t = first_table; t <= last_table; t++)
      if (pass_cycles(t) > longest) longest = pass_cycles(t);
    wait_cycles(int'(longest) + 100);
    for (int t = first_table; t <= last_table; t++) etm_model_ecc_settled(t);
  endtask

  // Single flips in words of active nodes, corrected while traffic goes on,
  // then double flips in idle nodes, which the sweep replaces. A closed
  // configuration is opened again by a table write and carries traffic.
  task automatic test_ecc_tok();
    int value;
    int subs = 16;
    int busy_queue = qid(2, 0);
    int idle_sub = NUM_SUBSCRIBERS - 3;
    int idle_queue = qid(NUM_SUBSCRIBERS - 9, 0);
    int idle_group = NUM_GROUPS - 5;
    longint planted_at;
    longint lowest = etm_model_token_lowest();
    logic [127:0] entry;
    start();
    random_config(subs);
    set_enable(1'b1);
    random_traffic(packets(400), 0);
    quiet();

    // Single flips on the path of a busy queue and in its append word. The
    // copy is flipped for an idle subscriber, because every operation of a
    // queue writes both words, and a flip written over is never found.
    plant(tok_table(LVL_QUEUE, 0), busy_queue, 1);
    plant(tok_table(LVL_QUEUE, 1), busy_queue + 1, 1);
    plant(tok_table(LVL_SUB, 0), 2, 1);
    plant(tok_table(LVL_SUB, 1), 5, 1);
    plant(tok_table(LVL_GROUP, 0), 2, 1);
    plant(tok_table(LVL_GROUP, 1), 7, 1);
    plant(ECC_TBL_SCH_APPEND, 2, 1);
    plant(ECC_TBL_SCH_APPCPY, subs + 20, 1);
    for (int i = 0; i < 30; i++) enqueue(busy_queue, 64 + i);
    random_traffic(packets(400), 0);
    quiet();
    // The append word was read by the queue's first notice
    etm_model_ecc_settled(ECC_TBL_SCH_APPEND);
    settle_tables(ECC_TBL_TOK_QSTATE, ECC_TBL_TOK_GCFG);
    settle_tables(ECC_TBL_SCH_APPCPY, ECC_TBL_SCH_APPCPY);
    read_ecc_registers();
    check_clean(tok_table(LVL_QUEUE, 0), busy_queue);
    check_clean(tok_table(LVL_QUEUE, 1), busy_queue + 1);
    check_clean(tok_table(LVL_SUB, 0), 2);
    check_clean(tok_table(LVL_SUB, 1), 5);
    check_clean(tok_table(LVL_GROUP, 0), 2);
    check_clean(tok_table(LVL_GROUP, 1), 7);
    check_clean(ECC_TBL_SCH_APPEND, 2);
    check_clean(ECC_TBL_SCH_APPCPY, subs + 20);
    check_path_buckets(busy_queue);
    rd(REG_INT_STATUS, value);
    expect_true(value[INT_ECC_CORR] && !value[INT_ECC_UNCORR] && !value[INT_FATAL],
                $sformatf("INT_STATUS %02x after single flips", value));
    for (int t = ECC_TBL_TOK_QSTATE; t <= ECC_TBL_SCH_APPCPY; t++)
      wr(REG_ECC_BASE + 8 * t + REG_ECC_COUNT, 0);
    wr(REG_INT_STATUS, (1 << INT_ECC_CORR) | (1 << INT_ECC_UNCORR));
    read_ecc_registers();

    // Double flips in idle nodes while traffic runs elsewhere
    wr(REG_INT_ENABLE, 1 << INT_ECC_UNCORR);
    planted_at = now();
    plant(tok_table(LVL_QUEUE, 0), idle_queue + 1, 2);
    plant(tok_table(LVL_QUEUE, 1), idle_queue, 2);
    plant(tok_table(LVL_SUB, 0), idle_sub + 1, 2);
    plant(tok_table(LVL_SUB, 1), idle_sub, 2);
    plant(tok_table(LVL_GROUP, 0), idle_group + 1, 2);
    plant(tok_table(LVL_GROUP, 1), idle_group, 2);
    random_traffic(packets(200), 0);
    settle_tables(ECC_TBL_TOK_QSTATE, ECC_TBL_TOK_GCFG);
    quiet();
    read_ecc_registers();
    rd(REG_INT_STATUS, value);
    expect_true(value[INT_ECC_UNCORR] && !value[INT_FATAL],
                $sformatf("INT_STATUS %02x after double flips", value));
    expect_true(irq == 1'b1, "irq low with an uncorrectable bucket word");
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set by a bucket word");
    for (int level = 0; level < 3; level++) begin
      int node = level == 0 ? idle_queue : (level == 1 ? idle_sub : idle_group);
      bit [127:0] state = stored_word(tok_table(level, 0), node + 1);
      bit [127:0] cfg = stored_word(tok_table(level, 1), node);
      longint stamp = longint'(state[2*TOKEN_W+:TIME_W]);
      check_clean(tok_table(level, 0), node + 1);
      check_clean(tok_table(level, 1), node);
      expect_true(state[2*TOKEN_W-1:0] == {2{lowest[TOKEN_W-1:0]}},
                  $sformatf("level %0d bucket %0d not at the lowest value: %h", level, node + 1,
                            state[2*TOKEN_W-1:0]));
      expect_true(stamp >= planted_at - 16 && stamp <= now() + 16,
                  $sformatf("level %0d bucket %0d stamped %0d, planted at %0d", level, node + 1,
                            stamp, planted_at));
      expect_true(cfg[CFG_BITS-1:0] == {24'h0, 16'hFFFF, 16'hFFFF, 32'h0},
                  $sformatf("level %0d configuration %0d not closed: %h", level, node,
                            cfg[CFG_BITS-1:0]));
    end
    table_read(TBL_QUEUE_CFG, idle_queue, entry);
    table_read(TBL_SUB_CFG, idle_sub, entry);
    table_read(TBL_GROUP_CFG, idle_group, entry);

    // The closed queue and subscriber carry traffic again after their writes
    set_sub(idle_sub, 1, 0, 0, rate(gbps(2.0)), 0, burst(16384), burst(8192));
    set_queue(idle_queue, rate(gbps(1.5)), 0, burst(16384), burst(16384));
    set_queue(qid(idle_sub, NORMAL_CLASS));
    for (int i = 0; i < 40; i++) begin
      enqueue(idle_queue, 64 + 8 * i);
      enqueue(qid(idle_sub, NORMAL_CLASS), 128 + 4 * i);
    end
    random_traffic(packets(200), 0);
    quiet();
    check_path_buckets(idle_queue);
    check_path_buckets(qid(idle_sub, NORMAL_CLASS));
    read_ecc_registers();
  endtask

  // A scrub pass of every new table within its stated time while every
  // subscriber of the build is backlogged at line rate
  // Position of the scrubber or sweep of a table, to plant behind it
  function automatic int scrub_position(int table_number);
    case (table_number)
      ECC_TBL_TOK_QSTATE, ECC_TBL_TOK_QCFG: return int'(dut.u_tok.u_queue_lane.u_issue.sweep_node);
      ECC_TBL_TOK_SSTATE, ECC_TBL_TOK_SCFG: return int'(dut.u_tok.u_sub_lane.u_issue.sweep_node);
      ECC_TBL_TOK_GSTATE, ECC_TBL_TOK_GCFG: return int'(dut.u_tok.u_group_lane.u_issue.sweep_node);
      ECC_TBL_SCH_APPEND: return int'(dut.u_sch.u_cache.g_bank[0].u_append.u_scrub.scrub_addr);
      default: return int'(dut.u_sch.u_cache.g_bank[0].u_append_copy.u_scrub.scrub_addr);
    endcase
  endfunction

  // Busy words are written by traffic, so a flip in them may never be read.
  // Every eighth subscriber is idle, and so are the other classes of the
  // busy ones and every group but 0.
  function automatic bit scrub_idle(int table_number, int index);
    int level = (table_number - ECC_TBL_TOK_QSTATE) >> 1;
    if (table_number >= ECC_TBL_SCH_APPEND) return index % 8 == 7;
    if (((table_number - ECC_TBL_TOK_QSTATE) & 1) != 0) return 1'b1;
    if (level == LVL_GROUP) return index != 0;
    if (level == LVL_SUB) return index % 8 == 7;
    return (index / QUEUES_PER_SUBSCRIBER) % 8 == 7 ||
           index % QUEUES_PER_SUBSCRIBER != (index / QUEUES_PER_SUBSCRIBER) % QUEUES_PER_SUBSCRIBER;
  endfunction

  // Corrected-error event of a table's RAM at a word, in the cycle the
  // wrapper reports it
  function automatic bit scrub_event(int table_number, int index);
    case (table_number)
      ECC_TBL_TOK_QSTATE:
        return dut.u_tok.u_queue_lane.state_event_corr &&
               int'(dut.u_tok.u_queue_lane.state_event_addr) == index;
      ECC_TBL_TOK_QCFG:
        return dut.u_tok.u_queue_lane.cfg_event_corr &&
               int'(dut.u_tok.u_queue_lane.cfg_event_addr) == index;
      ECC_TBL_TOK_SSTATE:
        return dut.u_tok.u_sub_lane.state_event_corr &&
               int'(dut.u_tok.u_sub_lane.state_event_addr) == index;
      ECC_TBL_TOK_SCFG:
        return dut.u_tok.u_sub_lane.cfg_event_corr &&
               int'(dut.u_tok.u_sub_lane.cfg_event_addr) == index;
      ECC_TBL_TOK_GSTATE:
        return dut.u_tok.u_group_lane.state_event_corr &&
               int'(dut.u_tok.u_group_lane.state_event_addr) == index;
      ECC_TBL_TOK_GCFG:
        return dut.u_tok.u_group_lane.cfg_event_corr &&
               int'(dut.u_tok.u_group_lane.cfg_event_addr) == index;
      ECC_TBL_SCH_APPEND:
        return dut.u_sch.u_cache.append_event_corr[0] &&
               (int'(dut.u_sch.u_cache.append_event_addr) & (NUM_SUBSCRIBERS - 1)) == index;
      default:
        return dut.u_sch.u_cache.copy_event_corr[0] &&
               (int'(dut.u_sch.u_cache.copy_event_addr) & (NUM_SUBSCRIBERS - 1)) == index;
    endcase
  endfunction

  // A flip in the idle word just behind the scrubber of every new table is
  // found after close to a full pass, while every busy subscriber is
  // backlogged at line rate. The pass is timed from the error event, and
  // the registers are polled only to confirm the count.
  task automatic test_ecc_scrub_pass();
    localparam int POLL = 100;
    // Plant to the event: the flip lands behind the read in flight, and the
    // wrapper reports two cycles after its read
    localparam int EVENT_LAG = 4;
    longint started;
    longint first_release;
    longint found[ECC_TBL_TOK_QSTATE:ECC_TBL_SCH_APPCPY];
    bit     seen[ECC_TBL_TOK_QSTATE:ECC_TBL_SCH_APPCPY];
    int     planted[ECC_TBL_TOK_QSTATE:ECC_TBL_SCH_APPCPY];
    int     seen_count = 0;
    int     value;
    int     spare[$];
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20);
    for (int s = 0; s < NUM_SUBSCRIBERS; s++)
      if (s % 8 != 7) add_feed(qid(s, s % QUEUES_PER_SUBSCRIBER), 4, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(2000);

    for (int t = ECC_TBL_TOK_QSTATE; t <= ECC_TBL_SCH_APPCPY; t++) begin
      int nodes = t >= ECC_TBL_SCH_APPEND ? NUM_SUBSCRIBERS : TOK_NODES[(t - ECC_TBL_TOK_QSTATE) >> 1];
      int index = scrub_position(t);
      do index = (index + nodes - 1) % nodes; while (!scrub_idle(t, index));
      plant(t, index, 1);
      planted[t] = index;
      seen[t] = 1'b0;
    end
    started = now();
    first_release = releases;
    fork
      while (seen_count < $size(planted) && now() - started < pass_cycles(ECC_TBL_SCH_APPEND)) begin
        @(posedge clk);
        for (int t = ECC_TBL_TOK_QSTATE; t <= ECC_TBL_SCH_APPCPY; t++)
          if (!seen[t] && scrub_event(t, planted[t])) begin
            found[t] = now();
            seen[t] = 1'b1;
            seen_count++;
          end
      end
    join_none
    for (int t = ECC_TBL_TOK_QSTATE; t <= ECC_TBL_SCH_APPCPY; t++) spare.push_back(t);
    while (spare.size() > 0 && now() - started < pass_cycles(ECC_TBL_SCH_APPEND)) begin
      wait_cycles(POLL);
      for (int i = spare.size() - 1; i >= 0; i--) begin
        rd(REG_ECC_BASE + 8 * spare[i] + REG_ECC_COUNT, value);
        if (value[15:0] != 0) begin
          expect_true(seen[spare[i]], $sformatf("table %0d counted an error at no event",
                                                spare[i]));
          if (seen[spare[i]])
            figure($sformatf("scrub_pass_table_%0d", spare[i]), real'(found[spare[i]] - started),
                   "cycles", real'(pass_cycles(spare[i]) + EVENT_LAG), 1'b0);
          spare.delete(i);
        end
      end
    end
    expect_true(spare.size() == 0, $sformatf("%0d tables not scrubbed in time", spare.size()));
    figure("ecc_scrub_throughput", real'(releases - first_release) / (real'(now() - started) / 2.0),
           "releases/slot", 0.99, 1'b1);
    for (int t = ECC_TBL_TOK_QSTATE; t <= ECC_TBL_SCH_APPCPY; t++) etm_model_ecc_settled(t);
    quiet();
    read_ecc_registers();
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set by single flips");
  endtask

  // A double-bit error in a cache-tail word stops the block at its first
  // owner read. Every handle released before the stop is released once and
  // in its queue's order, and a reset recovers the block.
  task automatic cache_tail_fatal(int table_number);
    int     value;
    int     sub = 6;
    int     queue = qid(sub, 0);
    int     other = qid(9, NORMAL_CLASS);
    int     waited;
    int     after_stop;
    int     seen[int];
    int     last_of[int];
    int     first;
    start();
    first = next_handle;
    wr(REG_INT_ENABLE, 1 << INT_FATAL);
    set_sub(sub, 0, 1);
    set_enable(1'b1);
    deq_ready_pct = 30;
    for (int i = 0; i < 12; i++) begin
      enqueue(queue, 64 + i);
      enqueue(other, 64);
    end
    wait_releases(4);
    if (table_number == ECC_TBL_SCH_APPEND) begin
      // The next notice of the queue reads its append word
      plant(table_number, sub, 2);
      for (int i = 0; i < 4; i++) enqueue(queue, 128 + i);
    end else begin
      // The next pick of the subscriber reads the copy
      plant(table_number, sub, 2);
    end
    expect_true(etm_model_ecc_fatal() != 0, "model predicts no stop for a cache-tail error");
    waited = 0;
    while (!dut.fatal && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(dut.fatal, $sformatf("cache-tail error in table %0d did not stop the block",
                                     table_number));

    model_live = 1'b0;
    deq_ready_pct = 100;
    after_stop = 0;
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      if (enq_tready) begin
        expect_true(0, "enqueue TREADY high in the fatal state");
        break;
      end
      if (deq_tvalid && deq_tready) after_stop++;
    end
    expect_true(after_stop <= 1, $sformatf("%0d descriptors released after the fatal stop", after_stop));
    foreach (released_handles[i]) begin
      int handle = released_handles[i];
      int q = handle_queue[handle];
      expect_true(!seen.exists(handle), $sformatf("handle %08x released twice", handle));
      seen[handle] = 1;
      if (last_of.exists(q))
        expect_true(handle > last_of[q], $sformatf("handle %08x of queue %0d out of order", handle, q));
      last_of[q] = handle;
    end

    // No handle of a queue is missing ahead of its last release
    foreach (handle_queue[handle]) begin
      int q = handle_queue[handle];
      if (handle >= first && last_of.exists(q) && handle < last_of[q])
        expect_true(seen.exists(handle), $sformatf("handle %08x of queue %0d lost before the stop",
                                                   handle, q));
    end
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b1, "STATUS.FATAL clear in the fatal state");
    rd(REG_INT_STATUS, value);
    expect_true(value[INT_FATAL], "INT_STATUS.FATAL clear in the fatal state");
    expect_true(irq == 1'b1, "irq low in the fatal state");
    rd(REG_ECC_BASE + 8 * table_number + REG_ECC_ADDR, value);
    expect_true(value[31] && value[30] && value[15:0] == queue,
                $sformatf("table %0d ECC_ADDR %08x, queue %0d", table_number, value, queue));
    rd(REG_ECC_BASE + 8 * table_number + REG_ECC_COUNT, value);
    expect_true(value[31:16] >= etm_model_ecc_uncorr_floor(table_number),
                $sformatf("table %0d ECC_COUNT %08x", table_number, value));

    // Recovery with traffic
    apply_reset(5);
    wait_init();
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set after the reset");
    random_config(8);
    set_enable(1'b1);
    random_traffic(300, 0);
    quiet();
    expect_true(!dut.fatal, "fatal after the recovery");
    expect_true(releases > 200, $sformatf("only %0d releases after the recovery", releases));
    read_ecc_registers();
  endtask

  task automatic test_ecc_cache_fatal();
    cache_tail_fatal(ECC_TBL_SCH_APPEND);
    cache_tail_fatal(ECC_TBL_SCH_APPCPY);
  endtask

  // Uncorrectable bucket words of two parked subscribers, each with a jumbo
  // debt. The bucket of the first is read by a table read, whose lane
  // operation falls between the command and its status. The second is left
  // to the lane's own reads (refresh or evaluation), and the test takes the
  // cycle of that read from the error event, because the sweep position is
  // not the model's to predict. The model's buckets take the lowest value at
  // the replacement, and its peak bound covers every window around it.
  task automatic test_ecc_tok_debt();
    int           read_sub = 4;
    int           swept_sub = 9;
    int           read_queue = qid(read_sub, NORMAL_CLASS);
    int           swept_queue = qid(swept_sub, NORMAL_CLASS);
    real          read_gbps = 10.0;
    real          swept_gbps = 5.0;
    real          read_rate;
    real          swept_rate;
    int           jumbos = 4;
    longint       lowest = etm_model_token_lowest();
    longint       read_at;
    longint       swept_at = -1;
    longint       resumed[2];
    real          stated[2];
    logic [127:0] entry;
    void'($value$plusargs("READ_GBPS=%f", read_gbps));
    void'($value$plusargs("SWEPT_GBPS=%f", swept_gbps));
    read_rate  = gbps(read_gbps);
    swept_rate = gbps(swept_gbps);
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20, 20);
    set_sub(read_sub, 0, 0, 0, rate(read_rate), 0, burst(2048), burst(2048));
    set_sub(swept_sub, 0, 0, 0, rate(swept_rate), 0, burst(2048), burst(2048));
    set_enable(1'b1);
    for (int i = 0; i < jumbos; i++) begin
      enqueue(read_queue, 9216);
      enqueue(swept_queue, 9216);
    end
    wait_releases(2);
    wait_cycles(50);
    expect_true(etm_model_bucket(LVL_SUB, read_sub, 0) < 0 &&
                etm_model_bucket(LVL_SUB, swept_sub, 0) < 0, "subscribers not parked in debt");

    fork
      begin
        while (swept_at < 0) begin
          @(posedge clk);
          if (dut.u_tok.u_sub_lane.state_event_uncorr &&
              int'(dut.u_tok.u_sub_lane.state_event_addr) == swept_sub) begin
            swept_at = now();
            etm_model_tok_replaced(LVL_SUB, swept_sub, swept_at - 24, swept_at);
          end
        end
      end
      begin
        plant(tok_table(LVL_SUB, 0), swept_sub, 2);
        plant(tok_table(LVL_SUB, 0), read_sub, 2);
        read_at = now();
        etm_model_tok_replaced(LVL_SUB, read_sub, read_at, read_at + 400);
        table_read(TBL_SUB_BUCKET, read_sub, entry);
        expect_true(now() <= read_at + 400, "bucket read outside its stated window");
        expect_true(entry[63:32] == 32'(lowest >>> 8), $sformatf(
                    "replaced peak bucket %0d bytes, expected %0d", $signed(entry[63:32]),
                    lowest >>> 8));
      end
    join
    fork
      begin
        while (release_count[read_queue] < 2) @(posedge clk);
        resumed[0] = now();
      end
      begin
        while (release_count[swept_queue] < 2) @(posedge clk);
        resumed[1] = now();
      end
    join_none
    settle_tables(ECC_TBL_TOK_SSTATE, ECC_TBL_TOK_SSTATE);

    // Every jumbo leaves after the lowest bucket has refilled at the slower
    // rate, which can take longer than quiet() waits
    begin
      real    slower = read_rate < swept_rate ? read_rate : swept_rate;
      longint limit = longint'((real'(-lowest) / 256.0 + jumbos * 9236.0) / slower) + 20000;
      while ((release_count[read_queue] < jumbos || release_count[swept_queue] < jumbos) &&
             now() - read_at < limit)
        @(posedge clk);
    end
    quiet();
    expect_true(release_count[read_queue] == jumbos && release_count[swept_queue] == jumbos,
                "jumbos left behind");
    check_buckets(LVL_SUB, read_sub);
    check_buckets(LVL_SUB, swept_sub);
    read_ecc_registers();

    // Delay from the replacement to the next release, against the lowest
    // bucket refilled at the peak rate
    stated[0] = real'(-lowest) / 256.0 / read_rate;
    stated[1] = real'(-lowest) / 256.0 / swept_rate;
    $display("lowest bucket %0d bytes, stated refill %0.0f and %0.0f cycles", lowest >>> 8,
             stated[0], stated[1]);
    figure("ecc_debt_delay_read", real'(resumed[0] - read_at) / stated[0], "x refill", 1.05,
           1'b0);
    figure("ecc_debt_delay_swept", real'(resumed[1] - swept_at) / stated[1], "x refill", 1.05,
           1'b0);
  endtask

  // A closed configuration found by the refresh sweep on a subscriber with a
  // full bucket, whose descriptors were stored while decisions were stopped,
  // because admission refuses them once the subscriber is closed. The
  // subscriber may still be picked on its headroom in the scheduler until the
  // headroom of its next release is applied, and then takes no decision
  // until its configuration is written again. The model holds every later
  // pick to the closed codes.
  task automatic test_ecc_closed_idle();
    int     sub = 5;
    int     queue = qid(sub, NORMAL_CLASS);
    int     offered = 24;
    longint sent;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20, 20);
    set_sub(sub, 0, 0, 0, rate(gbps(10.0)), 0, burst(65536), burst(2048));
    set_enable(1'b1);
    enqueue(queue, 1000);
    quiet();

    set_enable(1'b0);
    for (int i = 0; i < offered; i++) enqueue(queue, 1000);
    wait_enqueued();
    plant(tok_table(LVL_SUB, 1), sub, 2);
    settle_tables(ECC_TBL_TOK_SCFG, ECC_TBL_TOK_SCFG);
    set_enable(1'b1);
    wait_cycles(20000);
    sent = release_count[queue] - 1;
    $display("closed subscriber released %0d of %0d on its old headroom", sent, offered);
    expect_true(sent < offered, "a closed subscriber released everything offered");
    expect_true(sent <= PRIO_CREDIT + NORMAL_CREDIT + 2,
                $sformatf("%0d releases of a closed subscriber, more than its port's credits",
                          sent));
    read_ecc_registers();

    // The restored subscriber sends the rest
    set_sub(sub, 0, 0, 0, rate(gbps(10.0)), 0, burst(65536), burst(2048));
    quiet();
    expect_true(release_count[queue] == offered + 1, "restored subscriber left packets behind");
    check_path_buckets(queue);
  endtask

  // A notice reads an append word whose cache-tail and uncached count are
  // both flipped, so its refill decision would start a chain at a descriptor
  // beyond the store. No refill request of the queue may leave, and the
  // block stops.
  task automatic test_ecc_cache_refill();
    int sub = 6;
    int queue = qid(sub, 0);
    int requests = 0;
    int waited = 0;
    start();
    set_sub(sub, 0, 1);
    port_pause[0] <= 1'b1;
    set_enable(1'b1);
    for (int i = 0; i < 2; i++) enqueue(queue, 64 + i);
    wait_enqueued();
    wait_cycles(200);
    expect_true(!dut.fatal, "stopped before the error was planted");

    flip_word(ECC_TBL_SCH_APPEND, sub, HCACHE_AP_UNC_LSB);
    flip_word(ECC_TBL_SCH_APPEND, sub, HCACHE_AP_TAIL_LSB + 15);
    etm_model_ecc_plant(ECC_TBL_SCH_APPEND, queue, 2);
    fork
      enqueue(queue, 300);
      while (waited < 2000) begin
        @(posedge clk);
        waited++;
        if (dut.u_sch.u_cache.refill_valid && dut.u_sch.u_cache.refill_queue == queue) requests++;
      end
    join
    model_live = 1'b0;
    expect_true(dut.fatal, "an uncorrectable append word at a notice did not stop the block");
    expect_true(requests == 0, $sformatf("%0d refill requests from a bad cache-tail", requests));
    port_pause[0] <= 1'b0;
    wait_cycles(500);
  endtask

  // DR-8: priority enable refused while class 0 is staged
  task automatic test_dr08();
    logic [127:0] entry;
    int resp;
    int sub = 3;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_sub(sub, 0, 0);
    port_pause[0] <= 1'b1;
    set_enable(1'b1);
    for (int i = 0; i < 6; i++) begin
      enqueue(qid(sub, 0), 64 + i);
      enqueue(qid(sub, NORMAL_CLASS), 128 + i);
    end
    wait_enqueued();
    wait_cycles(200);
    set_sub(sub, 0, 1);
    rd(REG_TBL_STATUS, resp);
    set_sub(sub, 5, 0);
    table_read(TBL_SUB_CFG, sub, entry);
    set_group(0, 2);
    for (int i = 0; i < 4; i++) enqueue(qid(sub, 0), 256 + i);
    wait_cycles(200);
    port_pause[0] <= 1'b0;
    quiet();
    set_sub(sub, 0, 1);
    table_read(TBL_SUB_CFG, sub, entry);
    for (int i = 0; i < 4; i++) enqueue(qid(sub, 0), 512 + i);
    quiet();
  endtask

  // DR-9: parking with equal and unequal committed and peak rates
  typedef struct {
    longint cycle;
    longint peak;
    longint saved;
    longint late;
    longint pick_wait;
  } dr09_release_t;

  task automatic test_dr09();
    int            subs = NUM_SUBSCRIBERS < 256 ? NUM_SUBSCRIBERS : 256;
    real           coded = etm_model_rate_value(rate(0.9 * 42.0 / real'(subs)));
    string         random_state = process::self().get_randstate();
    bit            loaded = 1'b0;
    int            counts[int];
    longint        window_bytes[int];
    longint        due[int];
    longint        woken[int];
    longint        pick_times[int][$];
    longint        pick_wakes[int][$];
    dr09_release_t first[int];
    dr09_release_t last[int];
    longint        late_sum = 0;
    longint        late_count = 0;
    longint        late_worst = 0;
    int            above_zero = 0;
    int            worst_sub = -1;
    real           worst = 0.0;

    fork
      // The load runs with the random state the task had, so its draws and
      // its figure are those of the same test without the monitor.
      begin
        process::self().set_randstate(random_state);
        parking_load(1'b1, packets(40000));
        loaded = 1'b1;
      end

      // Wake-ups, picks and releases of the subscribers while fed
      begin
        bit     released;
        int     sub;
        longint t;
        wait (feeding);
        while (feeding) begin
          @(posedge clk);
          t = now();
          released = deq_tvalid && deq_tready;
          sub = int'(deq_tdata[47:32]) / QUEUES_PER_SUBSCRIBER;
          if (dut.whl_sch_wake_valid[LVL_SUB] && dut.sch_whl_wake_ready[LVL_SUB] &&
              dut.whl_sch_wake_kind[LVL_SUB] == 0 &&
              !woken.exists(int'(dut.whl_sch_wake_node[LVL_SUB])))
            woken[int'(dut.whl_sch_wake_node[LVL_SUB])] = t;
          if (dut.sch_mon_valid && !dut.sch_mon_spent) begin
            int picked = int'(dut.sch_mon_data[DEC_SUB_LSB+:14]);
            pick_times[picked].push_back(t);
            pick_wakes[picked].push_back(woken.exists(picked) ? woken[picked] : -1);
            woken.delete(picked);
          end

          // Bucket after the release, once the monitor has applied it
          @(negedge clk);
          if (released && feeding) begin
            dr09_release_t entry;
            longint pick = -1;
            longint wake = -1;
            if (pick_times[sub].size() > 0) begin
              pick = pick_times[sub].pop_front();
              wake = pick_wakes[sub].pop_front();
            end
            if (!counts.exists(sub)) counts[sub] = 0;
            counts[sub]++;
            entry.cycle = t;
            entry.peak = etm_model_bucket(LVL_SUB, sub, 0);
            entry.saved = entry.peak + 256 * longint'(etm_model_last_debit());
            entry.late = due.exists(sub) && wake >= 0 ? wake - due[sub] : -1;
            entry.pick_wait = wake >= 0 ? pick - wake : -1;
            if (entry.late >= 0 && counts[sub] > warmup_releases) begin
              late_sum += entry.late;
              late_count++;
              if (entry.late > late_worst) late_worst = entry.late;
            end

            // Fine slot of the zero crossing, counted from the token engine's cycle
            if (entry.peak < 0)
              due[sub] = 16 * longint'($ceil((real'(t + 1) + real'(-entry.peak) / 256.0 / coded) /
                                             16.0));
            else due.delete(sub);

            if (counts[sub] == warmup_releases) begin
              first[sub] = entry;
              window_bytes[sub] = 0;
            end else if (counts[sub] > warmup_releases) begin
              last[sub] = entry;
              window_bytes[sub] += etm_model_last_debit();
            end
          end
        end
        wait (loaded);
      end
    join

    // Window accounting of the subscriber with the largest error
    foreach (last[s]) begin
      real error = error_percent(real'(window_bytes[s]) / real'(last[s].cycle - first[s].cycle),
                                 0.9 * 42.0 / real'(subs));
      if (first[s].peak >= 0) above_zero++;
      if (error > worst) begin
        worst = error;
        worst_sub = s;
      end
    end
    if (worst_sub >= 0) begin
      dr09_release_t a = first[worst_sub];
      dr09_release_t b = last[worst_sub];
      longint span = b.cycle - a.cycle;
      $display("subscriber %0d: %0d bytes in %0d cycles, %0.2f at the coded rate, error %0.4f %%",
               worst_sub, window_bytes[worst_sub], span, coded * real'(span), worst);
      $display("subscriber %0d: bucket %0.2f and %0.2f bytes, %0.2f and %0.2f saved", worst_sub,
               real'(a.peak) / 256.0, real'(b.peak) / 256.0, real'(a.saved) / 256.0,
               real'(b.saved) / 256.0);
      $display("subscriber %0d: wake-up %0d and %0d cycles late, picked %0d and %0d cycles later",
               worst_sub, a.late, b.late, a.pick_wait, b.pick_wait);
    end
    $display("peak wake-ups behind their wheel slot: %0d cycles on average, %0d at worst",
             late_count > 0 ? late_sum / late_count : 0, late_worst);
    $display("%0d of %0d subscribers with the bucket above zero at the window start", above_zero,
             subs);
    activation_figures("dr09_parking");
  endtask

  // DR-10: committed 0 and half the parent rate, equal weights: 25/75
  task automatic test_dr10();
    real    parent = gbps(10.0);
    longint start_bytes[2];
    real    share;
    start();
    warmup_releases = 6;
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_group(0, 0, rate(parent), 0, burst(256));
    set_sub(0, 0, 0, 0, rate(parent), 0, burst(1024), burst(256));
    set_sub(1, 0, 0, 0, rate(parent), rate(parent / 2.0), burst(1024), burst(256));
    add_feed(qid(0, NORMAL_CLASS), 8, 64, 64);
    add_feed(qid(1, NORMAL_CLASS), 8, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(200);
    start_bytes[0] = release_bytes[qid(0, NORMAL_CLASS)];
    start_bytes[1] = release_bytes[qid(1, NORMAL_CLASS)];
    wait_cycles(packets(60000));
    share = real'(release_bytes[qid(1, NORMAL_CLASS)] - start_bytes[1]) /
        real'(release_bytes[qid(1, NORMAL_CLASS)] - start_bytes[1] +
              release_bytes[qid(0, NORMAL_CLASS)] - start_bytes[0]);
    $display("committed subscriber share %0.4f", share);
    for (int s = 0; s < 2; s++)
      $display("subscriber %0d: %0d picks, %0d with its committed flag", s,
               etm_model_stat(LVL_SUB, s, STAT_PICKS), etm_model_stat(LVL_SUB, s, STAT_COMMITTED_PICKS));
    figure("dr10_committed_share_error", error_percent(share, 0.75), "%", 2.0, 1'b0);
    feeding = 1'b0;
    quiet();
  endtask

  // DR-11: fairness at mixed sizes up to 9,216 bytes with a small quantum
  task automatic test_dr11();
    fairness("fairness_mixed", 64, 9196, PORT_RATE_MAX, packets(10000));
  endtask

  // DR-12: priority on port 3 with ports 0 to 2 saturated, both modes
  task automatic test_dr12();
    int queue = qid(1, 0);
    start();
    etm_model_set_band_check(64);
    for (int g = 0; g < 4; g++) set_group(g, g);
    set_sub(1, 3, 1);
    for (int s = 2; s < 14; s++) begin
      set_sub(s, s % 3);
      add_feed(qid(s, NORMAL_CLASS), 8, 64, 64);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    probe_queue[queue] = 1'b1;
    wait_cycles(2000);
    for (int i = 0; i < packets(20); i++) begin
      probe(queue);
      wait_cycles($urandom_range(100, 400));
    end
    latency_figure("dr12_prio_latency_port3", queue, 32.0);
    feeding = 1'b0;
    quiet();
    set_enable(1'b0);
    wait_cycles(100);

    // Same probes in 1x100G mode with every other queue backlogged
    feeds.delete();
    latency_max.delete();
    latency_count.delete();
    loaded_latency(1'b1, 0, packets(20) / 4);
  endtask

  // DR-13: priority credits used up while normal credits remain
  task automatic test_dr13();
    int prio_sub = 1;
    int other = 2;
    int prio_queue = qid(prio_sub, 0);
    int normal_queue = qid(prio_sub, NORMAL_CLASS);
    int mismatches = 0;
    int checked = 0;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_sub(prio_sub, 0, 1, .committed(rate(gbps(10.0))), .committed_burst(burst(65536)));
    set_sub(other, 0, 0, .committed(rate(gbps(10.0))), .committed_burst(burst(65536)));
    set_enable(1'b1);

    // Headroom is real only after a release through every node
    enqueue(prio_queue, 64);
    enqueue(normal_queue, 64);
    enqueue(qid(other, NORMAL_CLASS), 64);
    quiet(50);

    log_decisions = 1'b1;
    for (int offset = 0; offset < 8; offset++) begin
      int first = decision_log.size();
      int prio_picks = 0;
      int normal_picks = 0;
      port_pause[0] <= 1'b1;
      wait_cycles(8);

      // Four priority decisions staged, two more held in the queue
      for (int i = 0; i < 6; i++) enqueue(prio_queue, 64 + i);
      wait_enqueued();
      wait_cycles(40);

      // Normal work on the same subscriber, priority arriving some slots later
      enqueue(normal_queue, 100 + offset);
      wait_cycles(2 * offset);
      enqueue(prio_queue, 200 + offset);
      enqueue(qid(other, NORMAL_CLASS), 300 + offset);
      enqueue(normal_queue, 400 + offset);
      wait_enqueued();
      wait_cycles(100);

      for (int i = first; i < decision_log.size(); i++) begin
        if (decision_log[i].spent || decision_log[i].sub != prio_sub) continue;
        if (decision_log[i].prio) prio_picks++;
        else normal_picks++;
      end
      expect_true(prio_picks == 4 && normal_picks >= 2,
                  $sformatf("round %0d: %0d priority and %0d normal decisions in the pause",
                            offset, prio_picks, normal_picks));
      port_pause[0] <= 1'b0;
      wait_drained();
    end

    // PRIO bit against the class of the queue served
    foreach (decision_log[i]) begin
      if (decision_log[i].spent) continue;
      checked++;
      if (decision_log[i].prio != (decision_log[i].queue == prio_queue)) mismatches++;
    end
    $display("%0d decisions checked, %0d with a PRIO bit that does not match the queue class",
             checked, mismatches);
    expect_true(mismatches == 0, "descriptor carried by a decision of the other credit class");
    quiet();
    check_path_buckets(prio_queue);
  endtask

  // DR-14: two committed packets in flight, then the committed wake-up
  task automatic test_dr14();
    int     sub = 1;
    int     sibling = 2;
    int     queue = qid(sub, NORMAL_CLASS);
    int     code = rate(gbps(0.01));
    longint period = longint'($ceil(84.0 / etm_model_rate_value(code)));
    longint window = 5 * period + 5000;
    longint bucket;
    longint zero_time;
    longint first_pick = -1;
    longint pick_times[$];
    int     returned = 0;
    start();
    set_sub(sub, 0, .committed(code), .committed_burst(burst(256)));
    set_sub(sibling, 0, .committed(rate(10.0)));
    set_enable(1'b1);

    // The write's configuration return gives C_h the 256-byte burst, so the
    // first packet is served on committed tokens and leaves C at about 100
    // bytes
    enqueue(queue, 136);
    quiet(50);
    bucket = etm_model_bucket(LVL_SUB, sub, 1);
    expect_true(bucket >= 90 * 256 && bucket <= 110 * 256,
                $sformatf("committed bucket %0.1f bytes before the 1,500-byte packets",
                          real'(bucket) / 256.0));

    // Two 1,500-byte packets picked back to back. The port is paused so that
    // both are in flight on committed tokens however far apart the picks are.
    set_enable(1'b0);
    enqueue(queue, 1500);
    enqueue(queue, 1500);
    wait_enqueued();
    wait_cycles(20);
    clear_stats();
    log_decisions = 1'b1;
    trace_queue = queue;
    port_pause[0] <= 1'b1;
    set_enable(1'b1);
    wait_cycles(200);
    port_pause[0] <= 1'b0;
    wait_releases(2);
    wait_cycles(100);
    foreach (decision_log[i])
      if (!decision_log[i].spent && decision_log[i].sub == sub) begin
        pick_times.push_back(decision_log[i].cycle);
        expect_true(decision_log[i].cflag[1],
                    "1,500-byte packet not served on committed tokens");
      end
    expect_true(pick_times.size() == 2 && trace_times.size() == 2 &&
                pick_times[1] < trace_times[0],
                "second 1,500-byte packet not picked before the first release");
    if (pick_times.size() == 2 && trace_times.size() == 2)
      $display("1,500-byte packets picked at %0d and %0d, released at %0d and %0d", pick_times[0],
               pick_times[1], trace_times[0], trace_times[1]);
    expect_true(trace_times.size() == 2 && trace_times[1] - trace_times[0] == 2,
                "1,500-byte packets not released on consecutive slots");

    bucket = etm_model_bucket(LVL_SUB, sub, 1);
    zero_time = etm_model_stat(LVL_SUB, sub, STAT_LAST_RELEASE) +
        longint'($ceil(real'(-bucket) / 256.0 / etm_model_rate_value(code)));
    $display("committed bucket %0.1f bytes after the second release, back at zero at cycle %0d",
             real'(bucket) / 256.0, zero_time);
    expect_true(bucket < 0, "committed bucket not negative after the 1,500-byte packets");

    // Sibling keeps the committed list busy, the subscriber waits behind it
    add_feed(qid(sibling, NORMAL_CLASS), 32, 1500, 1500);
    feeding = 1'b1;
    wait_cycles(300);
    add_feed(queue, 4, 64, 64);
    while (now() < zero_time + window) wait_cycles(1000);

    foreach (decision_log[i]) begin
      if (decision_log[i].spent || decision_log[i].sub != sub) continue;
      if (decision_log[i].cycle <= trace_times[0]) continue;
      if (!decision_log[i].cflag[1]) continue;
      if (first_pick < 0) first_pick = decision_log[i].cycle;
      if (decision_log[i].cycle <= zero_time + window) returned++;
    end
    expect_true(first_pick < 0 || first_pick >= zero_time - 1,
                $sformatf("committed pick at cycle %0d, before C returned to zero at %0d",
                          first_pick, zero_time));
    figure("dr14_committed_return", real'(first_pick < 0 ? window : first_pick - zero_time),
           "cycles", 400.0, 1'b0);
    figure("dr14_committed_picks", real'(returned), "picks", 5.0, 1'b1);
    feeding = 1'b0;
    quiet();
    check_path_buckets(queue);
  endtask

  // DR-15: committed wake-up of a node waiting behind others in the excess list
  task automatic test_dr15();
    int     a = 1;
    int     b = 2;
    int     d = 3;
    int     qa = qid(a, NORMAL_CLASS);
    int     qb = qid(b, NORMAL_CLASS);
    int     qd = qid(d, NORMAL_CLASS);
    int     code = rate(4.6875);
    int     picks = 0;
    int     waited = 0;
    longint bucket;
    longint zero_time;
    longint start_count[3];
    longint gained[3];
    real    share;
    start();
    set_group(0, 0);
    set_sub(a, 0, .committed(code), .committed_burst(burst(256)));
    set_sub(b, 0, .committed(rate(10.0)));
    set_sub(d, 0);
    set_enable(1'b1);

    // Committed headroom is real only after a release
    enqueue(qa, 64);
    enqueue(qb, 64);
    enqueue(qd, 64);
    quiet(50);

    // B fills the port on committed tokens, D waits in the excess list
    log_decisions = 1'b1;
    add_feed(qb, 32, 64, 64);
    add_feed(qd, 8, 64, 64);
    feeding = 1'b1;
    wait_cycles(500);

    // Jumbo frames on committed tokens drive A far below zero
    enqueue(qa, 9196);
    enqueue(qa, 9196);
    add_feed(qa, 32, 64, 64);
    forever begin
      wait_cycles(20);
      waited += 20;
      picks = 0;
      foreach (decision_log[i])
        if (!decision_log[i].spent && decision_log[i].queue == qa) picks++;
      if (release_count.exists(qa) && release_count[qa] >= 3 &&
          release_count[qa] == longint'(picks) + 1)
        break;
      if (waited > 50000) break;
    end
    bucket = etm_model_bucket(LVL_SUB, a, 1);
    zero_time = etm_model_stat(LVL_SUB, a, STAT_LAST_RELEASE) +
        longint'($ceil(real'(-bucket) / 256.0 / etm_model_rate_value(code)));
    expect_true(bucket < 0, $sformatf("committed bucket of A at %0.1f bytes after the jumbo frames",
                                      real'(bucket) / 256.0));
    $display("A: %0d picks released, committed bucket %0.1f bytes, back at zero at cycle %0d",
             picks, real'(bucket) / 256.0, zero_time);

    // A and B alternate once A is back
    while (now() < zero_time + 1000) wait_cycles(10);
    start_count[0] = release_count[qa];
    start_count[1] = release_count[qb];
    start_count[2] = release_count.exists(qd) ? release_count[qd] : 0;
    wait_cycles(packets(8000));
    gained[0] = release_count[qa] - start_count[0];
    gained[1] = release_count[qb] - start_count[1];
    gained[2] = (release_count.exists(qd) ? release_count[qd] : 0) - start_count[2];
    share = real'(gained[0]) / real'(gained[0] + gained[1] > 0 ? gained[0] + gained[1] : 1);
    $display("releases after A's return: A %0d, B %0d, D %0d, A's share %0.4f", gained[0],
             gained[1], gained[2], share);
    figure("dr15_committed_share_error", error_percent(share, 0.5), "%", 2.0, 1'b0);
    feeding = 1'b0;
    quiet();
    check_path_buckets(qa);
  endtask

  // DR-16: priority packet behind seven staged jumbo frames on a 100G port
  task automatic test_dr16();
    int  sub = 1;
    int  normal = qid(sub, NORMAL_CLASS);
    int  prio_queue = qid(sub, 0);
    int  staged = 0;
    int  waited = 0;
    real target = $ceil((9216.0 + 20.0) / 31.25) + 32.0;
    start();
    set_port(0, 'h1F40);
    set_sub(sub, 0, 1, .peak(rate(gbps(25.0))), .peak_burst(burst(56064)));
    set_enable(1'b1, 1'b1);

    // Peak headroom after one release covers seven jumbo debits, not eight
    enqueue(normal, 64);
    quiet(50);

    // The paused port's budget ahead (its 16,384-byte burst) admits two
    // jumbo decisions, and the two slots before the sum of the in-flight
    // debits catches up may add two more.
    port_pause[0] <= 1'b1;
    log_decisions = 1'b1;
    for (int i = 0; i < 7; i++) enqueue(normal, 9216);
    while (waited < 2000) begin
      wait_cycles(10);
      waited += 10;
    end
    foreach (decision_log[i])
      if (!decision_log[i].spent && decision_log[i].queue == normal) staged++;
    $display("%0d jumbo frames decided while the port is paused", staged);
    expect_true(staged >= 1 && staged <= 4,
                $sformatf("%0d jumbo frames decided against a 16,384-byte budget", staged));

    // Priority arrival as the port resumes
    probe_queue[prio_queue] = 1'b1;
    port_pause[0] <= 1'b0;
    probe(prio_queue);
    latency_figure("dr16_prio_latency", prio_queue, target);
    quiet();
  endtask

  // DR-17: peak rate raised on a parked subscriber
  task automatic test_dr17();
    int     sub = 5;
    int     queue = qid(sub, NORMAL_CLASS);
    int     slow = rate(gbps(0.000256));
    int     fast = rate(gbps(1.0));
    longint bucket;
    longint write_time;
    longint zero_time;
    longint old_wake;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_sub(sub, 0, .peak(slow), .peak_burst(burst(256)));
    set_enable(1'b1);
    trace_queue = queue;
    enqueue(queue, 9216);
    enqueue(queue, 64);
    wait_releases(1);
    wait_cycles(50);
    bucket = etm_model_bucket(LVL_SUB, sub, 0);
    old_wake = trace_times[0] +
        longint'($ceil(real'(-bucket) / 256.0 / etm_model_rate_value(slow)));
    expect_true(bucket < 0 && releases == 1, "subscriber not parked after the 9,216-byte packet");

    // Rate raised 1 ms after the release
    while (now() < trace_times[0] + 400000) wait_cycles(1000);
    set_sub(sub, 0, .peak(fast), .peak_burst(burst(256)));
    write_time = now();
    bucket += longint'($floor(etm_model_rate_value(slow) * 256.0 *
                              real'(write_time - trace_times[0])));
    zero_time = write_time + longint'($ceil(real'(-bucket) / 256.0 / etm_model_rate_value(fast)));
    $display("peak bucket %0.1f bytes at the write (cycle %0d), zero at cycle %0d", real'(bucket) /
             256.0, write_time, zero_time);
    $display("old wake-up at cycle %0d", old_wake);

    while (trace_times.size() < 2 && now() < zero_time + 20000) wait_cycles(100);
    if (trace_times.size() >= 2) begin
      expect_true(trace_times[1] >= zero_time, "served before the bucket returned to zero");
      figure("dr17_wake_after_raise", real'(trace_times[1] - zero_time), "cycles", 200.0, 1'b0);
      quiet();
      check_path_buckets(queue);
    end else begin
      // The backlog stays until the old wake-up, far beyond the test
      $display("not served %0d cycles after the bucket returned to zero", now() - zero_time);
      figure("dr17_wake_after_raise", real'(now() - zero_time), "cycles", 200.0, 1'b0);
    end
  endtask

  // DR-18: every class-1 queue deep, enqueue and dequeue at one per slot
  task automatic test_dr18();
    int     subs = NUM_SUBSCRIBERS < 64 ? NUM_SUBSCRIBERS : 64;
    int     depth = 10;
    int     shallowest = depth;
    longint window = longint'(packets(20000));
    longint first_release;
    longint first_enqueue;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23);
    for (int s = 0; s < subs; s++) add_feed(qid(s, NORMAL_CLASS), depth, 64, 64);
    feeding = 1'b1;
    wait_cycles(2 * depth * subs + 200);
    set_enable(1'b1);
    wait_releases(400);
    first_release = releases;
    first_enqueue = enqueues;
    for (longint elapsed = 0; elapsed < window; elapsed += 100) begin
      wait_cycles(100);
      foreach (feeds[i])
        if (backlog[feeds[i].queue] < shallowest) shallowest = backlog[feeds[i].queue];
    end
    $display("enqueues per slot %0.4f, fewest descriptors in a queue %0d",
             real'(enqueues - first_enqueue) / (real'(window) / 2.0), shallowest);
    expect_true(shallowest > 4, $sformatf("a queue fell to %0d descriptors", shallowest));
    figure("dr18_slot_use", real'(releases - first_release) / (real'(window) / 2.0),
           "releases/slot", 0.999, 1'b1);
    feeding = 1'b0;
    quiet();
  endtask

  // ==========================================================================
  // Statistics counters against the port traffic
  // ==========================================================================
  // Counts kept from the ports: releases at the dequeue handshake, drops at
  // the free-return handshake through the handle seen at the enqueue.
  typedef struct {
    longint unsigned packets;
    longint unsigned bytes;
  } stat_pair_t;

  stat_pair_t  stat_seen[4][int];
  stat_pair_t  stat_read[4][int];
  longint      stat_handle_len[int];
  int          stat_handle_queue[int];

  function automatic void stat_count(int table_index, int node, int length);
    stat_pair_t value = '{0, 0};
    if (stat_seen[table_index].exists(node)) value = stat_seen[table_index][node];
    value.packets += 1;
    value.bytes += longint'(length);
    stat_seen[table_index][node] = value;
  endfunction

  always @(posedge clk) begin
    int queue;
    int handle;
    if (in_reset) begin
      foreach (stat_seen[i]) stat_seen[i].delete();
      stat_handle_len.delete();
      stat_handle_queue.delete();
    end else begin
      if (enq_tvalid && enq_tready) begin
        handle = int'(enq_tdata[31:0]);
        stat_handle_len[handle] = longint'(enq_tdata[61:48]);
        stat_handle_queue[handle] = int'(enq_tdata[47:32]);
      end
      if (deq_tvalid && deq_tready) begin
        queue = int'(deq_tdata[47:32]);
        stat_count(0, queue, int'(deq_tdata[61:48]));
        stat_count(1, queue / QUEUES_PER_SUBSCRIBER, int'(deq_tdata[61:48]));
      end
      if (free_tvalid && free_tready && stat_handle_queue.exists(int'(free_tdata))) begin
        handle = int'(free_tdata);
        queue = stat_handle_queue[handle];
        if (queue < NUM_QUEUES) begin
          stat_count(2, queue, int'(stat_handle_len[handle]));
          stat_count(3, queue / QUEUES_PER_SUBSCRIBER, int'(stat_handle_len[handle]));
        end
      end
    end
  end

  function automatic int stat_table(int table_index);
    int ids[4] = '{TBL_QUEUE_STATS, TBL_SUB_STATS, TBL_QUEUE_DROPS, TBL_SUB_DROPS};
    return ids[table_index];
  endfunction

  // AXI4-Lite access with every ready held high, so that a command follows
  // the traffic closely. The model checks it as it checks the register tasks.
  task automatic stat_axil_write(int addr, int data, output int resp);
    int     cycles = 0;
    bit     aw_done = 1'b0;
    bit     w_done = 1'b0;
    longint accepted = -1;
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr <= addr[15:0];
    wvalid <= 1'b1;
    wdata <= data;
    wstrb <= 4'hF;
    bready <= 1'b1;
    forever begin
      @(posedge clk);
      if (awvalid && awready) begin
        awvalid <= 1'b0;
        aw_done = 1'b1;
      end
      if (wvalid && wready) begin
        wvalid <= 1'b0;
        w_done = 1'b1;
      end
      if (aw_done && w_done && accepted < 0) begin
        accepted = now();
        etm_model_reg_accept(addr, data, 4'hF, accepted);
      end
      if (bvalid && bready) begin
        resp = int'(bresp);
        break;
      end
      if (++cycles > AXI_TIMEOUT) $fatal(1, "write to 0x%04x got no response", addr);
    end
    bready <= 1'b0;
    note(etm_model_reg_write(addr, data, 4'hF, resp, accepted, now()),
         $sformatf("write of 0x%08x to 0x%04x", data, addr));
  endtask

  task automatic stat_axil_read(int addr, output int data);
    int     cycles = 0;
    int     resp;
    longint start;
    @(posedge clk);
    start = now() + 1;
    arvalid <= 1'b1;
    araddr <= addr[15:0];
    rready <= 1'b1;
    forever begin
      @(posedge clk);
      if (arvalid && arready) arvalid <= 1'b0;
      if (rvalid && rready) begin
        data = rdata;
        resp = int'(rresp);
        break;
      end
      if (++cycles > AXI_TIMEOUT) $fatal(1, "read of 0x%04x got no data", addr);
    end
    rready <= 1'b0;
    note(etm_model_reg_read(addr, data, resp, start, now()), $sformatf("read of 0x%04x", addr));
  endtask

  task automatic stat_command(int id, int index, bit clear, bit write, output int resp,
                              output stat_pair_t value);
    int word[4];
    table_cmd_id = id;
    table_cmd_write = write;
    table_cmd_index = index;
    stat_axil_write(REG_TBL_INDEX, index, resp);
    stat_axil_write(REG_TBL_CMD, id | (int'(write) << 8) | (int'(clear) << 9), resp);
    for (int i = 0; i < 4; i++) stat_axil_read(REG_TBL_DATA0 + 4 * i, word[i]);
    value.packets = {word[1], word[0]};
    value.bytes = {word[3], word[2]};
  endtask

  // A clear adds what it returned to the node's cleared sum. A plain read
  // plus that sum must equal what the ports saw.
  task automatic stat_take(int table_index, int node, bit clear);
    stat_pair_t value;
    stat_pair_t cleared = '{0, 0};
    stat_pair_t seen = '{0, 0};
    int         resp;
    stat_command(stat_table(table_index), node, clear, 1'b0, resp, value);
    expect_true(resp == 0, $sformatf("table %0d index %0d answered %0d", stat_table(table_index),
                                     node, resp));
    if (stat_read[table_index].exists(node)) cleared = stat_read[table_index][node];
    if (stat_seen[table_index].exists(node)) seen = stat_seen[table_index][node];
    if (clear) begin
      cleared.packets += value.packets;
      cleared.bytes += value.bytes;
      stat_read[table_index][node] = cleared;
    end else begin
      expect_true(value.packets + cleared.packets == seen.packets &&
                  value.bytes + cleared.bytes == seen.bytes,
                  $sformatf("table %0d node %0d: %0d packets %0d bytes, %0d and %0d cleared, seen %0d and %0d",
                            stat_table(table_index), node, value.packets, value.bytes,
                            cleared.packets, cleared.bytes, seen.packets, seen.bytes));
    end
  endtask

  task automatic test_statistics();
    int subs[4] = '{3, 7, 8, NUM_SUBSCRIBERS - 1};
    int queues[$];
    int resp;
    stat_pair_t value;
    start();
    foreach (stat_read[i]) stat_read[i].delete();
    foreach (subs[i]) for (int c = 0; c < QUEUES_PER_SUBSCRIBER; c++) queues.push_back(qid(subs[i], c));
    set_queue(queues[1], .static_max(3));
    set_queue(queues[2], .static_max(6));
    set_queue(queues[queues.size() - 1], .enable(0));
    wr(REG_MAX_LEN, 9000);
    set_enable(1'b1);
    deq_ready_pct = 35;
    free_ready_pct = 60;

    // Traffic with drops of every kind, read-and-clear of busy nodes under it
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 150; i++) begin
        int pick = $urandom_range(99);
        int queue = queues[$urandom_range(queues.size() - 1)];
        if (pick < 3) enqueue(NUM_QUEUES + $urandom_range(100), 64);
        else if (pick < 6) enqueue(queue, 0);
        else if (pick < 9) enqueue(queue, 9001 + $urandom_range(7000));
        else if (pick < 12) enqueue(queue, 64, 3);
        else enqueue(queue, $urandom_range(1500, 40));
      end
      repeat (8) begin
        int table_index = $urandom_range(3);
        int queue = queues[$urandom_range(queues.size() - 1)];
        wait_cycles($urandom_range(200, 20));
        stat_take(table_index, table_index % 2 ? queue / QUEUES_PER_SUBSCRIBER : queue, 1'b1);
      end
    end
    deq_ready_pct = 100;
    free_ready_pct = 100;
    quiet();

    // Every touched counter, an untouched one, and a clear that leaves zero
    for (int t = 0; t < 4; t++) begin
      foreach (queues[i]) stat_take(t, t % 2 ? queues[i] / QUEUES_PER_SUBSCRIBER : queues[i], 1'b0);
      stat_take(t, t % 2 ? 5 : qid(5, 0), 1'b0);
    end
    stat_take(0, queues[0], 1'b1);
    stat_take(0, queues[0], 1'b0);
    stat_command(TBL_QUEUE_STATS, queues[0], 1'b0, 1'b0, resp, value);
    expect_true(resp == 0 && value.packets == 0 && value.bytes == 0,
                "counter not zero after read-and-clear");
    expect_true(stat_seen[0].exists(queues[0]) && stat_seen[0][queues[0]].packets > 0,
                "no release seen on the first queue");

    for (int t = 0; t < 4; t++) begin
      longint packets = 0;
      foreach (stat_seen[t][node]) packets += stat_seen[t][node].packets;
      $display("table %0d: %0d packets counted at the ports over %0d nodes", stat_table(t), packets,
               stat_seen[t].num());
      expect_true(packets > 0, $sformatf("no traffic for table %0d", stat_table(t)));
    end

    // Refused commands
    stat_command(TBL_QUEUE_STATS, NUM_QUEUES, 1'b0, 1'b0, resp, value);
    expect_true(resp == 2, "counter read beyond the last queue not refused");
    stat_command(TBL_SUB_DROPS, NUM_SUBSCRIBERS, 1'b1, 1'b0, resp, value);
    expect_true(resp == 2, "counter clear beyond the last subscriber not refused");
    stat_command(TBL_QUEUE_DROPS, 0, 1'b0, 1'b1, resp, value);
    expect_true(resp == 2, "counter table write not refused");
  endtask

  // ==========================================================================
  // Discipline: every decision against the model's exact choice
  // ==========================================================================
  int disc_groups = 24;
  int disc_dry = 0;
  int disc_dense = 0;
  int disc_sub_peak[int];
  int disc_sub_committed[int];
  int disc_queue_peak[int];
  int disc_queue_committed[int];

  // Six groups per port, three of them with a committed rate. Priority
  // subscribers sit in every group, so every port and group competes. The
  // committed bursts are the largest unless DRY is set, so that committed
  // nodes stay in the committed band and no committed wake-up is made.
  function automatic int disc_committed_burst();
    return disc_dry ? burst(4096) : 12'hFFF;
  endfunction

  task automatic disc_set_sub(int s, int weight);
    set_sub(s, s % disc_groups, disc_dense ? s % 3 == 0 : s % 5 == 0, (s % 7) - 3,
            disc_sub_peak[s], disc_sub_committed[s],
            burst(4096), disc_committed_burst(), weight);
  endtask

  task automatic disc_set_group(int g, int weight);
    set_group(g, g % 4, g % 7 == 5 ? rate(gbps(6.0)) : 16'hFFFF,
              g < 12 ? rate(gbps(2.0)) : 0, burst(16384), disc_committed_burst(), weight);
  endtask

  task automatic disc_set_queue(int q, int weight);
    set_queue(q, disc_queue_peak[q], disc_queue_committed[q], burst(8192), disc_committed_burst(),
              weight);
  endtask

  function automatic int disc_length();
    int pick = $urandom_range(99);
    if (pick < 65) return $urandom_range(64, 256);
    if (pick < 95) return $urandom_range(257, 1500);
    return $urandom_range(8000, 9200);
  endfunction

  task automatic test_discipline();
    int subs = NUM_SUBSCRIBERS < 96 ? NUM_SUBSCRIBERS : 96;
    int count = packets(2000);
    int checked[$] = '{COVER_NORMAL_PORT, COVER_COMMITTED_GROUP, COVER_EXCESS_GROUP,
                       COVER_GROUP_OWED, COVER_SUB_SKIP, COVER_APPEND_BEHIND, COVER_ROTATE_BEHIND};
    string names[COVER_COUNT] = '{"prio_port", "normal_port", "prio_group", "committed_group",
                                  "excess_group", "committed_class", "excess_class",
                                  "group_owed", "sub_skip", "queue_skip", "append_behind",
                                  "rotate_behind", "two_appends"};
    bit full_pool = $test$plusargs("FULL_POOL");
    disc_dry = $test$plusargs("DRY");

    // Dense: four groups per port and every subscriber of a group of one kind
    disc_dense = $test$plusargs("DENSE");
    if (disc_dense) disc_groups = 16;
    else checked = {checked, COVER_PRIO_PORT, COVER_PRIO_GROUP};
    start();
    if (QUEUES_PER_SUBSCRIBER >= 4) checked.push_back(COVER_COMMITTED_CLASS);
    // An excess class without an excess sibling is never held by its
    // deficit, so queue skips need the builds that keep two excess classes
    // busy, as the excess class choice does.
    if (QUEUES_PER_SUBSCRIBER >= 8 || (disc_dry && QUEUES_PER_SUBSCRIBER >= 4)) begin
      checked.push_back(COVER_EXCESS_CLASS);
      checked.push_back(COVER_QUEUE_SKIP);
    end

    // Three groups per port, mixed weights, committed, shaped and priority nodes
    for (int p = 0; p < 4; p++) set_port(p, .quantum(256));
    for (int g = 0; g < disc_groups; g++) disc_set_group(g, 1 + g % 4);
    for (int s = 0; s < subs; s++) begin
      disc_sub_peak[s] = s % 5 == 0 ? rate(gbps(2.0)) : 16'hFFFF;
      disc_sub_committed[s] = (disc_dense ? s % 3 != 2 : s % 7 < 4) ? rate(gbps(1.0)) : 0;
      disc_set_sub(s, 1 + s % 4);
      for (int k = 0; k < QUEUES_PER_SUBSCRIBER; k++) begin
        int q = qid(s, k);
        disc_queue_peak[q] = q % 7 == 3 ? rate(gbps(2.0)) : 16'hFFFF;
        disc_queue_committed[q] = (disc_dense ? k > 0 && k % 4 != 0 : k >= 1 && k <= 3) ?
            rate(gbps(0.5)) : 0;
        disc_set_queue(q, 1 + q % 3);
      end
    end
    set_enable(1'b1);
    deq_ready_pct = 90;

    // Bursts on a few subscribers at a time, so that lists fill and drain
    for (int i = 0; i < count; i++) begin
      int s = $urandom_range(subs - 1);
      int burst_size = $urandom_range(1, 6);
      for (int j = 0; j < burst_size; j++)
        enqueue(qid(s, $urandom_range(QUEUES_PER_SUBSCRIBER - 1)), disc_length());
      if (enq_fifo.size() > 48) wait_cycles($urandom_range(20, 120));

      // Hold the stored descriptors below a quarter of the store, away from the
      // dynamic thresholds, unless the full pool is wanted
      while (!full_pool && etm_model_outstanding(now()) > NUM_DESCRIPTORS / 4) wait_cycles(100);

      // Weights written under traffic
      if (i % 300 == 150) begin
        disc_set_sub($urandom_range(subs - 1), $urandom_range(0, 5));
        disc_set_group($urandom_range(disc_groups - 1), $urandom_range(0, 5));
        disc_set_queue(qid($urandom_range(subs - 1), $urandom_range(QUEUES_PER_SUBSCRIBER - 1)),
                       $urandom_range(0, 4));
      end
      if ($urandom_range(499) == 0) begin
        int p = $urandom_range(3);
        port_pause[p] <= 1'b1;
        wait_cycles($urandom_range(100, 1500));
        port_pause[p] <= 1'b0;
      end

      // Priority work piles up in several groups of every port while paused
      if (i % 400 == 200 && !disc_dense) begin
        port_pause <= 4'hF;
        for (int s = 0; s < subs; s += 5) begin
          enqueue(qid(s, 0), $urandom_range(64, 512));
          enqueue(qid(s, 0), $urandom_range(64, 512));
        end
        wait_cycles(400);
        port_pause <= 4'h0;
      end

      // Dense: normal work piles up in the three committed groups of every
      // port while all ports are paused for longer than a committed bucket
      // takes from its lowest value (a jumbo debit) back to zero at 2 Gb/s,
      // so that more than two groups of a port are in the committed band
      if (disc_dense && (i == count / 4 || i == 3 * count / 4)) begin
        port_pause <= 4'hF;
        for (int s = 0; s < subs; s++)
          if (s % disc_groups < 12) enqueue(qid(s, NORMAL_CLASS), $urandom_range(64, 256));
        wait_cycles(16000);
        port_pause <= 4'h0;
      end
    end

    // Shaped queues hold jumbo frames, so draining takes longer than usual
    wait_drained(2000000);
    wait_cycles(200);

    foreach (names[i]) $display("discipline cover %s %0d", names[i], etm_model_discipline(DISC_COVER + i));
    if (disc_dense)
      $display("FIGURE discipline_committed_group %0d",
               etm_model_discipline(DISC_COVER + COVER_COMMITTED_GROUP));
    foreach (checked[i])
      expect_true(etm_model_discipline(DISC_COVER + checked[i]) > 0,
                  $sformatf("discipline situation %s never reached", names[checked[i]]));
    expect_true(etm_model_discipline(DISC_EXACT) > count / 2,
                $sformatf("only %0d decisions checked exactly", etm_model_discipline(DISC_EXACT)));
    for (int s = 0; s < subs; s += 11) check_path_buckets(qid(s, s));
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_test(string name);
    if (!$value$plusargs("PACKETS=%d", packets_option)) packets_option = 0;
    case (name)
      "smoke": test_smoke();
      "registers": test_registers();
      "admission": test_admission();
      "random": test_random();
      "randinit": test_randinit();
      "config_under_traffic": test_config_under_traffic();
      "reset": test_reset();
      "consecutive_slots": test_consecutive_slots();
      "wake_beyond_fine": test_wake_beyond_fine();
      "wake_after_init": test_wake_after_init();
      "jumbo_over_burst": test_jumbo_over_burst();
      "free_exhaustion": test_free_exhaustion();
      "long_pause": test_long_pause();
      "throughput": test_throughput();
      "prio_latency_idle": test_prio_latency_idle();
      "prio_latency_loaded": test_prio_latency_loaded();
      "prio_latency_100g": test_prio_latency_100g();
      "rate_accuracy": test_rate_accuracy();
      "peak_bound": test_peak_bound();
      "fairness": test_fairness();
      "dr01": test_dr01();
      "dr02": test_dr02();
      "cache_scrub_hold": test_cache_scrub_hold();
      "dr03": test_dr03();
      "dr04": test_dr04();
      "dr05": test_dr05();
      "dr06": test_dr06();
      "dr07": test_dr07();
      "ecc_fatal": test_ecc_fatal();
      "ecc_head_race": test_ecc_head_race();
      "ecc_tok": test_ecc_tok();
      "ecc_scrub_pass": test_ecc_scrub_pass();
      "ecc_cache_fatal": test_ecc_cache_fatal();
      "ecc_cache_refill": test_ecc_cache_refill();
      "ecc_tok_debt": test_ecc_tok_debt();
      "ecc_closed_idle": test_ecc_closed_idle();
      "dr08": test_dr08();
      "dr09": test_dr09();
      "dr10": test_dr10();
      "dr11": test_dr11();
      "dr12": test_dr12();
      "dr13": test_dr13();
      "dr14": test_dr14();
      "dr15": test_dr15();
      "dr16": test_dr16();
      "dr17": test_dr17();
      "dr18": test_dr18();
      "discipline": test_discipline();
      "statistics": test_statistics();
      "deq_backpressure": test_deq_backpressure();
      default: run_store_test(name);
    endcase
  endtask

  // ==========================================================================
  // Store and refill structure
  // ==========================================================================
  // A 64-byte packet with 192 bytes of overhead debits exactly one quantum
  // unit, so every DRR turn serves one packet and the next node follows.
  localparam int ONE_PACKET_OVERHEAD = 256 - 64;

  // Handshake cycle of every release since the test last cleared the list
  longint release_times[$];

  always @(posedge clk)
    if (!in_reset && model_live && deq_tvalid && deq_tready) release_times.push_back(now());

  function automatic real release_slot_use(int first, int last);
    if (release_times.size() <= last) return 0.0;
    return 2.0 * real'(last - first) / real'(release_times[last] - release_times[first]);
  endfunction

  // Slot use over count releases after the first warm ones. The tests clear
  // the release list right after start, so its index is the release count.
  task automatic slot_use_figure(string name, int warm, int count);
    wait_releases(warm + count + 1);
    figure(name, release_slot_use(warm, warm + count), "releases/slot", 0.999, 1'b1);
  endtask

  // Share of consecutive moving decisions that change queue or subscriber
  function automatic real switch_share(bit by_sub);
    int moves = 0;
    int changes = 0;
    int last = -1;
    foreach (decision_log[i]) begin
      int node;
      if (decision_log[i].spent) continue;
      node = by_sub ? decision_log[i].sub : decision_log[i].queue;
      if (last >= 0) begin
        moves++;
        if (node != last) changes++;
      end
      last = node;
    end
    return moves == 0 ? 0.0 : real'(changes) / real'(moves);
  endfunction

  // DRR among deep queues of one subscriber, one packet per turn
  task automatic slot_drr(int queues);
    string name = $sformatf("slot_drr_%0dq", queues);
    int    count = packets(2000);
    int    depth = (count + 600) / queues + 8;
    real   share;
    start();
    release_times.delete();
    expect_true(QUEUES_PER_SUBSCRIBER >= queues,
                $sformatf("build has %0d queues per subscriber", QUEUES_PER_SUBSCRIBER));
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    for (int i = 0; i < depth; i++)
      for (int c = 0; c < queues; c++) enqueue(qid(0, c), 64);
    wait_enqueued(4 * depth * queues + 10000);
    set_enable(1'b1);
    wait_releases(200);
    log_decisions = 1'b1;
    slot_use_figure({name, "_slot_use"}, 200, count);
    log_decisions = 1'b0;
    share = switch_share(1'b0);
    $display("%s: queue changed on %0.4f of decisions", name, share);
    expect_true(share > 0.99, $sformatf("queue changed on only %0.4f of decisions", share));
    quiet();
    check_path_buckets(qid(0, queues - 1));
  endtask

  // DRR among deep subscribers of one group, one packet per turn
  task automatic test_slot_16_subs();
    int  subs = 16;
    int  count = packets(2000);
    int  depth = (count + 600) / subs + 8;
    real share;
    start();
    release_times.delete();
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    for (int i = 0; i < depth; i++)
      for (int s = 0; s < subs; s++) enqueue(qid(s, NORMAL_CLASS), 64);
    wait_enqueued(4 * depth * subs + 10000);
    set_enable(1'b1);
    wait_releases(200);
    log_decisions = 1'b1;
    slot_use_figure("slot_16_subs_slot_use", 200, count);
    log_decisions = 1'b0;
    share = switch_share(1'b1);
    $display("slot_16_subs: subscriber changed on %0.4f of decisions", share);
    expect_true(share > 0.99, $sformatf("subscriber changed on only %0.4f of decisions", share));
    quiet();
    check_path_buckets(qid(subs - 1, NORMAL_CLASS));
  endtask

  // One deep queue on every slot once the lengths cached before its first
  // pick are used up. The port is paused after every burst, and the next
  // burst is measured from its 24th release.
  task automatic test_slot_one_queue_after_burst();
    int  queue = qid(5, NORMAL_CLASS);
    int  bursts = 3;
    int  burst_length = 400;
    real worst = 2.0;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23);
    for (int i = 0; i < bursts * burst_length + 200; i++) enqueue(queue, 64);
    wait_enqueued();
    trace_queue = queue;
    set_enable(1'b1);
    for (int b = 0; b < bursts; b++) begin
      int  first = b * burst_length + 24;
      real measured;
      wait_releases((b + 1) * burst_length);
      measured = slot_use(first, first + burst_length - 40);
      $display("burst %0d: %0.4f releases/slot from release %0d", b, measured, first);
      if (measured < worst) worst = measured;
      port_pause[0] <= 1'b1;
      wait_cycles(300);
      port_pause[0] <= 1'b0;
    end
    figure("slot_one_queue_after_burst_slot_use", worst, "releases/slot", 0.999, 1'b1);
    quiet();
    check_path_buckets(queue);
  endtask

  // Enqueues at one per slot into empty queues while one subscriber in 32
  // (64 at most) drains a deep queue, 2,560 descriptors in all. Every class
  // of the other subscribers is fed one descriptor at a time, so each enqueue
  // finds its queue empty. The window is counted in cycles so that a stalled
  // scheduler cannot let the arrivals fill the pool.
  // The deep subscribers scale with the build because 64 of 256 took 13% of
  // the slots at 2 queues per subscriber (23% at one), which held the
  // arrivals to 0.87 a slot.
  task automatic test_slot_enqueue_into_empty();
    int     deep = (NUM_SUBSCRIBERS / 32 < 64) ? NUM_SUBSCRIBERS / 32 : 64;
    int     depth = 2560 / deep;
    int     window = packets(3000);
    longint first_enqueue;
    longint first_release;
    real    arrivals;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    for (int i = 0; i < depth; i++)
      for (int s = 0; s < deep; s++) enqueue(qid(s, NORMAL_CLASS), 64);
    wait_enqueued();
    for (int s = deep; s < NUM_SUBSCRIBERS; s++)
      for (int c = 0; c < QUEUES_PER_SUBSCRIBER; c++) add_feed(qid(s, c), 1, 64, 64);
    set_enable(1'b1);
    wait_releases(100);
    feeding = 1'b1;
    wait_cycles(400);
    first_enqueue = enqueues;
    first_release = releases;
    wait_cycles(window);
    figure("slot_enqueue_into_empty_slot_use", real'(releases - first_release) /
           (real'(window) / 2.0), "releases/slot", 0.999, 1'b1);
    arrivals = real'(enqueues - first_enqueue) / (real'(window) / 2.0);
    $display("enqueues into empty queues per slot %0.4f", arrivals);
    expect_true(arrivals > 0.95, $sformatf("only %0.4f enqueues per slot", arrivals));
    for (int s = 0; s < deep; s++)
      expect_true(backlog[qid(s, NORMAL_CLASS)] > 0,
                  $sformatf("deep queue of subscriber %0d ran dry in the window", s));
    feeding = 1'b0;
    quiet();
    check_path_buckets(qid(deep, NORMAL_CLASS));
  endtask

  // DR-19: reset while refill chains run, then an enqueue offered before
  // TREADY rises into a queue that was refilling
  task automatic test_dr19();
    int queue = qid(2, NORMAL_CLASS);
    int rounds = 6;
    for (int round = 0; round < rounds; round++) begin
      start();
      release_times.delete();
      set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
      for (int i = 0; i < 300; i++)
        for (int s = 2; s < 6; s++) enqueue(qid(s, NORMAL_CLASS), 64);
      wait_enqueued();
      set_enable(1'b1);
      if (round == 0) slot_use_figure("dr19_slot_use_before_reset", 100, 800);
      else wait_releases(20 + 37 * round);
      wait_cycles(round % 2);
      apply_reset(5);

      enqueue(queue, 100);
      while (!enq_tready) @(posedge clk);
      @(posedge clk);
      expect_true(enq_fifo.size() == 0, "enqueue offered before TREADY rose was not taken first");
      wait_init();
      for (int i = 0; i < 12; i++) enqueue(queue, 64 + i);
      for (int s = 3; s < 6; s++) enqueue(qid(s, NORMAL_CLASS), 90 + s);
      set_port(0, PORT_RATE_MAX, 1 << 23);
      set_enable(1'b1);
      quiet();
      expect_true(releases == 16, $sformatf("round %0d: %0d releases after reset for 16 descriptors",
                                            round, releases));
      check_path_buckets(queue);
    end
  endtask

  // DR-20: one queue refilled on every slot while notices of other queues,
  // held behind a paused port, and of the same queue pass the pipeline
  // between its answers. Lengths vary so that a shifted cache is seen.
  task automatic test_dr20();
    int queue = qid(0, NORMAL_CLASS);
    int depth = 3000;
    int count = packets(2000);
    start();
    release_times.delete();
    set_port(0, PORT_RATE_MAX, 1 << 23);
    set_group(1, 1);
    for (int s = 1; s < 9; s++) set_sub(s, 1);
    port_pause[1] <= 1'b1;
    for (int i = 0; i < depth; i++) enqueue(queue, $urandom_range(72, 64));
    wait_enqueued(4 * depth + 10000);
    add_feed(queue, depth + 100, 64, 72);
    for (int s = 1; s < 9; s++) add_feed(qid(s, NORMAL_CLASS), 200, 64, 72);
    set_enable(1'b1);
    feeding = 1'b1;
    slot_use_figure("dr20_slot_use", 50, count);
    expect_true(backlog[queue] > 0, "the refilled queue ran dry in the window");
    feeding = 1'b0;
    port_pause[1] <= 1'b0;
    quiet();
    check_path_buckets(queue);
  endtask

  // DR-21: a queue with a full cache and nothing uncached is picked while
  // notices for it start at a different offset in every round
  task automatic test_dr21();
    int     queue = qid(0, NORMAL_CLASS);
    int     background = 15;
    int     rounds = 40;
    longint measured = 0;
    longint cycles = 0;
    start();
    release_times.delete();
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    for (int offset = 0; offset < rounds; offset++) begin
      int base;
      set_enable(1'b0);
      for (int i = 0; i < 8; i++) enqueue(queue, 64);
      for (int i = 0; i < 12; i++)
        for (int s = 1; s <= background; s++) enqueue(qid(s, NORMAL_CLASS), 64);
      wait_enqueued();
      base = release_times.size();
      fork
        set_enable(1'b1);
        begin
          wait_cycles(offset);
          for (int i = 0; i < 24; i++) enqueue(queue, 64);
        end
      join
      while (release_times.size() <= base + 170) @(posedge clk);
      measured += 160;
      cycles += release_times[base + 170] - release_times[base + 10];
      quiet(20);
    end
    figure("dr21_slot_use", 2.0 * real'(measured) / real'(cycles), "releases/slot", 0.999, 1'b1);
    check_path_buckets(queue);
  endtask

  // Arrivals into empty queues go on until the pool is full, so that
  // QUEUE_DYNAMIC drops meet the scheduler catching up on a long backlog.
  // Every drop must come back on the free-return stream.
  task automatic test_pool_fill_notice_storm();
    int deep = 64;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    for (int i = 0; i < 40; i++)
      for (int s = 0; s < deep; s++) enqueue(qid(s, NORMAL_CLASS), 64);
    wait_enqueued();
    for (int s = deep; s < NUM_SUBSCRIBERS; s++)
      for (int c = 0; c < QUEUES_PER_SUBSCRIBER; c++) add_feed(qid(s, c), 1, 64, 64);
    set_enable(1'b1);
    wait_releases(100);

    // Decisions keep up with the storm, so the dequeue is held off while it
    // runs and the arrivals alone fill the pool.
    deq_ready_pct = 0;
    feeding = 1'b1;
    while (enqueues < NUM_DESCRIPTORS + 3000) @(posedge clk);
    feeding = 1'b0;
    wait_enqueued();
    $display("drops for QUEUE_DYNAMIC %0d, POOL %0d, NO_DESCRIPTOR %0d", etm_model_drops(7),
             etm_model_drops(9), etm_model_drops(10));
    expect_true(etm_model_drops(7) + etm_model_drops(9) + etm_model_drops(10) > 0,
                "the pool never filled");
    deq_ready_pct = 100;
    quiet();
    $display("enqueues %0d, releases %0d, drops %0d", enqueues, releases,
             etm_model_drops(7) + etm_model_drops(9) + etm_model_drops(10));
  endtask

  // Line rate with the store empty of free descriptors. POOL_SIZE is set
  // above the store, so that only NO_DESCRIPTOR drops hold arrivals back,
  // and every release is handed out again while fetch and refill reads run.
  task automatic test_slot_pool_exhausted();
    int     subs = 16;
    int     count = packets(6000);
    longint first_drops;
    start();
    release_times.delete();
    wr(REG_POOL_SIZE, 2 * NUM_DESCRIPTORS);
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    for (int s = 0; s < subs; s++) add_feed(qid(s, NORMAL_CLASS), NUM_DESCRIPTORS, 64, 64);
    feeding = 1'b1;
    while (etm_model_drops(10) == 0) @(posedge clk);
    set_enable(1'b1);
    wait_releases(200);
    first_drops = etm_model_drops(10);
    slot_use_figure("slot_pool_exhausted_slot_use", 200, count);
    $display("NO_DESCRIPTOR drops in the window %0d", etm_model_drops(10) - first_drops);
    feeding = 1'b0;
    quiet();
    check_path_buckets(qid(subs - 1, NORMAL_CLASS));
  endtask

  // Priority probes on an idle port while enqueues at one per slot go into
  // empty queues of new subscribers on another port
  task automatic test_prio_latency_notice_storm();
    int deep = 64;
    int queue = qid(1, 0);
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    set_group(1, 1);
    set_sub(1, 1, 1);
    for (int i = 0; i < 40; i++)
      for (int s = 2; s < deep; s++) enqueue(qid(s, NORMAL_CLASS), 64);
    wait_enqueued();
    for (int s = deep; s < NUM_SUBSCRIBERS; s++) add_feed(qid(s, NORMAL_CLASS), 1, 64, 64);
    set_enable(1'b1);
    wait_releases(100);
    feeding = 1'b1;
    probe_queue[queue] = 1'b1;
    for (int i = 0; i < packets(8); i++) begin
      wait_cycles($urandom_range(300, 600));
      probe(queue, 64);
    end
    feeding = 1'b0;
    latency_figure("prio_latency_notice_storm", queue, 32.0);
    quiet();
  endtask

  task automatic run_store_test(string name);
    case (name)
      "slot_drr_2q": slot_drr(2);
      "slot_drr_4q": slot_drr(4);
      "slot_drr_8q": slot_drr(8);
      "slot_16_subs": test_slot_16_subs();
      "slot_one_queue_after_burst": test_slot_one_queue_after_burst();
      "slot_enqueue_into_empty": test_slot_enqueue_into_empty();
      "dr19": test_dr19();
      "dr20": test_dr20();
      "dr21": test_dr21();
      "pool_fill_notice_storm": test_pool_fill_notice_storm();
      "slot_pool_exhausted": test_slot_pool_exhausted();
      "prio_latency_notice_storm": test_prio_latency_notice_storm();
      "ecc_depth_full_load": test_ecc_depth_full_load();
      "ecc_closed_nodes": test_ecc_closed_nodes();
      default: run_shadow_test(name);
    endcase
  endtask

  // ==========================================================================
  // Head write-back against an enqueue into an empty queue
  // ==========================================================================
  // Scrub reads and owner writes of one head word, as the head RAM's ports
  // show them. A read on the RAM model's port without an owner read is the
  // scrubber's.
  int     head_watch = -1;
  int     head_scrub_last = -1;
  longint head_scrub_edges[$];
  longint head_write_edges[$];

  always @(posedge clk) begin
    if (dut.u_qtb.u_head_ram.u_ram.rd_en && !dut.u_qtb.u_head_ram.rd_en) begin
      head_scrub_last <= int'(dut.u_qtb.u_head_ram.u_ram.rd_addr);
      if (int'(dut.u_qtb.u_head_ram.u_ram.rd_addr) == head_watch)
        head_scrub_edges.push_back(edge_count);
    end
    if (dut.u_qtb.u_head_ram.wr_en && int'(dut.u_qtb.u_head_ram.wr_addr) == head_watch)
      head_write_edges.push_back(edge_count);
  end

  task automatic flip_head(int queue, int bit_index);
    dut.u_qtb.u_head_ram.u_ram.g_flops.mem[queue][bit_index] =
        !dut.u_qtb.u_head_ram.u_ram.g_flops.mem[queue][bit_index];
  endtask

  // Cycles from the scrubber's next read to its read of a queue's head word
  function automatic int head_scrub_distance(int queue);
    return ((queue - head_scrub_last - 1) % NUM_QUEUES + NUM_QUEUES) % NUM_QUEUES;
  endfunction

  // The scrubber reads the old head word of an empty queue, which holds a
  // single flip, and the enqueue that makes the queue non-empty writes that
  // word around the read. The scrubber walks in order and the idle block has
  // no head read of its own, so the enqueue is pushed when the scrubber is a
  // chosen distance from the word. Every offset from the read to the write
  // in -1..5 is aimed at, and the offsets seen are counted. A head write falls
  // in one cycle of the slot, so the number of descriptors, which sets how
  // far the dequeues' head reads hold back the scrubber, is varied as well.
  task automatic test_ecc_head_race();
    int     queues[4] = '{qid(5, NORMAL_CLASS), qid(11, 0), qid(6, NORMAL_CLASS),
                          qid(12, QUEUES_PER_SUBSCRIBER - 1)};
    int     trial = 0;
    int     code_bits = $bits(dut.u_qtb.u_head_ram.u_ram.g_flops.mem[0]);
    int     hits[int];
    int     lead;
    int     margin;
    int     counted = 0;
    int     value;
    longint push_edge;
    string  line;

    start();
    set_enable(1'b1);
    etm_model_fault_planted();

    // Push-to-write latency of an enqueue into an empty queue
    head_watch = queues[0];
    head_write_edges.delete();
    @(negedge clk);
    push_edge = edge_count;
    enqueue(queues[0], 64);
    wait_cycles(60);
    expect_true(head_write_edges.size() > 0, "no head write by an enqueue into an empty queue");
    if (head_write_edges.size() == 0) return;
    lead = int'(head_write_edges[0] - push_edge);
    margin = lead + 16;
    $display("enqueue push to head write: %0d cycles", lead);
    quiet(20);
    for (int index = 1; index < 4; index++) enqueue(queues[index], 64);
    quiet(20);

    foreach (queues[index]) begin
      for (int aim = -1; aim <= 5; aim++) begin
        int queue = queues[index];
        int bit_index = $urandom_range(0, code_bits - 1);
        int first = next_handle;
        int offset;
        int nearest;

        // Plant the flip, let the scrubber move away, then wait for the
        // distance that puts the head write aim cycles after its read
        head_watch = queue;
        head_scrub_edges.delete();
        head_write_edges.delete();
        @(negedge clk);
        flip_head(queue, bit_index);
        do @(negedge clk);
        while (head_scrub_distance(queue) < margin ||
               head_scrub_distance(queue) > NUM_QUEUES - margin);
        do @(negedge clk);
        while (head_scrub_distance(queue) != ((lead - aim) % NUM_QUEUES + NUM_QUEUES) % NUM_QUEUES);
        push_edge = edge_count;
        enqueue(queue, 64);
        for (int i = 1; i < 2 + trial % 3; i++) enqueue(queue, 64 + 16 * i);
        wait_cycles(lead + 12);

        // Offset from the nearest scrub read of the word to the enqueue's write
        expect_true(head_write_edges.size() > 0 && head_scrub_edges.size() > 0,
                    $sformatf("queue %0d: no head write or scrub read seen", queue));
        if (head_write_edges.size() == 0 || head_scrub_edges.size() == 0) return;
        nearest = int'(head_write_edges[0] - head_scrub_edges[0]);
        foreach (head_scrub_edges[i]) begin
          offset = int'(head_write_edges[0] - head_scrub_edges[i]);
          if ((offset < 0 ? -offset : offset) < (nearest < 0 ? -nearest : nearest))
            nearest = offset;
        end
        offset = nearest;
        hits[offset] = hits.exists(offset) ? hits[offset] + 1 : 1;
        $display("queue %0d, aim %0d: head write %0d cycles from the scrub read, bit %0d flipped",
                 queue, aim, offset, bit_index);

        // The descriptors leave in order, and the read counts the error
        // unless the write replaced the word before or during it
        quiet(20);
        if (offset >= 1) counted++;
        rd(REG_ECC_BASE + 8 * ECC_TBL_QTB_HEAD + REG_ECC_COUNT, value);
        expect_true(value[15:0] == counted && value[31:16] == 0,
                    $sformatf("queue %0d, write at %0d: head ECC_COUNT %08x, expected %0d corrected",
                              queue, offset, value, counted));
        for (int handle = first; handle < next_handle; handle++) begin
          int seen = 0;
          foreach (released_handles[i]) if (released_handles[i] == handle) seen++;
          expect_true(seen == 1, $sformatf("queue %0d, write at %0d: handle %08x released %0d times",
                                           queue, offset, handle, seen));
        end
        expect_true(!dut.fatal, $sformatf("queue %0d: fatal stop", queue));
        trial++;
      end
    end

    // Offsets hit
    line = "FIGURE ecc_head_race offsets";
    for (int offset = -1; offset <= 5; offset++)
      line = {line, $sformatf(" %0d:%0d", offset, hits.exists(offset) ? hits[offset] : 0)};
    foreach (hits[offset])
      if (offset < -1 || offset > 5) line = {line, $sformatf(" %0d:%0d", offset, hits[offset])};
    $display("%s", line);
    for (int offset = 0; offset <= 3; offset++)
      expect_true(hits.exists(offset), $sformatf("write at %0d from the scrub read never hit", offset));
  endtask

`include "tb_ecc_closed_tests.svh"
