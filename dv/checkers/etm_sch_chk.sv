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
    input wire [6:0]                    tok_sch_tag,
    input wire                          pick_moved,
    input wire [14:0]                   pick_debit,
    input wire signed [27:0]            sub_margin,
    input wire signed [27:0]            queue_margin,
    input wire                          group_pick,
    input wire signed [27:0]            group_margin,
    input wire                          edit_valid,
    input wire                          edit_remove,
    input wire [8:0]                    edit_group,
    input wire [1:0]                    edit_list,
    input wire [13:0]                   edit_node,
    input wire                          edit_ne,
    input wire                          move_valid,
    input wire [1:0]                    move_list,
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
    input wire signed [27:0]            group_margin_all[0:511],
    input wire signed [25:0]            group_peak_all[0:511],
    input wire [7:0]                    group_count_all[0:511],
    input wire                          late_pending,
    input wire [8:0]                    late_group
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

  a_group_headroom : assert property (@(posedge clk) disable iff (!rst_n)
      group_pick |-> !group_margin[27])
    else $error("pick of a group beyond its headroom");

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
      if (tok_sch_valid) begin
        assert (tag_busy[tok_sch_tag])
        else $error("tag %0d retired while not in flight", tok_sch_tag);
        tag_busy[tok_sch_tag] <= 1'b0;
      end
      if (sch_dec_valid) begin
        assert (!tag_busy[sch_dec_data[DEC_TAG_LSB+:TAG_W]] ||
                (tok_sch_valid && tok_sch_tag == sch_dec_data[DEC_TAG_LSB+:TAG_W]))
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
  // A group's margin is its peak headroom less what it holds for decisions
  // in flight, so with none in flight the two are equal. A peak wake-up
  // relies on this.
  integer gm;

  always @(negedge clk) begin
    if (rst_n) begin
      for (gm = 0; gm < NUM_GROUPS; gm = gm + 1) begin
        if (group_count_all[gm] == 0 && !(late_pending && late_group == gm)) begin
          assert (group_margin_all[gm] == $signed({{2{group_peak_all[gm][25]}}, group_peak_all[gm]}))
          else $error("group %0d has nothing in flight and margin %0d against headroom %0d", gm,
                      group_margin_all[gm], $signed(group_peak_all[gm]));
        end
      end
    end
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
    .tok_sch_tag  (tok_sch_tag),
    .pick_moved   (pick_moved),
    .pick_debit   (pick_debit),
    .sub_margin   (u_sub.u_pick.s_margin),
    .queue_margin (u_sub.u_pick.q_margin_chosen),
    .group_pick   (u_port.pick_now),
    .group_margin (u_port.use_alt ? u_port.alt_margin : u_port.cand_margin),
    .edit_valid   (edit_valid),
    .edit_remove  (edit_remove),
    .edit_group   (sel_group),
    .edit_list    (s1_list),
    .edit_node    (u_sub.head_q),
    .edit_ne      (s1_ne),
    .move_valid   (move_valid),
    .move_list    (move_list),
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
    .group_margin_all(u_port.group_margin),
    .group_peak_all  (u_port.group_peak),
    .group_count_all (u_port.group_count),
    .late_pending    (u_port.late_q),
    .late_group      (u_port.late_q_group)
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
