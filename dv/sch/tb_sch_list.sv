// ============================================================================
// tb_sch_list.sv : list engine bench against a queue model
// ============================================================================

module tb_sch_list;

`include "etm_params.vh"

  localparam integer PRIO   = 0;
  localparam integer COMMIT = 1;
  localparam integer EXCESS = 2;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg         phase = 1'b0;
  reg         init_active = 1'b0;
  reg  [13:0] init_addr = '0;
  reg  [8:0]  next_group = '0;
  reg  [8:0]  alt_group = '0;
  reg         next_alt = 1'b0;
  reg  [8:0]  pick_group = '0;
  reg         pick_prio = 1'b0;
  wire [1:0]  pick_list;
  wire        pick_ne;
  wire [13:0] pick_head;
  reg         edit_valid = 1'b0;
  reg         edit_remove = 1'b0;
  reg  [8:0]  edit_group = '0;
  reg  [1:0]  edit_list = '0;
  reg         move_valid = 1'b0;
  reg  [1:0]  move_list = 2'd1;
  reg         unlink_valid = 1'b0;
  reg  [2:0]  app_valid = '0;
  reg  [8:0]  app_group = '0;
  reg  [13:0] app_node = '0;
  reg  [2:0]  app_second_valid = '0;
  reg  [8:0]  app_second_group = '0;
  reg  [13:0] app_second_node = '0;
  reg  [13:0] act_node = '0;
  wire [2:0]  memb_rd_data;
  reg  [2:0]  second_app_word = '0;
  wire        tog_app_wr_en;
  wire [2:0]  tog_app_wr_data;
  wire        tog_stage_wr_en;
  wire [2:0]  tog_stage_wr_data;
  wire        tog_rem_wr_en;
  wire [2:0]  tog_rem_wr_data;
  wire        act_withhold;
  wire        edit_clear;
  wire        edit_set;
  wire [511:0] list_ne_prio;
  wire [511:0] list_ne_commit;
  wire [511:0] list_ne_excess;

  etm_sch_list dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .phase             (phase),
      .init_active       (init_active),
      .init_addr         (init_addr),
      .next_group        (next_group),
      .alt_group         (alt_group),
      .next_alt          (next_alt),
      .pick_group        (pick_group),
      .pick_prio         (pick_prio),
      .pick_list         (pick_list),
      .pick_ne           (pick_ne),
      .pick_head         (pick_head),
      .edit_valid        (edit_valid),
      .edit_remove       (edit_remove),
      .edit_group        (edit_group),
      .edit_list         (edit_list),
      .move_valid        (move_valid),
      .move_list         (move_list),
      .unlink_valid      (unlink_valid),
      .app_valid         (app_valid),
      .app_group         (app_group),
      .app_node          (app_node),
      .app_second_valid  (app_second_valid),
      .app_second_group  (app_second_group),
      .app_second_node   (app_second_node),
      .memb_rd_en        (1'b1),
      .memb_rd_node      (phase ? act_node : pick_head),
      .memb_rd_data      (memb_rd_data),
      .second_app_word   (second_app_word),
      .tog_app_wr_en     (tog_app_wr_en),
      .tog_app_wr_data   (tog_app_wr_data),
      .tog_stage_wr_en   (tog_stage_wr_en),
      .tog_stage_wr_data (tog_stage_wr_data),
      .tog_rem_wr_en     (tog_rem_wr_en),
      .tog_rem_wr_data   (tog_rem_wr_data),
      .act_withhold      (act_withhold),
      .edit_clear        (edit_clear),
      .edit_set          (edit_set),
      .list_ne_prio      (list_ne_prio),
      .list_ne_commit    (list_ne_commit),
      .list_ne_excess    (list_ne_excess)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int     errors = 0;
  longint checks = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================
  int ngroups = 3;
  int nsubs   = 18;
  int lists[16][3][$];
  bit member[NUM_SUBSCRIBERS][3];
  bit [2:0] app_toggles[NUM_SUBSCRIBERS];
  longint joined[NUM_SUBSCRIBERS][3];
  bit held[3];

  // Decision in its head read (phase 0) and in its subscriber level (phase 1)
  typedef struct {
    bit valid;
    int group;
    bit prio;
    int list;
    bit ne;
    int head;
  } decision_t;
  decision_t read_q;
  decision_t level_q;
  decision_t exp_read;
  bit        exp_withhold;
  bit        exp_clear;
  bit        exp_set;
  bit [2:0]  exp_memb;
  bit        check_memb = 1'b0;
  int        drain_group;
  bit        drain_prio;

  // Activations chosen in phase 1 for the appends of the next cycle
  int act_first;
  int act_first_bits;
  int act_second;
  int act_second_bits;

  // Paths reached
  longint unlink_alone = 0;
  longint unlink_head = 0;
  longint unlink_tail = 0;
  longint unlink_middle = 0;
  longint unlink_joined = 0;
  longint unlink_behind = 0;
  longint unlink_held = 0;
  longint unlink_repeat = 0;
  longint withheld = 0;
  longint early_link = 0;
  longint early_pred = 0;
  longint last_unlink = -10;
  int     last_unlink_group = -1;

  bit     draining = 1'b0;

  // Choices forced by a directed sequence: an edit (0 removal, 4 rotation,
  // 7 move, 8 none, 9 removal with unlink), a checked group (0 for none)
  // and the activations (-1 for none)
  int     force_op = -1;
  int     force_group = -1;
  bit     force_prio = 1'b0;
  bit     force_acts = 1'b0;
  int     force_first = -1;
  int     force_first_bits = 0;
  int     force_second = -1;
  int     force_second_bits = 0;
  int     last_join_group = 0;

  function automatic int group_of(input int sub);
    return 1 + sub % ngroups;
  endfunction

  function automatic int other_of(input int list);
    return (list == COMMIT) ? EXCESS : COMMIT;
  endfunction

  // Appends write a link when the list they join is not empty before them
  task automatic apply_appends(output bit [2:0] writes, output bit [2:0] both);
    bit [2:0] first_writes;
    writes = '0;
    first_writes = '0;
    for (int k = 0; k < 3; k++) begin
      if (act_first_bits[k]) begin
        first_writes[k] = lists[group_of(act_first)][k].size() > 0;
        lists[group_of(act_first)][k].push_back(act_first);
        member[act_first][k] = 1'b1;
        joined[act_first][k] = cycle;
      end
    end
    for (int k = 0; k < 3; k++) begin
      bit second_writes;
      second_writes = 1'b0;
      if (act_second_bits[k]) begin
        second_writes = lists[group_of(act_second)][k].size() > 0;
        lists[group_of(act_second)][k].push_back(act_second);
        member[act_second][k] = 1'b1;
        joined[act_second][k] = cycle;
      end
      writes[k] = first_writes[k] || second_writes;
      both[k]   = first_writes[k] && second_writes;
    end
    if (act_first >= 0) last_join_group = group_of(act_first);
    if (act_first >= 0) app_toggles[act_first] ^= act_first_bits[2:0];
    if (act_second >= 0) app_toggles[act_second] ^= act_second_bits[2:0];
  endtask

  // A removed normal head leaves the other normal list wherever it stands
  task automatic apply_unlink(input int group, input int list, input int sub, output bit writes);
    int found[$];
    int place;
    int size;
    found = lists[group][list].find_first_index(x) with (x == sub);
    writes = 1'b0;
    if (found.size() == 0) begin
      check(1'b0, $sformatf("unlink of %0d, not in list %0d of group %0d", sub, list, group));
      return;
    end
    place = found[0];
    size  = lists[group][list].size();
    if (size == 1) unlink_alone++;
    else if (place == 0) unlink_head++;
    else if (place == size - 1) unlink_tail++;
    else begin
      unlink_middle++;
      writes = 1'b1;
      if (held[list]) unlink_held++;
    end
    if (joined[sub][list] == cycle - 1) begin
      unlink_joined++;
      if (place > 0) unlink_behind++;
    end
    lists[group][list].delete(place);
    member[sub][list] = 1'b0;
    last_unlink       = cycle;
    last_unlink_group = group;
  endtask

  // ==========================================================================
  // Phase 1: the edit of the decision read one cycle ago, the check of the
  // next one, and the activations whose appends follow
  // ==========================================================================
  task automatic drive_phase1();
    bit [2:0] writes;
    bit       unlink_writes;
    int       g;
    int       s;
    int       l;
    int       other;
    int       op;
    int       cand;

    edit_valid   = 1'b0;
    edit_remove  = 1'b0;
    move_valid   = 1'b0;
    unlink_valid = 1'b0;
    move_list    = 2'd1;
    writes       = '0;
    level_q      = read_q;
    read_q.valid = 1'b0;

    if (level_q.valid && level_q.ne) begin
      g     = level_q.group;
      l     = level_q.list;
      s     = level_q.head;
      other = other_of(l);
      check(lists[g][l].size() > 0 && lists[g][l][0] == s, "edited head is not the model's head");
      edit_group = 9'(g);
      edit_list  = 2'(l);
      move_list  = 2'(other);
      op = draining ? 1 : $urandom_range(9, 0);
      if (l != PRIO && member[s][other] && op >= 4 && !draining) op = 9;
      if (force_op >= 0) op = force_op;
      case (op)
        0, 1, 2, 3: begin
          // Removal
          edit_valid  = 1'b1;
          edit_remove = 1'b1;
          void'(lists[g][l].pop_front());
          member[s][l] = 1'b0;
        end
        4, 5, 6: begin
          // Rotation
          edit_valid = 1'b1;
          writes[l]  = lists[g][l].size() > 1;
          void'(lists[g][l].pop_front());
          lists[g][l].push_back(s);
        end
        7: begin
          // Move to the other normal list
          if (l == COMMIT && !member[s][EXCESS]) begin
            edit_valid   = 1'b1;
            edit_remove  = 1'b1;
            move_valid   = 1'b1;
            writes[other] = lists[g][other].size() > 0;
            void'(lists[g][l].pop_front());
            member[s][l] = 1'b0;
            lists[g][other].push_back(s);
            member[s][other] = 1'b1;
          end else if (l == EXCESS && !member[s][COMMIT]) begin
            move_valid    = 1'b1;
            writes[other] = lists[g][other].size() > 0;
            lists[g][other].push_back(s);
            member[s][other] = 1'b1;
          end
        end
        9: begin
          // Removal with the unlink from the other normal list
          if (l != PRIO && member[s][other]) begin
            edit_valid   = 1'b1;
            edit_remove  = 1'b1;
            unlink_valid = 1'b1;
            void'(lists[g][l].pop_front());
            member[s][l] = 1'b0;
            apply_unlink(g, other, s, unlink_writes);
            writes[other] = unlink_writes;
          end
        end
        default: ;
      endcase
    end

    // Outcome for the group check: the edited list emptied, for a normal
    // list with the other normal list empty but for a move into it, and a
    // move into the other list
    exp_clear = 1'b0;
    exp_set   = move_valid;
    if (level_q.valid && level_q.ne && edit_remove)
      exp_clear = lists[g][l].size() == 0 && (l == PRIO || lists[g][other].size() == int'(move_valid));

    // Withheld service and the buffer flag of the decided writes
    exp_withhold = 1'b0;
    for (int k = 0; k < 3; k++) if (held[k] && writes[k]) exp_withhold = 1'b1;
    if (exp_withhold) withheld++;
    for (int k = 0; k < 3; k++) if (!writes[k]) held[k] = 1'b0;

    // Check of the next decision
    if (force_group > 0 || (force_group < 0 && (draining || $urandom_range(9, 0) > 0))) begin
      read_q.valid = 1'b1;
      cand = draining ? drain_group : $urandom_range(ngroups, 1);
      if (!draining && last_join_group > 0 && $urandom_range(1, 0)) cand = last_join_group;
      if (force_group > 0) cand = force_group;
      if (level_q.valid && cand == level_q.group) begin
        alt_group = 9'(1 + cand % ngroups);
        next_alt  = !draining && force_group < 0 && ($urandom_range(3, 0) == 0);
      end else begin
        alt_group = 9'(cand);
        next_alt  = 1'b0;
      end
      next_group   = 9'(cand);
      read_q.group = next_alt ? alt_group : cand;
      read_q.prio  = draining ? drain_prio : (force_group > 0) ? force_prio : ($urandom_range(4, 0) == 0);
      if (level_q.valid && read_q.group == last_unlink_group && last_unlink == cycle) unlink_repeat++;
    end else begin
      next_group = (level_q.valid) ? 9'(level_q.group) : 9'd1;
      alt_group  = next_group;
      next_alt   = 1'b0;
    end

    // Activations, one only in a withheld service
    act_first       = -1;
    act_first_bits  = 0;
    act_second      = -1;
    act_second_bits = 0;
    if (force_acts) begin
      act_first       = force_first;
      act_first_bits  = force_first_bits;
      act_second      = exp_withhold ? -1 : force_second;
      act_second_bits = exp_withhold ? 0 : force_second_bits;
    end else if (!draining) begin
      pick_activation(act_first, act_first_bits, -1, -1);
      if (!exp_withhold) pick_activation(act_second, act_second_bits, act_first, act_first_bits);
    end
    act_node = 14'((act_first >= 0) ? act_first : 0);
  endtask

  // An activation appends its subscriber to lists it is not a member of, at
  // most the priority list and one normal list
  // The second is drawn from the first's group and list kind half the time,
  // so that both join one list and the second's link is buffered.
  task automatic pick_activation(output int sub, output int bits, input int besides, input int besides_bits);
    int s;
    int normal;
    sub  = -1;
    bits = 0;
    if ($urandom_range(9, 0) < 3) return;
    s = $urandom_range(nsubs - 1, 0);
    normal = $urandom_range(1, 0) ? COMMIT : EXCESS;
    if (besides >= 0 && $urandom_range(1, 0)) begin
      s = group_of(besides) - 1 + ngroups * $urandom_range((nsubs - 1) / ngroups, 0);
      if (s >= nsubs) s = besides;
      normal = besides_bits[EXCESS] ? EXCESS : COMMIT;
    end
    if (s == besides) return;
    if (!member[s][PRIO] && $urandom_range(3, 0) == 0) bits |= 1 << PRIO;
    if (!member[s][normal]) bits |= 1 << normal;
    if (bits != 0) sub = s;
  endtask

  // ==========================================================================
  // Phase 0: the head read and the appends
  // ==========================================================================
  task automatic drive_phase0();
    bit [2:0] writes;
    bit [2:0] both;
    int       g;

    // Expected head, from the lists as the check left them
    pick_group = 9'(read_q.group);
    edit_group = 9'(read_q.group);
    pick_prio  = read_q.prio;
    if (read_q.valid) begin
      g = read_q.group;
      read_q.list = read_q.prio ? PRIO : (lists[g][COMMIT].size() > 0) ? COMMIT : EXCESS;
      read_q.ne   = lists[g][read_q.list].size() > 0;
      read_q.head = read_q.ne ? lists[g][read_q.list][0] : 0;
    end
    exp_read = read_q;

    // Appends of the activations served in the cycle before
    app_valid        = 3'(act_first_bits);
    app_group        = 9'((act_first >= 0) ? group_of(act_first) : 0);
    app_node         = 14'((act_first >= 0) ? act_first : 0);
    app_second_valid = 3'(act_second_bits);
    app_second_group = 9'((act_second >= 0) ? group_of(act_second) : 0);
    app_second_node  = 14'((act_second >= 0) ? act_second : 0);
    second_app_word  = (act_second >= 0) ? app_toggles[act_second] : 3'b000;
    apply_appends(writes, both);
    for (int k = 0; k < 3; k++) begin
      if (both[k]) held[k] = 1'b1;
      else if (!writes[k]) held[k] = 1'b0;
    end
    exp_memb = read_q.ne ? {member[read_q.head][2], member[read_q.head][1], member[read_q.head][0]} : 3'b000;
  endtask

  // Early empties of the link and predecessor buffers by a port write: the
  // buffer held a word and its flag was set in the cycle before, and the
  // buffer is empty now.
  bit [2:0] link_buf_last = '0;
  bit [2:0] pred_buf_last = '0;
  bit [2:0] flag_last = '0;

  always @(posedge clk) begin
    if (rst_n && !init_active) begin
      for (int k = 1; k < 3; k++) begin
        if (flag_last[k] && link_buf_last[k] && !buffer_valid(k, 0)) early_link++;
        if (flag_last[k] && pred_buf_last[k] && !buffer_valid(k, 1)) early_pred++;
        link_buf_last[k] = buffer_valid(k, 0);
        pred_buf_last[k] = buffer_valid(k, 1);
        flag_last[k]     = dut.link_held[k];
      end
    end
  end

  function automatic bit buffer_valid(input int kind, input bit pred);
    case ({kind[1:0], pred})
      3'b010:  return dut.g_list[1].u_link.buf_valid;
      3'b011:  return dut.g_list[1].g_pred.u_pred.buf_valid;
      3'b100:  return dut.g_list[2].u_link.buf_valid;
      3'b101:  return dut.g_list[2].g_pred.u_pred.buf_valid;
      default: return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  task automatic run_cycle();
    @(negedge clk);
    phase = cycle[0];

    // Non-empty flags as the last cycle left them
    for (int g = 1; g <= ngroups; g++) begin
      check(list_ne_prio[g] == (lists[g][PRIO].size() > 0), $sformatf("priority non-empty of group %0d", g));
      check(list_ne_commit[g] == (lists[g][COMMIT].size() > 0), $sformatf("committed non-empty of group %0d", g));
      check(list_ne_excess[g] == (lists[g][EXCESS].size() > 0), $sformatf("excess non-empty of group %0d", g));
    end

    if (phase) begin
      if (check_memb)
        check(memb_rd_data == exp_memb, $sformatf("membership of head %0d is %b, expected %b", level_q.head,
                                                  memb_rd_data, exp_memb));
      drive_phase1();
    end else begin
      drive_phase0();
      check_memb = exp_read.valid && exp_read.ne;
    end

    @(posedge clk);
    if (phase) begin
      check(act_withhold == exp_withhold, $sformatf("withheld service %b, expected %b", act_withhold,
                                                    exp_withhold));
      check(edit_clear == exp_clear && edit_set == exp_set,
            $sformatf("edit clear %b and set %b, expected %b and %b", edit_clear, edit_set, exp_clear, exp_set));
    end else if (exp_read.valid) begin
      check(pick_list == 2'(exp_read.list), $sformatf("group %0d list %0d, expected %0d", exp_read.group, pick_list,
                                                       exp_read.list));
      check(pick_ne == exp_read.ne, $sformatf("group %0d list %0d non-empty %b", exp_read.group, exp_read.list,
                                              pick_ne));
      if (exp_read.ne)
        check(int'(pick_head) == exp_read.head, $sformatf("group %0d list %0d head %0d, expected %0d",
                                                          exp_read.group, exp_read.list, pick_head,
                                                          exp_read.head));
    end
    cycle++;
  endtask

  function automatic int model_members();
    int total;
    total = 0;
    for (int g = 1; g <= ngroups; g++)
      for (int k = 0; k < 3; k++) total += lists[g][k].size();
    return total;
  endfunction

  // ==========================================================================
  // Directed sequences
  // ==========================================================================
  // One slot: its phase 1 cycle with the forced choices, then its phase 0
  task automatic forced_slot(input int op, input int group, input bit prio, input int first, input int first_bits,
                             input int second, input int second_bits);
    force_op          = op;
    force_group       = group;
    force_prio        = prio;
    force_acts        = 1'b1;
    force_first       = first;
    force_first_bits  = first_bits;
    force_second      = second;
    force_second_bits = second_bits;
    if (!cycle[0]) run_cycle();
    run_cycle();
    run_cycle();
    force_op    = -1;
    force_group = -1;
    force_acts  = 1'b0;
  endtask

  // Appends of a and then b to a non-empty excess list buffer the link of a.
  // A rotation elsewhere in the excess kind withholds the next service, whose
  // only activation appends c behind b, and the next edit removes b from the
  // head of its committed list and unlinks it from between a and c. That
  // port write to the link of a empties the buffer before it drains.
  task automatic sequence_early_drop();
    int x;
    int a;
    int b;
    int c;
    int y1;
    int y2;
    longint drops_before;
    x  = 0;
    b  = ngroups;
    a  = 2 * ngroups;
    c  = 3 * ngroups;
    y1 = 1;
    y2 = 1 + ngroups;
    drops_before = early_link;
    forced_slot(8, 0, 1'b0, x, 1 << EXCESS, b, 1 << COMMIT);
    forced_slot(8, 0, 1'b0, y1, 1 << EXCESS, y2, 1 << EXCESS);
    forced_slot(8, group_of(y1), 1'b0, a, 1 << EXCESS, b, 1 << EXCESS);
    forced_slot(4, group_of(b), 1'b0, c, 1 << EXCESS, -1, 0);
    forced_slot(9, 0, 1'b0, -1, 0, -1, 0);
    forced_slot(8, 0, 1'b0, -1, 0, -1, 0);
    check(early_link > drops_before, "the directed port write to the buffered link word was not made");
    check(lists[group_of(a)][EXCESS].size() == 3 && lists[group_of(a)][EXCESS][1] == a &&
          lists[group_of(a)][EXCESS][2] == c, "directed sequence left another excess list");
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  int runs = 40000;

  initial begin
    void'($value$plusargs("cycles=%d", runs));
    void'($value$plusargs("groups=%d", ngroups));
    if (ngroups > 15) ngroups = 15;
    void'($value$plusargs("subs=%d", nsubs));
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) begin
      app_toggles[s] = '0;
      for (int k = 0; k < 3; k++) begin
        member[s][k] = 1'b0;
        joined[s][k] = -10;
      end
    end
    for (int k = 0; k < 3; k++) held[k] = 1'b0;
    read_q.valid  = 1'b0;
    level_q.valid = 1'b0;
    act_first       = -1;
    act_first_bits  = 0;
    act_second      = -1;
    act_second_bits = 0;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init_active = 1'b1;
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) begin
      init_addr = 14'(s);
      phase     = ~phase;
      @(negedge clk);
    end
    init_active = 1'b0;
    cycle = 0;

    // Directed, then random edits, checks and appends
    sequence_early_drop();
    for (int c = 0; c < runs; c++) run_cycle();

    // Walk every list by removing its heads in turn
    draining = 1'b1;
    for (int g = 1; g <= ngroups; g++) begin
      drain_group = g;
      for (int k = 0; k < 2; k++) begin
        drain_prio = (k == 0);
        for (int guard = 0; guard < 4 * nsubs + 8; guard++) begin
          run_cycle();
          run_cycle();
        end
      end
    end
    repeat (8) run_cycle();
    check(model_members() == 0, $sformatf("%0d list entries left after the walk", model_members()));

    $display("FIGURE list_bench unlinks alone=%0d head=%0d tail=%0d middle=%0d joined=%0d joined_behind=%0d held=%0d repeat=%0d withheld=%0d early_link=%0d early_pred=%0d",
             unlink_alone, unlink_head, unlink_tail, unlink_middle, unlink_joined, unlink_behind, unlink_held,
             unlink_repeat, withheld, early_link, early_pred);
    check(unlink_alone > 0 && unlink_head > 0 && unlink_tail > 0 && unlink_middle > 0, "an unlink place not reached");
    check(unlink_joined > 0 && unlink_behind > 0, "no unlink of a subscriber appended in its head read");
    check(unlink_held > 0, "no unlink of a middle entry while the link buffer flag is set");
    check(unlink_repeat > 0, "no check of a group in the cycle of its unlink");
    check(early_link > 0 && early_pred > 0, "no buffered word written through the port");
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
