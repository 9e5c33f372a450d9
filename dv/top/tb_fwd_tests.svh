// ============================================================================
// tb_fwd_tests.svh : group state forwarding paths at the top level
// ============================================================================

  // ==========================================================================
  // Reach counts from the discipline mirror
  // ==========================================================================
  localparam int FWD_PATHS = 37;

  localparam string FWD_NAME[FWD_PATHS] = '{
      "back_to_back", "back_to_back_release", "back_to_back_tight", "release_pick", "release_outcome",
      "release_then_check", "release_pick_tight", "wake_release_peak", "wake_release_idle",
      "wake_release_committed", "wake_after_release", "alternate_emptied", "alternate_margin",
      "skip_then_pick", "skip_then_skip", "pick_then_skip", "appends_same_list", "appends_same_empty",
      "appends_other_list", "appends_head_read", "release_late_debit", "release_after_release",
      "skip_under_late_debit", "wake_before_release", "repeat_rotate", "repeat_remove", "repeat_emptied",
      "repeat_move", "head_read_same_list", "head_read_other_list", "successor_append",
      "tail_from_second_bank", "head_from_second_bank", "check_second_bank", "wake_near_release",
      "late_release_drop", "alternate_after_drop"};

  int fwd_minimum[FWD_PATHS];

  task automatic fwd_need(int path, int minimum);
    fwd_minimum[path] = minimum;
  endtask

  // Every path with its count, and a failure for each one below its minimum
  task automatic fwd_report(int subs);
    for (int k = 0; k < FWD_PATHS; k++) begin
      int count = etm_model_discipline(DISC_PATH + k);
      if (fwd_minimum[k] > 0) begin
        $display("FIGURE fwd_path %s %0d minimum %0d", FWD_NAME[k], count, fwd_minimum[k]);
        expect_true(count >= fwd_minimum[k], $sformatf("path %s reached %0d times, at least %0d needed",
                                                       FWD_NAME[k], count, fwd_minimum[k]));
      end else if (count > 0) begin
        $display("FIGURE fwd_path %s %0d", FWD_NAME[k], count);
      end
    end
    expect_true(etm_model_discipline(DISC_EXACT) > 0, "no decision checked exactly");
    peak_bound_figure(subs);
  endtask

  // A committed rate far below the load with a small burst keeps a node in
  // the excess band for the whole test
  function automatic int excess_only();
    return rate(gbps(0.001));
  endfunction

  // ==========================================================================
  // One group picked in back-to-back slots, its return landing between
  // ==========================================================================
  // Group 1 takes most slots of port 0 by its weight and is held near its
  // peak margin at 60 Gb/s, so the returns that land between its picks
  // decide whether it stays in its band. Group 2 takes the slots it leaves.
  task automatic test_fwd_back_to_back_release();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0, rate(gbps(60.0)), excess_only(), burst(40000), burst(256), 8);
    set_group(2, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256), 1);
    for (int s = 0; s < 6; s++) begin
      set_sub(s, s < 4 ? 1 : 2);
      add_feed(qid(s, NORMAL_CLASS), 8, 64, 256);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(8000));
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 6; s += 2) check_path_buckets(qid(s, NORMAL_CLASS));
    fwd_need(PATH_BACK_TO_BACK, 1000);
    fwd_need(PATH_BACK_TO_BACK_RELEASE, 300);
    fwd_need(PATH_BACK_TO_BACK_TIGHT, 20);
    fwd_report(6);
  endtask

  // ==========================================================================
  // A return and a pick of one group in one cycle
  // ==========================================================================
  // Three groups take turns on port 0, in the committed band first and then,
  // after their committed rates are written down to almost nothing under
  // traffic, by DRR in the excess band. Group 1 is held at 30 Gb/s.
  task automatic test_fwd_release_pick_same_group();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0, rate(gbps(30.0)), 16'hFFFF, burst(40000));
    set_group(2, 0, 16'hFFFF, 16'hFFFF);
    set_group(3, 0, 16'hFFFF, 16'hFFFF);
    for (int s = 0; s < 6; s++) begin
      set_sub(s, 1 + s % 3);
      add_feed(qid(s, NORMAL_CLASS), 8, 64, 300);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(5000));
    set_group(1, 0, rate(gbps(30.0)), excess_only(), burst(40000), burst(256));
    set_group(2, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256));
    set_group(3, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256));
    wait_releases(releases + packets(5000));
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 6; s += 2) check_path_buckets(qid(s, NORMAL_CLASS));
    fwd_need(PATH_RELEASE_PICK, 800);
    fwd_need(PATH_RELEASE_OUTCOME, 800);
    fwd_need(PATH_RELEASE_THEN_CHECK, 800);
    fwd_need(PATH_RELEASE_PICK_TIGHT, 20);
    fwd_need(PATH_RELEASE_LATE_DEBIT, 800);
    fwd_need(PATH_RELEASE_AFTER_RELEASE, 300);
    fwd_report(6);
  endtask

  // ==========================================================================
  // A wake-up and a return of one group in one cycle
  // ==========================================================================
  // Ports 0 and 1 each carry two groups at full load under a committed rate
  // of a tenth of it, so the wheel wakes them for their committed rate while
  // their returns are applied in every other slot. Group 5 on port 2 has one
  // descriptor at a time and a peak burst below one packet, so it parks
  // after every release and is woken with nothing in flight.
  //
  // The wheel drops a wake-up computed before a release from the cycle the
  // release reaches the token engine, nine cycles or more before its return
  // is applied (Electra-TM Architecture, section 7.1), so a wake-up that
  // meets a return of its group in one cycle is not expected here. The
  // scheduler bench offers that meeting directly. This test needs group
  // wake-ups within four slots of a return of the group, and reports the
  // meetings it reaches.
  task automatic test_fwd_wake_release_same_group();
    start();
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 23, 20, 256);
    for (int g = 1; g <= 4; g++) set_group(g, (g - 1) / 2, 16'hFFFF, rate(gbps(5.0)), 12'hFFF, burst(2000));
    set_group(5, 2, rate(gbps(40.0)), 0, burst(300));
    for (int s = 0; s < 8; s++) begin
      set_sub(s, 1 + s % 4);
      add_feed(qid(s, NORMAL_CLASS), 8, 64, 512);
    end
    set_sub(9, 5);
    add_feed(qid(9, NORMAL_CLASS), 1, 200, 600);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(20000));
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 10; s += 3) check_path_buckets(qid(s, NORMAL_CLASS));
    $display("FIGURE fwd_wake_release_meetings peak %0d committed %0d",
             etm_model_discipline(DISC_PATH + PATH_WAKE_RELEASE_PEAK),
             etm_model_discipline(DISC_PATH + PATH_WAKE_RELEASE_COMMITTED));
    fwd_need(PATH_WAKE_NEAR_RELEASE, 120);
    fwd_report(10);
  endtask

  // ==========================================================================
  // The alternate taken when the candidate's group has just emptied
  // ==========================================================================
  // Each subscriber holds at most one descriptor, so every pick empties its
  // group. Port 0 has six excess groups, which the DRR pointer names again
  // in the next slot. Ports 1 and 2 each have one priority or committed
  // group beside excess work.
  task automatic test_fwd_alternate_after_empty();
    start();
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 23, 20, 256);
    for (int g = 1; g <= 6; g++) begin
      set_group(g, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256));
      set_sub(g, g);
      add_feed(qid(g, NORMAL_CLASS), 1, 64, 400);
    end
    set_group(10, 1, 16'hFFFF, excess_only(), 12'hFFF, burst(256));
    set_group(11, 1, 16'hFFFF, excess_only(), 12'hFFF, burst(256));
    set_sub(10, 10, 1);
    set_sub(11, 11);
    add_feed(qid(10, 0), 1, 64, 400);
    add_feed(qid(11, NORMAL_CLASS), 4, 64, 400);
    set_group(20, 2, 16'hFFFF, 16'hFFFF);
    set_group(21, 2, 16'hFFFF, excess_only(), 12'hFFF, burst(256));
    set_sub(20, 20);
    set_sub(21, 21);
    add_feed(qid(20, NORMAL_CLASS), 1, 64, 400);
    add_feed(qid(21, NORMAL_CLASS), 4, 64, 400);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(8000));
    feeding = 1'b0;
    quiet();
    check_path_buckets(qid(1, NORMAL_CLASS));
    check_path_buckets(qid(10, 0));
    check_path_buckets(qid(20, NORMAL_CLASS));
    fwd_need(PATH_ALTERNATE_EMPTIED, 300);
    fwd_report(22);
  endtask

  // ==========================================================================
  // Owed group rounds beside a group that joins in bursts
  // ==========================================================================
  // Packets far above the 256-byte quantum leave group 1 owing rounds after
  // most turns, and group 2 joins in bursts, so the rounds pass both by the
  // picks of group 2 and by the slots in which no group of the port is in
  // the excess band. No group is skipped, so the skip paths of the mirror
  // are not reached, and the test keeps the mixed traffic under the model.
  task automatic test_fwd_skip_then_pick();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256), 1);
    set_group(2, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256), 2);
    for (int s = 0; s < 3; s++) begin
      set_sub(s, 1);
      add_feed(qid(s, NORMAL_CLASS), 4, 300, 2400);
    end
    set_sub(3, 2);
    set_enable(1'b1);
    feeding = 1'b1;
    for (int k = 0; k < packets(10); k++) begin
      wait_cycles(2000);
      for (int j = 0; j < 12; j++) enqueue(qid(3, NORMAL_CLASS), $urandom_range(64, 1500));
    end
    feeding = 1'b0;
    quiet();
    check_path_buckets(qid(0, NORMAL_CLASS));
    check_path_buckets(qid(3, NORMAL_CLASS));
    fwd_report(4);
  endtask

  // ==========================================================================
  // Both activations of a slot appending to one group's lists
  // ==========================================================================
  // Group 1 holds 32 subscribers of one descriptor each. Half of them park
  // on a small peak burst after every pick, so their wake-ups are activated
  // beside the notices of the others. The subscribers differ in committed
  // rate and priority enable, so the two appends of a slot take one list
  // kind or two. Group 2 on port 1 takes eight more.
  task automatic test_fwd_two_appends_one_group();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 512);
    set_port(1, PORT_RATE_MAX, 1 << 23, 20, 512);
    set_group(1, 0);
    set_group(2, 1);
    for (int i = 0; i < 40; i++) begin
      int kind = i % 4;
      bit parks = kind == 1 || kind == 2;
      set_sub(i, i < 32 ? 1 : 2, kind == 3, 0, parks ? rate(gbps(10.0)) : 16'hFFFF,
              kind == 2 ? excess_only() : 16'hFFFF, parks ? burst(200) : 12'hFFF,
              kind == 2 ? burst(256) : 12'hFFF);
      add_feed(qid(i, kind == 0 || kind == 3 ? 0 : NORMAL_CLASS), 1, 200, 400);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(10000));
    feeding = 1'b0;
    quiet();
    for (int i = 0; i < 40; i += 5) check_path_buckets(qid(i, i % 4 == 0 || i % 4 == 3 ? 0 : NORMAL_CLASS));
    fwd_need(PATH_APPENDS_SAME_LIST, 30);
    fwd_need(PATH_APPENDS_OTHER_LIST, 30);
    fwd_report(40);
  endtask

  // ==========================================================================
  // Repeat group: the edit of one slot under the check of the next
  // ==========================================================================
  // Group 1 is alone on port 0 and picked in every slot. Deep committed
  // members rotate, members of one descriptor are removed, and members with
  // a small committed burst move between the committed and the excess list.
  // Dequeue TREADY at 90% keeps releases below the enqueues, so that the deep
  // members keep their backlog while the lone group is picked in every slot.
  task automatic test_fwd_repeat_group();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0);
    for (int s = 0; s < 12; s++) begin
      if (s >= 8) set_sub(s, 1, 0, 0, 16'hFFFF, rate(2.0), 12'hFFF, burst(256));
      else if (s % 2 == 1) set_sub(s, 1, 0, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256));
      else set_sub(s, 1);
      add_feed(qid(s, NORMAL_CLASS), s < 4 ? 6 : 1, 64, 400);
    end
    set_enable(1'b1);
    deq_ready_pct = 90;
    feeding = 1'b1;
    wait_releases(packets(10000));
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 12; s += 4) check_path_buckets(qid(s, NORMAL_CLASS));
    fwd_need(PATH_REPEAT_ROTATE, 300);
    fwd_need(PATH_REPEAT_REMOVE, 200);
    fwd_need(PATH_REPEAT_MOVE, 20);
    fwd_report(12);
  endtask

  // ==========================================================================
  // Appends in the head read of their group, and the successor of a head
  // ==========================================================================
  // Group 1 on port 0 holds one deep committed subscriber and subscribers
  // of one descriptor each, whose notices append them in the cycle of the
  // group's head read. With six of them, all committed, the list read often
  // has one member, and an append to it gives the successor of the head.
  task automatic test_fwd_head_read_appends(bit successor);
    int last = successor ? 16 : 34;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0);
    set_sub(1, 1);
    add_feed(qid(1, NORMAL_CLASS), 4, 64, 300);
    for (int s = 10; s < last; s++) begin
      bit excess = !successor && s % 3 == 0;
      bit prio = !successor && s % 6 == 0;
      set_sub(s, 1, prio, 0, 16'hFFFF, excess ? excess_only() : 16'hFFFF, 12'hFFF,
              excess ? burst(256) : 12'hFFF);
      add_feed(qid(s, prio ? 0 : NORMAL_CLASS), 1, 64, 300);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(10000));
    feeding = 1'b0;
    quiet();
    check_path_buckets(qid(1, NORMAL_CLASS));
    check_path_buckets(qid(11, NORMAL_CLASS));
    if (successor) begin
      fwd_need(PATH_SUCCESSOR_APPEND, 100);
    end else begin
      fwd_need(PATH_HEAD_READ_SAME_LIST, 2000);
      fwd_need(PATH_HEAD_READ_OTHER_LIST, 1000);
    end
    fwd_report(last);
  endtask

  // ==========================================================================
  // Repeat picks of a lone group under the late debit of its pick
  // ==========================================================================
  // Group 1 is alone in the excess band of port 0 with a 256-byte quantum
  // and packets of up to 1,500 bytes, so two picks in a row see its deficit
  // before either debit. No group is skipped, so the skip under a late debit
  // does not occur, and the test keeps the repeat picks of a lone group
  // under the model. Subscribers and queues get large quanta, so that few
  // picks are spent below the group.
  task automatic test_fwd_skip_under_late_debit();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256), 1);
    for (int s = 0; s < 3; s++) begin
      set_sub(s, 1, .weight(32));
      set_queue(qid(s, NORMAL_CLASS), .weight(32));
      add_feed(qid(s, NORMAL_CLASS), 6, 64, 1500);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    wait_releases(packets(8000));
    feeding = 1'b0;
    quiet();
    check_path_buckets(qid(0, NORMAL_CLASS));
    fwd_report(3);
  endtask

  // ==========================================================================
  // A return that lowers the margin on the cycle of a pick's debit
  // ==========================================================================
  // Groups 1 to 3 share port 0 in the committed band, so group 1 is served
  // below its 100 Gb/s peak rate and its peak bucket refills. Its burst is
  // cut to 256 bytes for a few hundred cycles under traffic and raised to
  // 40,000 again for long enough to refill beyond one pick's hold. The first
  // return after a cut brings a peak headroom below the group's debits in
  // flight, so when it lands in the cycle of a debit of the same group
  // (release on late group) the margin falls below zero, and the check of
  // the next cycle must see it.
  task automatic test_fwd_release_on_late_group();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0, rate(gbps(100.0)), 0, burst(40000));
    set_group(2, 0);
    set_group(3, 0);
    for (int s = 0; s < 6; s++) begin
      set_sub(s, 1 + s % 3);
      add_feed(qid(s, NORMAL_CLASS), 8, 64, 64);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    for (int k = 0; k < packets(40); k++) begin
      wait_cycles($urandom_range(1500, 2000));
      set_group(1, 0, rate(gbps(100.0)), 0, burst(256));
      wait_cycles($urandom_range(200, 400));
      set_group(1, 0, rate(gbps(100.0)), 0, burst(40000));
    end
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 6; s += 2) check_path_buckets(qid(s, NORMAL_CLASS));
    fwd_need(PATH_RELEASE_LATE_DEBIT, 1000);
    fwd_need(PATH_LATE_RELEASE_DROP, 4);
    fwd_need(PATH_ALTERNATE_AFTER_DROP, 4);
    fwd_report(6);
  endtask

  // ==========================================================================
  // Group entry written again and again under traffic
  // ==========================================================================
  // Group 1 has a committed rate of 1 Mb/s with a 256-byte burst and stays in
  // the excess band. Its whole entry is written every few hundred cycles,
  // with the peak burst switched between 40,000 and 2,000 bytes and the
  // committed rate and burst unchanged, so every write refills the committed
  // bucket at the old rate to the cycle it is applied in. Every return is
  // checked against the model's buckets.
  task automatic test_group_entry_rewrite();
    start();
    set_port(0, PORT_RATE_MAX, 1 << 23, 20, 256);
    set_group(1, 0, rate(gbps(60.0)), excess_only(), burst(40000), burst(256), 4);
    set_group(2, 0, 16'hFFFF, excess_only(), 12'hFFF, burst(256), 1);
    for (int s = 0; s < 6; s++) begin
      set_sub(s, s < 4 ? 1 : 2);
      add_feed(qid(s, NORMAL_CLASS), 8, 64, 256);
    end
    set_enable(1'b1);
    feeding = 1'b1;
    for (int k = 0; k < packets(60); k++) begin
      wait_cycles($urandom_range(200, 400));
      set_group(1, 0, rate(gbps(60.0)), excess_only(), burst(2000), burst(256), 4);
      wait_cycles($urandom_range(200, 400));
      set_group(1, 0, rate(gbps(60.0)), excess_only(), burst(40000), burst(256), 4);
    end
    feeding = 1'b0;
    quiet();
    for (int s = 0; s < 6; s += 2) check_path_buckets(qid(s, NORMAL_CLASS));
    fwd_report(6);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_fwd_test(string name);
    if (!$value$plusargs("PACKETS=%d", packets_option)) packets_option = 0;
    case (name)
      "fwd_back_to_back_release": test_fwd_back_to_back_release();
      "fwd_release_pick_same_group": test_fwd_release_pick_same_group();
      "fwd_wake_release_same_group": test_fwd_wake_release_same_group();
      "fwd_alternate_after_empty": test_fwd_alternate_after_empty();
      "fwd_skip_then_pick": test_fwd_skip_then_pick();
      "fwd_two_appends_one_group": test_fwd_two_appends_one_group();
      "fwd_repeat_group": test_fwd_repeat_group();
      "fwd_head_read_appends": test_fwd_head_read_appends(1'b0);
      "fwd_successor_append": test_fwd_head_read_appends(1'b1);
      "fwd_skip_under_late_debit": test_fwd_skip_under_late_debit();
      "fwd_release_on_late_group": test_fwd_release_on_late_group();
      "fwd_group_entry_rewrite": test_group_entry_rewrite();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
