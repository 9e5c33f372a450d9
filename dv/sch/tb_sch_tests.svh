// ============================================================================
// tb_sch_tests.svh : directed and random scheduler tests
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int drr_queue(input int sub);
    return sub * QPS + ((QPS > 1) ? 1 : 0);
  endfunction

  function automatic real ratio(input longint part, input longint whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  // Bytes of one queue in the window against rate x time plus burst
  task automatic check_rate(input string what, input longint bytes, input real rate, input int burst,
                            input int packet);
    real   expected;
    real   low;
    real   high;
    expected = rate * real'(meas_end - meas_start);
    low  = 0.85 * expected;
    high = expected + real'(burst) + 2.0 * real'(packet);
    $display("FIGURE %s bytes=%0d expected=%0.0f", what, bytes, expected);
    check(real'(bytes) >= low && real'(bytes) <= high,
          $sformatf("%s: %0d bytes in %0d cycles, expected %0.0f to %0.0f", what, bytes, meas_end - meas_start,
                    low, high));
  endtask

  task automatic check_slot_use(input string what, input real minimum);
    longint slots;
    real    used;
    slots = (meas_end - meas_start) / 2;
    used  = ratio(meas_decisions, slots);
    $display("FIGURE %s slot_use=%0.4f decisions=%0d spent=%0d slots=%0d", what, used, meas_decisions, meas_spent,
             slots);
    check(used >= minimum, $sformatf("%s: %0d decisions in %0d slots (%0.3f, at least %0.3f expected)", what,
                                    meas_decisions, slots, used, minimum));
  endtask

  // Notices arrive at most one per slot, as fast as decisions, so backlog is
  // built with decisions stopped.
  task automatic fill_keep();
    bit full;
    cfg_enable <= 1'b0;
    wait_cycles(LIST_DELAY);
    do begin
      @(posedge clk);
      full = 1'b1;
      foreach (keep_q[i]) if (backlog[keep_q[i]].size() < keep_depth) full = 1'b0;
    end while (!full);
    cfg_enable <= 1'b1;
  endtask

  // One packet through a shaped node makes the scheduler's headroom real
  task automatic prime(input int queue);
    enqueue(queue, 64);
    drain(20000);
  endtask

  // ==========================================================================
  // Smoke: enable gate, path, order, lengths and debits
  // ==========================================================================
  task automatic test_smoke();
    int subs[3];
    setup_port(0, 20, 256);
    setup_port(1, 24, 512);
    setup_group(1, 0, 1);
    setup_group(2, 1, 2);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 8, 2);
    setup_sub(3, 2, 1'b1, -4, 1);
    subs = '{1, 2, 3};

    for (int i = 0; i < 10; i++) enqueue(QPS + i % QPS, 100 + i);
    wait_cycles(300);
    check(dec_count == 0, "decision before cfg_enable");

    cfg_enable <= 1'b1;
    len_mode      = 2;
    len_max       = 9216;
    rel_delay_max = 30;
    for (int i = 0; i < 400; i++) enqueue(subs[$urandom_range(2, 0)] * QPS + $urandom_range(QPS - 1, 0), next_len());
    drain(200000);
  endtask

  // ==========================================================================
  // One backlogged queue at 64 bytes is picked every slot
  // ==========================================================================
  task automatic test_line_rate();
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    cfg_enable <= 1'b1;

    len_mode      = 0;
    len_fixed     = 64;
    keep_depth    = 12;
    rel_delay_max = 2;
    tok_delay_max = 2;
    keep_q.push_back(drr_queue(1));
    fill_keep();
    wait_cycles(400);
    start_measure();
    wait_cycles(4000);
    stop_measure();
    check_slot_use("line_rate", 0.99);
    drain(20000);
  endtask

  // ==========================================================================
  // Priority latency and priority first, optionally in 1x100G mode
  // ==========================================================================
  task automatic test_priority(input bit mode_100g);
    int prio_sub;
    int prio_queue;
    cfg_mode_100g <= mode_100g;
    for (int p = 0; p < 4; p++) setup_port(p, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, mode_100g ? 0 : 1, 1);
    setup_group(3, mode_100g ? 0 : 2, 1);
    setup_group(4, mode_100g ? 0 : 3, 1);
    setup_sub(10, 1, 1'b0, 0, 1);
    setup_sub(11, 2, 1'b0, 0, 1);
    setup_sub(12, 3, 1'b0, 0, 1);
    prio_sub   = 20;
    prio_queue = prio_sub * QPS;
    setup_sub(prio_sub, 4, 1'b1, 0, 1);
    // Normal work of the priority subscriber keeps its group busy too
    if (QPS > 1) keep_q.push_back(drr_queue(prio_sub));
    cfg_enable <= 1'b1;

    len_mode      = 0;
    len_fixed     = 64;
    keep_depth    = 6;
    rel_delay_max = 4;
    keep_q.push_back(drr_queue(10));
    keep_q.push_back(drr_queue(11));
    keep_q.push_back(drr_queue(12));
    fill_keep();
    wait_cycles(600);
    prio_latency_check = 1'b1;
    for (int k = 0; k < 60; k++) begin
      enqueue(prio_queue, (k % 3 == 0) ? 9216 : 64 + k);
      if (k % 5 == 4) begin
        enqueue(prio_queue, 128);
        enqueue(prio_queue, 256);
      end
      wait_cycles($urandom_range(300, 80));
    end
    prio_latency_check = 1'b0;
    $display("FIGURE priority worst_latency=%0d", prio_latency_worst);
    drain(40000);
  endtask

  // ==========================================================================
  // Committed before excess, committed flags and committed rate
  // ==========================================================================
  task automatic test_committed();
    int qa, qb, qc, qd, qe;
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    setup_sub(3, 1, 1'b0, 0, 1);
    setup_sub(4, 1, 1'b0, 0, 1);
    setup_sub(5, 1, 1'b1, 0, 1);
    qa = drr_queue(1);
    qb = drr_queue(2);
    qd = drr_queue(3);
    qe = drr_queue(4);
    qc = 5 * QPS;

    set_rates(1, 1, -1.0, MAX_BURST, -1.0, MAX_BURST);
    set_rates(0, qa, -1.0, MAX_BURST, -1.0, MAX_BURST);
    set_rates(1, 3, -1.0, MAX_BURST, 0.5, 3000);
    set_rates(0, qd, -1.0, MAX_BURST, -1.0, MAX_BURST);
    set_rates(1, 5, -1.0, MAX_BURST, -1.0, MAX_BURST);
    set_rates(0, qc, -1.0, MAX_BURST, -1.0, MAX_BURST);
    cfg_enable <= 1'b1;

    // First releases report the committed headrooms
    enqueue(qa, 64);
    enqueue(qb, 64);
    enqueue(qc, 64);
    enqueue(qd, 64);
    enqueue(qe, 64);
    drain(5000);

    // A committed, B excess: B waits while A has backlog
    len_mode   = 0;
    len_fixed  = 64;
    keep_depth = 20;
    keep_q.push_back(qa);
    keep_q.push_back(qb);
    fill_keep();
    keep_q.delete();
    keep_q.push_back(qa);
    wait_cycles(200);
    start_measure();
    wait_cycles(4000);
    stop_measure();
    $display("FIGURE committed a_bytes=%0d b_bytes=%0d", meas_bytes[qa], meas_bytes[qb]);
    keep_depth = 8;
    check(meas_bytes[qb] <= 2 * 84, $sformatf("excess subscriber got %0d bytes beside a backlogged committed one",
                                              meas_bytes[qb]));
    drain(5000);

    // D committed at 0.5 bytes per cycle beside excess E
    keep_q.push_back(qd);
    keep_q.push_back(qe);
    fill_keep();
    start_measure();
    wait_cycles(10000);
    stop_measure();
    // The committed band looks at C_h alone, so decisions in flight may overdraw it
    check_rate("committed_rate", cflag_bytes[3], 0.5, 3000 + NORMAL_CREDIT * 84, 84);
    drain(5000);

    // Priority band with C_h at or above zero sets the flags
    for (int k = 0; k < 20; k++) begin
      enqueue(qc, 64 + k);
      enqueue(qb, 64 + k);
      wait_cycles($urandom_range(60, 10));
    end
    drain(5000);
  endtask

  // ==========================================================================
  // Credit class: priority credits spent, normal credits left
  // ==========================================================================
  task automatic test_credit_class();
    int     pq;
    int     nq;
    longint prio_before;
    longint normal_before;
    longint prio_during;
    longint normal_during;
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b1, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    set_rates(1, 1, -1.0, MAX_BURST, -1.0, MAX_BURST);
    set_rates(0, drr_queue(1), -1.0, MAX_BURST, -1.0, MAX_BURST);
    pq = QPS;
    nq = drr_queue(1);
    cfg_enable <= 1'b1;

    // Subscriber 1 heads the committed list
    prime(nq);
    prime(pq);
    prime(drr_queue(2));

    // Releases held: four priority decisions take every priority credit
    rel_hold = 1'b1;
    for (int k = 0; k < 4; k++) enqueue(pq, 100 + k);
    wait_cycles(100);
    check(credit_used[1] == PRIO_CREDIT, $sformatf("%0d priority decisions in flight, expected %0d",
                                                   credit_used[1], PRIO_CREDIT));
    prio_before   = prio_count;
    normal_before = dec_count - prio_count;

    // Priority and normal notices interleaved on the same subscriber
    for (int k = 0; k < 10; k++) begin
      enqueue(pq, 200 + k);
      enqueue(nq, 300 + k);
      if (k % 3 == 0) enqueue(drr_queue(2), 400 + k);
      wait_cycles($urandom_range(6, 0));
    end
    wait_cycles(300);
    prio_during   = prio_count - prio_before;
    normal_during = dec_count - prio_count - normal_before;
    $display("FIGURE credit_class prio=%0d normal=%0d while priority credits were spent", prio_during,
             normal_during);
    check(prio_during == 0, $sformatf("%0d priority decisions without priority credit", prio_during));
    check(normal_during == 14, $sformatf("%0d normal decisions with normal credit left, expected 14",
                                         normal_during));
    rel_hold = 1'b0;
    drain(10000);
  endtask

  // ==========================================================================
  // Committed wake-up returns a node that waits in the excess list
  // ==========================================================================
  task automatic test_committed_return();
    int qa;
    int qb;
    int qd;
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    setup_sub(3, 1, 1'b0, 0, 1);
    qa = drr_queue(1);
    qb = drr_queue(2);
    qd = drr_queue(3);
    set_rates(1, 1, -1.0, MAX_BURST, 0.5, 1000);
    set_rates(1, 2, -1.0, MAX_BURST, -1.0, MAX_BURST);
    for (int i = 1; i <= 3; i++) set_rates(0, drr_queue(i), -1.0, MAX_BURST, -1.0, MAX_BURST);
    cfg_enable <= 1'b1;
    prime(qa);
    prime(qb);
    prime(qd);

    // A spends its committed burst, waits in the excess list behind D and
    // must come back to the committed list at each committed wake-up
    len_mode   = 0;
    len_fixed  = 64;
    keep_depth = 8;
    keep_q.push_back(qa);
    keep_q.push_back(qb);
    keep_q.push_back(qd);
    fill_keep();
    wait_cycles(3000);
    start_measure();
    wait_cycles(10000);
    stop_measure();
    $display("FIGURE committed_return a=%0d b=%0d d=%0d", meas_bytes[qa], meas_bytes[qb], meas_bytes[qd]);
    check_rate("committed_return", cflag_bytes[1], 0.5, NORMAL_CREDIT * 84, 84);
    drain(10000);
  endtask

  // ==========================================================================
  // Configuration returns: rates written before and during traffic
  // ==========================================================================
  // Writes reach the token engine at least eleven cycles apart
  task automatic write_rates_spaced(input int level, input int index, input real peak, input int peak_burst,
                                    input real committed, input int committed_burst);
    write_rates(level, index, peak, peak_burst, committed, committed_burst);
    wait_cycles(12);
  endtask

  task automatic test_cfg_return();
    longint total;
    longint share;
    int     qx;
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, 1);
    setup_group(3, 0, 1);
    for (int s = 1; s <= 4; s++) setup_sub(s, 1, 1'b0, 0, 1);
    setup_sub(5, 2, 1'b0, 0, 1);
    setup_sub(6, 2, 1'b0, 0, 1);
    for (int s = 7; s <= 9; s++) setup_sub(s, 3, 1'b0, 0, 1);
    len_mode  = 0;
    len_fixed = 200;

    // Committed subscribers written before traffic share the committed band
    // one packet a turn, with no release to show their committed tokens
    for (int s = 1; s <= 4; s++) write_rates_spaced(1, s, -1.0, MAX_BURST, -1.0, MAX_BURST);
    keep_depth = 16;
    for (int s = 1; s <= 4; s++) keep_q.push_back(drr_queue(s));
    fill_keep();
    wait_cycles(500);
    start_measure();
    wait_cycles(6000);
    stop_measure();
    total = 0;
    for (int s = 1; s <= 4; s++) total += meas_bytes[drr_queue(s)];
    $display("FIGURE cfg_return_share %0d %0d %0d %0d of %0d", meas_bytes[drr_queue(1)],
             meas_bytes[drr_queue(2)], meas_bytes[drr_queue(3)], meas_bytes[drr_queue(4)], total);
    for (int s = 1; s <= 4; s++) begin
      share = meas_bytes[drr_queue(s)];
      check(share * 4 >= total * 9 / 10 && share * 4 <= total * 11 / 10,
            $sformatf("committed subscriber %0d got %0d of %0d bytes", s, share, total));
    end
    keep_q.delete();
    drain(20000);

    // A committed rate raised from zero beside a committed sibling that
    // takes every slot
    qx = drr_queue(5);
    write_rates_spaced(1, 6, -1.0, MAX_BURST, -1.0, MAX_BURST);
    write_rates_spaced(1, 5, -1.0, MAX_BURST, 0.0, MAX_BURST);
    keep_depth = 8;
    keep_q.push_back(qx);
    keep_q.push_back(drr_queue(6));
    fill_keep();
    wait_cycles(2000);
    write_rates_spaced(1, 5, -1.0, MAX_BURST, 4.0, 4096);
    wait_cycles(1000);
    start_measure();
    wait_cycles(8000);
    stop_measure();
    check_rate("cfg_return_raised", meas_bytes[qx], 4.0, 4096 + NORMAL_CREDIT * 220, 220);
    keep_q.delete();
    drain(20000);

    // Peak rates and bursts lowered under traffic at every level: the node is
    // held to its new bucket from its configuration return on
    len_fixed  = 1000;
    keep_depth = 5;
    for (int s = 7; s <= 9; s++) keep_q.push_back(drr_queue(s));
    fill_keep();
    wait_cycles(2000);
    write_rates_spaced(2, 3, 9.8, 722, 0.0, MAX_BURST);
    wait_cycles(3000);
    start_measure();
    wait_cycles(8000);
    stop_measure();
    total = 0;
    for (int s = 7; s <= 9; s++) total += meas_bytes[drr_queue(s)];
    check_rate("cfg_return_group", total, 9.8, 722, 1020);

    // A busy unlimited group written to a burst below one pick's margin, so
    // that the check beside its return picks it again
    write_rates_spaced(2, 3, -1.0, MAX_BURST, 0.0, MAX_BURST);
    wait_cycles(2000);
    for (int k = 0; k < 6; k++) begin
      write_rates_spaced(2, 3, 30.0, 20000 + 2500 * (k % 3), 0.0, MAX_BURST);
      wait_cycles(600);
      write_rates_spaced(2, 3, -1.0, MAX_BURST, 0.0, MAX_BURST);
      wait_cycles($urandom_range(400, 200));
    end
    write_rates_spaced(2, 3, -1.0, MAX_BURST, 0.0, MAX_BURST);
    write_rates_spaced(1, 7, 6.0, 1500, 0.0, MAX_BURST);
    write_rates_spaced(0, drr_queue(8), 3.0, 1200, 0.0, MAX_BURST);
    wait_cycles(3000);
    start_measure();
    wait_cycles(8000);
    stop_measure();
    check_rate("cfg_return_sub", meas_bytes[drr_queue(7)], 6.0, 1500, 1020);
    check_rate("cfg_return_queue", meas_bytes[drr_queue(8)], 3.0, 1200, 1020);
    keep_q.delete();
    drain(20000);

    // Parked nodes woken by the wheel while other nodes of their level are
    // written every few slots, so that wake-ups meet the slots of returns
    setup_group(4, 1, 1);
    setup_group(6, 2, 1);
    setup_sub(10, 6, 1'b0, 0, 1);
    setup_sub(11, 6, 1'b0, 0, 1);
    setup_sub(13, 4, 1'b0, 0, 1);
    write_rates_spaced(2, 4, 3.0, 1500, 0.0, MAX_BURST);
    write_rates_spaced(1, 10, 2.0, 1500, 0.0, MAX_BURST);
    write_rates_spaced(0, drr_queue(11), 2.5, 1500, 0.0, MAX_BURST);
    len_fixed = 200;
    keep_q.push_back(drr_queue(10));
    keep_q.push_back(drr_queue(11));
    keep_q.push_back(drr_queue(13));
    fill_keep();
    for (int k = 0; k < 1200; k++) begin
      case (k % 4)
        1: write_rates_spaced(2, 5, -1.0, MAX_BURST, real'($urandom_range(9, 0)), 2000);
        3: write_rates_spaced(0, drr_queue(12), -1.0, MAX_BURST, 0.0, MAX_BURST);
        default: write_rates_spaced(1, 12, -1.0, MAX_BURST, real'($urandom_range(9, 0)), 2000);
      endcase
    end
    keep_q.delete();
    drain(20000);

    // Peak wake-ups of subscriber 10 held to the slots of the returns of
    // subscriber 12, which must not take their place
    sub_meet_node = 10;
    keep_q.push_back(drr_queue(10));
    keep_q.push_back(drr_queue(11));
    fill_keep();
    for (int k = 0; k < 500; k++)
      write_rates_spaced(1, 12, -1.0, MAX_BURST, real'($urandom_range(9, 0)), 2000);
    keep_q.delete();
    sub_meet_node = -1;
    drain(20000);
    $display("FIGURE cfg_return_sub_meet offered=%0d", sub_meet_offered);
    check(sub_meet_offered >= 20, $sformatf("%0d subscriber wake-ups offered in the slot of a subscriber return",
                                            sub_meet_offered));
  endtask

  // ==========================================================================
  // Rate writes held from the scheduler's table request
  // ==========================================================================
  // Peak 8 bytes a cycle with a 2,048-byte burst, committed rate unlimited
  localparam logic [15:0] HELD_PRATE  = {5'd21, 11'd0};
  localparam logic [11:0] HELD_PBURST = {4'd3, 8'd0};
  localparam logic [11:0] MAX_BCODE   = {4'd15, 8'd255};

  // Refusal as the scheduler answers it, for the stand-in token engine
  bit sch_tbl_busy_seen = 1'b0;
  always @(posedge clk) if (sch_tbl_done) sch_tbl_busy_seen <= sch_tbl_busy;

  // The table request reaches the scheduler first. The token engine applies a
  // queue write in the cycle after the request appears, the earliest it can,
  // and a subscriber or group write two cycles after the scheduler's done.
  // A refused write reaches no token engine.
  task automatic held_write_codes(input int level, input int index, input int group,
                                  input logic [15:0] prate, input real peak, input int peak_burst,
                                  input logic [15:0] crate, input real committed,
                                  output bit busy);
    logic [TBL_DATA_W-1:0] wdata;
    logic [TBL_DATA_W-1:0] rdata;
    int                    id;
    bit                    done;
    id = (level == 0) ? TBL_QUEUE_CFG : (level == 1) ? TBL_SUB_CFG : TBL_GROUP_CFG;
    case (level)
      0: wdata = (noise() & ~queue_fields(-1)) | queue_fields(1);
      1: wdata = (noise() & ~sub_mask()) | sub_fields(group, sub_prio[index], sub_adj[index], 1);
      default: wdata = (noise() & ~group_fields(-1, -1)) | group_fields(grp_port[index], 1);
    endcase
    wdata[TE_PRATE_LSB +: 16]  = prate;
    wdata[TE_CRATE_LSB +: 16]  = crate;
    wdata[TE_PBURST_LSB +: 12] = (peak_burst == 2048) ? HELD_PBURST : MAX_BCODE;
    wdata[TE_CBURST_LSB +: 12] = MAX_BCODE;
    write_held = 1'b1;
    done       = 1'b0;
    fork
      begin
        tbl_access(1'b1, id, index, wdata, busy, rdata);
        done = 1'b1;
      end
      begin
        // A zero committed rate reads as C_h -1 from the start of the write
        if (level == 0) begin
          do @(posedge clk); while (!cfg_tbl_valid);
          if (crate[15:11] == 5'd0) set_ch(nid(level, index), -1);
          @(posedge clk);
        end else begin
          do @(posedge clk); while (!sch_tbl_done);
          if (crate[15:11] == 5'd0 && !sch_tbl_busy) set_ch(nid(level, index), -1);
          @(posedge clk);
          @(posedge clk);
          // A held group's wake-up, computed before the write and taken
          // after the clamp return's flags, while the token engine waits
          if (level == 2 && wake_hold_group == index) begin
            int n;
            n = nid(2, index);
            wake_force_hr = refill(tb_p[n], p_rate[n], p_burst[n], cycle - tb_ts[n]) >>> 8;
            wake_force    = 1'b1;
            repeat (6) @(posedge clk);
          end
        end
        // The write takes the cycle count of this edge, which the cycle loop
        // raises in the same time step
        #0;
        if (level == 0 || !sch_tbl_busy_seen)
          write_rates(level, index, peak, peak_burst, committed, MAX_BURST);
      end
    join
    write_held = 1'b0;
    wait_cycles(12);
  endtask

  task automatic held_write(input int level, input int index, input bit limited);
    bit busy;
    held_write_codes(level, index, (level == 1) ? sub_group[index] : 0,
                     limited ? HELD_PRATE : 16'hFFFF, limited ? 8.0 : -1.0,
                     limited ? 2048 : MAX_BURST, 16'hFFFF, -1.0, busy);
    check(!busy, $sformatf("held write of level %0d node %0d refused", level, index));
  endtask

  task automatic test_clamp_write();
    int qx;
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    for (int s = 1; s <= 3; s++) setup_sub(s, 1, 1'b0, 0, 1);
    len_mode  = 0;
    len_fixed = 1500;
    qx        = drr_queue(1);

    // Backlogged unlimited nodes lowered to a small burst one level at a
    // time, each with its decisions flowing when the write arrives, in every
    // slot phase. A written queue or subscriber is the only one backlogged,
    // so that it would be picked in every slot. The decisions in flight at
    // the write may overdraw the new bucket, so the rate is measured once
    // they are repaid.
    for (int level = 0; level < 3; level++) begin
      for (int offset = 0; offset < 4; offset++) begin
        keep_depth = 12;
        keep_q.push_back(qx);
        if (level == 2) for (int s = 2; s <= 3; s++) keep_q.push_back(drr_queue(s));
        fill_keep();
        wait_cycles(600 + offset);
        held_write(level, (level == 0) ? qx : 1, 1'b1);
        wait_cycles(4000);
        if (offset == 0) begin
          start_measure();
          wait_cycles(6000);
          stop_measure();
          if (level == 0) check_rate("clamp_write_queue", meas_bytes[qx], 8.0, 2048, 1520);
          if (level == 1) check_rate("clamp_write_sub", meas_bytes[qx], 8.0, 2048, 1520);
          if (level == 2) check_rate("clamp_write_group", meas_bytes[drr_queue(1)] + meas_bytes[drr_queue(2)] +
                                     meas_bytes[drr_queue(3)], 8.0, 2048, 1520);
        end
        held_write(level, (level == 0) ? qx : 1, 1'b0);
        keep_q.delete();
        drain(20000);
      end
    end
    // A guarded write refused at the scheduler's access holds nothing, here a
    // subscriber moved to another group while it has backlog
    begin
      bit busy;
      keep_depth = 12;
      keep_q.push_back(qx);
      fill_keep();
      wait_cycles(600);
      held_write_codes(1, 1, 2, HELD_PRATE, 8.0, 2048, 16'hFFFF, -1.0, busy);
      check(busy, "subscriber write to another group while backlogged was not refused");
      wait_cycles(2000);
      keep_q.delete();
      drain(20000);
    end

    // A committed rate set to zero: from the write on the subscriber is not
    // served on committed tokens
    begin
      bit busy;
      held_write_codes(1, 1, sub_group[1], 16'hFFFF, -1.0, MAX_BURST, {5'd20, 11'd0}, 4.0, busy);
      keep_depth = 12;
      keep_q.push_back(qx);
      fill_keep();
      for (int offset = 0; offset < 4; offset++) begin
        wait_cycles(600 + offset);
        held_write_codes(1, 1, sub_group[1], 16'hFFFF, -1.0, MAX_BURST, 16'h0000, 0.0, busy);
        check(!busy, "committed rate write refused");
        wait_cycles(300);
        held_write_codes(1, 1, sub_group[1], 16'hFFFF, -1.0, MAX_BURST, {5'd20, 11'd0}, 4.0, busy);
      end
      keep_q.delete();
      drain(20000);
    end

    // A parked group whose bucket has refilled far above a lower burst takes
    // a wake-up computed before the write while the write is pending. It is
    // held to the new burst, below one pick's margin, so it is picked one
    // decision at a time.
    begin
      bit busy;
      int n;
      n = nid(2, 1);
      keep_depth = 12;
      for (int s = 1; s <= 3; s++) keep_q.push_back(drr_queue(s));
      fill_keep();
      wait_cycles(600);
      held_write(2, 1, 1'b1);
      wake_hold_group = 1;
      wait_cycles(3000);
      write_rates_spaced(2, 1, 8.0, 65536, -1.0, MAX_BURST);
      wait_cycles(6000);
      check(m_cnt[n] == 0 && refill(tb_p[n], p_rate[n], p_burst[n], cycle - tb_ts[n]) > 20000 * 256,
            "group 1 not parked with a full bucket before the held wake-up");
      wake_force_ph = 2048;
      held_write(2, 1, 1'b1);
      wake_hold_group = -1;
      check(wake_taken_held > 0, "held group wake-up not taken under its write");
      wait_cycles(2000);
      held_write(2, 1, 1'b0);
      keep_q.delete();
      drain(20000);
    end

    $display("FIGURE clamp_write clamps=%0d group_returns=%0d", model_clamps, model_clamp_returns);
    check(model_clamps == 18 && model_clamp_returns == 6,
          $sformatf("%0d clamps and %0d group clamp returns", model_clamps, model_clamp_returns));
  endtask

  // ==========================================================================
  // DRR shares at port, group and subscriber level
  // ==========================================================================
  task automatic test_drr(input int quantum, input int mode, input int window);
    int     queues[$];
    real    share[$];
    int     path_weight[$];
    longint total;
    real    g1, s1;
    int     max_debit;

    setup_port(0, 20, quantum);
    setup_group(1, 0, 1);
    setup_group(2, 0, 3);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 2);
    setup_sub(3, 2, 1'b0, 0, 0);
    g1 = 0.25;
    s1 = 1.0 / 3.0;
    for (int c = 0; c < QPS; c++) write_queue(QPS + c, c + 1);
    write_queue(drr_queue(2), 5);
    write_queue(3 * QPS, 0);
    cfg_enable <= 1'b1;

    for (int c = 0; c < QPS; c++) begin
      queues.push_back(QPS + c);
      share.push_back(g1 * s1 * real'(c + 1) / real'(QPS * (QPS + 1) / 2));
      path_weight.push_back(1 + 1 + c + 1);
    end
    queues.push_back(drr_queue(2));
    share.push_back(g1 * (1.0 - s1));
    path_weight.push_back(1 + 2 + 5);
    queues.push_back(3 * QPS);
    share.push_back(0.75);
    path_weight.push_back(3 + 1 + 1);

    len_mode   = mode;
    len_fixed  = 64;
    len_min    = 64;
    len_max    = (mode == 1) ? 1500 : 9216;
    // A queue that runs dry inside its turn loses the rest of its deficit, so
    // the backlog must cover the largest quantum.
    keep_depth = (quantum >= 1024) ? 48 : 6;
    foreach (queues[i]) keep_q.push_back(queues[i]);
    fill_keep();
    wait_cycles(1000);
    start_measure();
    wait_cycles(window);
    stop_measure();

    total = 0;
    foreach (queues[i]) total += meas_bytes[queues[i]];
    max_debit = len_max + 20;
    foreach (queues[i]) begin
      real expected;
      real slack;
      expected = share[i] * real'(total);
      // One quantum and one packet per level on each side of the window
      slack = 0.03 * expected + 2.0 * real'(path_weight[i] * quantum + 3 * max_debit);
      $display("FIGURE drr q%0d share=%0.4f expected=%0.4f", queues[i], ratio(meas_bytes[queues[i]], total), share[i]);
      check(real'(meas_bytes[queues[i]]) >= expected - slack && real'(meas_bytes[queues[i]]) <= expected + slack,
            $sformatf("DRR queue %0d: %0d bytes of %0d, expected %0.0f within %0.0f", queues[i],
                      meas_bytes[queues[i]], total, expected, slack));
    end
    check_slot_use("drr", (mode == 0) ? 0.95 : (mode == 1) ? 0.9 : 0.0);
    drain(100000);
  endtask

  // ==========================================================================
  // Exhaustion: a shaped subscriber alone in G1 beside unshaped G2
  // ==========================================================================
  task automatic test_exhaust();
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 2, 1'b0, 0, 1);
    set_rates(1, 1, 2.0, 4000, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;
    prime(drr_queue(1));

    len_mode      = 0;
    len_fixed     = 64;
    keep_depth    = 8;
    rel_delay_max = 4;
    keep_q.push_back(drr_queue(1));
    keep_q.push_back(drr_queue(2));
    fill_keep();
    wait_cycles(2000);
    start_measure();
    wait_cycles(12000);
    stop_measure();
    check_slot_use("exhaust", 0.97);
    check_rate("exhaust_shaped", meas_bytes[drr_queue(1)], 2.0, 4000, 84);
    drain(20000);
  endtask

  // ==========================================================================
  // Parking and wake-up at each level
  // ==========================================================================
  task automatic test_park();
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, 1);
    setup_group(3, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 2, 1'b0, 0, 1);
    setup_sub(3, 3, 1'b0, 0, 1);
    set_rates(1, 1, 0.5, 2000, 0.0, MAX_BURST);
    set_rates(2, 2, 1.0, 3000, 0.0, MAX_BURST);
    set_rates(0, drr_queue(3), 0.75, 2500, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;

    len_mode        = 0;
    len_fixed       = 256;
    keep_depth      = 4;
    wake_pick_limit = 40;

    prime(drr_queue(1));
    keep_q.push_back(drr_queue(1));
    start_measure();
    wait_cycles(10000);
    stop_measure();
    check_rate("park_subscriber", meas_bytes[drr_queue(1)], 0.5, 2000, 276);
    drain(8000);

    prime(drr_queue(2));
    keep_q.push_back(drr_queue(2));
    start_measure();
    wait_cycles(8000);
    stop_measure();
    check_rate("park_group", meas_bytes[drr_queue(2)], 1.0, 3000, 276);
    drain(8000);

    prime(drr_queue(3));
    keep_q.push_back(drr_queue(3));
    start_measure();
    wait_cycles(8000);
    stop_measure();
    check_rate("park_queue", meas_bytes[drr_queue(3)], 0.75, 2500, 276);
    drain(8000);
    wake_pick_limit = 0;
  endtask

  // ==========================================================================
  // Many subscribers parking after every packet at line rate
  // ==========================================================================
  task automatic test_park_many();
    int     nsubs;
    longint total;
    longint least;
    nsubs = 96;
    // Quantum unit above the debit, so that DRR skips do not mask list work
    setup_port(0, 20, 1024);
    for (int g = 1; g <= 4; g++) setup_group(g, 0, 1);
    for (int i = 0; i < nsubs; i++) begin
      setup_sub(100 + i, 1 + i % 4, 1'b0, 0, 1);
      set_rates(1, 100 + i, 2.0, 256, 0.0, MAX_BURST);
      keep_q.push_back(drr_queue(100 + i));
    end
    cfg_enable <= 1'b1;

    len_mode   = 0;
    len_fixed  = 280;
    keep_depth = 2;
    fill_keep();
    wait_cycles(2000);
    start_measure();
    wait_cycles(10000);
    stop_measure();

    total = 0;
    least = -1;
    for (int i = 0; i < nsubs; i++) begin
      total += meas_bytes[drr_queue(100 + i)];
      if (least < 0 || meas_bytes[drr_queue(100 + i)] < least) least = meas_bytes[drr_queue(100 + i)];
    end
    $display("FIGURE park_many bytes=%0d least=%0d mean=%0d", total, least, total / nsubs);
    check_slot_use("park_many", 0.9);
    check(least * 2 >= total / nsubs, $sformatf("a parking subscriber got %0d bytes, mean %0d", least,
                                                total / nsubs));
    drain(20000);
  endtask

  // ==========================================================================
  // Jumbo frames at headroom near one frame, then a long release stall
  // ==========================================================================
  task automatic test_jumbo();
    setup_port(0, 20, 1024);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    set_rates(1, 1, 4.0, 10000, 0.0, MAX_BURST);
    set_rates(2, 1, 6.0, 12000, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;
    prime(drr_queue(1));
    prime(drr_queue(2));

    len_mode      = 0;
    len_fixed     = 9216;
    keep_depth    = 4;
    rel_delay_max = 20;
    keep_q.push_back(drr_queue(1));
    keep_q.push_back(drr_queue(2));
    fill_keep();
    start_measure();
    wait_cycles(20000);
    stop_measure();
    check_rate("jumbo_group", meas_bytes[drr_queue(1)] + meas_bytes[drr_queue(2)], 6.0, 12000 + 9236, 9236);

    // Stalled dequeue: buckets refill, releases then come at once
    rel_hold = 1'b1;
    wait_cycles(6000);
    rel_hold = 1'b0;
    wait_cycles(6000);
    drain(40000);
  endtask

  // ==========================================================================
  // Configuration guard and read data
  // ==========================================================================
  task automatic test_cfg_guard();
    bit busy;
    logic [TBL_DATA_W-1:0] rdata;
    int q;

    setup_port(0, 20, 256);
    setup_port(1, 20, 256);
    setup_group(3, 0, 2);
    setup_group(4, 1, 1);
    setup_sub(5, 3, 1'b1, -4, 7);
    q = drr_queue(5);

    tbl_access(1'b0, TBL_SUB_CFG, 5, '0, busy, rdata);
    check(rdata == sub_fields(3, 1'b1, -4, 7), $sformatf("subscriber read data %h", rdata));
    tbl_access(1'b0, TBL_GROUP_CFG, 3, '0, busy, rdata);
    check(rdata == group_fields(0, 2), $sformatf("group read data %h", rdata));
    write_queue(q, 6);
    tbl_access(1'b0, TBL_QUEUE_CFG, q, '0, busy, rdata);
    check(rdata == queue_fields(6), $sformatf("queue read data %h", rdata));

    // Backlog: guarded fields refused, others accepted
    cfg_enable <= 1'b1;
    rel_hold = 1'b1;
    enqueue(q, 100);
    enqueue(q, 200);
    enqueue(5 * QPS, 150);
    enqueue(5 * QPS, 250);
    wait_cycles(100);
    write_sub(5, 4, 1'b1, -4, 7, busy);
    check(busy, "group change of a busy subscriber accepted");
    write_sub(5, 3, 1'b0, -4, 7, busy);
    check(busy, "priority enable change of a busy subscriber accepted");
    write_sub(5, 3, 1'b1, 6, 9, busy);
    check(!busy, "adjustment and weight change of a busy subscriber refused");
    write_group(3, 1, 2, busy);
    check(busy, "port change of a busy group accepted");
    write_group(3, 0, 5, busy);
    check(!busy, "weight change of a busy group refused");
    tbl_access(1'b0, TBL_SUB_CFG, 5, '0, busy, rdata);
    check(rdata == sub_fields(3, 1'b1, 6, 9), $sformatf("subscriber read data after refusal %h", rdata));
    tbl_access(1'b0, TBL_GROUP_CFG, 3, '0, busy, rdata);
    check(rdata == group_fields(0, 5), $sformatf("group read data after refusal %h", rdata));

    // New traffic uses the new adjustment
    enqueue(q, 300);
    rel_hold = 1'b0;
    drain(5000);

    // Parked subscriber is not idle
    set_rates(1, 5, 0.05, 256, 0.0, MAX_BURST);
    enqueue(q, 1000);
    wait_cycles(200);
    check(m_ph[nid(1, 5)] < 0 && m_cnt[nid(1, 5)] == 0, "subscriber 5 did not park");
    write_sub(5, 4, 1'b1, 6, 9, busy);
    check(busy, "group change of a parked subscriber accepted");
    drain(60000);
    for (int k = 0; k < 40000 && m_ph[nid(1, 5)] < 0; k++) @(posedge clk);
    check(m_ph[nid(1, 5)] >= 0, "subscriber 5 was not woken");
    set_rates(1, 5, -1.0, MAX_BURST, 0.0, MAX_BURST);

    // Idle again: guarded changes accepted
    wait_cycles(100);
    write_sub(5, 4, 1'b0, 6, 9, busy);
    check(!busy, "group change of an idle subscriber refused");
    write_group(3, 1, 5, busy);
    check(!busy, "port change of an idle group refused");
    activate(5);
    enqueue(q, 400);
    enqueue(5 * QPS, 500);
    drain(5000);
  endtask

  // ==========================================================================
  // Length notices racing picks on one queue
  // ==========================================================================
  task automatic test_cache_race();
    int depths[5];
    int seq;
    int q;
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    q = drr_queue(1);
    cfg_enable <= 1'b1;
    depths = '{0, 1, 2, 4, 5};
    seq = 0;
    rel_delay_max = 3;
    foreach (depths[i]) begin
      for (int offset = 0; offset < 8; offset++) begin
        for (int k = 0; k < depths[i]; k++) begin
          enqueue(q, 64 + (seq * 37) % 9000);
          seq++;
        end
        wait_cycles(2 * depths[i] + offset);
        for (int k = 0; k < 6; k++) begin
          enqueue(q, 64 + (seq * 37) % 9000);
          seq++;
          if (k == 2) wait_cycles(offset);
        end
        drain(3000);
      end
    end
  endtask

  // ==========================================================================
  // 1x100G mode: every group is served on port 0
  // ==========================================================================
  task automatic test_mode_100g();
    cfg_mode_100g <= 1'b1;
    for (int p = 0; p < 4; p++) begin
      setup_port(p, 10 + 7 * p, 256);
      setup_group(p + 1, p, 1);
      setup_sub(p + 1, p + 1, p == 2, 0, 1);
    end
    cfg_enable <= 1'b1;
    for (int p = 1; p < 4; p++)
      for (int k = 0; k < 20; k++) enqueue((p + 1) * QPS, 64 + k);
    len_mode   = 0;
    len_fixed  = 64;
    keep_depth = 6;
    keep_q.push_back(drr_queue(1));
    fill_keep();
    wait_cycles(3000);
    drain(5000);
  endtask

  // ==========================================================================
  // Random configuration, rates and traffic
  // ==========================================================================
  // Rates written through the token engine come back as configuration
  // returns, and may be written under traffic
  bit rates_by_write = 1'b0;

  task automatic random_rates(input int level, input int index, input int limited_pct);
    real peak;
    real committed;
    int  peak_burst;
    int  committed_burst;
    int  r;
    peak       = -1.0;
    peak_burst = MAX_BURST;
    if ($urandom_range(99, 0) < limited_pct) begin
      peak       = real'($urandom_range(1000, 200)) / 100.0;
      peak_burst = $urandom_range(20000, 2000);
    end
    r = $urandom_range(99, 0);
    committed       = 0.0;
    committed_burst = MAX_BURST;
    if (r >= 40 && r < 70) committed = -1.0;
    if (r >= 70) begin
      committed       = real'($urandom_range(400, 20)) / 100.0;
      committed_burst = $urandom_range(20000, 1000);
    end
    if (rates_by_write) write_rates_spaced(level, index, peak, peak_burst, committed, committed_burst);
    else set_rates(level, index, peak, peak_burst, committed, committed_burst);
  endtask

  task automatic test_random();
    int nsubs;
    int ngroups;
    int npkts;
    int quanta[4];
    int groups[$];
    int subs[$];
    nsubs   = 24;
    ngroups = 6;
    npkts   = 1200;
    void'($value$plusargs("subs=%d", nsubs));
    void'($value$plusargs("packets=%d", npkts));
    rates_by_write = $test$plusargs("rate_writes");
    quanta = '{256, 512, 1024, 4096};

    for (int p = 0; p < 4; p++) setup_port(p, $urandom_range(40, 0), quanta[$urandom_range(3, 0)]);
    for (int g = 0; g < ngroups; g++) begin
      groups.push_back(10 + g * 7);
      setup_group(10 + g * 7, (g < 4) ? g : $urandom_range(3, 0), $urandom_range(5, 0));
      random_rates(2, 10 + g * 7, 30);
    end
    for (int i = 0; i < nsubs; i++) begin
      int s;
      s = 3 + i * 5;
      subs.push_back(s);
      setup_sub(s, groups[$urandom_range(ngroups - 1, 0)], $urandom_range(99, 0) < 30,
                $urandom_range(32, 0) - 16, $urandom_range(7, 0));
      random_rates(1, s, 40);
      for (int c = 0; c < QPS; c++) begin
        write_queue(s * QPS + c, $urandom_range(7, 0));
        random_rates(0, s * QPS + c, 25);
      end
    end
    cfg_enable <= 1'b1;

    len_mode       = 2;
    len_max        = 4000;
    notice_gap_max = 6;
    rel_delay_max  = 40;
    stall_chance   = 5;
    stall_max      = 400;
    fork
      begin
        for (int k = 0; k < npkts; k++) begin
          enqueue(subs[$urandom_range(nsubs - 1, 0)] * QPS + $urandom_range(QPS - 1, 0), next_len());
          if (k % 200 == 199) wait_cycles($urandom_range(2000, 0));
        end
      end
      begin
        // Rate writes of nodes under traffic, now and then two in a row
        while (rates_by_write && (enq_q.size() > 0 || in_traffic(subs))) begin
          int pick;
          int s;
          wait_cycles($urandom_range(300, 0));
          pick = $urandom_range(2, 0);
          s    = subs[$urandom_range(nsubs - 1, 0)];
          if (pick == 0) random_rates(2, groups[$urandom_range(ngroups - 1, 0)], 30);
          else if (pick == 1) random_rates(1, s, 40);
          else random_rates(0, s * QPS + $urandom_range(QPS - 1, 0), 25);
          rate_writes_done++;
        end
      end
    join
    drain(300000);
    if (rates_by_write) begin
      $display("FIGURE random rate_writes=%0d", rate_writes_done);
      check(rate_writes_done > 10, "too few rate writes under traffic");
    end
  endtask

  int rate_writes_done = 0;

  function automatic bit in_traffic(input int subs[$]);
    foreach (subs[i]) if (has_backlog(subs[i])) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Random mix on three or more siblings per level, with table writes
  // ==========================================================================
  int mix_writes = 0;
  int mix_moves = 0;

  // A subscriber with nothing queued, in flight or parked may change group
  function automatic bit sub_idle(input int sub);
    return !has_backlog(sub) && m_cnt[nid(1, sub)] == 0 && m_ph[nid(1, sub)] >= 0;
  endfunction

  task automatic mix_write(input int groups[$], input int subs[$]);
    int  s;
    int  g;
    int  q;
    bit  busy;
    case ($urandom_range(4, 0))
      0: begin
        q = subs[$urandom_range(subs.size() - 1, 0)] * QPS + $urandom_range(QPS - 1, 0);
        write_queue(q, $urandom_range(3, 0));
      end
      1: begin
        s = subs[$urandom_range(subs.size() - 1, 0)];
        write_sub(s, sub_group[s], sub_prio[s], $urandom_range(32, 0) - 16, $urandom_range(3, 0), busy);
        check(!busy, $sformatf("weight and adjustment write of subscriber %0d refused", s));
      end
      2: begin
        g = groups[$urandom_range(groups.size() - 1, 0)];
        write_group(g, grp_port[g], $urandom_range(3, 0), busy);
        check(!busy, $sformatf("weight write of group %0d refused", g));
      end
      default: begin
        s = subs[$urandom_range(subs.size() - 1, 0)];
        if (sub_idle(s)) begin
          write_sub(s, groups[$urandom_range(groups.size() - 1, 0)], $urandom_range(99, 0) < 30, sub_adj[s],
                    $urandom_range(3, 0), busy);
          if (!busy) activate(s);
          mix_moves++;
        end
      end
    endcase
    mix_writes++;
  endtask

  task automatic test_mix();
    int groups[$];
    int subs[$];
    int per_port;
    int per_group;
    int npkts;
    per_port  = 3;
    per_group = 3;
    npkts     = 3000;
    void'($value$plusargs("groups_per_port=%d", per_port));
    void'($value$plusargs("subs_per_group=%d", per_group));
    void'($value$plusargs("packets=%d", npkts));

    // Small quanta against packets up to 1,500 bytes give DRR skips
    for (int p = 0; p < 4; p++) setup_port(p, $urandom_range(40, 0), ($urandom_range(1, 0) == 0) ? 256 : 512);
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < per_port; k++) begin
        int g;
        g = 1 + p * per_port + k;
        groups.push_back(g);
        setup_group(g, p, $urandom_range(3, 0));
        random_rates(2, g, 25);
      end
    end
    foreach (groups[i]) begin
      for (int k = 0; k < per_group; k++) begin
        int s;
        s = 2 + (i * per_group + k) * 3 % (NUM_SUBSCRIBERS - 2);
        subs.push_back(s);
        setup_sub(s, groups[i], $urandom_range(99, 0) < 30, $urandom_range(32, 0) - 16, $urandom_range(3, 0));
        random_rates(1, s, 30);
        for (int c = 0; c < QPS; c++) begin
          write_queue(s * QPS + c, $urandom_range(3, 0));
          random_rates(0, s * QPS + c, 20);
        end
      end
    end
    cfg_enable <= 1'b1;

    len_mode       = 2;
    len_max        = 4000;
    notice_gap_max = 4;
    rel_delay_max  = 30;
    stall_chance   = 3;
    stall_max      = 300;
    for (int k = 0; k < npkts; k++) begin
      enqueue(subs[$urandom_range(subs.size() - 1, 0)] * QPS + $urandom_range(QPS - 1, 0), next_len());
      if (k % 50 == 49) begin
        wait_cycles($urandom_range(200, 0));
        mix_write(groups, subs);
      end
      if (k % 600 == 599) wait_cycles($urandom_range(3000, 0));
    end
    drain(400000);
    $display("FIGURE mix writes=%0d moves=%0d", mix_writes, mix_moves);
  endtask

  // ==========================================================================
  // Round robin, DRR skips and tail appends on three siblings per level
  // ==========================================================================
  // Committed rates of every node: none, unlimited, or finite and different
  task automatic discipline_rates(input int mode, input int groups[$], input int subs[$]);
    foreach (groups[i])
      set_rates(2, groups[i], -1.0, MAX_BURST, (mode == 0) ? 0.0 : (mode == 1) ? -1.0 : 2.0 + i % 3, 3000);
    foreach (subs[i]) begin
      set_rates(1, subs[i], -1.0, MAX_BURST, (mode == 0) ? 0.0 : (mode == 1) ? -1.0 : 1.0 + i % 3, 2000);
      for (int c = 0; c < QPS; c++)
        set_rates(0, subs[i] * QPS + c, -1.0, MAX_BURST, (mode == 0) ? 0.0 : (mode == 1) ? -1.0 : 0.5 * (c + 1),
                  1500);
    end
  endtask

  task automatic test_discipline(input int nports);
    int groups[$];
    int subs[$];
    int queues[$];
    int rounds;
    rounds = 12;
    void'($value$plusargs("rounds=%d", rounds));

    for (int p = 0; p < nports; p++) setup_port(p, 20, 256);
    for (int p = 0; p < nports; p++) begin
      for (int k = 0; k < 3; k++) begin
        int g;
        g = 1 + p * 3 + k;
        groups.push_back(g);
        setup_group(g, p, k + 1);
      end
    end
    foreach (groups[i]) begin
      for (int k = 0; k < 3; k++) begin
        int s;
        s = 1 + i * 3 + k;
        subs.push_back(s);
        // The last subscriber of a group also sends priority traffic
        setup_sub(s, groups[i], k == 2, 0, k);
        for (int c = 0; c < QPS; c++) begin
          write_queue(s * QPS + c, c % 3);
          if (!(k == 2 && c == 0)) queues.push_back(s * QPS + c);
        end
      end
    end
    cfg_enable <= 1'b1;

    // Every queue backlogged, then a third of them leave and come back
    len_mode      = 1;
    len_min       = 64;
    len_max       = 1500;
    keep_depth    = 3;
    rel_delay_max = 6;
    foreach (queues[i]) keep_q.push_back(queues[i]);
    for (int r = 0; r < rounds; r++) begin
      discipline_rates(r % 3, groups, subs);
      wait_cycles(1500);
      keep_q.delete();
      foreach (queues[i]) if ((i + r) % 3 != 0) keep_q.push_back(queues[i]);
      for (int k = 0; k < 4; k++) enqueue((3 + 3 * $urandom_range(groups.size() - 1, 0)) * QPS, 64 + k);
      wait_cycles(1500);
      keep_q.delete();
      foreach (queues[i]) keep_q.push_back(queues[i]);
    end
    drain(100000);
  endtask

  // ==========================================================================
  // Activation storm: parking priority subscribers, notices and table writes
  // ==========================================================================
  task automatic test_storm();
    int nsubs;
    nsubs = 64;
    for (int p = 0; p < 4; p++) setup_port(p, 20, 1024);
    for (int g = 1; g <= 4; g++) setup_group(g, g - 1, 1);
    for (int i = 0; i < nsubs; i++) begin
      int s;
      s = 100 + i;
      setup_sub(s, 1 + i % 4, 1'b1, 0, 1);
      set_rates(1, s, 2.0, 256, 0.0, MAX_BURST);
      set_rates(0, s * QPS + QPS - 1, 3.0, 256, 0.0, MAX_BURST);
      keep_q.push_back(s * QPS);
      if (QPS > 1) keep_q.push_back(s * QPS + QPS - 1);
    end
    cfg_enable <= 1'b1;

    len_mode      = 0;
    len_fixed     = 280;
    keep_depth    = 1;
    rel_delay_max = 2;
    tok_delay_max = 2;
    for (int k = 0; k < 300; k++) begin
      write_queue((100 + $urandom_range(nsubs - 1, 0)) * QPS, $urandom_range(3, 0));
      wait_cycles($urandom_range(20, 0));
    end
    drain(40000);
  endtask

  // ==========================================================================
  // Several activation queues filled at once
  // ==========================================================================
  // Notices into empty queues of many subscribers, parking subscribers and
  // queues woken by the wheel, priority subscribers whose releases and
  // wake-ups go to the express queue, deep queues answered by fills, and
  // table writes that take activation slots.
  task automatic test_act_queues();
    int nsubs;
    int rounds;
    int ngroups;
    nsubs   = 96;
    rounds  = 8;
    ngroups = 8;
    void'($value$plusargs("subs=%d", nsubs));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("groups=%d", ngroups));
    for (int p = 0; p < 4; p++) setup_port(p, 20, 512);
    for (int g = 1; g <= ngroups; g++) setup_group(g, (g - 1) % 4, 1 + g % 3);
    for (int i = 0; i < nsubs; i++) begin
      int s;
      s = 100 + i;
      setup_sub(s, 1 + i % ngroups, i % 3 == 0, 0, 1 + i % 4);
      if (i % 2 == 0) set_rates(1, s, 1.5, 512, 0.0, MAX_BURST);
      if (QPS > 1 && i % 4 == 1) set_rates(0, s * QPS + QPS - 1, 1.0, 512, 0.0, MAX_BURST);
      for (int c = 0; c < QPS; c++) keep_q.push_back(s * QPS + c);
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 600;
    keep_depth    = 1;
    rel_delay_max = 6;
    tok_delay_max = 3;

    // A slow store stand-in lets picks empty the caches of deep queues
    refill_gap    = 8;
    for (int r = 0; r < rounds; r++) begin
      for (int j = 0; j < 3 * HCACHE_DEPTH; j++) enqueue((100 + 3 * (r % (nsubs / 3))) * QPS, 64);
      for (int k = 0; k < 3; k++) begin
        int q;
        q = (100 + $urandom_range(nsubs - 1, 0)) * QPS + $urandom_range(QPS - 1, 0);
        for (int j = 0; j < 2 * HCACHE_DEPTH; j++) enqueue(q, next_len());
      end
      for (int k = 0; k < 30; k++) begin
        write_queue((100 + $urandom_range(nsubs - 1, 0)) * QPS + $urandom_range(QPS - 1, 0),
                    $urandom_range(3, 0));
        wait_cycles($urandom_range(60, 0));
      end
    end
    drain(80000);
    refill_gap = 2;

    check(model_crowded > 0, "no service found three activation queues waiting");
    check(model_two_appends > 0, "no slot appended two subscribers");
    check(model_served_by_kind[ACT_FILL] > 0, "no fill activation served");
  endtask

  // ==========================================================================
  // List storage forwarding
  // ==========================================================================
  // One group on one port is picked in nearly every slot, so each check takes
  // its candidate from the held registers of the pick one slot ahead. A
  // subscriber kept backlogged alone sees joiners of one packet appended to
  // its list in the head read of its own pick, and three backlogged
  // subscribers then rotate while their releases land between the picks.
  task automatic test_list_repeat();
    int joiners;
    joiners = 40;
    void'($value$plusargs("joiners=%d", joiners));
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    for (int s = 1; s <= 3 + joiners; s++) setup_sub(s, 1, 1'b0, 0, 1 + s % 3);
    cfg_enable <= 1'b1;

    len_mode      = 0;
    len_fixed     = 64;
    keep_depth    = 12;
    rel_delay_max = 2;
    tok_delay_max = 2;
    keep_q.push_back(drr_queue(1));
    fill_keep();
    for (int s = 4; s <= 3 + joiners; s++) begin
      enqueue(drr_queue(s), 64);
      wait_cycles($urandom_range(40, 6));
    end
    keep_q.push_back(drr_queue(2));
    keep_q.push_back(drr_queue(3));
    wait_cycles(3000);
    drain(20000);

    check(u_sch.u_list_chk.repeat_hits > 0, "no candidate taken from the held registers");
    check(u_sch.u_list_chk.repeat_edit_hits > 0, "no edit laid over the held registers");
    check(u_sch.u_list_chk.head_append_hits > 0, "no append to the group of a head read in that cycle");
    check(u_sch.u_list_chk.successor_hits > 0, "no successor taken from an append of the head read");
  endtask

  // ==========================================================================
  // Unlink from the other normal list under changing committed rates
  // ==========================================================================
  // Every subscriber of one group holds about two 64-byte descriptors, one
  // arrives per slot round robin, and the rates of a random subscriber are
  // rewritten every 50 cycles. Each new committed rate flips a subscriber
  // into the committed list while it still sits in the excess list, so it
  // drains through one and must leave the other with it.
  task automatic test_list_unlink();
    int     nsubs;
    int     window;
    int     subs[$];
    longint stop_at;
    int     k;
    nsubs  = 64;
    window = 20000;
    void'($value$plusargs("subs=%d", nsubs));
    void'($value$plusargs("window=%d", window));
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    for (int i = 0; i < nsubs; i++) begin
      subs.push_back(1 + i);
      setup_sub(1 + i, 1, 1'b0, 0, $urandom_range(8, 0));
    end

    len_mode      = 0;
    len_fixed     = 64;
    rel_delay_max = 2;
    tok_delay_max = 2;
    foreach (subs[i]) begin
      enqueue(drr_queue(subs[i]), 64);
      enqueue(drr_queue(subs[i]), 64);
    end
    wait_cycles(4 * nsubs + LIST_DELAY);
    cfg_enable <= 1'b1;

    k     = 0;
    stop_at = cycle + 2000 + window;
    while (cycle < stop_at) begin
      if (cycle >= stop_at - window && !meas_on) begin
        start_measure();
        stale_spent = 0;
      end
      enqueue(drr_queue(subs[k % nsubs]), 64);
      k++;
      if (k % 25 == 0) churn_rates(subs[$urandom_range(nsubs - 1, 0)]);
      wait_cycles(2);
    end
    stop_measure();
    $display("FIGURE list_unlink stale_spent=%0d", stale_spent);
    check(stale_spent == 0, $sformatf("%0d decisions spent at a head subscriber with no backlog", stale_spent));
    check_slot_use("list_unlink", 0.999);
    drain(40000);

    path_need(PATH_UNLINK_HEAD, 1);
    path_need(PATH_UNLINK_TAIL, 1);
    path_need(PATH_UNLINK_MIDDLE, 1);
    path_need(PATH_UNLINK_ALONE, 1);
  endtask

  // Short lists in a few groups, subscribers whose small committed buckets
  // flip between the lists at every few packets, peak buckets that park
  // some of them, and enqueues into empty queues that bring two appends per
  // slot beside the unlinks.
  task automatic test_list_unlink_mix();
    int nsubs;
    int ngroups;
    int rounds;
    int subs[$];
    nsubs   = 36;
    ngroups = 3;
    rounds  = 800;
    void'($value$plusargs("subs=%d", nsubs));
    void'($value$plusargs("groups=%d", ngroups));
    void'($value$plusargs("rounds=%d", rounds));
    for (int p = 0; p < 4; p++) setup_port(p, 20, 512);
    for (int g = 1; g <= ngroups; g++) setup_group(g, (g - 1) % 2, 1 + g % 3);
    for (int i = 0; i < nsubs; i++) begin
      int sub;
      sub = 100 + i;
      subs.push_back(sub);
      setup_sub(sub, 1 + i % ngroups, i % 5 == 0, 0, $urandom_range(4, 0));
      flip_rates(sub);
      for (int c = 0; c < QPS; c++) keep_q.push_back(sub * QPS + c);
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 600;
    keep_depth    = 1;
    rel_delay_max = 4;
    tok_delay_max = 3;
    for (int r = 0; r < rounds; r++) begin
      flip_rates(subs[$urandom_range(nsubs - 1, 0)]);
      if (r % 8 == 0) keep_depth = $urandom_range(3, 1);
      wait_cycles($urandom_range(60, 20));
    end
    keep_q.delete();
    drain(80000);

    path_need(PATH_UNLINK_HEAD, 3);
    path_need(PATH_UNLINK_TAIL, 10);
    path_need(PATH_UNLINK_MIDDLE, 10);
  endtask

  // One group alone on its port is picked in back-to-back slots, so every
  // append of its few subscribers lands in a head read of the group and
  // every unlink is followed by a pick of the same group.
  task automatic test_list_unlink_pair();
    int nsubs;
    int rounds;
    nsubs  = 3;
    rounds = 1500;
    void'($value$plusargs("subs=%d", nsubs));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("flip_burst=%d", flip_burst));
    fixed_rates = $test$plusargs("fixed_rates");
    setup_port(0, 20, 512);
    setup_group(1, 0, 1);
    for (int i = 1; i <= nsubs; i++) begin
      setup_sub(i, 1, 1'b0, 0, $urandom_range(4, 0));
      flip_rates(i);
      keep_q.push_back(drr_queue(i));
      if ($test$plusargs("shape_queues") && QPS > 2) begin
        set_rates(0, i * QPS + QPS - 1, 0.5 + real'($urandom_range(150, 0)) / 100.0, $urandom_range(900, 300),
                  0.0, MAX_BURST);
        keep_q.push_back(i * QPS + QPS - 1);
      end
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 600;
    keep_depth    = 1;
    rel_delay_max = 2;
    tok_delay_max = 2;
    for (int r = 0; r < rounds; r++) begin
      if (!fixed_rates) flip_rates($urandom_range(nsubs, 1));
      if (r % 4 == 0) keep_depth = $urandom_range(3, 1);
      wait_cycles($urandom_range(60, 20));
    end
    keep_q.delete();
    drain(40000);

    path_need(PATH_UNLINK_HEAD, 20);
    path_need(PATH_UNLINK_ALONE, 20);
    path_need(PATH_UNLINK_JUST_JOINED, 10);
    path_need(PATH_UNLINK_BEFORE_JOIN, 2);
    path_need(PATH_UNLINK_REPEAT_LIST, 20);
  endtask

  // Committed buckets of a few packets at 0.05 to 1 byte a cycle, and a peak
  // rate of 2 to 8 bytes a cycle for every other write
  int flip_burst = 2000;
  bit fixed_rates = 1'b0;

  task automatic flip_rates(input int sub);
    bit shaped;
    shaped = $urandom_range(1, 0);
    set_rates(1, sub, shaped ? 2.0 + real'($urandom_range(600, 0)) / 100.0 : -1.0,
              shaped ? $urandom_range(4 * flip_burst + 1000, flip_burst) : MAX_BURST,
              0.05 + real'($urandom_range(95, 0)) / 100.0, $urandom_range(3000, 256));
  endtask

  // Rates of the kind a shadow commit writes: peak 1 to 11 bytes a cycle or
  // unlimited, committed 0.5 to 5.5 bytes a cycle
  task automatic churn_rates(input int sub);
    real peak;
    peak = ($urandom_range(5, 0) == 0) ? -1.0 : 1.0 + real'($urandom_range(1000, 0)) / 100.0;
    set_rates(1, sub, peak, $urandom_range(46000, 16000), 0.5 + real'($urandom_range(500, 0)) / 100.0,
              $urandom_range(20000, 256));
  endtask

  // Both activations of a slot append to lists of one kind, in two groups
  // with the second read back from its bank, or in one group
  task automatic test_list_appends(input bit one_group);
    test_act_queues();
    if (one_group) begin
      check(u_sch.u_list_chk.two_append_hits > 0, "no slot appended two subscribers to one list");
    end else begin
      check(u_sch.u_list_chk.two_group_hits > 0, "no slot appended to one kind in two groups");
      check(u_sch.u_list_chk.second_bank_hits > 0, "no head read from the second bank");
    end
  endtask

  // ==========================================================================
  // Head reads of a link held in the link buffer
  // ==========================================================================
  // Every list is a committed list, so each pick of a subscriber with work
  // left rotates it and writes a link. Parked subscribers of group 2 wake in
  // a run beside notices of group 1, which appends one subscriber to each
  // group in a slot. Where group 2 held its rotator alone, the rotator is the
  // buffered word and is read as the head while the buffer is held. The
  // wakers of the last rounds join group 3, whose list is empty, so the
  // second append of their first slot writes no link, while a second
  // rotator in groups 1 and 2 makes every edit of those groups write one.
  localparam integer HOLD_JOINERS = 48;

  task automatic unlimited_committed(input int level, input int index);
    set_rates(level, index, -1.0, MAX_BURST, -1.0, MAX_BURST);
  endtask

  task automatic test_link_hold();
    int rounds;
    int empty_rounds;
    int wakers;
    int joiner;
    int first_waker;
    int waited_cycles;
    longint due;
    rounds       = 18;
    empty_rounds = 6;
    wakers       = 4;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("wakers=%d", wakers));

    setup_port(0, 20, 256);
    for (int g = 1; g <= 3; g++) begin
      setup_group(g, 0, 1);
      unlimited_committed(2, g);
    end
    for (int g = 1; g <= 4; g++) begin
      setup_sub(g, 1 + (g - 1) % 2, 1'b0, 0, 1);
      unlimited_committed(1, g);
      unlimited_committed(0, drr_queue(g));
      enqueue(drr_queue(g), 64);
    end
    for (int i = 0; i < rounds * wakers; i++) begin
      setup_sub(20 + i, (i / wakers < rounds - empty_rounds) ? 2 : 3, 1'b0, 0, 1);
      set_rates(1, 20 + i, 0.25, 256, -1.0, MAX_BURST);
      unlimited_committed(0, drr_queue(20 + i));
      enqueue(drr_queue(20 + i), 64);
    end
    for (int i = 0; i < HOLD_JOINERS; i++) begin
      setup_sub(120 + i, 1, 1'b0, 0, 1);
      unlimited_committed(1, 120 + i);
      for (int c = 0; c < QPS; c++) begin
        unlimited_committed(0, (120 + i) * QPS + c);
        enqueue((120 + i) * QPS + c, 64);
      end
    end
    cfg_enable <= 1'b1;

    // One release of every node makes its committed headroom real
    len_mode      = 0;
    len_fixed     = 64;
    rel_delay_max = 2;
    tok_delay_max = 2;
    drain(20000);
    keep_depth = 24;
    for (int g = 1; g <= 2; g++) keep_q.push_back(drr_queue(g));
    wait_cycles(1600);

    joiner = 0;
    for (int r = 0; r < rounds; r++) begin
      if (r == rounds - empty_rounds) begin
        keep_q.push_back(drr_queue(3));
        keep_q.push_back(drr_queue(4));
      end

      // Each waker parks after a large packet, with a small one left behind
      first_waker = 20 + r * wakers;
      for (int k = 0; k < wakers; k++) begin
        enqueue(drr_queue(first_waker + k), 1000);
        enqueue(drr_queue(first_waker + k), 64);
      end

      // The rotators are refilled with decisions stopped just before the
      // wake-ups, because notices alone only keep pace with their picks
      wait_cycles(400);
      due = NEVER;
      for (int k = 0; k < wakers; k++) begin
        int key;
        key = wkey(1, first_waker + k, WAKE_PEAK);
        if (wake_due.exists(key) && wake_due[key] < due) due = wake_due[key];
      end
      check(due != NEVER, $sformatf("round %0d: no waker parked", r));
      while (cycle < due - 300) @(posedge clk);
      fill_keep();

      // Notices into empty queues start with the first wake-up, or a few
      // slots ahead of it where the first waker joins the empty list
      if (r < rounds - empty_rounds) begin
        waited_cycles = 0;
        while (!(wake_valid[1] && wake_ready[1]) && waited_cycles < 8000) begin
          @(posedge clk);
          waited_cycles++;
        end
        check(waited_cycles < 8000, $sformatf("round %0d: no wake-up", r));
        wait_cycles(r % 4);
      end else begin
        while (cycle < due - 2 - 2 * (r % 4)) @(posedge clk);
      end
      for (int k = 0; k < wakers + 6; k++) begin
        enqueue((120 + joiner % HOLD_JOINERS) * QPS + joiner / HOLD_JOINERS % QPS, 64);
        joiner++;
      end
      wait_cycles(600);
    end
    drain(40000);

    check(model_withheld > 0, "no service withheld");
    check(model_held_hits > 0, "no head read of the link held in the buffer");
    check(model_held_others > 0, "no head read of another link while the buffer held one");
    check(model_empty_seconds > 0, "no second append into an empty list beside a first link write");
  endtask

  // ==========================================================================
  // DRR skips: jumbo heads wait several turns on a small quantum
  // ==========================================================================
  task automatic test_drr_skip();
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 3);
    write_queue(drr_queue(1), 1);
    write_queue(drr_queue(2), 1);

    len_mode = 1;
    len_min  = 2000;
    len_max  = 9216;
    for (int i = 0; i < 24; i++) begin
      enqueue(drr_queue(1), next_len());
      enqueue(drr_queue(2), next_len());
    end
    cfg_enable <= 1'b1;

    // The drain needs about 5,700 cycles. A node that is skipped without its
    // quantum starves, so a limit of about twice that ends the test early.
    drain(12000);
  endtask

  // ==========================================================================
  // Reset in mid-traffic with the enable held
  // ==========================================================================
  task automatic reset_traffic(input int first, input int packets);
    setup_port(0, 20, 256);
    setup_port(1, 24, 512);
    setup_group(1, 0, 1);
    setup_group(2, 1, 2);
    setup_sub(first, 1, 1'b1, 0, 1);
    setup_sub(first + 1, 1, 1'b0, 4, 2);
    setup_sub(first + 2, 2, 1'b0, -4, 1);
    len_mode      = 2;
    len_max       = 4000;
    rel_delay_max = 20;
    for (int i = 0; i < packets; i++)
      enqueue((first + i % 3) * QPS + $urandom_range(QPS - 1, 0), next_len());
  endtask

  // The old traffic is dropped with the scheduler's state. Its decisions have
  // all been counted, so the monitor count is closed against them.
  task automatic flush_bench();
    enq_q.delete();
    keep_q.delete();
    tok_q.delete();
    wake_due.delete();
    free_pool.delete();
    for (int i = 0; i < 8; i++) staging[i].delete();
    for (int i = 0; i < 8; i++) credit_used[i] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) backlog[q].delete();
    foreach (act_s[i]) is_act_s[act_s[i]] = 1'b0;
    act_s.delete();
    mon_count = spent_count + dec_count;
    qtb_sch_len_valid    <= 1'b0;
    deq_rel_valid        <= 1'b0;
    tok_sch_valid        <= 1'b0;
    wake_valid           <= '0;
    dsc_sch_refill_valid <= 1'b0;
    dsc_sch_refill_sent  <= 1'b0;
  endtask

  task automatic test_reset_traffic();
    cfg_enable <= 1'b1;
    reset_traffic(1, 300);
    wait_cycles(700);
    check(pending_work() > 20, $sformatf("only %0d items in flight at the reset", pending_work()));

    // Reset: every output idle
    rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      check(!sch_dec_valid && !sch_mon_valid && !sch_dsc_refill_valid && !sch_tbl_done,
            $sformatf("scheduler output valid during reset (decision %b, monitor %b, refill %b, table %b)",
                      sch_dec_valid, sch_mon_valid, sch_dsc_refill_valid, sch_tbl_done));
    end
    flush_bench();
    reset_dut();

    // Table writes and notices from the first cycles after initialization
    reset_traffic(5, 200);
    drain(60000);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_test(input string name);
    bit found;
    run_fwd_test(name, found);
    if (found) return;
    run_drr_test(name, found);
    if (found) return;
    case (name)
      "smoke":        test_smoke();
      "line_rate":    test_line_rate();
      "priority":     test_priority(1'b0);
      "priority_100g": test_priority(1'b1);
      "committed":    test_committed();
      "credit_class": test_credit_class();
      "committed_return": test_committed_return();
      "cfg_return":   test_cfg_return();
      "clamp_write":  test_clamp_write();
      "drr_small":    test_drr(256, 0, 12000);
      "drr_mixed":    test_drr(256, 2, 20000);
      "drr_large":    test_drr(4096, 1, 16000);
      "drr_skip":     test_drr_skip();
      "reset_traffic": test_reset_traffic();
      "exhaust":      test_exhaust();
      "park":         test_park();
      "park_many":    test_park_many();
      "jumbo":        test_jumbo();
      "cfg_guard":    test_cfg_guard();
      "cache_race":   test_cache_race();
      "mode_100g":    test_mode_100g();
      "random":       test_random();
      "mix":          test_mix();
      "storm":        test_storm();
      "act_queues":   test_act_queues();
      "link_hold":    test_link_hold();
      "list_repeat":  test_list_repeat();
      "list_two_groups": test_list_appends(1'b0);
      "list_two_appends": test_list_appends(1'b1);
      "list_unlink":  test_list_unlink();
      "list_unlink_mix": test_list_unlink_mix();
      "list_unlink_pair": test_list_unlink_pair();
      "discipline":   test_discipline(1);
      "discipline_ports": test_discipline(4);
      default:        fail($sformatf("unknown test %s", name));
    endcase
  endtask
