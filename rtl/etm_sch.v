// ============================================================================
// etm_sch.v : hierarchical scheduler
// ============================================================================

module etm_sch (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   init_done,
    input  wire                   cfg_enable,
    input  wire                   cfg_mode_100g,
    input  wire [4*8-1:0]         cfg_port_overhead,
    input  wire [4*16-1:0]        cfg_port_quantum,

    // Table access
    input  wire                   cfg_tbl_valid,
    input  wire                   cfg_tbl_write,
    input  wire [3:0]             cfg_tbl_id,
    input  wire [15:0]            cfg_tbl_index,
    input  wire [127:0]           cfg_tbl_wdata,
    output wire                   sch_tbl_done,
    output wire                   sch_tbl_busy,
    output wire [127:0]           sch_tbl_rdata,

    // Length notices
    input  wire                   qtb_sch_len_valid,
    input  wire [15:0]            qtb_sch_len_queue,
    input  wire [15:0]            qtb_sch_len_desc,
    input  wire [13:0]            qtb_sch_len_len,

    // Cache refill
    output wire                   sch_dsc_refill_valid,
    output wire [2:0]             sch_dsc_refill_chain,
    output wire                   sch_dsc_refill_start,
    output wire [15:0]            sch_dsc_refill_queue,
    output wire [15:0]            sch_dsc_refill_desc,
    output wire [3:0]             sch_dsc_refill_count,
    output wire                   sch_dsc_refill_hold,
    input  wire                   dsc_sch_refill_sent,
    input  wire [2:0]             dsc_sch_refill_sent_chain,
    input  wire                   dsc_sch_refill_valid,
    input  wire [15:0]            dsc_sch_refill_queue,
    input  wire [15:0]            dsc_sch_refill_next,
    input  wire [13:0]            dsc_sch_refill_len,

    // Decisions and monitor
    output wire                   sch_dec_valid,
    output wire [86:0]            sch_dec_data,
    output wire                   sch_mon_valid,
    output wire                   sch_mon_spent,
    output wire [86:0]            sch_mon_data,

    // Release and headroom return
    input  wire                   deq_rel_valid,
    input  wire [137:0]           deq_rel_data,
    input  wire [4*26-1:0]        deq_sch_budget,
    input  wire                   tok_sch_valid,
    input  wire                   tok_sch_cfg,
    input  wire [1:0]             tok_sch_level,
    input  wire [15:0]            tok_sch_node,
    input  wire [6:0]             tok_sch_tag,
    input  wire [6*26-1:0]        tok_sch_hr,

    // Wake-ups
    input  wire                   whl_q_wake_valid,
    output wire                   sch_whl_q_wake_ready,
    input  wire [15:0]            whl_q_wake_node,
    input  wire                   whl_q_wake_kind,
    input  wire [25:0]            whl_q_wake_hr,
    input  wire                   whl_s_wake_valid,
    output wire                   sch_whl_s_wake_ready,
    input  wire [15:0]            whl_s_wake_node,
    input  wire                   whl_s_wake_kind,
    input  wire [25:0]            whl_s_wake_hr,
    input  wire                   whl_g_wake_valid,
    output wire                   sch_whl_g_wake_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Group numbers use the low nine bits of the node field
    input  wire [15:0]            whl_g_wake_node,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   whl_g_wake_kind,
    input  wire [25:0]            whl_g_wake_hr,

    output wire                   sch_init_done,

    // Room for a configuration return's activation, queue (0) and subscriber (1)
    output wire [1:0]             sch_tok_room,
    input  wire [1:0]             tok_sch_wait,

    // Memory protection of the cache-tail words
    output wire                   sch_fatal,
    input  wire [1:0]             sch_ecc_clear,
    output wire [2*52-1:0]        sch_ecc_status
);

`include "etm_params.vh"
`include "etm_defs.vh"

  // ==========================================================================
  // Slot phase and table initialization
  // ==========================================================================
  wire                 phase;
  wire                 init_active;
  wire [13:0]          init_addr;
  wire                 run;

  // ==========================================================================
  // Wires between the levels
  // ==========================================================================
  wire [511:0]  ne_prio;
  wire [511:0]  ne_commit;
  wire [511:0]  ne_excess;
  wire          edit_clear;
  wire          edit_set;
  wire          sel_valid;
  wire [1:0]    sel_port;
  wire          sel_prio;
  wire [8:0]    sel_group;
  wire [1:0]    sel_band;
  wire          sel_cflag;
  wire [8:0]    cand_group;
  wire [8:0]    alt_group;
  wire          check_alt;

  wire          head_ne;
  wire [13:0]   head_sub;
  wire          s1_ne;
  wire [1:0]    s1_list;

  wire          pick_moved;
  wire [14:0]   pick_debit;
  wire [8*15-1:0] pick_class_debit;
  wire [2:0]    pick_class;
  wire [86:0]   pick_dec;
  wire          edit_valid;
  wire          edit_remove;
  wire          move_valid;
  wire [1:0]    move_list;
  wire          unlink_valid;
  wire          chain_full;
  wire          rptr_valid;
  wire [15:0]   rptr_queue;
  wire [HCACHE_PTR_W-1:0] rptr_value;
  wire [8*HCACHE_APPEND_W-1:0]    pick_append;
  wire [8*HCACHE_DEPTH*LEN_W-1:0] pick_len;
  wire [7:0]                      pick_reading;

  wire          cache_act_valid;
  wire [13:0]   cache_act_sub;
  wire          cache_act_class0;
  wire          cache_act_fill;
  wire [33:0]   arr_data;
  wire [33:0]   rel_arr_data;
  wire          rel_rd_valid;
  wire [13:0]   rel_rd_sub;
  wire          ws_rd_valid;
  wire [13:0]   ws_rd_sub;
  wire [2:0]    memb_data;

  wire          rel_act_valid;
  wire [13:0]   rel_act_sub;
  wire          rel_act_prio;
  wire          rel_act_commit;
  wire [33:0]   rel_act_sdep;
  wire          wq_act_valid;
  wire [13:0]   wq_act_sub;
  wire          wq_act_prio;
  wire          ws_act_valid;
  wire [13:0]   ws_act_sub;
  wire          ws_act_prio;
  wire          ws_act_live;
  wire          ws_act_peak;
  wire          ws_act_commit;

  wire [25:0]   aux_scfg;
  wire [25:0]   aux_sph;
  wire          aux_sch_sign;
  wire [29:0]   aux_sflight;
  wire [33:0]   aux_sdep;
  wire [7:0]    aux_qweight;
  wire [1:0]    grp_rd_port;
  wire [7:0]    grp_rd_weight;
  wire          grp_rd_idle;

  wire          scfg_wr_valid;
  wire [25:0]   scfg_wr_data;
  wire          qwt_wr_valid;
  wire          grp_wr_valid;
  wire [2:0]    app_valid;
  wire [2:0]    second_app_word;
  wire          tog_app_wr_en;
  wire [2:0]    tog_app_wr_data;
  wire          tog_stage_wr_en;
  wire [2:0]    tog_stage_wr_data;
  wire          tog_rem_wr_en;
  wire [2:0]    tog_rem_wr_data;
  wire          act_withhold;

  wire [13:0]   act_sub_sel;
  wire [15:0]   aux_queue_sel;
  wire [13:0]   aux_sub;

  // Second activation of the slot
  wire [13:0]   second_sub_sel;
  wire [8:0]    second_group;
  wire          second_prio_en;
  wire [25:0]   second_sph;
  wire          second_sch_sign;
  wire [21:0]   second_sflight;
  wire [33:0]   second_sdep;
  wire [33:0]   second_arr;
  wire [2:0]    app_second_valid;
  wire [13:0]   app_second_sub;

  wire                 copy_ph_wr_en;
  wire                 copy_ch_wr_en;
  wire [SUB_IDX_W-1:0] copy_hr_wr_addr;
  wire [25:0]          copy_ph_wr_data;
  wire                 copy_ch_wr_sign;
  wire                 copy_flight_wr_en;
  wire [SUB_IDX_W-1:0] copy_flight_wr_addr;
  wire [21:0]          copy_flight_wr_sum;
  wire                 copy_dep_wr_en;
  wire [SUB_IDX_W-1:0] copy_dep_wr_addr;
  wire [33:0]          copy_dep_wr_data;
  wire          rel_backlog;
  wire          wake_room;
  wire          act_room_fill;

  wire          pick_go = sel_valid;

  // ==========================================================================
  // In-flight table and tags
  // ==========================================================================
  wire [7:0]        tag_count;
  wire [TAG_W-1:0]  next_tag;
  wire              rel_r1;
  wire [15:0]       rel_r1_queue;
  wire [14:0]       rel_r1_debit;
  wire [4*HR_W-1:0] rel_r1_hr;
  wire [8:0]        rel_r1_group;
  wire              rel_r2;
  wire [8:0]        rel_r2_group;
  wire [2*HR_W-1:0] rel_r2_hr;
  wire              cfg_take;
  wire [15:0]       cfg_node;
  wire [HR_W-1:0]   cfg_peak;
  wire [HR_W-1:0]   cfg_commit;

  // ==========================================================================
  // Pending rate write
  // ==========================================================================
  wire            cfg_access;
  wire            req_group_q;
  wire            req_limit;
  wire [HR_W-1:0] req_bound;
  wire            req_czero;
  wire            pend_valid;
  wire [1:0]      pend_level;
  wire [15:0]     pend_node;
  wire            pend_limit;
  wire [HR_W-1:0] pend_bound;
  wire            pend_czero;
  wire            clamp_valid;
  wire [1:0]      clamp_level;
  // Only the group level reads the first-cycle node
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0]     clamp_node;
  /* verilator lint_on UNUSEDSIGNAL */
  wire            clamp_limit;
  wire [HR_W-1:0] clamp_bound;
  wire            clamp_czero;

  wire guard_accept = cfg_access &&
                      (((cfg_tbl_id == TBL_SUB_CFG) && scfg_wr_valid) || grp_wr_valid);

  etm_sch_clamp u_clamp (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_tbl_valid(cfg_tbl_valid),
      .cfg_tbl_write(cfg_tbl_write),
      .cfg_tbl_id   (cfg_tbl_id),
      .cfg_tbl_index(cfg_tbl_index),
      .cfg_tbl_wdata(cfg_tbl_wdata),
      .guard_accept (guard_accept),
      .cfg_take     (cfg_take),
      .req_group_q  (req_group_q),
      .req_limit    (req_limit),
      .req_bound    (req_bound),
      .req_czero    (req_czero),
      .pend_valid   (pend_valid),
      .pend_level   (pend_level),
      .pend_node    (pend_node),
      .pend_limit   (pend_limit),
      .pend_bound   (pend_bound),
      .pend_czero   (pend_czero),
      .clamp_valid  (clamp_valid),
      .clamp_level  (clamp_level),
      .clamp_node   (clamp_node),
      .clamp_limit  (clamp_limit),
      .clamp_bound  (clamp_bound),
      .clamp_czero  (clamp_czero)
  );

  // The clamp return of a group write rides on the scheduler's own access
  wire clamp_slot = cfg_access && req_group_q;

  // A configuration return takes the wake-up path of its level in its slot
  wire cfg_queue;
  wire cfg_sub;
  wire cfg_group;

  etm_sch_flight u_flight (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .tok_sch_valid(tok_sch_valid),
      .tok_sch_cfg  (tok_sch_cfg),
      .tok_sch_level(tok_sch_level),
      .tok_sch_node (tok_sch_node),
      .tok_sch_tag  (tok_sch_tag),
      .tok_sch_hr   (tok_sch_hr),
      .clamp_valid  (clamp_valid && (clamp_level == LEVEL_GROUP)),
      .clamp_group  (clamp_node[8:0]),
      .clamp_limit  (clamp_limit),
      .clamp_bound  (clamp_bound),
      .clamp_czero  (clamp_czero),
      .cfg_take     (cfg_take),
      .cfg_take_queue(cfg_queue),
      .cfg_take_sub  (cfg_sub),
      .cfg_take_group(cfg_group),
      .cfg_node     (cfg_node),
      .cfg_peak     (cfg_peak),
      .cfg_commit   (cfg_commit),
      .take         (phase && pick_moved),
      .take_group   (sel_group),
      .take_queue   (pick_dec[DEC_QUEUE_LSB+:QUEUE_W]),
      .take_debit   (pick_debit),
      .next_tag     (next_tag),
      .tag_count    (tag_count),
      .rel1_valid   (rel_r1),
      .rel1_queue   (rel_r1_queue),
      .rel1_debit   (rel_r1_debit),
      .rel1_hr      (rel_r1_hr),
      .rel1_group   (rel_r1_group),
      .rel2_valid   (rel_r2),
      .rel2_group   (rel_r2_group),
      .rel2_hr      (rel_r2_hr)
  );

  // ==========================================================================
  // Port level
  // ==========================================================================
  wire [4*8-1:0]  port_overhead_q;
  wire [4*16-1:0] port_quantum_q;
  wire [8:0]      cfg_group_q;
  wire            port_clearing;

  wire       s0_hold   = (tag_count < 8'd3) || chain_full || rel_backlog;

  etm_sch_port u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (phase),
      .run             (run),
      .hold            (s0_hold),
      .cfg_mode_100g   (cfg_mode_100g),
      .cfg_port_quantum(port_quantum_q),
      .clearing        (port_clearing),
      .list_ne_prio    (ne_prio),
      .list_ne_commit  (ne_commit),
      .list_ne_excess  (ne_excess),
      .edit_group      (sel_group),
      .edit_list       (s1_list),
      .edit_move_list  (move_list),
      .edit_clear      (edit_clear),
      .edit_set        (edit_set),
      .ret_valid       (deq_rel_valid),
      .ret_port        (deq_rel_data[DEC_PORT_LSB+:PORT_W]),
      .ret_prio        (deq_rel_data[DEC_PRIO_BIT]),
      .refund_valid    (phase && pick_go && !pick_moved),
      .refund_port     (sel_port),
      .refund_prio     (sel_prio),
      .ret_debit       (deq_rel_data[DEC_DEBIT_LSB+:DEBIT_W]),
      .budget_ahead    (deq_sch_budget),
      .late_valid      (phase && pick_go),
      .late_group      (sel_group),
      .late_moved      (pick_moved),
      .late_excess     (sel_band == BAND_EXCESS),
      .late_debit      (pick_debit),
      .late_class_debit(pick_class_debit),
      .late_class      (pick_class),
      .rel_pre_group   (rel_r1_group),
      .rel_pre_debit   (rel_r1_debit),
      .rel_valid       (rel_r2),
      .rel_group       (rel_r2_group),
      .rel_hr_peak     (rel_r2_hr[0+:HR_W]),
      .rel_hr_commit   (rel_r2_hr[HR_W+:HR_W]),
      .wake_valid      (whl_g_wake_valid),
      .wake_ready      (sch_whl_g_wake_ready),
      .wake_node       (whl_g_wake_node[8:0]),
      .wake_kind       (whl_g_wake_kind),
      .wake_hr         (whl_g_wake_hr),
      .wake_pend       (pend_valid && (pend_level == LEVEL_GROUP)),
      .wake_pend_group (pend_node[8:0]),
      .wake_pend_limit (pend_limit),
      .wake_pend_czero (pend_czero),
      .wake_pend_bound (pend_bound),
      .ret_cfg         (cfg_group),
      .ret_cfg_group   (cfg_node[8:0]),
      .ret_cfg_peak    (cfg_peak),
      .ret_cfg_commit  (cfg_commit),
      .clamp_group     (cfg_tbl_index[8:0]),
      .clamp_slot      (clamp_slot),
      .clamp_take      (clamp_slot && grp_wr_valid),
      .clamp_limit     (req_limit),
      .clamp_bound     (req_bound),
      .clamp_czero     (req_czero),
      .cfg_write       (grp_wr_valid),
      .cfg_group       (cfg_group_q),
      .cfg_port        (cfg_tbl_wdata[TE_PORT_LSB+:2]),
      .cfg_weight      (cfg_tbl_wdata[TE_WEIGHT_LSB+:WEIGHT_W]),
      .cfg_rd_port     (grp_rd_port),
      .cfg_rd_weight   (grp_rd_weight),
      .cfg_rd_idle     (grp_rd_idle),
      .sel_valid       (sel_valid),
      .sel_port        (sel_port),
      .sel_prio        (sel_prio),
      .sel_group       (sel_group),
      .sel_band        (sel_band),
      .sel_cflag       (sel_cflag),
      .check_alt       (check_alt),
      .next_group      (cand_group),
      .alt_group       (alt_group)
  );

  // ==========================================================================
  // Group lists
  // ==========================================================================
  wire [1:0] head_list;
  wire       head_alone;

  etm_sch_list u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .init_active   (init_active),
      .init_addr     (init_addr),
      .next_group    (cand_group),
      .alt_group     (alt_group),
      .next_alt      (check_alt),
      .pick_group    (sel_group),
      .pick_prio     (sel_prio),
      .pick_list     (head_list),
      .pick_ne       (head_ne),
      .pick_head     (head_sub),
      .pick_alone    (head_alone),
      .edit_valid    (edit_valid),
      .edit_remove   (edit_remove),
      .edit_group    (sel_group),
      .edit_list     (s1_list),
      .move_valid    (move_valid),
      .move_list     (move_list),
      .unlink_valid  (unlink_valid),
      .app_valid     (app_valid),
      .app_group     (aux_scfg[17:9]),
      .app_node      (aux_sub),
      .app_second_valid(app_second_valid),
      .app_second_group(second_group),
      .app_second_node (app_second_sub),
      .memb_rd_en    (1'b1),
      .memb_rd_node  (phase ? act_sub_sel : head_sub),
      .memb_rd_data  (memb_data),
      .second_app_word   (second_app_word),
      .tog_app_wr_en     (tog_app_wr_en),
      .tog_app_wr_data   (tog_app_wr_data),
      .tog_stage_wr_en   (tog_stage_wr_en),
      .tog_stage_wr_data (tog_stage_wr_data),
      .tog_rem_wr_en     (tog_rem_wr_en),
      .tog_rem_wr_data   (tog_rem_wr_data),
      .act_withhold      (act_withhold),
      .list_ne_prio  (ne_prio),
      .list_ne_commit(ne_commit),
      .list_ne_excess(ne_excess),
      .edit_clear    (edit_clear),
      .edit_set      (edit_set)
  );

  // ==========================================================================
  // Head-length cache
  // ==========================================================================
  wire cache_scrub_hold;

  etm_sch_cache u_cache (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .init_active  (init_active),
      .init_addr    (init_addr),
      .len_valid    (qtb_sch_len_valid),
      .len_queue    (qtb_sch_len_queue),
      .len_desc     (qtb_sch_len_desc),
      .len_len      (qtb_sch_len_len),
      .refill_valid (sch_dsc_refill_valid),
      .refill_chain (sch_dsc_refill_chain),
      .refill_start (sch_dsc_refill_start),
      .refill_queue (sch_dsc_refill_queue),
      .refill_desc  (sch_dsc_refill_desc),
      .refill_count (sch_dsc_refill_count),
      .refill_hold  (sch_dsc_refill_hold),
      .sent_valid   (dsc_sch_refill_sent),
      .sent_chain   (dsc_sch_refill_sent_chain),
      .fill_valid   (dsc_sch_refill_valid),
      .fill_queue   (dsc_sch_refill_queue),
      .fill_next    (dsc_sch_refill_next),
      .fill_len     (dsc_sch_refill_len),
      .chain_full   (chain_full),
      .pick_rd_en   (!phase && pick_go),
      .pick_rd_sub  (head_sub),
      .pick_append  (pick_append),
      .pick_len     (pick_len),
      .pick_reading (pick_reading),
      .pick_wr_valid(phase && rptr_valid),
      .pick_wr_queue(rptr_queue),
      .pick_wr_rptr (rptr_value),
      .hold         (!act_room_fill || cache_scrub_hold),
      .act_valid    (cache_act_valid),
      .act_sub      (cache_act_sub),
      .act_class0   (cache_act_class0),
      .act_fill     (cache_act_fill),
      .arr_rd_en    (phase),
      .arr_rd_sub   (act_sub_sel),
      .arr_rd_data  (arr_data),
      .rel_arr_rd_en  (rel_rd_valid),
      .rel_arr_rd_sub (rel_rd_sub),
      .rel_arr_rd_data(rel_arr_data),
      .second_arr_rd_en  (phase),
      .second_arr_rd_sub (second_sub_sel),
      .second_arr_rd_data(second_arr),
      .cache_fatal     (sch_fatal),
      .scrub_hold      (cache_scrub_hold),
      .cache_ecc_clear (sch_ecc_clear),
      .cache_ecc_status(sch_ecc_status)
  );

  // ==========================================================================
  // Subscriber and queue level
  // ==========================================================================
  wire wq_take;
  wire ws_take;

  etm_sch_sub u_sub (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase            (phase),
      .init_active      (init_active),
      .init_addr        (init_addr),
      .cfg_port_overhead(port_overhead_q),
      .cfg_port_quantum (port_quantum_q),
      .cfg_quantum_next (cfg_port_quantum),
      .pick_valid       (pick_go),
      .pick_ne          (phase ? s1_ne : head_ne),
      .pick_head        (head_sub),
      .pick_list        (s1_list),
      .pick_alone       (head_alone),
      .pick_port        (sel_port),
      .pick_prio        (sel_prio),
      .pick_group       (sel_group),
      .pick_gband       (sel_band),
      .pick_gcflag      (sel_cflag),
      .pick_tag         (next_tag),
      .pick_append      (pick_append),
      .pick_len         (pick_len),
      .pick_reading     (pick_reading),
      .pick_memb        (memb_data),
      .pick_moved       (pick_moved),
      .pick_debit       (pick_debit),
      .pick_class_debit (pick_class_debit),
      .pick_class       (pick_class),
      .pick_dec         (pick_dec),
      .edit_valid       (edit_valid),
      .edit_remove      (edit_remove),
      .move_valid       (move_valid),
      .move_list        (move_list),
      .unlink_valid     (unlink_valid),
      .rptr_valid       (rptr_valid),
      .rptr_queue       (rptr_queue),
      .rptr_value       (rptr_value),
      .rel_valid        (phase && rel_r1),
      .rel_queue        (rel_r1_queue),
      .rel_debit        (rel_r1_debit),
      .rel_hr           (rel_r1_hr),
      .rel_act_valid    (rel_act_valid),
      .rel_act_sub      (rel_act_sub),
      .rel_act_prio     (rel_act_prio),
      .rel_act_commit   (rel_act_commit),
      .rel_act_sdep     (rel_act_sdep),
      .wq_valid         (wq_take || cfg_queue),
      .wq_node          (cfg_queue ? cfg_node : whl_q_wake_node),
      .wq_kind          (whl_q_wake_kind),
      .wq_hr            (cfg_queue ? cfg_peak : whl_q_wake_hr),
      .ws_valid         (ws_take || cfg_sub),
      .ws_node          (cfg_sub ? cfg_node : whl_s_wake_node),
      .ws_kind          (whl_s_wake_kind),
      .ws_hr            (cfg_sub ? cfg_peak : whl_s_wake_hr),
      .wc_queue         (cfg_queue),
      .wc_sub           (cfg_sub),
      .wc_commit        (cfg_commit),
      .wq_act_valid     (wq_act_valid),
      .wq_act_sub       (wq_act_sub),
      .wq_act_prio      (wq_act_prio),
      .ws_act_valid     (ws_act_valid),
      .ws_act_sub       (ws_act_sub),
      .ws_act_prio      (ws_act_prio),
      .ws_act_live      (ws_act_live),
      .ws_act_peak      (ws_act_peak),
      .ws_act_commit    (ws_act_commit),
      .aux_rd_en        (phase),
      .aux_queue        (aux_queue_sel),
      .aux_scfg         (aux_scfg),
      .aux_sph          (aux_sph),
      .aux_sch_sign     (aux_sch_sign),
      .aux_sflight      (aux_sflight),
      .aux_sdep         (aux_sdep),
      .aux_qweight      (aux_qweight),
      .scfg_wr_valid    (scfg_wr_valid),
      .scfg_wr_sub      (aux_sub),
      .scfg_wr_data     (scfg_wr_data),
      .qwt_wr_valid     (qwt_wr_valid),
      .qwt_wr_queue     (cfg_tbl_index),
      .qwt_wr_data      (cfg_tbl_wdata[TE_WEIGHT_LSB+:WEIGHT_W]),
      .clamp_valid      (pend_valid),
      .clamp_level      (pend_level),
      .clamp_node       (pend_node),
      .clamp_limit      (pend_limit),
      .clamp_bound      (pend_bound),
      .clamp_czero      (pend_czero),
      .copy_ph_wr_en        (copy_ph_wr_en),
      .copy_ch_wr_en        (copy_ch_wr_en),
      .copy_hr_wr_addr      (copy_hr_wr_addr),
      .copy_ph_wr_data      (copy_ph_wr_data),
      .copy_ch_wr_sign      (copy_ch_wr_sign),
      .copy_flight_wr_en    (copy_flight_wr_en),
      .copy_flight_wr_addr  (copy_flight_wr_addr),
      .copy_flight_wr_sum   (copy_flight_wr_sum),
      .copy_dep_wr_en       (copy_dep_wr_en),
      .copy_dep_wr_addr     (copy_dep_wr_addr),
      .copy_dep_wr_data     (copy_dep_wr_data)
  );

  etm_sch_act_copy u_act_copy (
      .clk           (clk),
      .phase         (phase),
      .init_active   (init_active),
      .init_addr     (init_addr),
      .scfg_wr_valid (scfg_wr_valid),
      .scfg_wr_sub   (aux_sub),
      .scfg_wr_data  (scfg_wr_data),
      .rd_sub        (second_sub_sel),
      .rd_group      (second_group),
      .rd_prio_en    (second_prio_en),
      .rd_ph         (second_sph),
      .rd_ch_sign    (second_sch_sign),
      .rd_flight     (second_sflight),
      .rd_dep        (second_sdep),
      .ph_wr_en      (copy_ph_wr_en),
      .ch_wr_en      (copy_ch_wr_en),
      .hr_wr_addr    (copy_hr_wr_addr),
      .ph_wr_data    (copy_ph_wr_data),
      .ch_wr_sign    (copy_ch_wr_sign),
      .flight_wr_en  (copy_flight_wr_en),
      .flight_wr_addr(copy_flight_wr_addr),
      .flight_wr_sum (copy_flight_wr_sum),
      .dep_wr_en     (copy_dep_wr_en),
      .dep_wr_addr   (copy_dep_wr_addr),
      .dep_wr_data   (copy_dep_wr_data)
  );

  // ==========================================================================
  // Activation queues and table access
  // ==========================================================================
  wire        notice_rd_valid;
  wire [13:0] notice_rd_sub;
  wire [13:0] edit_head;

  etm_sch_act u_act (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (phase),
      .init_active     (init_active),
      .init_addr       (init_addr),
      .sch_init_done   (sch_init_done),
      .cfg_tbl_valid   (cfg_tbl_valid),
      .cfg_tbl_write   (cfg_tbl_write),
      .cfg_tbl_id      (cfg_tbl_id),
      .cfg_tbl_index   (cfg_tbl_index),
      .cfg_tbl_wdata   (cfg_tbl_wdata),
      .sch_tbl_done    (sch_tbl_done),
      .sch_tbl_busy    (sch_tbl_busy),
      .sch_tbl_rdata   (sch_tbl_rdata),
      .cache_act_valid (cache_act_valid),
      .cache_act_sub   (cache_act_sub),
      .cache_act_class0(cache_act_class0),
      .cache_act_fill  (cache_act_fill),
      .notice_rd_valid (notice_rd_valid),
      .notice_rd_sub   (notice_rd_sub),
      .edit_valid      (edit_valid),
      .edit_remove     (edit_remove),
      .edit_group      (sel_group),
      .edit_list       (s1_list),
      .edit_head       (edit_head),
      .move_valid      (move_valid),
      .move_list       (move_list),
      .unlink_valid    (unlink_valid),
      .list_ne_prio    (ne_prio),
      .list_ne_commit  (ne_commit),
      .list_ne_excess  (ne_excess),
      .rel_rd_valid    (rel_rd_valid),
      .rel_rd_sub      (rel_rd_sub),
      .ws_rd_valid     (ws_rd_valid),
      .ws_rd_sub       (ws_rd_sub),
      .rel_act_valid   (rel_act_valid),
      .rel_act_sub     (rel_act_sub),
      .rel_act_prio    (rel_act_prio),
      .rel_act_commit  (rel_act_commit),
      .rel_act_sdep    (rel_act_sdep),
      .wq_act_valid    (wq_act_valid),
      .wq_act_sub      (wq_act_sub),
      .wq_act_prio     (wq_act_prio),
      .ws_act_valid    (ws_act_valid),
      .ws_act_sub      (ws_act_sub),
      .ws_act_prio     (ws_act_prio),
      .ws_act_live     (ws_act_live),
      .ws_act_peak     (ws_act_peak),
      .ws_act_commit   (ws_act_commit),
      .rel_backlog     (rel_backlog),
      .fill_room       (act_room_fill),
      .wake_room       (wake_room),
      .cfg_room        (sch_tok_room),
      .tok_wait        (tok_sch_wait),
      .act_sub_sel     (act_sub_sel),
      .aux_queue_sel   (aux_queue_sel),
      .aux_sub         (aux_sub),
      .aux_scfg        (aux_scfg),
      .aux_sph         (aux_sph),
      .aux_sch_sign    (aux_sch_sign),
      .aux_sflight     (aux_sflight),
      .aux_sdep        (aux_sdep),
      .aux_qweight     (aux_qweight),
      .arr_data        (arr_data),
      .rel_arr_data    (rel_arr_data),
      .memb_data       (memb_data),
      .act_withhold    (act_withhold),
      .second_app_word (second_app_word),
      .tog_app_wr_en   (tog_app_wr_en),
      .tog_app_wr_data (tog_app_wr_data),
      .tog_stage_wr_en (tog_stage_wr_en),
      .tog_stage_wr_data(tog_stage_wr_data),
      .tog_rem_wr_en   (tog_rem_wr_en),
      .tog_rem_wr_data (tog_rem_wr_data),
      .second_sub_sel  (second_sub_sel),
      .second_prio_en  (second_prio_en),
      .second_sph      (second_sph),
      .second_sch_sign (second_sch_sign),
      .second_sflight  (second_sflight),
      .second_sdep     (second_sdep),
      .second_arr      (second_arr),
      .grp_rd_port     (grp_rd_port),
      .grp_rd_weight   (grp_rd_weight),
      .grp_rd_idle     (grp_rd_idle),
      .app_valid       (app_valid),
      .app_second_valid(app_second_valid),
      .app_second_sub  (app_second_sub),
      .scfg_wr_valid   (scfg_wr_valid),
      .scfg_wr_data    (scfg_wr_data),
      .qwt_wr_valid    (qwt_wr_valid),
      .grp_wr_valid    (grp_wr_valid),
      .cfg_access      (cfg_access)
  );

  // ==========================================================================
  // Slot phase, stage registers and outputs
  // ==========================================================================
  // The port level clears its group RAMs for NUM_GROUPS cycles, which can
  // outlast the sweep, so the scheduler is done only when both are.
  wire slot_init_done;

  assign sch_init_done = slot_init_done && !port_clearing;

  etm_sch_slot u_slot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .cfg_enable          (cfg_enable),
      .cfg_port_overhead   (cfg_port_overhead),
      .cfg_port_quantum    (cfg_port_quantum),
      .cfg_tbl_index       (cfg_tbl_index),
      .phase               (phase),
      .init_active         (init_active),
      .init_addr           (init_addr),
      .sch_init_done       (slot_init_done),
      .run                 (run),
      .port_overhead_q     (port_overhead_q),
      .port_quantum_q      (port_quantum_q),
      .cfg_group_q         (cfg_group_q),
      .pick_go             (pick_go),
      .head_ne             (head_ne),
      .head_list           (head_list),
      .head_sub            (head_sub),
      .s1_ne               (s1_ne),
      .s1_list             (s1_list),
      .edit_head           (edit_head),
      .qtb_sch_len_valid   (qtb_sch_len_valid),
      .qtb_sch_len_queue   (qtb_sch_len_queue),
      .notice_rd_valid     (notice_rd_valid),
      .notice_rd_sub       (notice_rd_sub),
      .rel_r1              (rel_r1),
      .rel_r1_queue        (rel_r1_queue),
      .rel_rd_valid        (rel_rd_valid),
      .rel_rd_sub          (rel_rd_sub),
      .whl_q_wake_valid    (whl_q_wake_valid),
      .whl_s_wake_valid    (whl_s_wake_valid),
      .whl_s_wake_node     (whl_s_wake_node),
      .wake_room           (wake_room),
      .cfg_queue           (cfg_queue),
      .cfg_sub             (cfg_sub),
      .cfg_node            (cfg_node),
      .sch_whl_q_wake_ready(sch_whl_q_wake_ready),
      .sch_whl_s_wake_ready(sch_whl_s_wake_ready),
      .wq_take             (wq_take),
      .ws_take             (ws_take),
      .ws_rd_valid         (ws_rd_valid),
      .ws_rd_sub           (ws_rd_sub),
      .sel_valid           (sel_valid),
      .pick_moved          (pick_moved),
      .pick_dec            (pick_dec),
      .sch_dec_valid       (sch_dec_valid),
      .sch_dec_data        (sch_dec_data),
      .sch_mon_valid       (sch_mon_valid),
      .sch_mon_spent       (sch_mon_spent),
      .sch_mon_data        (sch_mon_data)
  );

endmodule
