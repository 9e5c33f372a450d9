// ============================================================================
// tb_sch_paths.svh : reach counts of the group state forwarding paths
// ============================================================================

  // ==========================================================================
  // Paths
  // ==========================================================================
  // Each path is a pair of updates of one group, or of one group's lists,
  // that meet within the slot pipeline. The model calls the hooks below in
  // the cycle it applies each update, so check cycles are phase 1 and the
  // cycles of returns, wake-ups and appends are phase 0.
  localparam integer PATH_BACK_TO_BACK           = 0;
  localparam integer PATH_BACK_TO_BACK_RELEASE   = 1;
  localparam integer PATH_BACK_TO_BACK_TIGHT     = 2;
  localparam integer PATH_RELEASE_PICK           = 3;
  localparam integer PATH_RELEASE_OUTCOME        = 4;
  localparam integer PATH_RELEASE_THEN_CHECK     = 5;
  localparam integer PATH_RELEASE_PICK_TIGHT     = 6;
  localparam integer PATH_WAKE_RELEASE_PEAK      = 7;
  localparam integer PATH_WAKE_RELEASE_IDLE      = 8;
  localparam integer PATH_WAKE_RELEASE_COMMIT    = 9;
  localparam integer PATH_WAKE_AFTER_RELEASE     = 10;
  localparam integer PATH_ALTERNATE_EMPTIED      = 11;
  localparam integer PATH_ALTERNATE_MARGIN       = 12;
  localparam integer PATH_PASS_BESIDE_UPDATE     = 13;
  localparam integer PATH_REPEAT_RAISE           = 14;
  localparam integer PATH_IDLE_FREE              = 15;
  localparam integer PATH_APPENDS_SAME_LIST      = 16;
  localparam integer PATH_APPENDS_SAME_EMPTY     = 17;
  localparam integer PATH_APPENDS_OTHER_LIST     = 18;
  localparam integer PATH_APPENDS_HEAD_READ      = 19;
  localparam integer PATH_RELEASE_LATE_DEBIT     = 20;
  localparam integer PATH_RELEASE_AFTER_RELEASE  = 21;
  localparam integer PATH_FREE_WHILE_PARKED     = 22;
  localparam integer PATH_WAKE_BEFORE_RELEASE    = 23;
  localparam integer PATH_REPEAT_ROTATE          = 24;
  localparam integer PATH_REPEAT_REMOVE          = 25;
  localparam integer PATH_REPEAT_EMPTIED         = 26;
  localparam integer PATH_REPEAT_MOVE            = 27;
  localparam integer PATH_HEAD_READ_SAME_LIST    = 28;
  localparam integer PATH_HEAD_READ_OTHER_LIST   = 29;
  localparam integer PATH_SUCCESSOR_APPEND       = 30;
  localparam integer PATH_TAIL_FROM_SECOND_BANK  = 31;
  localparam integer PATH_HEAD_FROM_SECOND_BANK  = 32;
  localparam integer PATH_CHECK_SECOND_BANK      = 33;
  localparam integer PATH_UNUSED_EMPTIED         = 34;
  localparam integer PATH_LATE_RELEASE_DROP      = 35;
  localparam integer PATH_ALTERNATE_AFTER_DROP   = 36;
  localparam integer PATH_UNLINK_HEAD            = 37;
  localparam integer PATH_UNLINK_TAIL            = 38;
  localparam integer PATH_UNLINK_MIDDLE          = 39;
  localparam integer PATH_UNLINK_ALONE           = 40;
  localparam integer PATH_UNLINK_JUST_JOINED     = 41;
  localparam integer PATH_UNLINK_BEFORE_JOIN     = 42;
  localparam integer PATH_UNLINK_REPEAT          = 43;
  localparam integer PATH_UNLINK_REPEAT_LIST     = 44;
  localparam integer PATH_UNLINK_HELD            = 45;
  localparam integer PATH_UNLINK_JOINED_BEHIND   = 46;
  localparam integer PATH_WAKE_THEN_PICK         = 47;
  localparam integer PATH_WAKE_THEN_FAIL         = 48;
  localparam integer PATH_ROTATE_UNDER_PICK      = 49;
  localparam integer PATH_IDLE_AFTER_PICK        = 50;
  localparam integer PATH_HAND_OVER              = 51;
  localparam integer PATH_REPEAT_ALT_FAILED      = 52;
  localparam integer PATH_COUNT                  = 53;

  localparam string PATH_NAME[PATH_COUNT] = '{
      "back_to_back", "back_to_back_release", "back_to_back_tight", "release_pick", "release_outcome",
      "release_then_check", "release_pick_tight", "wake_release_peak", "wake_release_idle",
      "wake_release_committed", "wake_after_release", "alternate_emptied", "alternate_margin",
      "pass_beside_update", "repeat_raise", "idle_free", "appends_same_list", "appends_same_empty",
      "appends_other_list", "appends_head_read", "release_late_debit", "release_after_release",
      "free_while_parked", "wake_before_release", "repeat_rotate", "repeat_remove", "repeat_emptied",
      "repeat_move", "head_read_same_list", "head_read_other_list", "successor_append",
      "tail_from_second_bank", "head_from_second_bank", "check_second_bank", "unused_emptied",
      "late_release_drop", "alternate_after_drop", "unlink_head", "unlink_tail", "unlink_middle",
      "unlink_alone", "unlink_just_joined", "unlink_before_join", "unlink_repeat", "unlink_repeat_list",
      "unlink_held", "unlink_joined_behind", "wake_then_pick", "wake_then_fail",
      "rotate_under_pick", "idle_after_pick", "hand_over",
      "repeat_alt_failed"};

  localparam longint PATH_NEVER = -1000;

  longint path_count  [PATH_COUNT];
  int     path_minimum[PATH_COUNT];

  localparam integer EDIT_ROTATE = 0;
  localparam integer EDIT_REMOVE = 1;
  localparam integer EDIT_MOVE   = 2;

  // Last group checks, returns, wake-ups and list edits of every group
  longint path_pick_check [NUM_GROUPS][2];
  longint path_return     [NUM_GROUPS];
  longint path_wake       [NUM_GROUPS];
  longint path_drop       [NUM_GROUPS];
  longint path_edit       [NUM_GROUPS][3];
  longint path_unlink     [NUM_GROUPS];
  int     path_unlink_list[NUM_GROUPS];
  bit     path_emptied    [NUM_GROUPS];

  // Bank that holds the head and the tail of each list: 1 when the second
  // append of a slot wrote it last
  bit     path_head_bank  [NUM_GROUPS][3];
  bit     path_tail_bank  [NUM_GROUPS][3];
  longint path_first_join [NUM_GROUPS][3];

  task automatic path_reset();
    for (int k = 0; k < PATH_COUNT; k++) begin
      path_count[k]   = 0;
      path_minimum[k] = 0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      path_pick_check[g][0] = PATH_NEVER;
      path_pick_check[g][1] = PATH_NEVER;
      path_return[g]        = PATH_NEVER;
      path_wake[g]          = PATH_NEVER;
      path_drop[g]          = PATH_NEVER;
      path_emptied[g]       = 1'b0;
      path_unlink[g]        = PATH_NEVER;
      path_unlink_list[g]   = 0;
      for (int k = 0; k < 3; k++) begin
        path_edit[g][k]       = PATH_NEVER;
        path_head_bank[g][k]  = 1'b0;
        path_tail_bank[g][k]  = 1'b0;
        path_first_join[g][k] = PATH_NEVER;
      end
    end
  endtask

  task automatic path_need(input int path, input int minimum);
    path_minimum[path] = minimum;
  endtask

  // ==========================================================================
  // Hooks
  // ==========================================================================
  // Group check that picks, with the group's margin as the check reads it
  task automatic path_pick(input longint at, input int group, input longint margin);
    if (path_pick_check[group][0] == at - 2) begin
      path_count[PATH_BACK_TO_BACK]++;
      if (path_return[group] == at - 1) begin
        path_count[PATH_BACK_TO_BACK_RELEASE]++;
        if (margin < GROUP_HOLD) path_count[PATH_BACK_TO_BACK_TIGHT]++;
      end
    end
    if (path_return[group] == at - 1) path_count[PATH_RELEASE_THEN_CHECK]++;
    if (path_wake[group] == at - 1) path_count[PATH_WAKE_THEN_PICK]++;

    // The edit of the decision one slot ahead, made in this cycle
    if (path_edit[group][EDIT_ROTATE] == at) path_count[PATH_REPEAT_ROTATE]++;
    if (path_edit[group][EDIT_REMOVE] == at) path_count[PATH_REPEAT_REMOVE]++;
    if (path_edit[group][EDIT_REMOVE] == at && path_emptied[group]) path_count[PATH_REPEAT_EMPTIED]++;
    if (path_edit[group][EDIT_MOVE] == at) path_count[PATH_REPEAT_MOVE]++;
    for (int k = 0; k < 3; k++)
      if (model_list[group][k].size() > 0 && (path_head_bank[group][k] || path_tail_bank[group][k])) begin
        path_count[PATH_CHECK_SECOND_BANK]++;
        break;
      end
    path_pick_check[group][1] = path_pick_check[group][0];
    path_pick_check[group][0] = at;
  endtask

  // Deficit update of a moved excess pick that raises the owed count by
  // raise, and whether a pick pass of the group fell in its cycle
  task automatic path_owed_update(input longint at, input int group, input bit passed, input bit repeat_pick,
                                  input int raise);
    if (passed && raise > 0) path_count[PATH_PASS_BESIDE_UPDATE]++;
    if (repeat_pick && raise > 0) path_count[PATH_REPEAT_RAISE]++;
  endtask

  // Pass that leaves the group owing nothing
  task automatic path_owed_free(input longint at, input int group, input bit idle, input bit parked);
    if (idle) path_count[PATH_IDLE_FREE]++;
    if (parked) path_count[PATH_FREE_WHILE_PARKED]++;
  endtask

  // Candidate that failed its check. Emptied means its band lost its lists,
  // not its margin, and a drop is a return that took its margin below zero.
  task automatic path_alternate(input longint at, input int candidate, input int left_out, input bit emptied,
                                input bit taken);
    if (taken && path_drop[candidate] == at - 1) path_count[PATH_ALTERNATE_AFTER_DROP]++;
    if (path_wake[candidate] == at - 1) path_count[PATH_WAKE_THEN_FAIL]++;
    if (candidate != left_out) return;
    if (!taken) begin
      if (emptied) path_count[PATH_UNUSED_EMPTIED]++;
    end else if (emptied) begin
      path_count[PATH_ALTERNATE_EMPTIED]++;
    end else begin
      path_count[PATH_ALTERNATE_MARGIN]++;
    end
  endtask

  // Headroom return applied to the group, which changes its margin by lift.
  // Tight means that the pick's hold decides whether the group stays in its
  // band after the return.
  task automatic path_release(input longint at, input int group, input longint margin, input longint lift);
    if (path_pick_check[group][0] == at - 1) begin
      path_count[PATH_RELEASE_PICK]++;
      if (margin + lift < 0 && margin + lift + GROUP_HOLD >= 0) path_count[PATH_RELEASE_PICK_TIGHT]++;
    end
    if (margin >= 0 && margin + lift < 0) path_drop[group] = at;
    if (path_pick_check[group][0] == at - 3 || path_pick_check[group][1] == at - 3) begin
      int i;
      path_count[PATH_RELEASE_OUTCOME]++;
      i = model_find_slot(at);
      if (i >= 0 && model_slots[i].picked && model_slots[i].moved && model_slots[i].group == group) begin
        path_count[PATH_RELEASE_LATE_DEBIT]++;
        if (path_drop[group] == at) path_count[PATH_LATE_RELEASE_DROP]++;
      end
    end
    if (path_return[group] == at - 2) path_count[PATH_RELEASE_AFTER_RELEASE]++;
    if (path_wake[group] == at - 2) path_count[PATH_WAKE_BEFORE_RELEASE]++;
    path_return[group] = at;
  endtask

  task automatic path_group_wake(input longint at, input int group, input int kind, input int count);
    if (path_return[group] == at) begin
      if (kind == WAKE_COMMITTED) path_count[PATH_WAKE_RELEASE_COMMIT]++;
      else begin
        path_count[PATH_WAKE_RELEASE_PEAK]++;
        if (count == 0) path_count[PATH_WAKE_RELEASE_IDLE]++;
      end
    end else if (path_return[group] == at - 2) begin
      path_count[PATH_WAKE_AFTER_RELEASE]++;
    end
    path_wake[group] = at;
  endtask

  // List edit of a subscriber level, with the list's size before it
  task automatic path_edit_made(input longint at, input int group, input int list, input int kind, input int size);
    path_edit[group][kind] = at;
    if (kind == EDIT_REMOVE) path_emptied[group] = size == 1;
    if (kind == EDIT_ROTATE && size > 1) begin
      path_head_bank[group][list] = 1'b0;
      path_tail_bank[group][list] = 1'b0;
    end
    if (kind == EDIT_REMOVE && size > 1) path_head_bank[group][list] = 1'b0;
    if (kind == EDIT_MOVE) begin
      path_tail_bank[group][list] = 1'b0;
      if (size == 0) path_head_bank[group][list] = 1'b0;
    end
  endtask

  // Unlink of a removed head from the other normal list, with its place
  // there and the list's size before it
  task automatic path_unlink_made(input longint at, input int group, input int list, input int sub, input int place,
                                  input int size);
    if (size == 1) path_count[PATH_UNLINK_ALONE]++;
    else if (place == 0) path_count[PATH_UNLINK_HEAD]++;
    else if (place == size - 1) path_count[PATH_UNLINK_TAIL]++;
    else path_count[PATH_UNLINK_MIDDLE]++;
    if (model_joined[sub][list] == at - 1) begin
      path_count[PATH_UNLINK_JUST_JOINED]++;
      if (place > 0) path_count[PATH_UNLINK_JOINED_BEHIND]++;
    end
    if (place < size - 1 && model_joined[model_list[group][list][place+1]][list] == at - 1)
      path_count[PATH_UNLINK_BEFORE_JOIN]++;
    if (place > 0 && place < size - 1 && model_buffer[list]) path_count[PATH_UNLINK_HELD]++;
    if (size > 1 && place == 0) path_head_bank[group][list] = 1'b0;
    if (size > 1 && place == size - 1) path_tail_bank[group][list] = 1'b0;
    path_unlink[group]      = at;
    path_unlink_list[group] = list;
  endtask

  // Subscriber level of a decision on a group unlinked from one slot ahead
  task automatic path_after_unlink(input longint at, input int group, input int list);
    if (path_unlink[group] != at - 2) return;
    path_count[PATH_UNLINK_REPEAT]++;
    if (list == path_unlink_list[group]) path_count[PATH_UNLINK_REPEAT_LIST]++;
  endtask

  // Head read of a decision, in the cycle of the appends of its slot
  task automatic path_head_read(input int group, input int list);
    if (list < 3 && model_list[group][list].size() > 0 && path_head_bank[group][list])
      path_count[PATH_HEAD_FROM_SECOND_BANK]++;
  endtask

  // One append of the first (which 0) or second activation, before it joins
  task automatic path_join(input longint at, input int group, input int list, input int which);
    int size;
    int i;
    size = model_list[group][list].size();
    if (size > 0 && path_tail_bank[group][list]) path_count[PATH_TAIL_FROM_SECOND_BANK]++;
    i = model_find_slot(at + 2);
    if (i >= 0 && model_slots[i].picked && model_slots[i].group == group && model_slots[i].list < 3) begin
      if (model_slots[i].list == list) begin
        path_count[PATH_HEAD_READ_SAME_LIST]++;
        if (size == 1) path_count[PATH_SUCCESSOR_APPEND]++;
      end else begin
        path_count[PATH_HEAD_READ_OTHER_LIST]++;
      end
    end
    if (which == 0) begin
      path_first_join[group][list] = at;
      path_tail_bank[group][list]  = 1'b0;
      if (size == 0) path_head_bank[group][list] = 1'b0;
    end else if (path_first_join[group][list] != at) begin
      path_tail_bank[group][list] = 1'b1;
      if (size == 0) path_head_bank[group][list] = 1'b1;
    end
  endtask

  // Appends of both activations of a slot, before the model applies them
  task automatic path_appends(input longint at, input int first_sub, input int first_bits, input int second_sub,
                              input int second_bits);
    int group;
    int shared;
    int i;
    if (first_bits == 0 || second_bits == 0) return;
    if (first_sub >= NUM_SUBSCRIBERS || second_sub >= NUM_SUBSCRIBERS) return;
    if (first_sub == second_sub || model_group[first_sub] != model_group[second_sub]) return;
    group  = model_group[first_sub];
    shared = first_bits & second_bits;
    if (shared != 0) begin
      path_count[PATH_APPENDS_SAME_LIST]++;
      for (int b = 0; b < 3; b++)
        if (shared[b] && model_list[group][b].size() == 0) begin
          path_count[PATH_APPENDS_SAME_EMPTY]++;
          break;
        end
    end
    if (first_bits != second_bits) path_count[PATH_APPENDS_OTHER_LIST]++;
    i = model_find_slot(at + 2);
    if (i >= 0 && model_slots[i].picked && model_slots[i].group == group) path_count[PATH_APPENDS_HEAD_READ]++;
  endtask

  // ==========================================================================
  // Report
  // ==========================================================================
  task automatic path_report();
    for (int k = 0; k < PATH_COUNT; k++) begin
      if (path_minimum[k] > 0) begin
        $display("FIGURE %s path %s=%0d minimum=%0d", test_name, PATH_NAME[k], path_count[k], path_minimum[k]);
        check(path_count[k] >= path_minimum[k], $sformatf("path %s reached %0d times, at least %0d needed",
                                                         PATH_NAME[k], path_count[k], path_minimum[k]));
      end else if (path_count[k] > 0) begin
        $display("FIGURE %s path %s=%0d", test_name, PATH_NAME[k], path_count[k]);
      end
    end
  endtask
