// ============================================================================
// etm_sch_chk.sv : scheduler invariants
// ============================================================================

module etm_sch_chk (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          phase,
    input wire                          sch_dec_valid,
    input wire [86:0]                   sch_dec_data,
    input wire                          sch_mon_valid,
    input wire                          deq_rel_valid,
    input wire [137:0]                  deq_rel_data,
    input wire                          tok_sch_valid,
    input wire                          tok_sch_cfg,
    input wire [6:0]                    tok_sch_tag,
    input wire                          pick_moved,
    input wire [14:0]                   pick_debit,
    input wire signed [27:0]            sub_margin,
    input wire signed [27:0]            queue_margin,
    input wire                          group_pick,
    input wire [8:0]                    group_pick_group,
    input wire                          edit_valid,
    input wire                          edit_remove,
    input wire [8:0]                    edit_group,
    input wire [1:0]                    edit_list,
    input wire [13:0]                   edit_node,
    input wire                          edit_ne,
    input wire                          move_valid,
    input wire [1:0]                    move_list,
    input wire                          unlink_valid,
    input wire [2:0]                    app_valid,
    input wire [8:0]                    app_group,
    input wire [13:0]                   app_node,
    input wire [2:0]                    app_second_valid,
    input wire [8:0]                    app_second_group,
    input wire [13:0]                   app_second_node,
    input wire [511:0]                  ne_prio,
    input wire [511:0]                  ne_commit,
    input wire [511:0]                  ne_excess,
    input wire [8:0]                    notice_acts,
    input wire                          late_pending,
    input wire [8:0]                    late_group,
    input wire                          late_moved,
    input wire [14:0]                   late_debit,
    input wire                          rel_apply,
    input wire [8:0]                    rel_group,
    input wire signed [25:0]            rel_peak,
    input wire [14:0]                   rel_debit,
    input wire                          wake_apply,
    input wire [8:0]                    wake_group,
    input wire signed [25:0]            wake_peak,
    input wire                          cfg_apply,
    input wire [8:0]                    cfg_group,
    input wire signed [25:0]            cfg_peak,
    input wire                          clamp_start,
    input wire                          clamp_pending,
    input wire                          clamp_take,
    input wire                          clamp_limit,
    input wire signed [25:0]            clamp_bound,
    input wire                          cfg_arrive,
    input wire                          cfg_waiting,
    input wire                          cfg_taken,
    input wire [6:0]                    cfg_paths,
    input wire [511:0]                  margin_neg_all,
    input wire [511:0]                  room_all,
    input wire [7:0]                    group_count_all[0:511],
    input wire [3:0]                    group_forward,
    input wire                          group_clearing
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer NUM_LISTS = 3;

  // ==========================================================================
  // One decision per slot
  // ==========================================================================
  a_one_per_slot : assert property (@(posedge clk) disable iff (!rst_n)
      sch_dec_valid |=> !sch_dec_valid)
    else $error("two decisions within one slot");

  a_dec_has_mon : assert property (@(posedge clk) disable iff (!rst_n)
      sch_dec_valid |-> sch_mon_valid)
    else $error("decision without monitor pulse");

  // ==========================================================================
  // Peak headroom at the pick
  // ==========================================================================
  a_sub_headroom : assert property (@(posedge clk) disable iff (!rst_n)
      (phase && pick_moved) |-> !sub_margin[27])
    else $error("pick of a subscriber beyond its headroom");

  a_queue_headroom : assert property (@(posedge clk) disable iff (!rst_n)
      (phase && pick_moved) |-> !queue_margin[27])
    else $error("pick of a queue beyond its headroom");

  // ==========================================================================
  // Pending rate write
  // ==========================================================================
  // Table commands are serialized and a write's return is taken before the
  // next command, so one register holds every pending write.
  a_clamp_one : assert property (@(posedge clk) disable iff (!rst_n)
      clamp_start |-> !clamp_pending)
    else $error("rate write started while another is pending");

  a_clamp_return : assert property (@(posedge clk) disable iff (!rst_n)
      (!phase && clamp_take && clamp_limit) |=> (cfg_peak <= $past(clamp_bound)))
    else $error("group clamp return above the new burst");

  // ==========================================================================
  // Tags and credits
  // ==========================================================================
  reg     tag_busy[0:NUM_TAGS-1];
  integer credit_used[0:2*NUM_PORTS-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TAGS; i = i + 1) tag_busy[i] <= 1'b0;
      for (i = 0; i < 2 * NUM_PORTS; i = i + 1) credit_used[i] = 0;
    end else begin
      if (tok_sch_valid && !tok_sch_cfg) begin
        assert (tag_busy[tok_sch_tag])
        else $error("tag %0d retired while not in flight", tok_sch_tag);
        tag_busy[tok_sch_tag] <= 1'b0;
      end
      if (sch_dec_valid) begin
        assert (!tag_busy[sch_dec_data[DEC_TAG_LSB+:TAG_W]] ||
                (tok_sch_valid && !tok_sch_cfg && tok_sch_tag == sch_dec_data[DEC_TAG_LSB+:TAG_W]))
        else $error("tag %0d issued twice", sch_dec_data[DEC_TAG_LSB+:TAG_W]);
        tag_busy[sch_dec_data[DEC_TAG_LSB+:TAG_W]] <= 1'b1;
        credit_used[{sch_dec_data[DEC_PORT_LSB+:PORT_W], sch_dec_data[DEC_PRIO_BIT]}] =
            credit_used[{sch_dec_data[DEC_PORT_LSB+:PORT_W], sch_dec_data[DEC_PRIO_BIT]}] + 1;
      end
      if (deq_rel_valid) begin
        credit_used[{deq_rel_data[DEC_PORT_LSB+:PORT_W], deq_rel_data[DEC_PRIO_BIT]}] =
            credit_used[{deq_rel_data[DEC_PORT_LSB+:PORT_W], deq_rel_data[DEC_PRIO_BIT]}] - 1;
      end
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        assert (credit_used[2*i] >= 0 && credit_used[2*i] <= NORMAL_CREDIT)
        else $error("normal credit of port %0d out of range", i);
        assert (credit_used[2*i+1] >= 0 && credit_used[2*i+1] <= PRIO_CREDIT)
        else $error("priority credit of port %0d out of range", i);
      end
    end
  end

  // ==========================================================================
  // Activation bounds
  // ==========================================================================
  // Notices are never held, so their activations must stay well inside the
  // queues whatever else is going on.
  a_notice_acts : assert property (@(posedge clk) disable iff (!rst_n)
      notice_acts <= 9'd24)
    else $error("%0d notice activations queued", notice_acts);

  // ==========================================================================
  // Group margin
  // ==========================================================================
  // The margin of every group is followed here from the port-level events,
  // as peak headroom less the largest debit for a pick whose debit is not
  // known and less the debit of every decision in flight. The design keeps
  // only its sign and room flags and rebuilds the rest from its RAMs.
  localparam longint MAX_DEBIT = 16383 + 127 + 255;

  longint shadow_margin[0:NUM_GROUPS-1];
  longint shadow_peak  [0:NUM_GROUPS-1];
  integer shadow_open  [0:NUM_GROUPS-1];
  integer gm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (gm = 0; gm < NUM_GROUPS; gm = gm + 1) begin
        shadow_margin[gm] = 0;
        shadow_peak[gm]   = 0;
        shadow_open[gm]   = 0;
      end
    end else if (phase) begin
      // A wake-up taken in the phase 0 before lands ahead of the pick
      if (wake_apply) begin
        shadow_margin[wake_group] = wake_peak;
        shadow_peak[wake_group]   = wake_peak;
      end
      if (group_pick) begin
        assert (shadow_margin[group_pick_group] >= 0)
        else $error("pick of group %0d beyond its headroom (margin %0d)", group_pick_group,
                    shadow_margin[group_pick_group]);
        shadow_margin[group_pick_group] -= MAX_DEBIT;
        shadow_open[group_pick_group] += 1;
      end
    end else begin
      if (late_pending) begin
        shadow_margin[late_group] += MAX_DEBIT - (late_moved ? longint'(late_debit) : 0);
        shadow_open[late_group] -= 1;
      end
      if (rel_apply) begin
        shadow_margin[rel_group] += longint'(rel_peak) - shadow_peak[rel_group] +
                                    longint'(rel_debit);
        shadow_peak[rel_group] = rel_peak;
      end
      if (cfg_apply) begin
        shadow_margin[cfg_group] += longint'(cfg_peak) - shadow_peak[cfg_group];
        shadow_peak[cfg_group] = cfg_peak;
      end
    end
  end

  // Room is out of date while a pick of the group waits for its debit.
  // With nothing in flight the margin is the peak headroom, which a peak
  // wake-up relies on.
  always @(negedge clk) begin
    if (rst_n) begin
      for (gm = 0; gm < NUM_GROUPS; gm = gm + 1) begin
        assert (margin_neg_all[gm] == (shadow_margin[gm] < 0))
        else $error("group %0d margin sign %0b against margin %0d", gm, margin_neg_all[gm],
                    shadow_margin[gm]);
        if (shadow_open[gm] == 0) begin
          assert (room_all[gm] == (shadow_margin[gm] >= MAX_DEBIT))
          else $error("group %0d room %0b against margin %0d", gm, room_all[gm],
                      shadow_margin[gm]);
          if (group_count_all[gm] == 0) begin
            assert (shadow_margin[gm] == shadow_peak[gm])
            else $error("group %0d has nothing in flight and margin %0d against headroom %0d",
                        gm, shadow_margin[gm], shadow_peak[gm]);
          end
        end
      end
    end
  end

  a_group_clear : assert property (@(posedge clk) disable iff (!rst_n)
      group_clearing |-> !(late_pending || rel_apply || wake_apply || cfg_apply))
    else $error("group state update while the group RAMs are cleared");

  // One configuration return waits at a time, because writes are eleven
  // cycles apart and a return is taken within two
  a_cfg_single : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_arrive |-> (!cfg_waiting || cfg_taken))
    else $error("configuration return arrived while another waits");

  // Forwarding paths of the group RAMs, counted for the tests
  integer forward_hits[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 4; i = i + 1) forward_hits[i] = 0;
    end else begin
      for (i = 0; i < 4; i = i + 1) begin
        if (group_forward[i]) forward_hits[i] = forward_hits[i] + 1;
      end
    end
  end

  // Configuration returns: taken, beside a release, dropped at the group
  // level, merged into a late debit, and taken while a release was ahead
  integer cfg_hits[0:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 7; i = i + 1) cfg_hits[i] = 0;
    end else begin
      for (i = 0; i < 7; i = i + 1) begin
        if (cfg_paths[i]) cfg_hits[i] = cfg_hits[i] + 1;
      end
    end
  end

  final begin
    $display("FIGURE group_forwarding repeat_pick=%0d release_to_late=%0d release_on_late=%0d pass_on_raise=%0d",
             forward_hits[0], forward_hits[1], forward_hits[2], forward_hits[3]);
    $display("FIGURE config_returns taken=%0d paired=%0d group_dropped=%0d on_late=%0d waited=%0d picked_beside=%0d wake_held=%0d",
             cfg_hits[0], cfg_hits[1], cfg_hits[2], cfg_hits[3], cfg_hits[4], cfg_hits[5], cfg_hits[6]);
  end

  // ==========================================================================
  // List integrity
  // ==========================================================================
  // A shadow of list membership and length, kept from the edits alone.
  reg     member[0:NUM_LISTS*NUM_SUBSCRIBERS-1];
  integer length[0:NUM_LISTS*NUM_GROUPS-1];
  integer l;
  integer idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_LISTS * NUM_SUBSCRIBERS; i = i + 1) member[i] = 1'b0;
      for (i = 0; i < NUM_LISTS * NUM_GROUPS; i = i + 1) length[i] = 0;
    end else if (phase) begin
      if (edit_valid && edit_ne && edit_remove) begin
        idx = edit_list * NUM_SUBSCRIBERS + edit_node;
        assert (member[idx])
        else $error("removal of subscriber %0d that is not in list %0d", edit_node, edit_list);
        member[idx] = 1'b0;
        length[edit_list*NUM_GROUPS+edit_group] = length[edit_list*NUM_GROUPS+edit_group] - 1;
      end
      if (edit_valid && edit_ne && unlink_valid) begin
        idx = move_list * NUM_SUBSCRIBERS + edit_node;
        assert (edit_remove && edit_list != 2'd0 && member[idx])
        else $error("unlink of subscriber %0d that is not in list %0d", edit_node, move_list);
        member[idx] = 1'b0;
        length[move_list*NUM_GROUPS+edit_group] = length[move_list*NUM_GROUPS+edit_group] - 1;
      end
      if (edit_ne && move_valid && move_list != edit_list) begin
        idx = move_list * NUM_SUBSCRIBERS + edit_node;
        assert (!member[idx])
        else $error("subscriber %0d moved into list %0d twice", edit_node, move_list);
        member[idx] = 1'b1;
        length[move_list*NUM_GROUPS+edit_group] = length[move_list*NUM_GROUPS+edit_group] + 1;
      end
    end else begin
      for (l = 0; l < NUM_LISTS; l = l + 1) begin
        if (app_valid[l]) begin
          idx = l * NUM_SUBSCRIBERS + app_node;
          assert (!member[idx])
          else $error("subscriber %0d appended twice to list %0d", app_node, l);
          member[idx] = 1'b1;
          length[l*NUM_GROUPS+app_group] = length[l*NUM_GROUPS+app_group] + 1;
        end
        if (app_second_valid[l]) begin
          idx = l * NUM_SUBSCRIBERS + app_second_node;
          assert (!member[idx])
          else $error("subscriber %0d appended twice to list %0d", app_second_node, l);
          member[idx] = 1'b1;
          length[l*NUM_GROUPS+app_second_group] = length[l*NUM_GROUPS+app_second_group] + 1;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (i = 0; i < NUM_GROUPS; i = i + 1) begin
        assert (ne_prio[i] == (length[i] > 0) &&
                ne_commit[i] == (length[NUM_GROUPS+i] > 0) &&
                ne_excess[i] == (length[2*NUM_GROUPS+i] > 0))
        else $error("list state of group %0d disagrees with its length", i);
      end
    end
  end

endmodule

bind etm_sch etm_sch_chk u_sch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .phase        (phase),
    .sch_dec_valid(sch_dec_valid),
    .sch_dec_data (sch_dec_data),
    .sch_mon_valid(sch_mon_valid),
    .deq_rel_valid(deq_rel_valid),
    .deq_rel_data (deq_rel_data),
    .tok_sch_valid(tok_sch_valid),
    .tok_sch_cfg  (tok_sch_cfg),
    .tok_sch_tag  (tok_sch_tag),
    .pick_moved   (pick_moved),
    .pick_debit   (pick_debit),
    .sub_margin   (u_sub.u_pick.s_margin),
    .queue_margin (u_sub.u_pick.q_margin_chosen),
    .group_pick   (u_port.pick_now),
    .group_pick_group(u_port.check_group),
    .edit_valid   (edit_valid),
    .edit_remove  (edit_remove),
    .edit_group   (sel_group),
    .edit_list    (s1_list),
    .edit_node    (u_sub.head_q),
    .edit_ne      (s1_ne),
    .move_valid   (move_valid),
    .move_list    (move_list),
    .unlink_valid (unlink_valid),
    .app_valid    (app_valid),
    .app_group    (aux_scfg[17:9]),
    .app_node     (aux_sub),
    .app_second_valid(app_second_valid),
    .app_second_group(second_group),
    .app_second_node (app_second_sub),
    .ne_prio      (ne_prio),
    .ne_commit    (ne_commit),
    .ne_excess    (ne_excess),
    .notice_acts  (u_act.act_count_cache),
    .late_pending    (u_port.late_q),
    .late_group      (u_port.late_q_group),
    .late_moved      (u_port.late_q_moved),
    .late_debit      (u_port.late_q_debit),
    .rel_apply       (u_port.rel_now),
    .rel_group       (u_port.rel_group),
    .rel_peak        (u_port.rel_hr_peak),
    .rel_debit       (u_port.rel_q_debit),
    .wake_apply      (u_port.wake_peak),
    .wake_group      (u_port.wake_q_node),
    .wake_peak       ((u_port.wake_clamp && u_port.wake_q_limit &&
                       $signed(u_port.wake_q_hr) > $signed(u_port.wake_q_bound)) ?
                      u_port.wake_q_bound : u_port.wake_q_hr),
    .cfg_apply       (u_port.cfg_now),
    .cfg_group       (u_port.cfg_q_group),
    .cfg_peak        (u_port.cfg_q_peak),
    .clamp_start     (u_clamp.start),
    .clamp_pending   (u_clamp.pend_valid),
    .clamp_take      (u_port.clamp_take),
    .clamp_limit     (u_port.clamp_limit),
    .clamp_bound     (u_port.clamp_bound),
    .cfg_arrive      (u_flight.cfg_in),
    .cfg_waiting     (u_flight.cfg_held),
    .cfg_taken       (u_flight.cfg_take),
    .cfg_paths       ({(cfg_queue && whl_q_wake_valid) || (cfg_sub && whl_s_wake_valid) ||
                           (cfg_group && whl_g_wake_valid),
                       u_port.cfg_now && u_port.cfg_q_same,
                       u_flight.cfg_held && u_flight.tok_pop && u_flight.cfg_ahead != 0,
                       u_port.cfg_on_late,
                       u_port.cfg2_q && !u_port.phase && !u_port.cfg_now,
                       u_flight.cfg_take && (u_flight.tok_pop || u_flight.tok_direct),
                       u_flight.cfg_take}),
    .margin_neg_all  (u_port.margin_neg),
    .room_all        (u_port.room),
    .group_count_all (u_port.group_count),
    .group_clearing  (u_port.clearing),
    .group_forward   ({!u_port.phase && u_port.u_owed.raise_passed,
                       u_port.rel_on_late,
                       u_port.phase && u_port.late_valid && u_port.u_ram.rel_w_q &&
                           u_port.u_ram.rel_w_group == u_port.late_group,
                       u_port.pick_now && !u_port.use_alt && u_port.cand_repeat})
);

// ============================================================================
// Write buffer of a scheduler RAM
// ============================================================================
module etm_sch_ram_buf_chk #(
    parameter integer ADDR_W = 10
) (
    input wire              clk,
    input wire              rst_n,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              buf_wr_en,
    input wire [ADDR_W-1:0] buf_wr_addr,
    input wire              buf_valid
);

  // The buffer holds one write, and a write enters it only when it is empty.
  a_buf_room : assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_en |-> !buf_valid)
    else $error("write entered an occupied buffer");

  // The port and the buffer never take one word in one cycle, so the order
  // of the two never decides a read.
  a_buf_word : assert property (@(posedge clk) disable iff (!rst_n)
      (buf_wr_en && wr_en) |-> (buf_wr_addr != wr_addr))
    else $error("port write and buffered write of word %0d in one cycle", wr_addr);

endmodule

bind etm_sch_ram_buf etm_sch_ram_buf_chk #(
    .ADDR_W($clog2(DEPTH))
) u_buf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .buf_wr_en  (buf_wr_en),
    .buf_wr_addr(buf_wr_addr),
    .buf_valid  (buf_valid)
);

// ============================================================================
// Wake-up room of the activation queues
// ============================================================================
module etm_sch_act_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       phase,
    input wire       init_active,
    input wire [1:0] tok_wait,
    input wire [7:0] wq_count,
    input wire [7:0] ws_count,
    input wire       wake_room
);

  // The room flag is registered a cycle ahead. In every phase 0 cycle it
  // must equal the mark rule taken on the queues as the cycle starts, with
  // the pushes and pops decided in the cycle before counted.
  reg [1:0] tok_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_wait_q <= 2'b00;
    end else begin
      tok_wait_q <= tok_wait;
    end
  end

  wire room_rule = (wq_count < (tok_wait_q[0] ? 8'd27 : 8'd28)) &&
                   (ws_count < (tok_wait_q[1] ? 8'd27 : 8'd28)) && !init_active;

  a_wake_room : assert property (@(posedge clk) disable iff (!rst_n)
      wake_room == (!phase && room_rule))
    else $error("wake-up room %0b against queue counts %0d and %0d", wake_room, wq_count,
                ws_count);

endmodule

bind etm_sch_act etm_sch_act_chk u_act_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (phase),
    .init_active(init_active),
    .tok_wait   (tok_wait),
    .wq_count   (act_count[4]),
    .ws_count   (act_count[5]),
    .wake_room  (wake_room)
);
