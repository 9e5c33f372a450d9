// ============================================================================
// etm_top_cov.sv : cover properties of the test plan, bound to etm_top
// ============================================================================
// Bound in every top-level test. Each property counts its hits, and a final
// block prints them as 'COVER <name> <hits>' for make coverage to sum over
// the logs. Nothing here checks or changes the design.

module etm_top_cov (
    input wire        clk,
    input wire        rst_n,
    input wire        core_rst_n,
    // Enqueue, dequeue and free-return streams
    input wire        enq_valid,
    input wire        enq_ready,
    input wire [1:0]  enq_color,
    input wire        deq_valid,
    input wire        deq_ready,
    input wire        deq_err,
    input wire [3:0]  pause,
    input wire        free_valid,
    input wire        free_ready,
    // Configuration port
    input wire        awvalid,
    input wire        awready,
    input wire        wvalid,
    input wire        wready,
    input wire        bvalid,
    input wire        bready,
    input wire [1:0]  bresp,
    input wire        arvalid,
    input wire        arready,
    input wire        rvalid,
    input wire        rready,
    input wire [1:0]  rresp,
    input wire        irq,
    input wire        mode_100g,
    // Admission
    input wire        drop_valid,
    input wire [3:0]  drop_reason,
    input wire [1:0]  drop_color,
    input wire        used_full,
    input wire        stored,
    input wire        qtb_hold,
    // Descriptor store and refill chains
    input wire        refill_req,
    input wire        refill_ans,
    input wire        refill_sent,
    input wire        fetch_err,
    input wire        fatal,
    // Scheduler decisions
    input wire        dec_valid,
    input wire        dec_prio,
    input wire [1:0]  dec_gband,
    input wire [2:0]  dec_cflag,
    input wire [13:0] dec_len,
    input wire        mon_valid,
    input wire        mon_spent,
    input wire [6:0]  mon_tag,
    input wire [8:0]  mon_group,
    input wire [1:0]  mon_gband,
    input wire [1:0]  mon_sband,
    input wire        rel_valid,
    input wire        hr_valid,
    input wire [6:0]  hr_tag,
    input wire [8:0]  wake_group,
    input wire [2:0]  app_first,
    input wire [13:0] app_first_sub,
    input wire [2:0]  app_second,
    input wire [13:0] app_second_sub,
    // Token engine and wheels, one bit per level: queue, subscriber, group
    input wire [2:0]  whl_ins,
    input wire [2:0]  whl_touch,
    input wire [2:0]  whl_eval,
    input wire [2:0]  whl_evres,
    input wire [2:0]  whl_stale,
    input wire [2:0]  whl_notice,
    input wire [2:0]  wake_valid,
    input wire [2:0]  wake_ready,
    input wire [2:0]  wake_kind,
    // Tables
    input wire        tbl_sch,
    input wire        tbl_tok,
    input wire        tbl_adm,
    input wire        tbl_write,
    input wire [3:0]  tbl_id,
    input wire        sch_busy,
    input wire        sch_done,
    input wire [15:0] tbl_index,
    input wire [8:0]  tbl_sub_group,
    input wire        tbl_sts,
    input wire        tbl_clear,
    input wire        seq_done,
    input wire        seq_commit,
    input wire        closed_valid,
    // List storage forwarding paths
    input wire        list_repeat,
    input wire        list_repeat_edit,
    input wire        list_head_appends,
    input wire        list_successor,
    input wire        list_two_appends,
    input wire        list_two_groups,
    input wire        list_second_bank
);

  // Long dequeue stall and the cycles since reset
  reg [7:0]  stall_cycles;
  reg [3:0]  since_reset;
  reg        core_rst_q;
  reg        stored_q;
  always @(posedge clk) begin
    stall_cycles <= (deq_valid && !deq_ready) ? (stall_cycles == 8'hff ? 8'hff : stall_cycles + 8'd1) : 8'd0;
    since_reset  <= !core_rst_n ? 4'd0 : (since_reset == 4'hf ? 4'hf : since_reset + 4'd1);
    core_rst_q   <= core_rst_n;
    stored_q     <= stored;
  end

  // ==========================================================================
  // Group state paths
  // ==========================================================================
  // Records come in phase 0 cycles, so the slot phase is taken from them.
  reg        phase_known;
  reg        next_phase0;
  wire       phase0 = mon_valid || (phase_known && next_phase0);
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      phase_known <= 1'b0;
      next_phase0 <= 1'b0;
    end else begin
      phase_known <= phase_known || mon_valid;
      next_phase0 <= !phase0;
    end
  end

  // Group of every tag in flight, and of every subscriber as last written
  reg [8:0]  tag_group[0:127];
  reg [8:0]  sub_group[0:16383];
  always @(posedge clk) begin
    if (mon_valid && !mon_spent) tag_group[mon_tag] <= mon_group;
    if (sch_done && tbl_write && !sch_busy && tbl_id == 4'd1) sub_group[tbl_index[13:0]] <= tbl_sub_group;
  end

  // Headroom returns are taken one a slot, in the first phase 0 cycle from
  // their valid in which no older one waits, and applied two cycles later
  reg [8:0]  hr_fifo[0:7];
  reg [2:0]  hr_head;
  reg [3:0]  hr_count;
  reg        hr_taken_q;
  reg [8:0]  hr_taken_group_q;
  reg        hr_apply;
  reg [8:0]  hr_apply_group;
  wire [8:0] hr_group   = tag_group[hr_tag];
  wire       hr_take    = phase0 && (hr_count != 4'd0 || hr_valid);
  wire [8:0] take_group = hr_count != 4'd0 ? hr_fifo[hr_head] : hr_group;
  wire       hr_push    = hr_valid && !(hr_take && hr_count == 4'd0);
  wire       hr_pop     = hr_take && hr_count != 4'd0;
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hr_head    <= 3'd0;
      hr_count   <= 4'd0;
      hr_taken_q <= 1'b0;
      hr_apply   <= 1'b0;
    end else begin
      if (hr_push) hr_fifo[hr_head + hr_count[2:0]] <= hr_group;
      if (hr_pop) hr_head <= hr_head + 3'd1;
      hr_count         <= hr_count + {3'd0, hr_push} - {3'd0, hr_pop};
      hr_taken_q       <= hr_take;
      hr_taken_group_q <= take_group;
      hr_apply         <= hr_taken_q;
      hr_apply_group   <= hr_taken_group_q;
    end
  end

  // A record of a pick, against an empty list (no subscriber)
  wire       rec_pick = mon_valid && !(mon_spent && mon_sband == 2'd0);

  wire       wake_group_hs   = wake_valid[2] && wake_ready[2];
  wire [8:0] app_first_group  = sub_group[app_first_sub];
  wire [8:0] app_second_group = sub_group[app_second_sub];
  wire       appends_one_group = app_first != 3'd0 && app_second != 3'd0 && app_first_sub != app_second_sub &&
                                 app_first_group == app_second_group;

  // The last four cycles of records, applied returns, group wake-ups and appends
  reg [4:1]  pick_d;
  reg [4:1]  apply_d;
  reg [4:1]  wake_d;
  reg [4:1]  app_first_d;
  reg [4:1]  app_second_d;
  reg [8:0]  rec_group_d[1:4];
  reg [8:0]  apply_group_d[1:4];
  reg [8:0]  wake_group_d[1:4];
  reg [8:0]  app_first_group_d[1:4];
  reg [8:0]  app_second_group_d[1:4];
  always @(posedge clk) begin
    pick_d        <= {pick_d[3:1], rec_pick};
    apply_d       <= {apply_d[3:1], hr_apply};
    wake_d        <= {wake_d[3:1], wake_group_hs};
    app_first_d   <= {app_first_d[3:1], app_first != 3'd0};
    app_second_d  <= {app_second_d[3:1], app_second != 3'd0};
    rec_group_d[1]        <= mon_group;
    apply_group_d[1]      <= hr_apply_group;
    wake_group_d[1]       <= wake_group;
    app_first_group_d[1]  <= app_first_group;
    app_second_group_d[1] <= app_second_group;
    for (int k = 2; k <= 4; k++) begin
      rec_group_d[k]        <= rec_group_d[k-1];
      apply_group_d[k]      <= apply_group_d[k-1];
      wake_group_d[k]       <= wake_group_d[k-1];
      app_first_group_d[k]  <= app_first_group_d[k-1];
      app_second_group_d[k] <= app_second_group_d[k-1];
    end
  end

  wire enq_hs  = enq_valid && enq_ready;
  wire deq_hs  = deq_valid && deq_ready;
  wire tbl_any = tbl_sch || tbl_tok || tbl_adm || tbl_sts;

`define ETM_COVER(name, expr) \
  int unsigned name``_hits = 0; \
  name: cover property (@(posedge clk) disable iff (!core_rst_n) (expr)) name``_hits++; \
  final $display("COVER %s %0d", `"name`", name``_hits);

  // adm: every drop reason, each color, the priority reserve
  `ETM_COVER(adm_drop_r01_invalid_queue,  drop_valid && drop_reason == 4'd1)
  `ETM_COVER(adm_drop_r02_zero_length,    drop_valid && drop_reason == 4'd2)
  `ETM_COVER(adm_drop_r03_oversize,       drop_valid && drop_reason == 4'd3)
  `ETM_COVER(adm_drop_r04_color,          drop_valid && drop_reason == 4'd4)
  `ETM_COVER(adm_drop_r05_queue_disabled, drop_valid && drop_reason == 4'd5)
  `ETM_COVER(adm_drop_r06_queue_static,   drop_valid && drop_reason == 4'd6)
  `ETM_COVER(adm_drop_r07_queue_dynamic,  drop_valid && drop_reason == 4'd7)
  `ETM_COVER(adm_drop_r08_sub_static,     drop_valid && drop_reason == 4'd8)
  `ETM_COVER(adm_drop_r09_pool,           drop_valid && drop_reason == 4'd9)
  `ETM_COVER(adm_drop_r10_no_descriptor,  drop_valid && drop_reason == 4'd10)
  `ETM_COVER(adm_drop_r11_closed,         drop_valid && drop_reason == 4'd11)
  `ETM_COVER(adm_enq_green,               enq_hs && enq_color == 2'd0)
  `ETM_COVER(adm_enq_yellow,              enq_hs && enq_color == 2'd1)
  `ETM_COVER(adm_enq_red,                 enq_hs && enq_color == 2'd2)
  `ETM_COVER(adm_drop_red,                drop_valid && drop_color == 2'd2)
  // qd: enqueue and dequeue in one cycle, free-list exhaustion, refill chains
  `ETM_COVER(qd_enq_deq_same_cycle,       enq_hs && deq_hs)
  `ETM_COVER(qd_pool_full,                used_full)
  `ETM_COVER(qd_enq_held_by_table,        enq_valid && qtb_hold)
  `ETM_COVER(qd_refill_req_and_answer,    refill_req && refill_ans)
  // The next two are not reachable. The store issues at most one refill read
  // per slot, and a read's sent notice and answer follow it by one and two
  // cycles.
  `ETM_COVER(qd_refill_sent_and_answer,   refill_sent && refill_ans)
  `ETM_COVER(qd_refill_back_to_back,      refill_ans ##1 refill_ans)
  // deq: backpressure, long stall, pause per port, port modes, priority
  `ETM_COVER(deq_free_backpressure,       free_valid && !free_ready)
  `ETM_COVER(deq_tready_low,              deq_valid && !deq_ready)
  `ETM_COVER(deq_long_stall_64,           stall_cycles == 8'd64)
  `ETM_COVER(deq_pause_port0,             pause[0] && deq_hs)
  `ETM_COVER(deq_pause_port1,             pause[1] && deq_hs)
  `ETM_COVER(deq_pause_port2,             pause[2] && deq_hs)
  `ETM_COVER(deq_pause_port3,             pause[3] && deq_hs)
  `ETM_COVER(deq_mode_4x25g,              !mode_100g && deq_hs)
  `ETM_COVER(deq_mode_1x100g,             mode_100g && deq_hs)
  `ETM_COVER(deq_prio_decision,           dec_valid && dec_prio)
  // sch: bands, committed service, jumbo frames, spent records, table guard
  `ETM_COVER(sch_band_prio,               dec_valid && dec_gband == 2'd1)
  `ETM_COVER(sch_band_committed,          dec_valid && dec_gband == 2'd2)
  `ETM_COVER(sch_band_excess,             dec_valid && dec_gband == 2'd3)
  `ETM_COVER(sch_committed_queue,         dec_valid && dec_cflag[0])
  `ETM_COVER(sch_committed_group,         dec_valid && dec_cflag[2])
  `ETM_COVER(sch_jumbo_decision,          dec_valid && dec_len > 14'd9000)
  `ETM_COVER(sch_spent_record,            mon_valid && mon_spent)
  // Decisions leave in one phase of the two-cycle slot, so decisions of
  // consecutive slots are two cycles apart
  `ETM_COVER(sch_decision_consecutive,    dec_valid ##2 dec_valid)
  `ETM_COVER(sch_table_busy_node,         tbl_sch && sch_busy)
  `ETM_COVER(sch_table_under_traffic,     tbl_sch && tbl_write && dec_valid)
  // sch list storage: each forwarding path of the heads and tails
  `ETM_COVER(sch_list_repeat_group,       list_repeat)
  `ETM_COVER(sch_list_repeat_edit,        list_repeat_edit)
  `ETM_COVER(sch_list_head_read_appends,  list_head_appends)
  `ETM_COVER(sch_list_successor,          list_successor)
  `ETM_COVER(sch_list_two_appends,        list_two_appends)
  `ETM_COVER(sch_list_two_groups,         list_two_groups)
  `ETM_COVER(sch_list_second_bank,        list_second_bank)
  // sch: group state paths. A pick reported in t has its group check in
  // t - 3, and a return applied in t - 2 was read in that check's cycle.
  `ETM_COVER(sch_fwd_release_pick,        rec_pick && apply_d[2] && apply_group_d[2] == mon_group)
  `ETM_COVER(sch_fwd_release_outcome,     rec_pick && hr_apply && hr_apply_group == mon_group)
  `ETM_COVER(sch_fwd_back_to_back_release, rec_pick && pick_d[2] && rec_group_d[2] == mon_group &&
                                          apply_d[4] && apply_group_d[4] == mon_group)
  `ETM_COVER(sch_fwd_wake_release_peak,   wake_group_hs && !wake_kind[2] && hr_apply &&
                                          hr_apply_group == wake_group)
  `ETM_COVER(sch_fwd_wake_release_committed, wake_group_hs && wake_kind[2] && hr_apply &&
                                          hr_apply_group == wake_group)
  `ETM_COVER(sch_fwd_appends_same_list,   appends_one_group && (app_first & app_second) != 3'd0)
  `ETM_COVER(sch_fwd_appends_other_list,  appends_one_group && app_first != app_second)
  `ETM_COVER(sch_fwd_back_to_back,        rec_pick && pick_d[2] && rec_group_d[2] == mon_group)
  `ETM_COVER(sch_fwd_late_to_release,     dec_valid && hr_apply && hr_apply_group == mon_group)
  `ETM_COVER(sch_fwd_release_after_release, hr_apply && apply_d[2] && apply_group_d[2] == hr_apply_group)
  `ETM_COVER(sch_fwd_wake_before_release, hr_apply && wake_d[2] && wake_group_d[2] == hr_apply_group)
  `ETM_COVER(sch_fwd_wake_after_release,  wake_group_hs && apply_d[2] && apply_group_d[2] == wake_group)
  `ETM_COVER(sch_fwd_head_read_appends,   rec_pick && ((app_first_d[2] && app_first_group_d[2] == mon_group) ||
                                          (app_second_d[2] && app_second_group_d[2] == mon_group)))
  // tok and whl: wake-ups per level and kind, stale results, backpressure
  `ETM_COVER(whl_wake_queue,              wake_valid[0] && wake_ready[0])
  `ETM_COVER(whl_wake_sub,                wake_valid[1] && wake_ready[1])
  `ETM_COVER(whl_wake_group,              wake_valid[2] && wake_ready[2])
  `ETM_COVER(whl_wake_committed,          |(wake_valid & wake_ready & wake_kind))
  `ETM_COVER(whl_wake_backpressure,       |(wake_valid & ~wake_ready))
  `ETM_COVER(whl_stale_result,            |(whl_evres & whl_stale))
  `ETM_COVER(whl_two_levels_insert,       whl_ins[0] && whl_ins[1])
  `ETM_COVER(whl_insert_consecutive,      whl_ins[1] ##1 whl_ins[1])
  `ETM_COVER(whl_touch_cancel,            |whl_touch)
  `ETM_COVER(whl_notice_any,              |whl_notice)
  `ETM_COVER(tok_release_and_eval,        rel_valid && |whl_eval)
  `ETM_COVER(tok_release_then_eval,       rel_valid ##1 |whl_eval)
  `ETM_COVER(tok_table_write,             tbl_tok && tbl_write)
  `ETM_COVER(tok_rate_write_and_release,  tbl_tok && tbl_write && rel_valid)
  // sts: counter reads and read-and-clear beside a release or a drop
  `ETM_COVER(sts_read,                    tbl_sts && !tbl_clear)
  `ETM_COVER(sts_clear,                   tbl_sts && tbl_clear)
  `ETM_COVER(sts_clear_and_release,       tbl_sts && tbl_clear && rel_valid)
  `ETM_COVER(sts_clear_and_drop,          tbl_sts && tbl_clear && drop_valid)
  // cfg: AXI4-Lite timing and error responses, shadow commits, closed nodes
  `ETM_COVER(cfg_aw_before_w,             awvalid && awready && !wvalid)
  `ETM_COVER(cfg_w_before_aw,             wvalid && wready && !awvalid)
  `ETM_COVER(cfg_b_stalled,               bvalid && !bready)
  `ETM_COVER(cfg_r_stalled,               rvalid && !rready)
  `ETM_COVER(cfg_write_error,             bvalid && bready && bresp != 2'd0)
  `ETM_COVER(cfg_read_error,              rvalid && rready && rresp != 2'd0)
  // Shadow tables never leave the configuration unit, so their commands are
  // seen at its sequencer and not on the unit table valids
  `ETM_COVER(cfg_shadow_table,            seq_done && !seq_commit && tbl_id >= 4'd10 && tbl_id <= 4'd12)
  `ETM_COVER(cfg_closed_node,             closed_valid)
  `ETM_COVER(cfg_irq,                     irq)
  // rst: access right after reset, reset in mid-traffic
  `ETM_COVER(rst_access_first_cycles,     since_reset < 4'd4 && (awvalid || arvalid))
  `ETM_COVER(rst_enq_first_cycles,        since_reset < 4'd4 && enq_valid)
  // ecc: data error flagged at release, fatal stop
  `ETM_COVER(ecc_fetch_data_error,        fetch_err)
  `ETM_COVER(ecc_deq_error_flag,          deq_hs && deq_err)
  `ETM_COVER(ecc_fatal,                   fatal)

`undef ETM_COVER

  // A reset taken while descriptors are stored: sampled without the disable.
  // The reset clears the occupancy asynchronously, so it is taken from the
  // cycle before.
  int unsigned rst_mid_traffic_hits = 0;
  rst_mid_traffic: cover property (@(posedge clk) !core_rst_n && core_rst_q && stored_q && (enq_valid || deq_valid))
    rst_mid_traffic_hits++;
  final $display("COVER %s %0d", "rst_mid_traffic", rst_mid_traffic_hits);

endmodule

bind etm_top etm_top_cov u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .core_rst_n  (rst_core_n),
    .enq_valid   (s_axis_enq_tvalid),
    .enq_ready   (s_axis_enq_tready),
    .enq_color   (s_axis_enq_tdata[63:62]),
    .deq_valid   (m_axis_deq_tvalid),
    .deq_ready   (m_axis_deq_tready),
    .deq_err     (m_axis_deq_tuser[0]),
    .pause       (port_pause),
    .free_valid  (m_axis_free_tvalid),
    .free_ready  (m_axis_free_tready),
    .awvalid     (s_axil_awvalid),
    .awready     (s_axil_awready),
    .wvalid      (s_axil_wvalid),
    .wready      (s_axil_wready),
    .bvalid      (s_axil_bvalid),
    .bready      (s_axil_bready),
    .bresp       (s_axil_bresp),
    .arvalid     (s_axil_arvalid),
    .arready     (s_axil_arready),
    .rvalid      (s_axil_rvalid),
    .rready      (s_axil_rready),
    .rresp       (s_axil_rresp),
    .irq         (irq),
    .mode_100g   (cfg_mode_100g),
    .drop_valid  (adm_evt_valid),
    .drop_reason (adm_evt_data[19:16]),
    .drop_color  (adm_evt_data[21:20]),
    .used_full   (adm_used_count >= cfg_pool_size),
    .stored      (adm_used_count != 0),
    .qtb_hold    (qtb_adm_hold),
    .refill_req  (sch_dsc_refill_valid),
    .refill_ans  (dsc_sch_refill_valid),
    .refill_sent (dsc_sch_refill_sent),
    .fetch_err   (dsc_qtb_fetch_err),
    .fatal       (fatal),
    .dec_valid   (sch_dec_valid),
    .dec_prio    (sch_dec_data[9]),
    .dec_gband   (sch_dec_data[82:81]),
    .dec_cflag   (sch_dec_data[80:78]),
    .dec_len     (sch_dec_data[62:49]),
    .mon_valid   (sch_mon_valid),
    .mon_spent   (sch_mon_spent),
    .mon_tag     (sch_mon_data[6:0]),
    .mon_group   (sch_mon_data[18:10]),
    .mon_gband   (sch_mon_data[82:81]),
    .mon_sband   (sch_mon_data[84:83]),
    .rel_valid   (deq_rel_valid),
    .hr_valid    (tok_sch_valid && !tok_sch_cfg),
    .hr_tag      (tok_sch_tag),
    .wake_group  (whl_sch_wake_node[2][8:0]),
    .app_first   (u_sch.app_valid),
    .app_first_sub(u_sch.aux_sub),
    .app_second  (u_sch.app_second_valid),
    .app_second_sub(u_sch.app_second_sub),
    .whl_ins     ({|tok_whl_ins_valid[2], |tok_whl_ins_valid[1], |tok_whl_ins_valid[0]}),
    .whl_touch   ({tok_whl_touch_valid[2], tok_whl_touch_valid[1], tok_whl_touch_valid[0]}),
    .whl_eval    ({whl_tok_eval_valid[2], whl_tok_eval_valid[1], whl_tok_eval_valid[0]}),
    .whl_evres   ({tok_whl_evres_valid[2], tok_whl_evres_valid[1], tok_whl_evres_valid[0]}),
    .whl_stale   ({tok_whl_evres_stale[2], tok_whl_evres_stale[1], tok_whl_evres_stale[0]}),
    .whl_notice  ({tok_whl_notice_valid[2], tok_whl_notice_valid[1], tok_whl_notice_valid[0]}),
    .wake_valid  ({whl_sch_wake_valid[2], whl_sch_wake_valid[1], whl_sch_wake_valid[0]}),
    .wake_ready  ({sch_whl_wake_ready[2], sch_whl_wake_ready[1], sch_whl_wake_ready[0]}),
    .wake_kind   ({whl_sch_wake_kind[2], whl_sch_wake_kind[1], whl_sch_wake_kind[0]}),
    .tbl_sch     (cfg_tbl_sch_valid),
    .tbl_tok     (cfg_tbl_tok_valid),
    .tbl_adm     (cfg_tbl_adm_valid),
    .tbl_write   (cfg_tbl_write),
    .tbl_id      (cfg_tbl_id[3:0]),
    .sch_busy    (sch_tbl_busy),
    .sch_done    (sch_tbl_done),
    .tbl_index   (cfg_tbl_index),
    .tbl_sub_group(cfg_tbl_wdata[8:0]),
    .tbl_sts     (cfg_tbl_sts_valid),
    .tbl_clear   (cfg_tbl_clear),
    .seq_done    (u_cfg.seq_done),
    .seq_commit  (u_cfg.seq_commit),
    .closed_valid(|cfg_closed_valid),
    .list_repeat (!u_sch.phase && u_sch.sel_valid && !u_sch.u_list.cand_alt &&
                  u_sch.u_list.cand_held),
    .list_repeat_edit(!u_sch.phase && u_sch.sel_valid && !u_sch.u_list.cand_alt &&
                      u_sch.u_list.cand_held &&
                      ((u_sch.u_list.cand_take_link | u_sch.u_list.cand_take_move) != 3'b000)),
    .list_head_appends(!u_sch.phase && u_sch.sel_valid && u_sch.head_ne &&
                       (u_sch.u_list.pick_join || u_sch.u_list.pick_join_second)),
    .list_successor(u_sch.phase && u_sch.u_list.successor_joined_q && u_sch.u_list.edit_now),
    .list_two_appends(!u_sch.phase && ((u_sch.app_valid & u_sch.app_second_valid) != 3'b000) &&
                      u_sch.u_list.app_same_group),
    .list_two_groups(!u_sch.phase && ((u_sch.app_valid & u_sch.app_second_valid) != 3'b000) &&
                     !u_sch.u_list.app_same_group),
    .list_second_bank(!u_sch.phase && u_sch.sel_valid &&
                      (u_sch.u_list.cand_alt || !u_sch.u_list.cand_held) &&
                      (({u_sch.u_list.g_bank[2].u_bank.head_sel_q, u_sch.u_list.g_bank[1].u_bank.head_sel_q,
                         u_sch.u_list.g_bank[0].u_bank.head_sel_q} & u_sch.u_list.cand_ne) != 3'b000))
);
