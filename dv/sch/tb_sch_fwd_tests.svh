// ============================================================================
// tb_sch_fwd_tests.svh : tests of the group state forwarding paths
// ============================================================================

  // ==========================================================================
  // Group wake-ups met with headroom returns
  // ==========================================================================
  // A return of the group named here gets a group wake-up offered for exactly
  // one cycle, at the given offset from the cycle the return is applied in.
  int     meet_group[2]  = '{-1, -1};
  int     meet_kind[2];
  int     meet_offsets[2][$];
  int     meet_turn[2];
  longint meet_at[$];
  int     meet_node[$];
  int     meet_kinds[$];
  bit     meet_live = 1'b0;
  int     meet_live_node;
  int     meet_live_kind;
  longint meet_taken_last = -100;
  int     meet_applied[longint];
  longint meet_last_applied[int];
  longint meet_offered = 0;
  longint meet_taken = 0;

  // The return is taken in the first phase 0 cycle from its valid, one a slot
  task automatic meet_observe();
    longint taken;
    longint applied;
    int     group;
    if (!tok_sch_valid || model_phase_base < 0) return;
    taken = model_phase0(cycle) ? cycle : cycle + 1;
    if (taken <= meet_taken_last) taken = meet_taken_last + 2;
    meet_taken_last = taken;
    applied = taken + 2;
    group   = flight[tok_sch_tag].group;
    meet_applied[applied]    = group;
    meet_last_applied[group] = applied;
    for (int m = 0; m < 2; m++) begin
      int offset;
      if (group != meet_group[m] || meet_offsets[m].size() == 0) continue;
      offset = meet_offsets[m][meet_turn[m] % meet_offsets[m].size()];
      meet_turn[m]++;
      meet_at.push_back(applied + offset);
      meet_node.push_back(group);
      meet_kinds.push_back(meet_kind[m]);
    end
  endtask

  // Called by the wake-up driver for the group level, which leaves the bus
  // alone in a cycle in which this task drove it
  task automatic meet_drive(output bit driven);
    driven = 1'b0;
    while (meet_at.size() > 0 && meet_at[0] <= cycle) begin
      void'(meet_at.pop_front());
      void'(meet_node.pop_front());
      void'(meet_kinds.pop_front());
    end
    if (meet_live) begin
      if (wake_ready[2]) begin
        int n;
        meet_taken++;
        n = nid(2, meet_live_node);
        // Dropped when a return of the group is applied in the same cycle.
        // The bench takes a return when it sends it, so a wake-up applied
        // before a return already sent leaves the bench as the return left it.
        if (!(meet_applied.exists(cycle) && meet_applied[cycle] == meet_live_node) &&
            !(meet_last_applied.exists(meet_live_node) && meet_last_applied[meet_live_node] > cycle)) begin
          if (meet_live_kind == WAKE_COMMITTED) set_ch(n, 0);
          else if (m_cnt[n] == 0) m_ph[n] = 0;
        end
      end
      wake_valid[2] <= 1'b0;
      meet_live = 1'b0;
      driven    = 1'b1;
      return;
    end
    if (wake_valid[2] || meet_at.size() == 0 || meet_at[0] != cycle + 1) return;
    meet_live      = 1'b1;
    meet_live_node = meet_node.pop_front();
    meet_live_kind = meet_kinds.pop_front();
    void'(meet_at.pop_front());
    meet_offered++;
    wake_valid[2] <= 1'b1;
    wake_node[2]  <= 16'(meet_live_node);
    wake_kind[2]  <= meet_live_kind[0];
    wake_hr[2]    <= '0;
    driven = 1'b1;
  endtask

  // ==========================================================================
  // One group picked in back-to-back slots, its return landing between
  // ==========================================================================
  // Group 1 takes most slots by its weight and is held near its peak margin,
  // so the return applied between two checks decides the second pick.
  task automatic test_fwd_back_to_back_release(input bit repeat_pick);
    setup_port(0, 20, 256);
    setup_group(1, 0, 8);
    setup_group(2, 0, 1);
    for (int s = 1; s <= 6; s++) begin
      setup_sub(s, (s <= 4) ? 1 : 2, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(s));
    end
    set_rates(2, 1, 24.0, 40000, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 256;
    keep_depth    = 8;
    rel_delay_max = 8;
    tok_delay_max = 6;
    fill_keep();
    wait_cycles(30000);
    drain(40000);

    if (repeat_pick) begin
      path_need(PATH_BACK_TO_BACK, 4000);
      path_need(PATH_BACK_TO_BACK_TIGHT, 50);
    end else begin
      path_need(PATH_BACK_TO_BACK, 4000);
      path_need(PATH_BACK_TO_BACK_RELEASE, 1000);
      path_need(PATH_BACK_TO_BACK_TIGHT, 50);
    end
  endtask

  // ==========================================================================
  // A return and a pick of one group in one cycle
  // ==========================================================================
  // Three groups take turns, first in the committed band and then by DRR in
  // the excess band, so most picks of group 1 stand alone in their slot.
  task automatic test_fwd_release_pick_same_group(input int focus);
    setup_port(0, 20, 256);
    for (int g = 1; g <= 3; g++) setup_group(g, 0, 1);
    for (int s = 1; s <= 6; s++) begin
      setup_sub(s, 1 + (s - 1) % 3, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(s));
    end
    set_rates(2, 1, 12.0, 40000, -1.0, MAX_BURST);
    set_rates(2, 2, -1.0, MAX_BURST, -1.0, MAX_BURST);
    set_rates(2, 3, -1.0, MAX_BURST, -1.0, MAX_BURST);
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 300;
    keep_depth    = 8;
    rel_delay_max = 8;
    tok_delay_max = 6;
    fill_keep();
    wait_cycles(15000);
    drain(40000);

    // Excess band: no committed rate at any group
    set_rates(2, 1, 12.0, 40000, 0.0, MAX_BURST);
    set_rates(2, 2, -1.0, MAX_BURST, 0.0, MAX_BURST);
    set_rates(2, 3, -1.0, MAX_BURST, 0.0, MAX_BURST);
    for (int s = 1; s <= 6; s++) keep_q.push_back(drr_queue(s));
    fill_keep();
    wait_cycles(15000);
    drain(40000);

    case (focus)
      1: begin
        path_need(PATH_RELEASE_PICK, 1000);
        path_need(PATH_RELEASE_PICK_TIGHT, 100);
      end
      2: begin
        path_need(PATH_RELEASE_OUTCOME, 1000);
        path_need(PATH_RELEASE_LATE_DEBIT, 1000);
        path_need(PATH_RELEASE_AFTER_RELEASE, 500);
      end
      default: begin
        path_need(PATH_RELEASE_PICK, 1000);
        path_need(PATH_RELEASE_OUTCOME, 1000);
        path_need(PATH_RELEASE_THEN_CHECK, 1000);
        path_need(PATH_RELEASE_PICK_TIGHT, 100);
      end
    endcase
  endtask

  // ==========================================================================
  // A wake-up and a return of one group in one cycle
  // ==========================================================================
  // Group 1 on port 0 is busy with a committed rate below its load, and gets
  // committed wake-ups at its returns and one slot after them. Group 2 on
  // port 1 has one decision at a time, and each return leaves its peak
  // bucket below zero, so a peak wake-up beside the return meets a group with
  // nothing in flight. Every wake-up that meets a return must be dropped.
  task automatic test_fwd_wake_release_same_group();
    setup_port(0, 20, 256);
    setup_port(1, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 1, 1);
    for (int s = 1; s <= 3; s++) begin
      setup_sub(s, 1, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(s));
    end
    setup_sub(4, 2, 1'b0, 0, 1);
    keep_q.push_back(drr_queue(4));
    set_rates(2, 1, -1.0, MAX_BURST, 8.0, 2000);
    set_rates(2, 2, 12.0, 1000, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 1500;
    keep_depth    = 2;
    rel_delay_max = 8;
    tok_delay_max = 6;
    prime(drr_queue(1));
    prime(drr_queue(4));

    meet_group[0]  = 1;
    meet_kind[0]   = WAKE_COMMITTED;
    meet_offsets[0] = '{0, 2, 0};
    meet_group[1]  = 2;
    meet_kind[1]   = WAKE_PEAK;
    meet_offsets[1] = '{0};
    keep_q.push_back(drr_queue(1));
    keep_q.push_back(drr_queue(2));
    keep_q.push_back(drr_queue(3));
    keep_q.push_back(drr_queue(4));
    wait_cycles(30000);
    meet_group = '{-1, -1};
    drain(40000);

    $display("FIGURE %s met_wakes offered=%0d taken=%0d", test_name, meet_offered, meet_taken);
    path_need(PATH_WAKE_RELEASE_COMMIT, 300);
    path_need(PATH_WAKE_AFTER_RELEASE, 150);
    path_need(PATH_WAKE_RELEASE_PEAK, 50);
    path_need(PATH_WAKE_RELEASE_IDLE, 50);
  endtask

  // ==========================================================================
  // A group wake-up followed by the check of its group
  // ==========================================================================
  // Both groups have an unlimited peak rate and no committed rate, and each
  // takes a wake-up with zero headroom a few cycles after its returns. A peak
  // wake-up of group 1 takes away its room, so a pick in the next cycle must
  // hold it until the pick's debit. A committed wake-up of group 2 moves it
  // to the committed band, so a check of it as an excess candidate in the
  // next cycle must fail. The bench counts a pick only from its record, so it
  // can apply a peak wake-up that the scheduler drops, and group 1 is checked
  // by the cycle model alone.
  task automatic test_fwd_wake_then_check();
    unchecked_node = nid(2, 1);
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, 1);
    for (int s = 1; s <= 4; s++) begin
      setup_sub(s, (s <= 2) ? 1 : 2, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(s));
    end
    set_rates(2, 1, -1.0, MAX_BURST, 0.0, MAX_BURST);
    set_rates(2, 2, -1.0, MAX_BURST, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 600;
    keep_depth    = 1;
    rel_delay_max = 8;
    tok_delay_max = 6;
    fill_keep();

    meet_group[0]   = 1;
    meet_kind[0]    = WAKE_PEAK;
    meet_offsets[0] = '{2, 4, 6, 8, 10, 12};
    meet_group[1]   = 2;
    meet_kind[1]    = WAKE_COMMITTED;
    meet_offsets[1] = '{2, 4, 6, 8, 10, 12};
    wait_cycles(30000);
    meet_group = '{-1, -1};
    drain(40000);

    $display("FIGURE %s met_wakes offered=%0d taken=%0d", test_name, meet_offered, meet_taken);
    path_need(PATH_WAKE_THEN_PICK, 1000);
    path_need(PATH_WAKE_THEN_FAIL, 1000);
  endtask

  // ==========================================================================
  // The alternate taken when the candidate's group has just emptied
  // ==========================================================================
  // Every listed subscriber holds one descriptor, so each pick empties its
  // group. The next port select has not seen that edit and names the same
  // group again: by the DRR pointer in the excess band, and as the only
  // group of its band in the priority and committed cases.
  task automatic test_fwd_alternate_after_empty();
    for (int p = 0; p < 4; p++) setup_port(p, 20, 256);

    // Port 0: six excess groups of one subscriber each
    for (int g = 1; g <= 6; g++) begin
      setup_group(g, 0, 1);
      setup_sub(g, g, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(g));
    end

    // Port 1: one priority group beside normal work
    setup_group(10, 1, 1);
    setup_group(11, 1, 1);
    setup_sub(10, 10, 1'b1, 0, 1);
    setup_sub(11, 11, 1'b0, 0, 1);
    keep_q.push_back(10 * QPS);
    keep_q.push_back(drr_queue(11));

    // Port 2: one committed group beside an excess one
    setup_group(20, 2, 1);
    setup_group(21, 2, 1);
    setup_sub(20, 20, 1'b0, 0, 1);
    setup_sub(21, 21, 1'b0, 0, 1);
    set_rates(2, 20, -1.0, MAX_BURST, -1.0, MAX_BURST);
    keep_q.push_back(drr_queue(20));
    keep_q.push_back(drr_queue(21));
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 400;
    keep_depth    = 1;
    rel_delay_max = 4;
    tok_delay_max = 4;
    prime(drr_queue(20));
    keep_q.delete();
    for (int g = 1; g <= 6; g++) keep_q.push_back(drr_queue(g));
    keep_q.push_back(10 * QPS);
    keep_q.push_back(drr_queue(11));
    keep_q.push_back(drr_queue(20));
    keep_q.push_back(drr_queue(21));
    wait_cycles(30000);
    drain(40000);

    path_need(PATH_ALTERNATE_EMPTIED, 1000);
  endtask

  // ==========================================================================
  // A DRR skip of a group followed by its pick in the next slot
  // ==========================================================================
  // Packets far above the quantum leave the deficit of group 1 low, and
  // group 2 joins in bursts. A group alone in its band is not skipped, and a
  // skip moves the DRR pointer past its group, so a skip is followed by a
  // pick of the same group only when the other group leaves the band in
  // between. The path is rare, and the test keeps the mixed traffic under
  // the model.
  task automatic test_fwd_skip_then_pick();
    setup_port(0, 20, 256);
    setup_port(1, 20, 256);
    setup_group(1, 0, 1);
    setup_group(2, 0, 2);
    setup_group(3, 1, 3);
    for (int s = 1; s <= 3; s++) begin
      setup_sub(s, 1, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(s));
    end
    setup_sub(4, 2, 1'b0, 0, 1);
    setup_sub(5, 3, 1'b0, 0, 1);
    keep_q.push_back(drr_queue(5));
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 300;
    len_max       = 2400;
    keep_depth    = 4;
    rel_delay_max = 8;
    tok_delay_max = 6;
    for (int k = 0; k < 10; k++) begin
      wait_cycles(2000);
      for (int j = 0; j < 12; j++) enqueue(drr_queue(4), $urandom_range(1500, 64));
    end
    drain(60000);
  endtask

  // ==========================================================================
  // Both activations of a slot appending to one group's lists
  // ==========================================================================
  // Group 1 holds 32 subscribers of one descriptor each. Half of them park
  // on a small peak burst after every pick, so their wake-ups are activated
  // beside the notices of the others. The subscribers differ in committed
  // rate and priority enable, so the two appends of a slot take one list kind
  // or two. Group 2 on port 1 takes the notices and wake-ups of eight more.
  task automatic test_fwd_two_appends_one_group();
    setup_port(0, 20, 512);
    setup_port(1, 20, 512);
    setup_group(1, 0, 1);
    setup_group(2, 1, 1);
    for (int i = 0; i < 40; i++) begin
      int s;
      int kind;
      s    = 100 + i;
      kind = i % 4;
      setup_sub(s, (i < 32) ? 1 : 2, kind == 3, 0, 1);
      set_rates(1, s, (kind == 1 || kind == 2) ? 4.0 : -1.0, (kind == 1 || kind == 2) ? 200 : MAX_BURST,
                (kind == 2) ? 0.0 : -1.0, MAX_BURST);
      keep_q.push_back((kind == 0 || kind == 3) ? s * QPS : drr_queue(s));
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 200;
    len_max       = 400;
    keep_depth    = 1;
    rel_delay_max = 4;
    tok_delay_max = 4;
    wait_cycles(30000);
    drain(40000);

    path_need(PATH_APPENDS_SAME_LIST, 50);
    path_need(PATH_APPENDS_OTHER_LIST, 120);
    path_need(PATH_APPENDS_HEAD_READ, 100);
  endtask

  // ==========================================================================
  // Repeat group: the edit of one slot under the check of the next
  // ==========================================================================
  // Group 1 is alone on port 0, so it is picked in every slot and each check
  // meets the edit of the decision one slot ahead. Deep committed members
  // rotate, members of one descriptor are removed, and deep members with a
  // small committed burst move between the committed and the excess list.
  task automatic test_fwd_repeat_group();
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    for (int s = 1; s <= 12; s++) begin
      setup_sub(s, 1, 1'b0, 0, 1);
      if (s > 8) set_rates(1, s, -1.0, MAX_BURST, 2.0, 256);
      else set_rates(1, s, -1.0, MAX_BURST, (s % 2 == 0) ? -1.0 : 0.0, MAX_BURST);
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 400;
    rel_delay_max = 2;
    tok_delay_max = 2;
    for (int s = 1; s <= 12; s++) prime(drr_queue(s));
    for (int r = 0; r < 240; r++) begin
      for (int s = 1; s <= 12; s++)
        for (int k = (s <= 4 || s > 8) ? 6 : 1; k > 0; k--) enqueue(drr_queue(s), next_len());
      wait_cycles($urandom_range(500, 200));
    end
    drain(40000);

    path_need(PATH_BACK_TO_BACK, 3000);
    path_need(PATH_REPEAT_ROTATE, 1000);
    path_need(PATH_REPEAT_REMOVE, 500);
    path_need(PATH_REPEAT_EMPTIED, 50);
    path_need(PATH_REPEAT_MOVE, 12);
  endtask

  // ==========================================================================
  // Appends in the head read of their group, and the successor of a head
  // ==========================================================================
  // Group 1 on port 0 holds one deep subscriber of each normal list, which
  // keeps its lists short, and 24 subscribers of one descriptor each whose
  // notices append them in the cycle of the group's head read. With one
  // member read, an append to that list gives the successor of the head. A
  // quantum of four packets keeps DRR skips from taking the slots.
  task automatic test_fwd_head_read_appends(input bit successor);
    setup_port(0, 20, 1024);
    setup_group(1, 0, 1);
    setup_sub(1, 1, 1'b0, 0, 1);
    setup_sub(2, 1, 1'b0, 0, 1);
    set_rates(1, 1, -1.0, MAX_BURST, -1.0, MAX_BURST);
    for (int s = 10; s < 34; s++) begin
      setup_sub(s, 1, s % 6 == 0, 0, 1);
      set_rates(1, s, -1.0, MAX_BURST, (s % 3 == 0) ? 0.0 : -1.0, MAX_BURST);
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 300;
    keep_depth    = successor ? 1 : 2;
    rel_delay_max = 6;
    tok_delay_max = 4;
    for (int s = 10; s < 34; s++) prime(drr_queue(s));
    prime(drr_queue(1));
    keep_q.push_back(drr_queue(1));
    if (!successor) keep_q.push_back(drr_queue(2));
    for (int s = 10; s < 34; s++) keep_q.push_back((s % 6 == 0) ? s * QPS : drr_queue(s));
    wait_cycles(30000);
    drain(40000);

    if (successor) begin
      path_need(PATH_SUCCESSOR_APPEND, 200);
    end else begin
      path_need(PATH_HEAD_READ_SAME_LIST, 150);
      path_need(PATH_HEAD_READ_OTHER_LIST, 200);
    end
  endtask

  // ==========================================================================
  // Words of the second bank read by the check, the head read and appends
  // ==========================================================================
  // Groups 1 to 4 share port 0 and each hold eight subscribers of one
  // descriptor. Those of groups 3 and 4 park on a small peak burst. Two
  // activations a slot often join lists of two groups, so the second append
  // writes the second bank of its group's list, which the next check, head
  // read or append of that list must take. With four groups the lists empty
  // between the groups' turns of the excess round.
  task automatic test_fwd_group_banks();
    setup_port(0, 20, 512);
    for (int g = 1; g <= 4; g++) setup_group(g, 0, 1);
    for (int i = 0; i < 32; i++) begin
      int s;
      bit parks;
      s     = 100 + i;
      parks = i % 4 >= 2;
      setup_sub(s, 1 + i % 4, 1'b0, 0, 1);
      set_rates(1, s, parks ? 4.0 : -1.0, parks ? 200 : MAX_BURST, (i % 8 < 4) ? -1.0 : 0.0, MAX_BURST);
      keep_q.push_back(drr_queue(s));
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 200;
    len_max       = 400;
    keep_depth    = 1;
    rel_delay_max = 4;
    tok_delay_max = 4;
    wait_cycles(30000);
    drain(40000);

    path_need(PATH_TAIL_FROM_SECOND_BANK, 50);
    path_need(PATH_HEAD_FROM_SECOND_BANK, 25);
    path_need(PATH_CHECK_SECOND_BANK, 200);
  endtask

  // ==========================================================================
  // A skip under the late debit of a pick of the same group
  // ==========================================================================
  // Group 1 is alone in the excess band of port 0 with a 256-byte quantum
  // and packets of up to 1,500 bytes, so two picks in a row see its deficit
  // before either debit. A lone group is not skipped, and the check after a
  // rotation sees the DRR pointer past the group, so the skip under a late
  // debit no longer occurs. The test keeps the repeat picks of a lone group
  // under the model. Subscribers and queues get large quanta, so that few
  // picks are spent below the group.
  task automatic test_fwd_skip_under_late_debit();
    setup_port(0, 20, 256);
    setup_group(1, 0, 1);
    for (int s = 1; s <= 3; s++) begin
      setup_sub(s, 1, 1'b0, 0, 32);
      write_queue(drr_queue(s), 32);
      keep_q.push_back(drr_queue(s));
    end
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 1500;
    keep_depth    = 6;
    rel_delay_max = 8;
    tok_delay_max = 6;
    fill_keep();
    wait_cycles(30000);
    drain(40000);

  endtask

  // ==========================================================================
  // A return that lowers the margin on the cycle of a pick's debit
  // ==========================================================================
  // The peak burst of group 1 is cut from 40,000 to 2,000 bytes and raised
  // again every few hundred cycles. The first return after a cut brings a
  // peak headroom far below the one the scheduler holds, so when it lands in
  // the cycle of a debit of the same group (release on late group) the
  // margin falls below zero, and the check of the next cycle must see it.
  // Group 2 takes the slots that group 1 loses. Such a return lowers the
  // margin, which the bench's own margin checks do not time, so group 1 is
  // checked by the cycle model alone.
  task automatic test_fwd_release_on_late_group();
    unchecked_node = nid(2, 1);
    setup_port(0, 20, 256);
    setup_group(1, 0, 4);
    setup_group(2, 0, 1);
    for (int s = 1; s <= 6; s++) begin
      setup_sub(s, (s <= 4) ? 1 : 2, 1'b0, 0, 1);
      keep_q.push_back(drr_queue(s));
    end
    set_rates(2, 1, 24.0, 40000, 0.0, MAX_BURST);
    cfg_enable <= 1'b1;

    len_mode      = 1;
    len_min       = 64;
    len_max       = 256;
    keep_depth    = 8;
    rel_delay_max = 8;
    tok_delay_max = 6;
    fill_keep();
    for (int k = 0; k < 60; k++) begin
      wait_cycles($urandom_range(400, 200));
      set_rates(2, 1, 24.0, 2000, 0.0, MAX_BURST);
      wait_cycles($urandom_range(400, 200));
      set_rates(2, 1, 24.0, 40000, 0.0, MAX_BURST);
    end
    drain(40000);

    path_need(PATH_RELEASE_LATE_DEBIT, 1000);
    path_need(PATH_LATE_RELEASE_DROP, 5);
    path_need(PATH_ALTERNATE_AFTER_DROP, 5);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_fwd_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "fwd_back_to_back_release":    test_fwd_back_to_back_release(1'b0);
      "fwd_repeat_pick":             test_fwd_back_to_back_release(1'b1);
      "fwd_release_pick_same_group": test_fwd_release_pick_same_group(0);
      "fwd_release_to_late":         test_fwd_release_pick_same_group(1);
      "fwd_late_to_release":         test_fwd_release_pick_same_group(2);
      "fwd_skip_under_late_debit":   test_fwd_skip_under_late_debit();
      "fwd_repeat_group":            test_fwd_repeat_group();
      "fwd_head_read_appends":       test_fwd_head_read_appends(1'b0);
      "fwd_successor_append":        test_fwd_head_read_appends(1'b1);
      "fwd_group_banks":             test_fwd_group_banks();
      "fwd_release_on_late_group":   test_fwd_release_on_late_group();
      "fwd_wake_release_same_group": test_fwd_wake_release_same_group();
      "fwd_wake_then_check":         test_fwd_wake_then_check();
      "fwd_alternate_after_empty":   test_fwd_alternate_after_empty();
      "fwd_skip_then_pick":          test_fwd_skip_then_pick();
      "fwd_two_appends_one_group":   test_fwd_two_appends_one_group();
      default:                       found = 1'b0;
    endcase
  endtask
