// ============================================================================
// etm_sch_list_chk.sv : list storage invariants and forwarding counts
// ============================================================================

module etm_sch_list_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       phase,
    // Group check and its outcome
    input wire       sel_valid,
    input wire [8:0] sel_group,
    input wire       check_alt,
    input wire [8:0] alt_group,
    // List engine
    input wire       cand_alt,
    input wire       cand_held,
    input wire [2:0] cand_take_link,
    input wire [2:0] cand_take_move,
    input wire [2:0] cand_ne,
    input wire       pick_ne,
    input wire       pick_join,
    input wire       pick_join_second,
    input wire       successor_joined,
    input wire       edit_now,
    input wire [2:0] app_valid,
    input wire [2:0] app_second_valid,
    input wire       app_same_group,
    input wire [2:0] head_second_sel,
    input wire [2:0] link_held,
    input wire [2:0] link_buffered
);

  // ==========================================================================
  // Group reads
  // ==========================================================================
  wire head_read = !phase && sel_valid;
  wire from_ram  = cand_alt || !cand_held;

  // The alternate differs from the candidate only when the candidate is the
  // group picked one slot ahead, so the held registers name that group.
  a_held_group : assert property (@(posedge clk) disable iff (!rst_n)
      (head_read && !from_ram) |-> ($past(sel_valid, 2) && sel_group == $past(sel_group, 2)))
    else $error("candidate taken from the held registers of group %0d for group %0d", $past(sel_group, 2),
                sel_group);

  a_alt_not_edited : assert property (@(posedge clk) disable iff (!rst_n)
      (phase && check_alt && edit_now) |-> (alt_group != sel_group))
    else $error("alternate group %0d is the group edited in its check", alt_group);

  // ==========================================================================
  // Link buffer
  // ==========================================================================
  // The buffer flag of the decided writes leads the buffer by one cycle. An
  // unlink's port write to the buffered word empties the buffer early.
  int unsigned early_drops = 0;

  generate
    for (genvar k = 0; k < 3; k++) begin : g_kind
      a_buffer_flag : assert property (@(posedge clk) disable iff (!rst_n)
          link_buffered[k] |-> $past(link_held[k]))
        else $error("link buffer of kind %0d is held without its decided flag", k);
      c_early_drop : cover property (@(posedge clk) disable iff (!rst_n)
          !link_buffered[k] && $past(link_held[k])) early_drops++;
    end
  endgenerate

  // ==========================================================================
  // Forwarding paths reached
  // ==========================================================================
  int unsigned repeat_hits       = 0;
  int unsigned repeat_edit_hits  = 0;
  int unsigned head_append_hits  = 0;
  int unsigned successor_hits    = 0;
  int unsigned two_append_hits   = 0;
  int unsigned two_group_hits    = 0;
  int unsigned second_bank_hits  = 0;

  wire both_kind = (app_valid & app_second_valid) != 3'b000;

  c_repeat_group : cover property (@(posedge clk) disable iff (!rst_n)
      head_read && !from_ram) repeat_hits++;
  c_repeat_edit : cover property (@(posedge clk) disable iff (!rst_n)
      head_read && !from_ram && ((cand_take_link | cand_take_move) != 3'b000)) repeat_edit_hits++;
  c_head_read_appends : cover property (@(posedge clk) disable iff (!rst_n)
      head_read && pick_ne && (pick_join || pick_join_second)) head_append_hits++;
  c_successor : cover property (@(posedge clk) disable iff (!rst_n)
      phase && successor_joined && edit_now) successor_hits++;
  c_two_appends : cover property (@(posedge clk) disable iff (!rst_n)
      !phase && both_kind && app_same_group) two_append_hits++;
  c_two_groups : cover property (@(posedge clk) disable iff (!rst_n)
      !phase && both_kind && !app_same_group) two_group_hits++;
  c_second_bank : cover property (@(posedge clk) disable iff (!rst_n)
      head_read && from_ram && ((head_second_sel & cand_ne) != 3'b000)) second_bank_hits++;

  final
    $display("FIGURE list_paths repeat=%0d repeat_edit=%0d head_read_appends=%0d successor=%0d two_appends=%0d two_groups=%0d second_bank=%0d early_drops=%0d",
             repeat_hits, repeat_edit_hits, head_append_hits, successor_hits, two_append_hits, two_group_hits,
             second_bank_hits, early_drops);

endmodule

bind etm_sch etm_sch_list_chk u_list_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .phase           (phase),
    .sel_valid       (sel_valid),
    .sel_group       (sel_group),
    .check_alt       (check_alt),
    .alt_group       (alt_group),
    .cand_alt        (u_list.cand_alt),
    .cand_held       (u_list.cand_held),
    .cand_take_link  (u_list.cand_take_link),
    .cand_take_move  (u_list.cand_take_move),
    .cand_ne         (u_list.cand_ne),
    .pick_ne         (head_ne),
    .pick_join       (u_list.pick_join),
    .pick_join_second(u_list.pick_join_second),
    .successor_joined(u_list.successor_joined_q),
    .edit_now        (u_list.edit_now),
    .app_valid       (u_list.app_valid),
    .app_second_valid(u_list.app_second_valid),
    .app_same_group  (u_list.app_same_group),
    .head_second_sel ({u_list.g_bank[2].u_bank.head_sel_q, u_list.g_bank[1].u_bank.head_sel_q,
                       u_list.g_bank[0].u_bank.head_sel_q}),
    .link_held       (u_list.link_held),
    .link_buffered   ({u_list.g_list[2].u_link.buf_valid, u_list.g_list[1].u_link.buf_valid,
                       u_list.g_list[0].u_link.buf_valid})
);
