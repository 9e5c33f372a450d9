// ============================================================================
// tb_ecc_closed_tests.svh : depth scrubbing at full load, closed nodes
// ============================================================================

  // ==========================================================================
  // Depth table scrubbing at full load
  // ==========================================================================
  // The depth table's scrubber reads at least once in 65,536 cycles at any
  // load, and a correction is written back within 65,537 cycles of its read
  // (Electra-TM Interface Specification, section 11.2).
  localparam int DEPTH_READ_GAP = 65536;
  localparam int DEPTH_WRITE_BACK = 65537;
  localparam int DEPTH_EVENT_LAG = 4;

  // The flip goes into the first idle word from the scrubber's next address
  // on, so the read comes on the first enqueue gap and the write-back on the
  // second. Planting one word further on only adds a 65,536-cycle wait.
  localparam int DEPTH_AHEAD = 0;

  function automatic bit [127:0] depth_word(int queue);
    return 128'(dut.u_qtb.u_depth_ram.u_ram.g_flops.mem[queue]);
  endfunction

  // Every eighth subscriber is idle and the other classes of the busy ones
  function automatic bit depth_idle(int queue);
    int sub = queue / QUEUES_PER_SUBSCRIBER;
    return sub % 8 == 7 || queue != qid(sub, NORMAL_CLASS);
  endfunction

  // A single flip in the next idle depth word the scrubber reads, while an
  // admitted enqueue and a decision fill nearly every slot with 40-byte
  // descriptors. Without spare reads the scrubber moves only on the enqueue
  // gaps it asks for, one read in 65,536 cycles.
  task automatic test_ecc_depth_full_load();
    longint bound;
    longint started;
    longint found = -1;
    longint fixed = -1;
    longint first_decision;
    int     admitted = 0;
    int     admitted_found = 0;
    longint decisions_found = 0;
    int     reads;
    int     position;
    int     index;
    int     value;
    bit     counting = 1'b1;

    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20);
    for (int s = 0; s < NUM_SUBSCRIBERS; s++)
      if (s % 8 != 7) add_feed(qid(s, NORMAL_CLASS), 4, 40, 40);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(2000);

    position = int'(dut.u_qtb.u_depth_ram.u_scrub.scrub_addr);
    index = (position + DEPTH_AHEAD) % NUM_QUEUES;
    while (!depth_idle(index)) index = (index + 1) % NUM_QUEUES;
    reads = (index - position + NUM_QUEUES) % NUM_QUEUES + 1;
    bound = longint'(reads) * DEPTH_READ_GAP + DEPTH_EVENT_LAG;
    dut.u_qtb.u_depth_ram.u_ram.g_flops.mem[index][$urandom_range(0, COUNT_W - 1)] ^= 1'b1;
    etm_model_ecc_plant(ECC_TBL_QTB_DEPTH, index, 1);
    started = now();
    first_decision = decisions;

    fork
      while (counting) begin
        @(posedge clk);
        if (dut.adm_qtb_valid) admitted++;
      end
    join_none
    while (fixed < 0 && now() - started < bound + DEPTH_WRITE_BACK) begin
      @(posedge clk);
      if (found < 0 && dut.qtb_ecc_status[ECC_ST_CORR_EVT]) begin
        found = now();
        admitted_found = admitted;
        decisions_found = decisions - first_decision;
      end
      if (found >= 0 && ecc_ref_clean(depth_word(index), COUNT_W)) fixed = now();
    end
    counting = 1'b0;

    expect_true(found >= 0, $sformatf("depth word %0d, %0d reads ahead, not found within %0d cycles",
                                      index, reads, bound));
    expect_true(fixed >= 0, $sformatf("depth word %0d not written back", index));
    if (found >= 0) begin
      figure("depth_scrub_found", real'(found - started), "cycles", real'(bound), 1'b0);
      figure("depth_scrub_load_admitted", real'(admitted_found) / (real'(found - started) / 2.0),
             "per slot", 0.95, 1'b1);
      figure("depth_scrub_load_decisions", real'(decisions_found) / (real'(found - started) / 2.0),
             "per slot", 0.95, 1'b1);
    end
    if (fixed >= 0)
      figure("depth_scrub_fixed", real'(fixed - started), "cycles", real'(bound + DEPTH_WRITE_BACK),
             1'b0);

    etm_model_ecc_settled(ECC_TBL_QTB_DEPTH);
    quiet();
    rd(REG_ECC_BASE + 8 * ECC_TBL_QTB_DEPTH + REG_ECC_COUNT, value);
    expect_true(value == 1, $sformatf("depth table ECC_COUNT %08x after one single flip", value));
    rd(REG_ECC_BASE + 8 * ECC_TBL_QTB_DEPTH + REG_ECC_ADDR, value);
    expect_true(value == ((1 << 31) | index), $sformatf("depth table ECC_ADDR %08x", value));
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set by a single flip");
  endtask

  // ==========================================================================
  // Closed nodes
  // ==========================================================================
  task automatic expect_listed(int level, int expected[$], string what);
    int nodes[$];
    int value;
    for (int s = 0; s < CLOSED_SLOTS; s++) begin
      rd(REG_CLOSED_NODE + 4 * (CLOSED_SLOTS * level + s), value);
      if (value[31]) nodes.push_back(value[15:0]);
    end
    rd(REG_CLOSED_COUNT, value);
    expect_true(value[8*level+:4] == expected.size(),
                $sformatf("%s: CLOSED_COUNT %08x, %0d nodes expected at level %0d", what, value,
                          expected.size(), level));
    expect_true(nodes.size() == expected.size(),
                $sformatf("%s: %0d nodes listed at level %0d, %0d expected", what, nodes.size(),
                          level, expected.size()));
    foreach (expected[i])
      expect_true(expected[i] inside {nodes}, $sformatf("%s: node %0d of level %0d not listed",
                                                        what, expected[i], level));
  endtask

  // A node is listed within eight cycles of the read that finds its error
  // (Electra-TM Interface Specification, section 4).
  localparam int CLOSED_LIST_LAG = 8;

  // Two queues closed in one table and a group closed in another, found by
  // the sweep on idle nodes. Both queues are read back, and while decisions
  // are stopped every descriptor offered to a queue of a closed node is
  // dropped with reason CLOSED and takes nothing from the pool. A write of
  // the queue's configuration opens it again.
  task automatic test_ecc_closed_nodes();
    int           queue_a = qid(3, NORMAL_CLASS);
    int           queue_b = qid(9, 0);
    int           sub_g = 12;
    int           group_g = 5;
    int           queue_g = qid(sub_g, NORMAL_CLASS);
    int           queue_open = qid(20, NORMAL_CLASS);
    int           offered = 20;
    int           used;
    int           value;
    longint       found_at = -1;
    longint       listed_at = -1;
    logic [127:0] entry;

    start();
    set_port(0, PORT_RATE_MAX, 1 << 20, 20);
    set_sub(sub_g, group_g);
    expect_listed(LVL_QUEUE, '{}, "after reset");

    fork
      begin
        while (!dut.u_tok.u_queue_lane.cfg_rd_uncorr) @(posedge clk);
        found_at = now();
        while (dut.cfg_closed_valid[CLOSED_SLOTS-1:0] == '0) @(posedge clk);
        listed_at = now();
      end
    join_none
    plant(tok_table(LVL_QUEUE, 1), queue_a, 2);
    plant(tok_table(LVL_QUEUE, 1), queue_b, 2);
    plant(tok_table(LVL_GROUP, 1), group_g, 2);
    settle_tables(ECC_TBL_TOK_QCFG, ECC_TBL_TOK_GCFG);
    expect_true(found_at >= 0 && listed_at >= 0 && listed_at - found_at <= CLOSED_LIST_LAG,
                $sformatf("first closed queue found at %0d and listed at %0d", found_at, listed_at));
    if (found_at >= 0 && listed_at >= 0)
      figure("closed_list_lag", real'(listed_at - found_at), "cycles", real'(CLOSED_LIST_LAG), 1'b0);
    expect_listed(LVL_QUEUE, '{queue_a, queue_b}, "two closed queues");
    expect_listed(LVL_SUB, '{}, "no closed subscriber");
    expect_listed(LVL_GROUP, '{group_g}, "closed group");
    read_ecc_registers();

    for (int i = 0; i < offered; i++) begin
      enqueue(queue_a, 100 + i);
      enqueue(queue_b, 200 + i);
      enqueue(queue_g, 300 + i);
      enqueue(queue_open, 400 + i);
    end
    wait_enqueued();
    wait_cycles(50);
    used = etm_model_used(now());
    expect_true(used == offered, $sformatf("model pool occupancy %0d, %0d expected", used, offered));
    expect_true(int'(dut.adm_used_count) == used,
                $sformatf("pool occupancy %0d, model %0d", dut.adm_used_count, used));
    expect_true(etm_model_drops(int'(DROP_CLOSED)) == 3 * offered,
                $sformatf("model counts %0d CLOSED drops", etm_model_drops(int'(DROP_CLOSED))));
    table_read(TBL_QUEUE_DROPS, queue_a, entry);
    table_read(TBL_QUEUE_DROPS, queue_b, entry);
    table_read(TBL_SUB_DROPS, sub_g, entry);
    for (int i = 0; i < 8; i++) rd(REG_EVENT, value);

    // The queue opened by its write takes descriptors again
    set_queue(queue_a);
    expect_listed(LVL_QUEUE, '{queue_b}, "after the write of one queue");
    for (int i = 0; i < offered; i++) enqueue(queue_a, 500 + i);
    set_enable(1'b1);
    quiet();
    expect_true(release_count.exists(queue_a) && release_count[queue_a] == offered,
                "the opened queue did not release what it admitted");
    expect_true(release_count.exists(queue_open) && release_count[queue_open] == offered,
                "the open queue did not release what it admitted");
    expect_true(!release_count.exists(queue_b) && !release_count.exists(queue_g),
                "a queue of a closed node released a descriptor");
    rd(REG_STATUS, value);
    expect_true(value[1] == 1'b0, "STATUS.FATAL set by closed nodes");
    read_ecc_registers();
  endtask
