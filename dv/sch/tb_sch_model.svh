// ============================================================================
// tb_sch_model.svh : cycle model of the scheduling discipline
// ============================================================================

  // ==========================================================================
  // Constants
  // ==========================================================================
  // The model runs this many cycles behind the bench, so that the record of
  // every slot it starts is already known and an unused slot changes nothing.
  localparam integer MODEL_LAG        = 6;
  localparam integer GROUP_HOLD       = LARGEST_DEBIT;
  localparam integer CACHE_EXACT      = 4;
  localparam integer RELEASE_HOLD     = 16;

  // Refill checks cannot be seen, so a hold is accepted this long after the
  // last refill read or fill.
  localparam integer REFILL_HOLD      = 64;

  localparam integer LIST_PRIO        = 0;
  localparam integer LIST_COMMITTED   = 1;
  localparam integer LIST_EXCESS      = 2;
  localparam integer LIST_NONE        = 3;

  localparam integer EVENT_NOTICE     = 0;
  localparam integer EVENT_HEADROOM   = 1;
  localparam integer EVENT_WAKE       = 2;
  localparam integer EVENT_CREDIT     = 3;
  localparam integer EVENT_TABLE      = 4;
  localparam integer EVENT_CONFIG     = 5;
  localparam integer EVENT_CLAMP      = 6;
  localparam integer EVENT_CLAMP_RET  = 7;
  localparam integer EVENT_CLAMP_END  = 8;

  // Activation queues in the order of their table
  localparam integer ACT_EXPRESS      = 0;
  localparam integer ACT_CLASS0       = 1;
  localparam integer ACT_NOTICE       = 2;
  localparam integer ACT_RELEASE      = 3;
  localparam integer ACT_QUEUE_WAKE   = 4;
  localparam integer ACT_SUB_WAKE     = 5;
  localparam integer ACT_FILL         = 6;
  localparam integer ACT_QUEUES       = 7;
  localparam integer ACT_CYCLIC       = 6;
  localparam integer EXPRESS_NOTICES  = 8;
  localparam integer EXPRESS_WAITING  = 4;
  localparam integer TABLE_NOTICES    = 16;
  localparam integer FILL_WAITING     = 12;
  localparam integer SCRUB_WAIT       = 4096;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct {
    int                    kind;
    longint                at;
    int                    first;
    int                    second;
    int                    third;
    logic [6*HR_W-1:0]     hr;
    logic [TBL_DATA_W-1:0] data;
  } model_event_t;

  typedef struct {
    bit       spent;
    int       tag;
    int       port;
    bit       prio;
    int       group;
    int       sub;
    int       queue;
    int       len;
    int       debit;
    bit [2:0] cflag;
    int       band[3];
  } model_record_t;

  // One decision on its way through the four stages
  typedef struct {
    longint        report;
    bit            used;
    bit            held;
    bit            picked;
    int            port;
    bit            prio;
    int            group;
    int            gband;
    int            list;
    int            sub;
    bit            moved;
    int            debit;
    model_record_t want;
    int            fields;
    bit            alt_used;
    int            alt_port;
    bit            alt_prio;
    int            alt_group;
    int            alt_gband;
    int            link_read;
    bit            alone[4];
    bit            alone_pick;
    int            rd_seen[4];
  } model_slot_t;

  // Fields a record holds: group level, subscriber, queue, everything
  localparam integer FIELDS_GROUP = 0;
  localparam integer FIELDS_SUB   = 1;
  localparam integer FIELDS_QUEUE = 2;
  localparam integer FIELDS_ALL   = 3;

  // Head reads of a link RAM while its buffer holds a write
  localparam integer LINK_PLAIN      = 0;
  localparam integer LINK_HELD_HIT   = 1;
  localparam integer LINK_HELD_OTHER = 2;

  typedef struct {
    int  rule;
    int  found;
    int  qband;
    bit  waits;
    bit  sub_alone;
    bit  queue_alone;
    bit  queue_debt;
    bit  queue_held;
    bit  backlog;
  } model_outcome_t;

  typedef struct {
    int  queue;
    int  sub;
    int  group;
    int  debit;
  } model_flight_t;

  // ==========================================================================
  // State
  // ==========================================================================
  model_event_t  model_events[$];
  model_record_t model_records[longint];
  int            model_append_bits[longint];
  int            model_append_sub[longint];
  int            model_second_bits[longint];
  int            model_second_sub[longint];
  model_slot_t   model_slots[$];
  model_flight_t model_flight[NUM_TAGS];
  bit            model_flight_valid[NUM_TAGS];

  // Activation queues, pushes of this cycle and notice pushes to come.
  // Releases and subscriber wake-ups are filtered on the state at the start
  // of the cycle they are applied in, and pushed in that cycle.
  int     model_act_sub[ACT_QUEUES][$];
  longint model_act_at [ACT_QUEUES][$];
  int     model_act_ahead[ACT_QUEUES][$];
  longint model_act_skip[ACT_QUEUES][$];
  int     model_push_kind[$];
  int     model_push_sub[$];
  longint model_wake_margin[int];
  longint model_wake_ch[int];
  longint model_config_sum[int];
  bit     model_start_prio[int];
  bit     model_start_back0[int];
  bit     model_start_normal[int];
  int     model_notice_sub[longint];
  int     model_notice_kind[longint];
  bit     model_notice_prio_list[longint];
  int     model_notices_wait;
  int     model_express_wait;
  int     model_served_kind;
  int     model_served_sub;
  int     model_second_kind;
  int     model_second_served;
  bit     model_table_slot[longint];

  // Releases filtered in Y and pushed in Y + 1, with the priority enable of Y
  int     model_release_sub[$];
  bit     model_release_prio[$];
  longint model_release_at[$];

  // Cached and uncached backlog of each queue, fills and their activations
  int     model_cached  [NUM_QUEUES];
  int     model_uncached[NUM_QUEUES];
  int     model_fill_wait[$];
  longint model_fill_ready[$];
  int     model_fill_taken[longint];
  int     model_fill_sub[longint];
  bit     model_notice_at[longint];
  int     model_notice_class[longint];
  int     model_append_reads[QPS];

  // Second pointer, express flag and the link buffers of the list kinds
  int     model_ra;
  bit     model_ex;
  bit     model_buffer[3];
  int     model_buffer_addr[3];
  int     model_second_tail[3];
  bit     model_second_empty[3];
  bit     model_empty_beside[3];
  bit     model_edit_write[3];
  bit     model_append_write[2][3];
  bit     model_withheld_last;
  longint model_uncounted;
  longint model_withheld     = 0;
  longint model_delayed      = 0;
  longint model_buffered     = 0;
  longint model_held_hits    = 0;
  longint model_held_others  = 0;
  longint model_empty_seconds = 0;
  longint model_two_appends  = 0;
  longint model_over_bound   = 0;
  longint model_crowded      = 0;
  int     model_busiest      = 0;
  longint model_wait_bound[ACT_QUEUES];
  longint model_wait_slack[ACT_QUEUES] = '{default: 1000000};
  longint model_disabled = 0;
  longint model_refill_seen = -1000;
  longint model_refill_holds = 0;
  longint model_activations = 0;
  int     model_served_by_kind[ACT_QUEUES];
  longint model_wait_by_kind[ACT_QUEUES];

  // Cases of the second activation met by a test
  longint model_seconds        = 0;
  longint model_seconds_same   = 0;
  longint model_seconds_table  = 0;
  longint model_seconds_shared = 0;

  // Headroom returns waiting to be taken
  int                model_hr_tag[$];
  logic [6*HR_W-1:0] model_hr_value[$];
  longint            model_hr_arrival[$];
  bit                model_hr_cfg[$];
  int                model_hr_level[$];
  int                model_hr_node[$];

  longint model_ph      [NODES];
  longint model_ch      [NODES];
  longint model_sum     [NODES];
  int     model_count   [NODES];
  longint model_deficit [NODES];
  bit     model_fresh   [NODES];
  int     model_rotated_group = -1;
  longint model_rotated_at    = -10;
  int     model_owed    [NUM_GROUPS];
  bit     model_pick_pass[NUM_GROUPS];
  bit     model_idle_pass[4];
  longint model_owed_raises = 0;
  int     model_weight  [NODES];
  bit     model_member  [NUM_SUBSCRIBERS][3];
  longint model_joined  [NUM_SUBSCRIBERS][3];
  int     model_cp      [NUM_SUBSCRIBERS];
  int     model_xp      [NUM_SUBSCRIBERS];
  int     model_list    [NUM_GROUPS][3][$];
  int     model_backlog [NUM_QUEUES][$];
  bit     model_deep    [NUM_QUEUES];

  int     model_group   [NUM_SUBSCRIBERS];
  bit     model_prio_en [NUM_SUBSCRIBERS];
  int     model_adjust  [NUM_SUBSCRIBERS];
  int     model_port    [NUM_GROUPS];

  int     model_credit  [4][2];
  int     model_rp      [4];
  int     model_rc      [4];
  int     model_rd      [4];
  int     model_pp;
  int     model_pn;

  // Per-cycle marks
  bit     model_group_empty[NUM_GROUPS];
  bit     model_deficit_set[NUM_GROUPS];
  int     model_moved_node[2];
  int     model_released_group;

  // Pending rate write, and the one the head read of this slot saw
  typedef struct {
    bit     valid;
    int     level;
    int     node;
    bit     limit;
    longint bound;
    bit     czero;
  } model_clamp_t;
  model_clamp_t model_clamp;
  model_clamp_t model_clamp_head;
  bit           model_clamp_pick;
  bit           model_request_seen = 1'b0;
  longint       model_clamps       = 0;
  longint       model_clamp_returns = 0;

  longint model_now        = 0;
  longint model_phase_base = -1;
  bit     model_lost       = 1'b0;
  longint model_exact      = 0;
  longint model_exact_spent = 0;
  longint model_holds      = 0;
  longint model_appends    = 0;
  longint model_ambiguous  = 0;
  longint model_trace_from = -1;
  longint model_trace_to   = -1;

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic model_reset();
    model_events.delete();
    model_clamp.valid      = 1'b0;
    model_clamp_head.valid = 1'b0;
    model_clamp_pick       = 1'b0;
    model_records.delete();
    model_append_bits.delete();
    model_append_sub.delete();
    model_second_bits.delete();
    model_second_sub.delete();
    model_slots.delete();
    model_hr_tag.delete();
    model_hr_value.delete();
    model_hr_arrival.delete();
    model_hr_cfg.delete();
    model_hr_level.delete();
    model_hr_node.delete();
    for (int k = 0; k < ACT_QUEUES; k++) begin
      model_act_sub[k].delete();
      model_act_at[k].delete();
      model_act_ahead[k].delete();
      model_act_skip[k].delete();
    end
    model_release_sub.delete();
    model_release_prio.delete();
    model_release_at.delete();
    model_fill_wait.delete();
    model_fill_ready.delete();
    model_fill_taken.delete();
    model_fill_sub.delete();
    model_notice_at.delete();
    model_notice_class.delete();
    for (int c = 0; c < QPS; c++) model_append_reads[c] = 0;
    model_ra            = ACT_CLASS0;
    model_ex            = 1'b0;
    model_withheld_last = 1'b0;
    model_uncounted     = 0;
    for (int l = 0; l < 3; l++) begin
      model_buffer[l]          = 1'b0;
      model_buffer_addr[l]     = -1;
      model_second_tail[l]     = -1;
      model_second_empty[l]    = 1'b0;
      model_empty_beside[l]    = 1'b0;
      model_edit_write[l]      = 1'b0;
      model_append_write[0][l] = 1'b0;
      model_append_write[1][l] = 1'b0;
    end
    model_push_kind.delete();
    model_push_sub.delete();
    model_wake_margin.delete();
    model_wake_ch.delete();
    model_config_sum.delete();
    model_start_prio.delete();
    model_start_back0.delete();
    model_start_normal.delete();
    model_notice_sub.delete();
    model_notice_prio_list.delete();
    model_notice_kind.delete();
    model_table_slot.delete();
    for (int n = 0; n < NODES; n++) begin
      model_ph[n]      = 0;
      model_ch[n]      = -1;
      model_sum[n]     = 0;
      model_count[n]   = 0;
      model_deficit[n] = 0;
      model_fresh[n]   = 1'b1;
      model_weight[n]  = 1;
    end
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) begin
      for (int b = 0; b < 3; b++) begin
        model_member[s][b] = 1'b0;
        model_joined[s][b] = PATH_NEVER;
      end
      model_cp[s]      = 0;
      model_xp[s]      = 0;
      model_group[s]   = 0;
      model_prio_en[s] = 1'b0;
      model_adjust[s]  = 0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int b = 0; b < 3; b++) model_list[g][b].delete();
      model_port[g]      = 0;
      model_owed[g]      = 0;
      model_pick_pass[g] = 1'b0;
    end
    for (int p = 0; p < 4; p++) model_idle_pass[p] = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_backlog[q].delete();
      model_deep[q]     = 1'b0;
      model_cached[q]   = 0;
      model_uncached[q] = 0;
    end
    for (int p = 0; p < 4; p++) begin
      model_credit[p][0] = NORMAL_CREDIT;
      model_credit[p][1] = PRIO_CREDIT;
      model_rp[p] = 0;
      model_rc[p] = 0;
      model_rd[p] = 0;
    end
    for (int t = 0; t < NUM_TAGS; t++) model_flight_valid[t] = 1'b0;
    model_pp         = 0;
    model_pn         = 0;
    model_now        = 0;
    model_phase_base = -1;
    model_lost       = 1'b0;
  endtask

  // ==========================================================================
  // Paths, quanta, margins and bands
  // ==========================================================================
  function automatic int model_port_of(input int group);
    return cfg_mode_100g ? 0 : model_port[group];
  endfunction

  function automatic longint model_quantum(input int level, input int index, input int port);
    int weight;
    weight = model_weight[nid(level, index)];
    if (weight == 0) weight = 1;
    return longint'(weight) * longint'(cfg_port_quantum[port*QUANTUM_W +: QUANTUM_W]);
  endfunction

  function automatic longint model_read_deficit(input int level, input int index, input int port);
    int n;
    n = nid(level, index);
    return model_fresh[n] ? model_quantum(level, index, port) : model_deficit[n];
  endfunction

  task automatic model_write_sub_deficit(input int sub, input longint value, input bit fresh);
    model_deficit[nid(1, sub)] = value;
    model_fresh[nid(1, sub)]   = fresh;
  endtask

  function automatic longint model_margin(input int level, input int index);
    int n;
    n = nid(level, index);
    return model_ph[n] - model_sum[n];
  endfunction

  // A pending write whose codes hold its node, from the table request
  function automatic model_clamp_t model_clamp_of(input int id, input int index,
                                                  input logic [TBL_DATA_W-1:0] data);
    model_clamp_t c;
    int           code;
    c.level = (id == TBL_QUEUE_CFG) ? 0 : (id == TBL_SUB_CFG) ? 1 : 2;
    c.node  = index;
    c.limit = data[TE_PRATE_LSB + 11 +: 5] != 5'h1F;
    c.czero = data[TE_CRATE_LSB + 11 +: 5] == 5'h00;
    code    = data[TE_PBURST_LSB +: 12];
    c.bound = longint'(256 + code % 256) << (code / 256);
    c.valid = c.limit || c.czero;
    return c;
  endfunction

  // Margin and committed headroom as the subscriber level reads them
  function automatic bit model_clamped(input int level, input int index);
    if (!model_clamp_pick || !model_clamp_head.valid) return 1'b0;
    return model_clamp_head.level == level && model_clamp_head.node == index;
  endfunction

  function automatic longint model_pmargin(input int level, input int index);
    int n;
    longint peak;
    n    = nid(level, index);
    peak = model_ph[n];
    if (model_clamped(level, index) && model_clamp_head.limit && model_clamp_head.bound < peak)
      peak = model_clamp_head.bound;
    return peak - model_sum[n];
  endfunction

  function automatic longint model_pch(input int level, input int index);
    if (model_clamped(level, index) && model_clamp_head.czero) return -1;
    return model_ch[nid(level, index)];
  endfunction

  function automatic bit model_normal_lists(input int group);
    return model_list[group][LIST_COMMITTED].size() + model_list[group][LIST_EXCESS].size() > 0;
  endfunction

  // Band test of a group, LIST_PRIO to LIST_EXCESS
  function automatic bit model_in_band(input int group, input int band);
    int n;
    n = nid(2, group);
    if (model_margin(2, group) < 0) return 1'b0;
    if (band == LIST_PRIO) return model_list[group][LIST_PRIO].size() > 0;
    if (!model_normal_lists(group)) return 1'b0;
    if (band == LIST_COMMITTED) return model_ch[n] >= 0;
    return model_ch[n] < 0 && model_owed[group] == 0;
  endfunction

  // ==========================================================================
  // Owed rounds of the groups
  // ==========================================================================
  // A pick pass is applied in the phase 0 after its check, and an idle pass
  // in the phase 1 after its port select. The port select of that phase 0
  // sees the raise of the update in its cycle but not the pass.
  task automatic model_pass(input longint at, input int group, input bit idle);
    if (model_owed[group] == 0) return;
    model_owed[group]--;
    if (model_owed[group] == 0) path_owed_free(at, group, idle, model_margin(2, group) < 0);
  endtask

  task automatic model_apply_pick_passes(input longint at);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (model_pick_pass[g]) model_pass(at, g, 1'b0);
      model_pick_pass[g] = 1'b0;
    end
  endtask

  task automatic model_apply_idle_passes(input longint at);
    for (int g = 0; g < NUM_GROUPS; g++)
      if (model_owed[g] > 0 && model_idle_pass[model_port_of(g)]) model_pass(at, g, 1'b1);
    for (int p = 0; p < 4; p++) model_idle_pass[p] = 1'b0;
  endtask

  // Quanta that a deficit at or below zero needs to rise above zero
  function automatic int model_quanta(input longint deficit, input longint quantum);
    return int'((-deficit) / quantum) + 1;
  endfunction

  function automatic bit model_normal_class(input int queue);
    return !((queue % QPS == 0) && model_prio_en[queue / QPS]);
  endfunction

  function automatic bit model_normal_backlog(input int sub);
    for (int c = 0; c < QPS; c++)
      if (model_normal_class(sub * QPS + c) && model_backlog[sub * QPS + c].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int model_code(input int band);
    if (band == LIST_PRIO) return BAND_PRIO;
    if (band == LIST_COMMITTED) return BAND_COMMITTED;
    if (band == LIST_EXCESS) return BAND_EXCESS;
    return BAND_NONE;
  endfunction

  function automatic bit model_phase0(input longint at);
    return model_phase_base >= 0 && ((at - model_phase_base) % 2 == 0);
  endfunction

  function automatic bit model_tracing(input longint at);
    return model_trace_from >= 0 && at >= model_trace_from && (model_trace_to < 0 || at <= model_trace_to);
  endfunction

  // ==========================================================================
  // Mismatch report
  // ==========================================================================
  function automatic string model_text(input model_record_t r);
    return $sformatf("%s port %0d class %0d group %0d sub %0d queue %0d len %0d debit %0d bands %0d/%0d/%0d cflag %b",
                     r.spent ? "spent" : "moved", r.port, r.prio, r.group, r.sub, r.queue, r.len, r.debit,
                     r.band[2], r.band[1], r.band[0], r.cflag);
  endfunction

  task automatic model_mismatch(input string what);
    fail($sformatf("model cycle %0d: %s", model_now, what));
    for (int g = 0; g < NUM_GROUPS; g++)
      for (int b = 0; b < 3; b++)
        if (model_list[g][b].size() > 0)
          $display("  group %0d list %0d: %p (margin %0d C_h %0d D %0d fresh %0d)", g, b, model_list[g][b],
                   model_margin(2, g), model_ch[nid(2, g)], model_deficit[nid(2, g)], model_fresh[nid(2, g)]);
    $display("  pointers PP %0d PN %0d RP %p RC %p RD %p credits %p", model_pp, model_pn, model_rp, model_rc,
             model_rd, model_credit);
    model_lost = 1'b1;
  endtask

  // ==========================================================================
  // Sampling of the scheduler's inputs and outputs
  // ==========================================================================
  task automatic model_post(input model_event_t e);
    int at;
    at = model_events.size();
    while (at > 0 && (model_events[at-1].at > e.at || (model_events[at-1].at == e.at && model_events[at-1].kind > e.kind)))
      at--;
    model_events.insert(at, e);
  endtask

  task automatic model_sample();
    model_event_t     e;
    model_record_t    r;
    logic [DEC_W-1:0] mon;
    e.hr    = '0;
    e.data  = '0;
    e.third = 0;

    if (dsc_sch_refill_valid) begin
      model_fill_wait.push_back(dsc_sch_refill_queue);
      model_fill_ready.push_back(cycle);
    end
    if (qtb_sch_len_valid) begin
      model_notice_at[cycle] = 1'b1;
      model_notice_class[cycle] = qtb_sch_len_queue % QPS;
      e.kind   = EVENT_NOTICE;
      e.at     = cycle + 1;
      e.first  = qtb_sch_len_queue;
      e.second = qtb_sch_len_len;
      model_post(e);
    end
    if (tok_sch_valid) begin
      model_hr_tag.push_back(tok_sch_tag);
      model_hr_value.push_back(tok_sch_hr);
      model_hr_arrival.push_back(cycle);
      model_hr_cfg.push_back(tok_sch_cfg);
      model_hr_level.push_back(tok_sch_level);
      model_hr_node.push_back(tok_sch_node);
    end
    for (int level = 0; level < 3; level++) begin
      if (wake_valid[level] && wake_ready[level]) begin
        e.kind   = EVENT_WAKE;
        e.at     = (level == 2) ? cycle : cycle + 1;
        e.first  = level;
        e.second = (level == 2) ? wake_node[level] % NUM_GROUPS : wake_node[level];
        e.third  = wake_kind[level];
        e.hr     = '0;
        e.hr[HR_W-1:0] = wake_hr[level];
        model_post(e);
        if (model_phase_base >= 0 && !model_phase0(cycle))
          fail($sformatf("wake-up of level %0d taken in a phase 1 cycle", level));
      end
    end
    if (deq_rel_valid) begin
      e.kind   = EVENT_CREDIT;
      e.at     = cycle;
      e.first  = deq_rel_data[DEC_PORT_LSB +: PORT_W];
      e.second = deq_rel_data[DEC_PRIO_BIT];
      model_post(e);
    end
    // A queue or subscriber clamp holds the head reads after the start of its
    // write: the first cycle of a queue write's request, or a subscriber
    // write's accepted access, the cycle before done
    if (cfg_tbl_valid && !model_request_seen && cfg_tbl_write && cfg_tbl_id == TBL_QUEUE_CFG &&
        model_clamp_of(cfg_tbl_id, cfg_tbl_index, cfg_tbl_wdata).valid) begin
      e.kind   = EVENT_CLAMP;
      e.at     = cycle;
      e.first  = cfg_tbl_id;
      e.second = cfg_tbl_index;
      e.data   = cfg_tbl_wdata;
      model_post(e);
    end
    if (cfg_tbl_valid && cfg_tbl_write && sch_tbl_done && !sch_tbl_busy &&
        (cfg_tbl_id == TBL_SUB_CFG || cfg_tbl_id == TBL_GROUP_CFG) &&
        model_clamp_of(cfg_tbl_id, cfg_tbl_index, cfg_tbl_wdata).valid) begin
      // A group's release returns are held from the access's phase 0 cycle
      e.kind   = EVENT_CLAMP;
      e.at     = (cfg_tbl_id == TBL_GROUP_CFG) ? cycle - 2 : cycle - 1;
      e.first  = cfg_tbl_id;
      e.second = cfg_tbl_index;
      e.data   = cfg_tbl_wdata;
      model_post(e);
      if (cfg_tbl_id == TBL_GROUP_CFG) begin
        e.kind = EVENT_CLAMP_RET;
        e.at   = cycle - 1;
        model_post(e);
      end
    end
    model_request_seen = cfg_tbl_valid;
    e.data = '0;
    if (cfg_tbl_valid && sch_tbl_done) model_table_slot[cycle - 2] = 1'b1;
    if (cfg_tbl_valid && cfg_tbl_write && sch_tbl_done && !sch_tbl_busy) begin
      e.kind   = EVENT_TABLE;
      e.at     = cycle - 1;
      e.first  = cfg_tbl_id;
      e.second = cfg_tbl_index;
      e.data   = cfg_tbl_wdata;
      model_post(e);
    end
    // Appends, like records, come in phase 0 cycles
    if (u_sch.app_valid != 0) begin
      model_append_bits[cycle] = u_sch.app_valid;
      model_append_sub[cycle]  = u_sch.aux_sub;
      if (model_phase_base < 0) model_phase_base = cycle;
      else if (!model_phase0(cycle)) fail("list appends in a phase 1 cycle");
    end
    if (u_sch.app_second_valid != 0) begin
      model_second_bits[cycle] = u_sch.app_second_valid;
      model_second_sub[cycle]  = u_sch.app_second_sub;
      if (model_phase_base < 0) model_phase_base = cycle;
      else if (!model_phase0(cycle)) fail("second list appends in a phase 1 cycle");
    end
    // The group wake-up is ready in every phase 0 cycle but a configuration
    // return's, which fixes the phase before the first record
    if (model_phase_base < 0 && init_done && wake_ready[2]) model_phase_base = cycle;
    if (!cfg_enable || !init_done) model_disabled = cycle;
    if (sch_dsc_refill_valid || dsc_sch_refill_valid) model_refill_seen = cycle;

    // The decision output carries the monitor record of every move
    if (sch_dec_valid != (sch_mon_valid && !sch_mon_spent) || (sch_dec_valid && sch_dec_data != sch_mon_data))
      fail($sformatf("decision output %0d %h against monitor %0d spent %0d %h", sch_dec_valid, sch_dec_data,
                     sch_mon_valid, sch_mon_spent, sch_mon_data));
    if (sch_mon_valid) begin
      mon        = sch_mon_data;
      r.spent    = sch_mon_spent;
      r.tag      = mon[DEC_TAG_LSB +: TAG_W];
      r.port     = mon[DEC_PORT_LSB +: PORT_W];
      r.prio     = mon[DEC_PRIO_BIT];
      r.group    = mon[DEC_GROUP_LSB +: GROUP_W];
      r.sub      = mon[DEC_SUB_LSB +: SUB_W];
      r.queue    = mon[DEC_QUEUE_LSB +: QUEUE_W];
      r.len      = mon[DEC_LEN_LSB +: LEN_W];
      r.debit    = mon[DEC_DEBIT_LSB +: DEBIT_W];
      r.cflag    = mon[DEC_CFLAG_LSB +: 3];
      r.band[2]  = mon[DEC_GBAND_LSB +: BAND_W];
      r.band[1]  = mon[DEC_SBAND_LSB +: BAND_W];
      r.band[0]  = mon[DEC_QBAND_LSB +: BAND_W];
      model_records[cycle] = r;
      // Records come in phase 0 cycles
      if (model_phase_base < 0) model_phase_base = cycle;
      else if (!model_phase0(cycle)) fail("decision record in a phase 1 cycle");
    end
  endtask

  // ==========================================================================
  // Events
  // ==========================================================================
  task automatic model_apply(input model_event_t e);
    if (model_tracing(e.at) && (e.kind != EVENT_NOTICE || trace_sub < 0 || e.first / QPS == trace_sub))
      $display("model %0d: event %0d args %0d %0d %0d", e.at, e.kind, e.first, e.second, e.third);
    case (e.kind)
      EVENT_NOTICE: begin
        if (model_backlog[e.first].size() == 0) begin
          model_notice_sub[e.at + 1]  = e.first / QPS;
          model_notice_kind[e.at + 1] = (e.first % QPS == 0) ? ACT_CLASS0 : ACT_NOTICE;
        end
        model_backlog[e.first].push_back(e.second);
        if (model_backlog[e.first].size() > CACHE_EXACT) model_deep[e.first] = 1'b1;
        if (model_uncached[e.first] == 0 && model_cached[e.first] < HCACHE_DEPTH) model_cached[e.first]++;
        else model_uncached[e.first]++;
      end
      EVENT_HEADROOM: model_headroom(e.first, e.hr);
      EVENT_WAKE: model_wake(e.first, e.second, e.third,
                             (e.first != 2) ? longint'($signed(e.hr[HR_W-1:0])) :
                             (e.third == WAKE_COMMITTED) ?
                                 model_clamp_commit(e.second, $signed(e.hr[HR_W-1:0])) :
                                 model_clamp_peak(e.second, $signed(e.hr[HR_W-1:0])));
      EVENT_CREDIT: model_credit[e.first][e.second]++;
      EVENT_TABLE: model_table(e.first, e.second, e.data);
      EVENT_CONFIG: model_config(e.first, e.second, e.hr);
      EVENT_CLAMP: begin
        model_clamp = model_clamp_of(e.first, e.second, e.data);
        model_clamps++;
      end
      EVENT_CLAMP_RET: model_clamp_return(e.at, e.second);
      EVENT_CLAMP_END: model_clamp.valid = 1'b0;
      default: ;
    endcase
  endtask

  task automatic model_headroom(input int tag, input logic [6*HR_W-1:0] hr);
    int     idx[3];
    bit     below;
    longint ch_before;
    longint lift;
    if (!model_flight_valid[tag]) begin
      model_mismatch($sformatf("headroom for tag %0d, which the model has not in flight", tag));
      return;
    end
    idx[0] = model_flight[tag].queue;
    idx[1] = model_flight[tag].sub;
    idx[2] = model_flight[tag].group;
    below     = model_margin(0, idx[0]) < 0 || model_margin(1, idx[1]) < 0;
    ch_before = model_ch[nid(1, idx[1])];
    lift      = $signed(hr[4 * HR_W +: HR_W]) - model_ph[nid(2, idx[2])] + model_flight[tag].debit;
    path_release(model_now, idx[2], model_margin(2, idx[2]), lift);
    for (int level = 0; level < 3; level++) begin
      int n;
      n = nid(level, idx[level]);
      model_ph[n]  = $signed(hr[(2*level) * HR_W +: HR_W]);
      model_ch[n]  = $signed(hr[(2*level + 1) * HR_W +: HR_W]);
      model_sum[n] -= model_flight[tag].debit;
      model_count[n]--;
    end
    model_flight_valid[tag] = 1'b0;
    model_released_group = idx[2];
    if (model_margin(0, idx[0]) >= 0 && model_margin(1, idx[1]) >= 0 &&
        (below || (ch_before < 0 && model_ch[nid(1, idx[1])] >= 0))) begin
      if (model_release_keep(idx[1])) begin
        model_release_sub.push_back(idx[1]);
        model_release_prio.push_back(model_start_prio[idx[1]]);
        model_release_at.push_back(model_now + 1);
      end
    end
  endtask

  // A peak wake-up is dropped while the node has a decision in flight
  task automatic model_wake(input int level, input int node, input int kind, input longint value);
    int n;
    n = nid(level, node);
    if (level == 2) path_group_wake(model_now, node, kind, model_count[n]);
    if (level == 2 && model_released_group == node) return;
    if (kind == WAKE_COMMITTED) begin
      model_ch[n] = value;
    end else begin
      if (model_count[n] != 0) return;
      if (level < 2 && model_moved_node[level] == node) return;
      model_ph[n]  = value;
      model_sum[n] = 0;
    end
    if (level == 0 && kind == WAKE_PEAK) begin
      model_push_kind.push_back(ACT_QUEUE_WAKE);
      model_push_sub.push_back(node / QPS);
    end
    // A wake-up that leaves the subscriber below zero is dropped. A committed
    // wake-up takes the margin, and a peak wake-up C_h, from the start of its
    // cycle.
    if (level == 1 && value >= 0 &&
        (kind != WAKE_COMMITTED || !model_wake_margin.exists(node) || model_wake_margin[node] >= 0)) begin
      if (model_wake_keep(node, kind != WAKE_COMMITTED,
                          kind == WAKE_COMMITTED ||
                          (model_wake_ch.exists(node) ? model_wake_ch[node] >= 0 : model_ch[n] >= 0))) begin
        model_push_kind.push_back(ACT_SUB_WAKE);
        model_push_sub.push_back(node);
      end
    end
  endtask

  // A configuration return sets both headrooms whatever is in flight. At the
  // group level a release of the same group applied in the same cycle is
  // newer. A queue pushes its wake-up activation, and a subscriber one whose
  // new margin, against the sum before this cycle's pick, is at or above zero.
  task automatic model_config(input int level, input int node, input logic [6*HR_W-1:0] hr);
    int     n;
    longint peak;
    longint commit;
    n      = nid(level, node);
    peak   = $signed(hr[(2*level) * HR_W +: HR_W]);
    commit = $signed(hr[(2*level + 1) * HR_W +: HR_W]);
    if (level == 2 && model_released_group == node) return;
    model_ph[n] = peak;
    model_ch[n] = commit;
    if (level == 0) begin
      model_push_kind.push_back(ACT_QUEUE_WAKE);
      model_push_sub.push_back(node / QPS);
    end
    if (level == 1 && model_config_sum.exists(node) && peak - model_config_sum[node] >= 0) begin
      if (model_wake_keep(node, 1'b1, commit >= 0)) begin
        model_push_kind.push_back(ACT_SUB_WAKE);
        model_push_sub.push_back(node);
      end
    end
  endtask

  // A group write's clamp return is a configuration return taken in its
  // access's phase 0 cycle, from P_h as that cycle leaves it
  task automatic model_clamp_return(input longint at, input int group);
    model_event_t e;
    longint       peak;
    longint       commit;
    int           n;
    n      = nid(2, group);
    peak   = model_ph[n];
    commit = model_ch[n];
    if (model_clamp.limit && model_clamp.bound < peak) peak = model_clamp.bound;
    if (model_clamp.czero || commit < 0) commit = -1;
    e.kind   = EVENT_CONFIG;
    e.first  = 2;
    e.second = group;
    e.third  = 0;
    e.at     = at + 2;
    e.data   = '0;
    e.hr     = '0;
    e.hr[4 * HR_W +: HR_W] = HR_W'(peak);
    e.hr[5 * HR_W +: HR_W] = HR_W'(commit);
    model_post(e);
    model_clamp_returns++;
  endtask

  // The group part of a return or wake-up of a pending group write
  function automatic longint model_clamp_peak(input int group, input longint value);
    if (model_clamp.valid && model_clamp.level == 2 && model_clamp.node == group &&
        model_clamp.limit && model_clamp.bound < value) return model_clamp.bound;
    return value;
  endfunction

  function automatic longint model_clamp_commit(input int group, input longint value);
    if (model_clamp.valid && model_clamp.level == 2 && model_clamp.node == group && model_clamp.czero)
      return -1;
    return value;
  endfunction

  task automatic model_table(input int id, input int index, input logic [TBL_DATA_W-1:0] data);
    case (id)
      TBL_QUEUE_CFG: model_weight[nid(0, index)] = data[TE_WEIGHT_LSB +: WEIGHT_W];
      TBL_SUB_CFG: begin
        model_group[index]          = data[TE_GROUP_LSB +: GROUP_W];
        model_prio_en[index]        = data[TE_PRIO_EN_BIT];
        model_adjust[index]         = $signed(data[TE_ADJ_LSB +: ADJ_W]);
        model_weight[nid(1, index)] = data[TE_WEIGHT_LSB +: WEIGHT_W];
      end
      TBL_GROUP_CFG: begin
        model_port[index]           = data[TE_PORT_LSB +: PORT_W];
        model_weight[nid(2, index)] = data[TE_WEIGHT_LSB +: WEIGHT_W];
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Record comparison
  // ==========================================================================
  function automatic bit model_same(input model_record_t want, input model_record_t seen, input int fields);
    if (want.spent != seen.spent || want.port != seen.port || want.prio != seen.prio) return 1'b0;
    if (want.group != seen.group || want.band[2] != seen.band[2]) return 1'b0;
    if (fields >= FIELDS_SUB && (want.sub != seen.sub || want.band[1] != seen.band[1] ||
                                 want.cflag[1] != seen.cflag[1])) return 1'b0;
    if (fields >= FIELDS_QUEUE && (want.queue != seen.queue || want.len != seen.len || want.debit != seen.debit ||
                                   want.band[0] != seen.band[0] || want.cflag[0] != seen.cflag[0])) return 1'b0;
    if (fields >= FIELDS_ALL && want.cflag[2] != seen.cflag[2]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int model_find_slot(input longint report);
    foreach (model_slots[i]) if (model_slots[i].report == report) return i;
    return -1;
  endfunction

  // ==========================================================================
  // Port select, phase 0
  // ==========================================================================
  task automatic model_choose(input int left_out, output bit used, output int port, output bit prio,
                              output int group, output int gband);
    bit any_band[4][3];
    bit prio_work[4];
    bit normal_work[4];
    bit any_prio;
    int band;

    used  = 1'b0;
    port  = 0;
    prio  = 1'b0;
    group = 0;
    gband = LIST_NONE;
    for (int p = 0; p < 4; p++)
      for (int b = 0; b < 3; b++) any_band[p][b] = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++)
      for (int b = 0; b < 3; b++)
        if (g != left_out && model_in_band(g, b)) any_band[model_port_of(g)][b] = 1'b1;
    any_prio = 1'b0;
    for (int p = 0; p < 4; p++) begin
      prio_work[p]   = any_band[p][LIST_PRIO] && model_credit[p][1] > 0;
      normal_work[p] = (any_band[p][LIST_COMMITTED] || any_band[p][LIST_EXCESS]) && model_credit[p][0] > 0;
      any_prio      |= prio_work[p];
    end

    port = -1;
    for (int k = 0; k < 4 && port < 0; k++) begin
      int p;
      p = (any_prio ? model_pp : model_pn) + k;
      p = p % 4;
      if (any_prio ? prio_work[p] : normal_work[p]) port = p;
    end
    if (port >= 0) begin
      int start;
      prio = any_prio;
      if (any_prio) begin
        band  = LIST_PRIO;
        start = model_rp[port];
      end else if (any_band[port][LIST_COMMITTED]) begin
        band  = LIST_COMMITTED;
        start = model_rc[port];
      end else begin
        band  = LIST_EXCESS;
        start = model_rd[port];
      end
      for (int k = 0; k < NUM_GROUPS; k++) begin
        int g;
        g = (start + k) % NUM_GROUPS;
        if (g != left_out && model_port_of(g) == port && model_in_band(g, band)) begin
          group = g;
          gband = band;
          used  = 1'b1;
          break;
        end
      end
    end
  endtask

  task automatic model_port_select(input longint at);
    model_slot_t slot;
    int          left_out;

    slot.report = at + 4;
    slot.held   = model_act_sub[ACT_RELEASE].size() > RELEASE_HOLD;
    slot.picked = 1'b0;
    slot.moved  = 1'b0;
    slot.list   = LIST_NONE;
    slot.sub    = 0;
    slot.debit  = 0;
    slot.fields = FIELDS_GROUP;
    slot.want   = '{default: 0};
    slot.link_read = LINK_PLAIN;
    slot.alone_pick = 1'b0;
    // Ports with exactly one group in the excess band and none owing, and
    // ports with neither normal band in use and no pick in the check before
    for (int p = 0; p < 4; p++) begin
      int count;
      int lone;
      bit owes;
      bit committed;
      bit picked;
      bit picked_other;
      count     = 0;
      lone      = -1;
      owes      = 1'b0;
      committed = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++)
        if (model_port_of(g) == p) begin
          if (model_in_band(g, LIST_EXCESS)) begin
            count++;
            lone = g;
          end
          if (model_in_band(g, LIST_COMMITTED)) committed = 1'b1;
          if (model_owed[g] > 0) owes = 1'b1;
        end
      picked = model_slots.size() > 0 && model_slots[$].report == at + 2 && model_slots[$].picked &&
               model_slots[$].port == p;
      // An excess pick of another group in the check before can still raise
      // that group's owed count
      picked_other = picked && !model_slots[$].prio && model_slots[$].gband == LIST_EXCESS &&
                     model_slots[$].group != lone;
      slot.alone[p]      = count == 1 && !owes && !picked_other;
      slot.rd_seen[p]    = model_rd[p];
      model_idle_pass[p] = count == 0 && !committed && !picked;
      if (count == 0 && !committed && picked && owes) path_count[PATH_IDLE_AFTER_PICK]++;
    end

    // The group picked one slot ahead is left out of the alternate
    left_out = -1;
    if (model_slots.size() > 0 && model_slots[$].report == at + 2 && model_slots[$].picked)
      left_out = model_slots[$].group;
    model_choose(-1, slot.used, slot.port, slot.prio, slot.group, slot.gband);
    model_choose(left_out, slot.alt_used, slot.alt_port, slot.alt_prio, slot.alt_group, slot.alt_gband);
    model_slots.push_back(slot);
  endtask

  // ==========================================================================
  // Group check, phase 1
  // ==========================================================================
  // Whether the outcome of the pick reported in at + 1, applied in this
  // cycle after the check, rotates its group g
  function automatic bit model_turn_ends(input longint at, input int g);
    int     ahead;
    longint left;
    ahead = model_find_slot(at + 1);
    if (ahead < 0 || !model_slots[ahead].picked || !model_slots[ahead].moved ||
        model_slots[ahead].group != g || model_slots[ahead].gband != LIST_EXCESS) return 1'b0;
    if (model_slots[ahead].alone_pick) return 1'b1;
    if (model_rotated_group == g && model_rotated_at == at - 1) return 1'b0;
    left = model_read_deficit(2, g, model_slots[ahead].port) -
           ((model_slots[ahead].debit > 0) ? model_slots[ahead].debit : 1);
    return left <= 0;
  endfunction

  task automatic model_group_check(input longint at);
    int          i;
    bit          seen;
    bit          pass;
    bit          hand;
    int          p;
    int          g;
    int          n;
    model_record_t r;

    i = model_find_slot(at + 3);
    if (i < 0) return;
    seen = model_records.exists(at + 3);
    if (seen) r = model_records[at + 3];
    p = model_slots[i].port;
    g = model_slots[i].group;
    n = nid(2, g);
    pass = model_slots[i].used && model_in_band(g, model_slots[i].gband);
    // Turn hand-over: the pick one slot ahead ends the turn of the candidate,
    // so the alternate, the next excess group of the port, takes the slot
    hand = pass && model_slots[i].gband == LIST_EXCESS && model_slots[i].alt_used &&
           model_in_band(model_slots[i].alt_group, model_slots[i].alt_gband) && model_turn_ends(at, g);
    // A turn's end whose alternate no longer passes leaves a repeat pick
    if (pass && model_slots[i].gband == LIST_EXCESS && model_slots[i].alt_used && model_slots[i].alt_group != g &&
        !model_in_band(model_slots[i].alt_group, model_slots[i].alt_gband) && model_turn_ends(at, g))
      path_count[PATH_REPEAT_ALT_FAILED]++;
    if (hand) begin
      path_count[PATH_HAND_OVER]++;
      if (model_slots[i].alt_prio || model_slots[i].alt_gband != LIST_EXCESS || model_slots[i].alt_port != p ||
          model_slots[i].alt_group == g)
        model_mismatch($sformatf("hand-over of group %0d to port %0d class %0d group %0d band %0d", g,
                                 model_slots[i].alt_port, model_slots[i].alt_prio, model_slots[i].alt_group,
                                 model_slots[i].alt_gband));
    end
    if (!pass && model_slots[i].used) begin
      int ahead;
      ahead = model_find_slot(at + 1);
      path_alternate(at, g, (ahead >= 0 && model_slots[ahead].picked) ? model_slots[ahead].group : -1,
                     model_margin(2, g) >= 0, model_slots[i].alt_used &&
                     model_in_band(model_slots[i].alt_group, model_slots[i].alt_gband));
    end
    if ((!pass || hand) && model_slots[i].alt_used &&
        model_in_band(model_slots[i].alt_group, model_slots[i].alt_gband)) begin
      model_slots[i].port  = model_slots[i].alt_port;
      model_slots[i].prio  = model_slots[i].alt_prio;
      model_slots[i].group = model_slots[i].alt_group;
      model_slots[i].gband = model_slots[i].alt_gband;
      p    = model_slots[i].port;
      g    = model_slots[i].group;
      n    = nid(2, g);
      pass = 1'b1;
    end
    if (!pass) begin
      if (seen) model_mismatch($sformatf("expected an unused slot at %0d, seen %s", at + 3, model_text(r)));
      return;
    end
    // Holds: release activations are mirrored, refill checks are not
    if (!seen) begin
      if (at - model_disabled <= MODEL_LAG) return;
      if (model_tracing(at))
        $display("model %0d: hold of the slot reported in %0d, port %0d class %0d group %0d band %0d", at, at + 3, p,
                 model_slots[i].prio, g, model_slots[i].gband);
      if (model_slots[i].held) model_holds++;
      else if (at - model_refill_seen <= REFILL_HOLD) model_refill_holds++;
      else model_mismatch($sformatf("slot reported in %0d unused with no hold, expected port %0d class %0d group %0d",
                                    at + 3, p, model_slots[i].prio, g));
      return;
    end
    if (model_slots[i].held) begin
      model_mismatch($sformatf("decision %s while more than %0d release activations wait", model_text(r),
                               RELEASE_HOLD));
      return;
    end

    model_slots[i].want.port    = p;
    model_slots[i].want.prio    = model_slots[i].prio;
    model_slots[i].want.group   = g;
    model_slots[i].want.band[2] = model_code(model_slots[i].gband);
    model_slots[i].want.cflag[2] = model_ch[n] >= 0 && model_slots[i].gband != LIST_EXCESS;
    if (model_tracing(at))
      $display("model %0d: check report %0d port %0d class %0d group %0d band %0d D %0d fresh %0d margin %0d, seen %s",
               at, at + 3, p, model_slots[i].prio, g, model_slots[i].gband, model_deficit[n], model_fresh[n],
               model_margin(2, g), model_text(r));

    // Pick
    if (r.port != p || r.prio != model_slots[i].prio || r.group != g || r.band[2] != model_slots[i].want.band[2]) begin
      model_mismatch($sformatf("group pick expected port %0d class %0d group %0d band %0d, seen %s", p,
                               model_slots[i].prio, g, model_slots[i].want.band[2], model_text(r)));
      return;
    end
    model_slots[i].picked = 1'b1;
    model_credit[p][model_slots[i].prio]--;
    if (model_slots[i].gband == LIST_PRIO) begin
      model_pp    = (p + 1) % 4;
      model_rp[p] = (g + 1) % NUM_GROUPS;
    end else if (model_slots[i].gband == LIST_COMMITTED) begin
      model_pn    = (p + 1) % 4;
      model_rc[p] = (g + 1) % NUM_GROUPS;
    end else begin
      model_pn    = (p + 1) % 4;
      model_rd[p] = g;
      model_slots[i].alone_pick = model_slots[i].alone[p];
      // Groups of the port that the pointer passed on its way to the pick
      for (int k = 0; k < NUM_GROUPS; k++)
        if (k != g && model_port_of(k) == p &&
            (k - model_slots[i].rd_seen[p] + NUM_GROUPS) % NUM_GROUPS <
            (g - model_slots[i].rd_seen[p] + NUM_GROUPS) % NUM_GROUPS)
          model_pick_pass[k] = 1'b1;
    end
    path_pick(at, g, model_margin(2, g));
    model_sum[n] += GROUP_HOLD;
    model_count[n]++;
  endtask

  // Port-level outcome one slot after the pick
  task automatic model_group_outcome(input longint at);
    int i;
    int p;
    int g;
    int n;
    i = model_find_slot(at + 1);
    if (i < 0 || !model_slots[i].picked) return;
    p = model_slots[i].port;
    g = model_slots[i].group;
    n = nid(2, g);
    if (model_tracing(at))
      $display("model %0d: outcome report %0d group %0d moved %0d debit %0d D %0d fresh %0d", at, at + 1, g,
               model_slots[i].moved, model_slots[i].debit, model_deficit[n], model_fresh[n]);
    if (model_slots[i].moved) begin
      model_sum[n] -= GROUP_HOLD - model_slots[i].debit;
      if (model_slots[i].gband == LIST_EXCESS) begin
        bit     again;
        bit     passed;
        bit     moved_on;
        longint quantum;
        int     raise;
        int     ahead;
        again   = model_rotated_group == g && model_rotated_at == at - 1;
        // An excess pick of another group on the port by the check of this
        // cycle keeps its pointer over a rotation
        ahead    = model_find_slot(at + 3);
        moved_on = ahead >= 0 && model_slots[ahead].picked && model_slots[ahead].gband == LIST_EXCESS &&
                   model_slots[ahead].port == p && model_slots[ahead].group != g;
        passed  = model_pick_pass[g];
        quantum = model_quantum(2, g, p);
        raise   = 0;
        // A pick pass of this cycle comes first, and one that finds nothing
        // owed is gone
        if (model_pick_pass[g] && model_owed[g] == 0) model_pick_pass[g] = 1'b0;
        // A debit of zero is charged as one byte
        model_deficit[n]     = model_read_deficit(2, g, p) -
                               ((model_slots[i].debit > 0) ? model_slots[i].debit : 1);
        model_fresh[n]       = 1'b0;
        model_deficit_set[g] = 1'b1;
        if (model_slots[i].alone_pick) begin
          // A group alone in the band leaves no debt
          model_fresh[n]      = 1'b1;
          if (!moved_on) model_rd[p] = (g + 1) % NUM_GROUPS;
          else path_count[PATH_ROTATE_UNDER_PICK]++;
          model_rotated_group = g;
          model_rotated_at    = at + 1;
        end else if (model_deficit[n] <= 0) begin
          int quanta;
          quanta            = model_quanta(model_deficit[n], quantum);
          model_deficit[n] += quanta * quantum;
          // A repeat pick used the next turn as well
          raise = again ? quanta : quanta - 1;
          if (!again) begin
            if (!moved_on) model_rd[p] = (g + 1) % NUM_GROUPS;
            else path_count[PATH_ROTATE_UNDER_PICK]++;
            model_rotated_group = g;
            model_rotated_at    = at + 1;
          end
        end
        if (raise > 0) model_owed_raises++;
        path_owed_update(at, g, passed, again, raise);
        model_owed[g] += raise;
        if (model_owed[g] > 131)
          model_mismatch($sformatf("group %0d owes %0d rounds, at most 131", g, model_owed[g]));
      end
    end else begin
      model_sum[n] -= GROUP_HOLD;
      model_count[n]--;
      model_credit[p][model_slots[i].prio]++;
    end
  endtask

  // ==========================================================================
  // Head read, phase 0
  // ==========================================================================
  task automatic model_head_read(input longint at);
    int i;
    int g;
    i = model_find_slot(at + 2);
    if (i < 0 || !model_slots[i].picked) return;
    model_clamp_head = model_clamp;
    g = model_slots[i].group;
    if (model_slots[i].prio) model_slots[i].list = LIST_PRIO;
    else if (model_list[g][LIST_COMMITTED].size() > 0) model_slots[i].list = LIST_COMMITTED;
    else model_slots[i].list = LIST_EXCESS;
    if (model_list[g][model_slots[i].list].size() == 0) model_slots[i].list = LIST_NONE;
    else model_slots[i].sub = model_list[g][model_slots[i].list][0];
    path_head_read(g, model_slots[i].list);
  endtask

  // ==========================================================================
  // Subscriber level, phase 1
  // ==========================================================================
  // Servable is exact for a queue whose backlog stayed within the exact cache
  // depth since it was last empty, and taken from the mask otherwise.
  function automatic model_outcome_t model_evaluate(input int sub, input bit prio, input int list,
                                                    input int port, input int mask, input int group);
    model_outcome_t o;
    bit normal[8];
    bit eligible[8];
    bit committed[8];
    bit servable[8];
    bit waiting[8];
    o.rule  = 6;
    o.found = -1;
    o.qband = LIST_NONE;
    o.waits = 1'b0;
    o.sub_alone   = list == LIST_EXCESS && model_list[group][LIST_EXCESS].size() == 1;
    o.queue_alone = 1'b0;
    o.queue_debt  = 1'b0;
    o.queue_held  = 1'b0;
    o.backlog     = 1'b0;
    for (int c = 0; c < QPS; c++) begin
      int q;
      bit has;
      q            = sub * QPS + c;
      has          = model_backlog[q].size() > 0;
      normal[c]    = model_normal_class(q);
      eligible[c]  = model_pmargin(0, q) >= 0;
      committed[c] = model_pch(0, q) >= 0;
      servable[c]  = has && (!model_deep[q] || mask[c]);
      waiting[c]   = has && !servable[c];
    end

    if (prio) begin
      if (model_prio_en[sub] && servable[0] && eligible[0]) begin
        o.found = 0;
        o.qband = LIST_PRIO;
      end else if (model_prio_en[sub] && waiting[0] && eligible[0]) o.waits = 1'b1;
    end else begin
      for (int k = 0; k < QPS && o.found < 0; k++) begin
        int c;
        c = (model_cp[sub] + k) % QPS;
        if (normal[c] && servable[c] && eligible[c] && committed[c]) begin
          o.found = c;
          o.qband = LIST_COMMITTED;
        end
      end
      if (o.found < 0) begin
        bit open[8];
        bit owing[8];
        bit any_open;
        int candidates;
        any_open = 1'b0;
        for (int c = 0; c < QPS; c++) begin
          bit debt;
          debt     = model_read_deficit(0, sub * QPS + c, port) <= 0;
          open[c]  = normal[c] && eligible[c] && !committed[c] && (servable[c] || waiting[c]);
          owing[c] = normal[c] && !eligible[c] && !committed[c] && servable[c] && debt;
          if (open[c]) any_open = 1'b1;
        end
        candidates = 0;
        for (int c = 0; c < QPS; c++) begin
          if (!any_open) owing[c] = 1'b0;
          if (open[c] || owing[c]) candidates++;
        end
        for (int k = 0; k < QPS; k++) begin
          int c;
          c = (model_xp[sub] + k) % QPS;
          if (open[c] || owing[c]) begin
            if (servable[c]) begin
              o.found = c;
              o.qband = LIST_EXCESS;
            end
            break;
          end
        end
        if (o.qband == LIST_EXCESS) begin
          o.queue_alone = candidates == 1;
          o.queue_debt  = model_read_deficit(0, sub * QPS + o.found, port) <= 0;
          o.queue_held  = !o.queue_alone;
        end
      end
      for (int c = 0; c < QPS; c++) if (normal[c] && eligible[c] && waiting[c]) o.waits = 1'b1;
    end
    for (int c = 0; c < QPS; c++) if (normal[c] && (servable[c] || waiting[c])) o.backlog = 1'b1;

    if (list == LIST_COMMITTED && model_pch(1, sub) < 0) o.rule = 1;
    else if (model_pmargin(1, sub) >= 0 && o.found < 0 && o.waits) o.rule = 2;
    else if (list == LIST_EXCESS && !o.sub_alone && o.backlog && model_read_deficit(1, sub, port) <= 0)
      o.rule = 3;
    else if (model_pmargin(1, sub) < 0 || o.found < 0) o.rule = 4;
    else if (o.qband == LIST_EXCESS && o.queue_held && o.queue_debt) o.rule = 5;
    return o;
  endfunction

  function automatic int model_debit(input int sub, input int len, input int port);
    int value;
    value = len + model_adjust[sub] + int'(cfg_port_overhead[port*OVERHEAD_W +: OVERHEAD_W]);
    return (value < 0) ? 0 : value;
  endfunction

  // Expected record of an outcome
  task automatic model_fill(inout model_slot_t slot, input model_outcome_t o);
    int q;
    slot.want.spent   = o.rule != 6;
    slot.want.sub     = slot.sub;
    slot.want.band[1] = slot.prio ? BAND_PRIO : (model_pch(1, slot.sub) >= 0) ? BAND_COMMITTED : BAND_EXCESS;
    slot.want.cflag[1] = model_pch(1, slot.sub) >= 0;
    slot.fields = FIELDS_SUB;
    if (o.found >= 0 && (o.rule == 1 || o.rule == 3 || o.rule >= 5)) begin
      q = slot.sub * QPS + o.found;
      slot.fields        = (o.rule == 6) ? FIELDS_ALL : FIELDS_QUEUE;
      slot.want.queue    = q;
      slot.want.len      = model_backlog[q][0];
      slot.want.debit    = model_debit(slot.sub, slot.want.len, slot.port);
      slot.want.band[0]  = model_code(o.qband);
      slot.want.cflag[0] = model_pch(0, q) >= 0;
    end
  endtask

  function automatic int model_other(input int list);
    return (list == LIST_COMMITTED) ? LIST_EXCESS : LIST_COMMITTED;
  endfunction

  task automatic model_remove_head(input int group, input int list, input int sub);
    path_edit_made(model_now, group, list, EDIT_REMOVE, model_list[group][list].size());
    void'(model_list[group][list].pop_front());
    model_member[sub][list] = 1'b0;
  endtask

  task automatic model_rotate_head(input int group, input int list);
    int sub;
    sub = model_list[group][list].pop_front();
    model_list[group][list].push_back(sub);
  endtask

  task automatic model_join(input int group, input int list, input int sub);
    model_list[group][list].push_back(sub);
    model_member[sub][list] = 1'b1;
    model_joined[sub][list] = model_now;
  endtask

  // A removed normal head leaves the other normal list too, wherever it
  // stands there. Only a middle entry makes a link write.
  task automatic model_unlink(input int group, input int list, input int sub);
    int at[$];
    int size;
    if (list == LIST_PRIO || !model_member[sub][list]) return;
    at   = model_list[group][list].find_first_index(x) with (x == sub);
    size = model_list[group][list].size();
    if (at.size() == 0) begin
      model_mismatch($sformatf("subscriber %0d is a member of list %0d but not in group %0d", sub, list, group));
      return;
    end
    if (at[0] > 0 && at[0] < size - 1) model_edit_write[list] = 1'b1;
    path_unlink_made(model_now, group, list, sub, at[0], size);
    model_list[group][list].delete(at[0]);
    model_member[sub][list] = 1'b0;
  endtask

  // Pick edits that write a link of their list kind
  task automatic model_edit_rotate(input int group, input int list);
    if (model_list[group][list].size() > 1) model_edit_write[list] = 1'b1;
    path_edit_made(model_now, group, list, EDIT_ROTATE, model_list[group][list].size());
    model_rotate_head(group, list);
  endtask

  task automatic model_edit_move(input int group, input int list, input int sub);
    if (model_list[group][list].size() > 0) model_edit_write[list] = 1'b1;
    path_edit_made(model_now, group, list, EDIT_MOVE, model_list[group][list].size());
    model_join(group, list, sub);
  endtask

  task automatic model_sub_level(input longint at);
    int i;
    i = model_find_slot(at + 1);
    if (i < 0 || !model_slots[i].picked) return;
    model_clamp_pick = 1'b1;
    model_sub_decide(at, i);
    model_clamp_pick = 1'b0;
  endtask

  task automatic model_sub_decide(input longint at, input int i);
    model_record_t  r;
    model_outcome_t o;
    model_outcome_t first;
    model_slot_t    slot;
    int             ambiguous[$];
    int             s;
    int             g;
    int             p;
    int             list;
    bit             matched;
    bit             follows;

    r    = model_records[at + 1];
    slot = model_slots[i];
    g    = slot.group;
    p    = slot.port;
    list = slot.list;

    // Empty list
    if (list == LIST_NONE) begin
      slot.want.spent = 1'b1;
      if (!model_same(slot.want, r, FIELDS_GROUP))
        model_mismatch($sformatf("empty list expected %s, seen %s", model_text(slot.want), model_text(r)));
      else begin
        model_exact_spent++;
        checks++;
      end
      return;
    end

    // Try the deep queues as servable first, then the other ways
    s = slot.sub;
    for (int c = 0; c < QPS; c++)
      if (model_deep[s * QPS + c] && model_backlog[s * QPS + c].size() > 0) ambiguous.push_back(c);
    if (ambiguous.size() > 4) ambiguous = ambiguous[0:3];
    matched = 1'b0;
    for (int combo = 0; combo < (1 << ambiguous.size()) && !matched; combo++) begin
      int mask;
      mask = '1;
      foreach (ambiguous[k]) if (combo[k]) mask[ambiguous[k]] = 1'b0;
      o = model_evaluate(s, slot.prio, list, p, mask, g);
      model_fill(slot, o);
      if (combo == 0) first = o;
      if (model_same(slot.want, r, slot.fields)) begin
        matched = 1'b1;
        if (combo != 0) model_ambiguous++;
      end
    end
    if (!matched) begin
      model_fill(slot, first);
      model_mismatch($sformatf("case %0d expected %s, seen %s", first.rule, model_text(slot.want), model_text(r)));
      return;
    end
    model_slots[i] = slot;
    if (model_tracing(at))
      $display("model %0d: sub level report %0d case %0d list %0d %s", at, at + 1, o.rule, list, model_text(r));
    if (o.rule == 6) model_exact++;
    else model_exact_spent++;
    checks++;
    follows = model_list[g][list].size() > 1;
    path_after_unlink(at, g, list);
    model_apply_sub(i, o);

    // Held link reads that the edit followed to a new head
    follows = follows && (model_list[g][list].size() == 0 || model_list[g][list][0] != s);
    if (follows && slot.link_read == LINK_HELD_HIT) model_held_hits++;
    if (follows && slot.link_read == LINK_HELD_OTHER) model_held_others++;
  endtask

  task automatic model_apply_sub(input int i, input model_outcome_t o);
    int     s;
    int     ns;
    int     g;
    int     p;
    int     list;
    int     q;
    int     nq;
    int     debit;
    int     charge;
    bit     keep;
    bit     left;
    longint quantum;
    s    = model_slots[i].sub;
    ns   = nid(1, s);
    g    = model_slots[i].group;
    p    = model_slots[i].port;
    list = model_slots[i].list;
    q    = (o.found >= 0) ? s * QPS + o.found : 0;
    nq   = nid(0, q);

    case (o.rule)
      1: begin
        model_remove_head(g, LIST_COMMITTED, s);
        if (model_pmargin(1, s) >= 0 && (o.found >= 0 || o.waits)) begin
          if (!model_member[s][LIST_EXCESS]) model_edit_move(g, LIST_EXCESS, s);
        end else if (model_member[s][LIST_EXCESS] && !(model_read_deficit(1, s, p) <= 0 && o.backlog)) begin
          if (!o.backlog) model_write_sub_deficit(s, 0, 1'b1);
          model_unlink(g, LIST_EXCESS, s);
        end
      end
      2: if (list == LIST_COMMITTED) model_edit_rotate(g, list);
      3: begin
        model_write_sub_deficit(s, model_read_deficit(1, s, p) + model_quantum(1, s, p), 1'b0);
        model_edit_rotate(g, list);
      end
      4: begin
        model_remove_head(g, list, s);
        if (list == LIST_EXCESS) begin
          if (o.sub_alone || !o.backlog) model_write_sub_deficit(s, 0, 1'b1);
          model_unlink(g, LIST_COMMITTED, s);
        end else if (list == LIST_COMMITTED && model_member[s][LIST_EXCESS] &&
                     !(model_read_deficit(1, s, p) <= 0 && o.backlog)) begin
          if (!o.backlog) model_write_sub_deficit(s, 0, 1'b1);
          model_unlink(g, LIST_EXCESS, s);
        end
      end
      5: begin
        model_deficit[nq] = model_read_deficit(0, q, p) + model_quantum(0, q, p);
        model_fresh[nq]   = 1'b0;
        model_xp[s]       = (o.found + 1) % QPS;
      end
      default: begin
        debit = model_slots[i].want.debit;
        // A debit of zero lowers a deficit by one
        charge = (debit == 0) ? 1 : debit;
        model_slots[i].moved = 1'b1;
        model_slots[i].debit = debit;

        // Queue and subscriber
        keep = model_pmargin(1, s) - debit >= 0;
        model_sum[nq] += debit;
        model_sum[ns] += debit;
        model_count[nq]++;
        model_count[ns]++;
        void'(model_backlog[q].pop_front());
        if (model_backlog[q].size() == 0) model_deep[q] = 1'b0;
        if (model_cached[q] > 0) model_cached[q]--;
        else model_mismatch($sformatf("queue %0d picked with no cached descriptor", q));
        model_moved_node[0] = q;
        model_moved_node[1] = s;

        // Class pointers and queue deficit
        quantum = model_quantum(0, q, p);
        if (o.qband == LIST_EXCESS && o.queue_alone) begin
          // The only candidate owes no turn: whole quanta bring it above zero
          model_deficit[nq] = model_read_deficit(0, q, p) - charge;
          while (model_deficit[nq] <= 0) model_deficit[nq] += quantum;
          model_xp[s] = (o.found + 1) % QPS;
        end else if (o.qband == LIST_EXCESS) begin
          model_deficit[nq] = model_read_deficit(0, q, p) - charge;
          if (model_deficit[nq] <= 0) begin
            model_deficit[nq] += quantum;
            model_xp[s] = (o.found + 1) % QPS;
          end else model_xp[s] = o.found;
        end else begin
          model_deficit[nq] = model_read_deficit(0, q, p);
          if (o.qband == LIST_COMMITTED) model_cp[s] = (o.found + 1) % QPS;
        end
        model_fresh[nq] = model_backlog[q].size() == 0;

        // Work of the list's kind, and normal backlog, left behind the move
        left = 1'b0;
        for (int c = 0; c < QPS; c++) begin
          int k;
          k = s * QPS + c;
          if (model_normal_class(k) && model_backlog[k].size() > 0) left = 1'b1;
        end
        if (keep) begin
          bit work;
          work = 1'b0;
          for (int c = 0; c < QPS; c++) begin
            int k;
            k = s * QPS + c;
            if (list == LIST_PRIO && c != 0) continue;
            if (list != LIST_PRIO && !model_normal_class(k)) continue;
            if (model_backlog[k].size() > 0 && model_pmargin(0, k) >= 0) work = 1'b1;
          end
          keep = work;
        end

        // List edit
        if (list != LIST_EXCESS) begin
          if (keep) model_edit_rotate(g, list);
          else begin
            model_remove_head(g, list, s);
            if (list == LIST_COMMITTED && model_member[s][LIST_EXCESS] &&
                !(model_read_deficit(1, s, p) <= 0 && left)) begin
              if (!left) model_write_sub_deficit(s, 0, 1'b1);
              model_unlink(g, LIST_EXCESS, s);
                end
          end
        end else if (!keep && (o.sub_alone || !left)) begin
          model_write_sub_deficit(s, model_read_deficit(1, s, p), 1'b1);
          model_remove_head(g, list, s);
          model_unlink(g, LIST_COMMITTED, s);
        end else if (!keep) begin
          // A subscriber left in debt stays in the list and repays it
          longint d;
          d = model_read_deficit(1, s, p) - charge;
          if (d <= 0) d += model_quantum(1, s, p);
          model_write_sub_deficit(s, d, 1'b0);
          if (d <= 0) model_edit_rotate(g, list);
          else begin
            model_remove_head(g, list, s);
            model_unlink(g, LIST_COMMITTED, s);
          end
        end else if (model_pch(1, s) >= 0) begin
          if (!model_member[s][LIST_COMMITTED]) model_edit_move(g, LIST_COMMITTED, s);
        end else if (o.sub_alone) begin
          model_write_sub_deficit(s, model_read_deficit(1, s, p), 1'b1);
        end else begin
          longint d;
          d = model_read_deficit(1, s, p) - charge;
          if (d <= 0) begin
            d += model_quantum(1, s, p);
            model_write_sub_deficit(s, d, 1'b0);
            model_edit_rotate(g, list);
          end else model_write_sub_deficit(s, d, 1'b0);
        end

        // In flight under the record's tag
        if (model_flight_valid[model_records[model_slots[i].report].tag])
          model_mismatch($sformatf("tag %0d reused while in flight", model_records[model_slots[i].report].tag));
        model_flight_valid[model_records[model_slots[i].report].tag] = 1'b1;
        model_flight[model_records[model_slots[i].report].tag].queue = q;
        model_flight[model_records[model_slots[i].report].tag].sub   = s;
        model_flight[model_records[model_slots[i].report].tag].group = g;
        model_flight[model_records[model_slots[i].report].tag].debit = debit;
      end
    endcase

  endtask

  // ==========================================================================
  // Activations
  // ==========================================================================
  // Lists an activation appends to, read with every update of its cycle
  function automatic int model_append_want(input int s);
    int want;
    int ns;
    want = 0;
    ns   = nid(1, s);
    if (s < NUM_SUBSCRIBERS && model_margin(1, s) >= 0) begin
      if (model_prio_en[s] && model_backlog[s * QPS].size() > 0 && !model_member[s][LIST_PRIO]) want |= 1;
      if (model_ch[ns] >= 0 && model_normal_backlog(s) && !model_member[s][LIST_COMMITTED]) want |= 2;
      if (model_ch[ns] < 0 && model_normal_backlog(s) && !model_member[s][LIST_EXCESS]) want |= 4;
    end
    return want;
  endfunction

  function automatic string model_sub_text(input int s);
    string depth;
    depth = "";
    for (int c = 0; c < QPS && s < NUM_SUBSCRIBERS; c++) depth = {depth, $sformatf(" %0d", model_backlog[s * QPS + c].size())};
    return $sformatf("margin %0d C_h %0d members %b%b%b priority %0d backlog%s", model_margin(1, s),
                     model_ch[nid(1, s)], model_member[s][2], model_member[s][1], model_member[s][0],
                     model_prio_en[s], depth);
  endfunction

  function automatic bit model_ready(input int kind, input longint at);
    return model_act_sub[kind].size() > 0 && model_act_at[kind][0] < at;
  endfunction

  function automatic int model_bound(input int kind, input int ahead);
    if (kind == ACT_CLASS0) return ahead + 1;
    if (kind == ACT_EXPRESS) return 4 * (ahead + 1);
    return 24 * (ahead + 1);
  endfunction

  // Takes the head of one activation queue and checks its wait, in slots from
  // the first phase 1 cycle after its push up to this one. Withheld services
  // after another are not counted, except for a class 0 notice.
  task automatic model_take(input int kind, input longint at, output int s);
    longint start;
    longint waited;
    int     bound;
    s     = model_act_sub[kind].pop_front();
    start = model_phase0(model_act_at[kind][0]) ? model_act_at[kind][0] + 1 : model_act_at[kind][0] + 2;
    waited  = (at - start) / 2 + 1;
    if (kind != ACT_CLASS0) waited -= model_uncounted - model_act_skip[kind][0];
    bound = model_bound(kind, model_act_ahead[kind][0]);
    if (waited > model_wait_by_kind[kind]) begin
      model_wait_by_kind[kind] = waited;
      model_wait_bound[kind]   = bound;
    end
    if (bound - waited < model_wait_slack[kind]) model_wait_slack[kind] = bound - waited;
    checks++;
    if (waited > bound) begin
      model_over_bound++;
      fail($sformatf("activation of subscriber %0d from queue %0d pushed in %0d waited %0d slots, bound %0d with %0d ahead",
                     s, kind, model_act_at[kind][0], waited, bound, model_act_ahead[kind][0]));
    end
    void'(model_act_at[kind].pop_front());
    void'(model_act_ahead[kind].pop_front());
    void'(model_act_skip[kind].pop_front());
    model_activations++;
    model_served_by_kind[kind]++;
  endtask

  // Up to two activations per slot in the phase 1 cycle. The first comes in
  // a fixed order with class 0 notices ahead of express. The second is
  // express every other time, and otherwise the next queue from RA.
  task automatic model_activate(input longint at);
    int  first_kind;
    int  second_kind;
    int  other;
    int  first_sub;
    int  second_sub;
    int  want;
    int  busy;
    bit  seen;
    int  bits;
    int  seen_sub;
    bit  seen2;
    int  bits2;
    int  seen_sub2;
    bit  table_slot;
    bit  withheld;
    int  order[ACT_QUEUES] = '{ACT_CLASS0, ACT_EXPRESS, ACT_NOTICE, ACT_RELEASE, ACT_QUEUE_WAKE, ACT_SUB_WAKE,
                               ACT_FILL};
    model_served_kind   = -1;
    model_served_sub    = -1;
    model_second_kind   = -1;
    model_second_served = -1;
    seen      = model_append_bits.exists(at + 1);
    bits      = seen ? model_append_bits[at + 1] : 0;
    seen_sub  = seen ? model_append_sub[at + 1] : -1;
    seen2     = model_second_bits.exists(at + 1);
    bits2     = seen2 ? model_second_bits[at + 1] : 0;
    seen_sub2 = seen2 ? model_second_sub[at + 1] : -1;

    busy = 0;
    for (int k = 0; k < ACT_QUEUES; k++) busy += model_ready(k, at);
    if (busy > model_busiest) model_busiest = busy;
    if (busy >= 3) model_crowded++;

    // A second append into an empty list beside a first link write, then an
    // edit link write of that kind, where no buffer is filled or held
    for (int l = 0; l < 3; l++) begin
      if (model_empty_beside[l] && model_edit_write[l]) model_empty_seconds++;
      model_empty_beside[l] = 1'b0;
    end

    // A link buffer still holding its write at the end of this cycle
    withheld = 1'b0;
    for (int l = 0; l < 3; l++) if (model_buffer[l] && model_edit_write[l]) withheld = 1'b1;

    table_slot = model_table_slot.exists(at);
    if (table_slot) begin
      model_table_slot.delete(at);
      if (seen) model_mismatch($sformatf("appends %b of subscriber %0d in the slot of a table access", bits[2:0],
                                         seen_sub));
      if (model_withheld_last) model_mismatch("table access served in the slot after a withheld service");
      if (model_notices_wait >= TABLE_NOTICES)
        model_mismatch($sformatf("table access served while %0d notice activations wait", model_notices_wait));
    end

    first_kind = -1;
    foreach (order[i]) if (first_kind < 0 && model_ready(order[i], at)) first_kind = order[i];
    second_kind = -1;
    if (!table_slot) begin
      other = -1;
      for (int k = 0; k < ACT_CYCLIC && other < 0; k++) begin
        int kind;
        kind = ACT_CLASS0 + (model_ra - ACT_CLASS0 + k) % ACT_CYCLIC;
        if (kind != first_kind && model_ready(kind, at)) other = kind;
      end
      if (first_kind != ACT_EXPRESS && model_ready(ACT_EXPRESS, at) && (!model_ex || other < 0))
        second_kind = ACT_EXPRESS;
      else second_kind = other;
    end
    if (withheld) begin
      model_withheld++;
      if (model_withheld_last) model_uncounted++;
      if (second_kind >= 0) model_delayed++;
      second_kind = -1;
      if (first_kind >= 0 && first_kind != ACT_CLASS0 && first_kind != ACT_NOTICE) begin
        model_delayed++;
        first_kind = -1;
      end
    end
    model_withheld_last = withheld;
    if (table_slot) begin
      second_kind = first_kind;
      first_kind  = -1;
    end
    if (model_tracing(at) && withheld) $display("model %0d: service withheld", at);

    // First activation
    first_sub = -1;
    if (first_kind >= 0) begin
      model_take(first_kind, at, first_sub);
      model_served_kind = first_kind;
      model_served_sub  = first_sub;
      want = model_append_want(first_sub);
      if (model_tracing(at)) $display("model %0d: activation of subscriber %0d from queue %0d appends %b", at,
                                      first_sub, first_kind, want[2:0]);
      if (want != bits || (want != 0 && seen_sub != first_sub))
        model_mismatch($sformatf("activation of subscriber %0d from queue %0d: expected appends %b, seen %b of subscriber %0d (%s)",
                                 first_sub, first_kind, want[2:0], bits[2:0], seen_sub, model_sub_text(first_sub)));
    end else if (seen && !table_slot) begin
      model_mismatch($sformatf("appends %b of subscriber %0d with no activation waiting", bits[2:0], seen_sub));
    end

    // Second activation, nothing when it names the first one's subscriber
    if (second_kind >= 0) begin
      model_take(second_kind, at, second_sub);
      model_second_kind   = second_kind;
      model_second_served = second_sub;
      if (!table_slot) begin
        model_ex = second_kind == ACT_EXPRESS;
        if (!model_ex) model_ra = ACT_CLASS0 + (second_kind - ACT_CLASS0 + 1) % ACT_CYCLIC;
      end
      model_seconds++;
      if (second_sub == first_sub) model_seconds_same++;
      if (table_slot) model_seconds_table++;
      want = second_sub == first_sub ? 0 : model_append_want(second_sub);
      if (model_tracing(at)) $display("model %0d: second activation of subscriber %0d from queue %0d appends %b",
                                      at, second_sub, second_kind, want[2:0]);
      if (want != bits2 || (want != 0 && seen_sub2 != second_sub))
        model_mismatch($sformatf("second activation of subscriber %0d from queue %0d: expected appends %b, seen %b of subscriber %0d (%s)",
                                 second_sub, second_kind, want[2:0], bits2[2:0], seen_sub2,
                                 model_sub_text(second_sub)));
    end else if (seen2) begin
      model_mismatch($sformatf("second appends %b of subscriber %0d with no second activation", bits2[2:0],
                               seen_sub2));
    end

    // A buffer is written in a cycle without another link write of its kind
    for (int l = 0; l < 3; l++) if (!model_edit_write[l]) model_buffer[l] = 1'b0;
  endtask

  function automatic int model_express_rank(input int kind);
    if (kind == ACT_RELEASE) return 0;
    if (kind == ACT_SUB_WAKE) return 1;
    return 2;
  endfunction

  // Pushes of this cycle into the activation queues
  task automatic model_push(input int kind, input int s);
    int last;
    if (model_tracing(model_now))
      $display("model %0d: push subscriber %0d to queue %0d (%0d waiting)", model_now, s, kind, model_act_sub[kind].size());
    // The newest entry of the queue is its tail, or the entry served in this
    // cycle when that emptied the queue.
    last = model_act_sub[kind].size() - 1;
    if (last >= 0 && model_act_sub[kind][last] == s) return;
    if (last < 0 && model_served_kind == kind && model_served_sub == s) return;
    if (last < 0 && model_second_kind == kind && model_second_served == s) return;
    model_act_ahead[kind].push_back(model_act_sub[kind].size());
    model_act_skip[kind].push_back(model_uncounted);
    model_act_sub[kind].push_back(s);
    model_act_at[kind].push_back(model_now);
  endtask

  // The express queue takes one push per cycle: a release, then a subscriber
  // wake-up, then a queue wake-up. Its limits are read at the start of the
  // cycle.
  task automatic model_pushes(input longint at);
    int  kinds[$];
    int  subs[$];
    bit  prios[$];
    int  express;
    bit  room;
    if (model_notice_sub.exists(at)) begin
      int s;
      bit member;
      s = model_notice_sub[at];
      if (model_notice_prio_list[at]) member = model_member[s][LIST_PRIO];
      else member = model_member[s][LIST_COMMITTED] || model_member[s][LIST_EXCESS];
      if (member) begin
        if (model_tracing(at)) $display("model %0d: notice activation of subscriber %0d dropped", at, s);
      end else begin
        model_push(model_notice_kind[at], s);
      end
      model_notice_sub.delete(at);
      model_notice_kind.delete(at);
      model_notice_prio_list.delete(at);
    end
    if (model_fill_sub.exists(at)) begin
      model_push(ACT_FILL, model_fill_sub[at]);
      model_fill_sub.delete(at);
    end

    while (model_release_at.size() > 0 && model_release_at[0] <= at) begin
      kinds.push_back(ACT_RELEASE);
      subs.push_back(model_release_sub.pop_front());
      prios.push_back(model_release_prio.pop_front());
      void'(model_release_at.pop_front());
    end
    foreach (model_push_kind[i]) begin
      kinds.push_back(model_push_kind[i]);
      subs.push_back(model_push_sub[i]);
      prios.push_back(model_start_prio.exists(model_push_sub[i]) ? model_start_prio[model_push_sub[i]] :
                                                                   model_prio_en[model_push_sub[i]]);
    end
    room    = model_notices_wait < EXPRESS_NOTICES && model_express_wait < EXPRESS_WAITING;
    express = -1;
    foreach (kinds[i]) begin
      if (!room || !prios[i]) continue;
      if (express < 0 || model_express_rank(kinds[i]) < model_express_rank(kinds[express])) express = i;
    end
    foreach (kinds[i]) model_push(i == express ? ACT_EXPRESS : kinds[i], subs[i]);
    model_push_kind.delete();
    model_push_sub.delete();
  endtask

  // Fills are taken one per cycle in arrival order, not in a cycle in which a
  // notice arrives, and only while fewer than 12 fill activations wait. A
  // fill applied to a queue with no cached descriptor pushes an activation.
  // A class whose append word was read in each of the last 4,096 cycles
  // holds every fill until a cycle without a read of that class.
  task automatic model_take_fill(input longint at);
    int read = -1;
    bit scrub = 1'b0;
    for (int c = 0; c < QPS; c++) if (model_append_reads[c] >= SCRUB_WAIT) scrub = 1'b1;

    if (model_notice_at.exists(at)) begin
      read = model_notice_class[at];
    end else if (!scrub && model_fill_wait.size() > 0 && model_fill_ready[0] <= at &&
                 model_act_sub[ACT_FILL].size() < FILL_WAITING) begin
      read = model_fill_wait[0] % QPS;
      model_fill_taken[at + 1] = model_fill_wait.pop_front();
      void'(model_fill_ready.pop_front());
    end

    for (int c = 0; c < QPS; c++) begin
      if (c != read) model_append_reads[c] = 0;
      else if (model_append_reads[c] < SCRUB_WAIT) model_append_reads[c]++;
    end
  endtask

  task automatic model_apply_fill(input longint at);
    int q;
    if (!model_fill_taken.exists(at)) return;
    q = model_fill_taken[at];
    model_fill_taken.delete(at);
    if (model_uncached[q] == 0) begin
      model_mismatch($sformatf("fill of queue %0d with no uncached descriptor", q));
      return;
    end
    model_uncached[q]--;
    model_cached[q]++;
    if (model_cached[q] == 1) model_fill_sub[at + 1] = q / QPS;
  endtask

  // The notice filter takes the priority enable at the start of the push
  // cycle, and the list membership as the push cycle leaves it.
  task automatic model_filter(input longint at);
    if (model_notice_sub.exists(at + 1))
      model_notice_prio_list[at + 1] = model_notice_kind[at + 1] == ACT_CLASS0 &&
                                       model_prio_en[model_notice_sub[at + 1]];
  endtask

  // Priority enable and backlog at the start of the cycle, for the releases
  // and subscriber wake-ups applied in it. Their membership is taken when
  // they are applied, after the pick edit or the appends of the cycle.
  task automatic model_start_state(input int s);
    model_start_prio[s]   = model_prio_en[s];
    model_start_back0[s]  = model_backlog[s * QPS].size() > 0;
    model_start_normal[s] = model_normal_backlog(s);
  endtask

  // A release takes its new C_h and the start state of its cycle
  function automatic bit model_release_keep(input int s);
    bit keep;
    bit prio_want;
    bit normal_want;
    prio_want   = model_start_prio[s] && model_start_back0[s] && !model_member[s][LIST_PRIO];
    normal_want = model_start_normal[s] &&
                  !model_member[s][model_ch[nid(1, s)] >= 0 ? LIST_COMMITTED : LIST_EXCESS];
    keep = prio_want || normal_want;
    if (model_tracing(model_now))
      $display("model %0d: release activation of subscriber %0d %s", model_now, s,
               keep ? "passes the filter" : "dropped");
    return keep;
  endfunction

  function automatic bit model_wake_keep(input int s, input bit peak, input bit commit);
    bit keep;
    keep = !((!peak || !model_start_prio[s] || model_member[s][LIST_PRIO]) &&
             model_member[s][commit ? LIST_COMMITTED : LIST_EXCESS]);
    if (model_tracing(model_now))
      $display("model %0d: wake-up activation of subscriber %0d %s", model_now, s,
               keep ? "passes the filter" : "dropped");
    return keep;
  endfunction

  task automatic model_append(input longint at);
    int s;
    int bits;
    int first_group;
    int first_bits;
    first_group = -1;
    first_bits  = 0;
    if (model_append_bits.exists(at) && model_second_bits.exists(at))
      path_appends(at, model_append_sub[at], model_append_bits[at], model_second_sub[at], model_second_bits[at]);
    if (model_append_bits.exists(at)) begin
      s    = model_append_sub[at];
      bits = model_append_bits[at];
      model_append_bits.delete(at);
      model_append_sub.delete(at);
      if (s < NUM_SUBSCRIBERS) first_group = model_group[s];
      first_bits = bits;
      model_join_all(at, s, bits, 0);
    end
    if (model_second_bits.exists(at)) begin
      s    = model_second_sub[at];
      bits = model_second_bits[at];
      if (s < NUM_SUBSCRIBERS && model_group[s] == first_group && (first_bits & bits) != 0) model_seconds_shared++;
      if (first_bits != 0 && bits != 0) model_two_appends++;
      model_second_bits.delete(at);
      model_second_sub.delete(at);
      model_join_all(at, s, bits, 1);
    end
  endtask

  // An append writes a link when its list is not empty before it
  task automatic model_join_all(input longint at, input int s, input int bits, input int which);
    if (s >= NUM_SUBSCRIBERS) return;
    if (model_tracing(at)) $display("model %0d: appends %b subscriber %0d", at, bits[2:0], s);
    for (int b = 0; b < 3; b++) begin
      if (bits[b]) begin
        if (model_list[model_group[s]][b].size() > 0) begin
          model_append_write[which][b] = 1'b1;
          if (which == 1) model_second_tail[b] = model_list[model_group[s]][b][$];
        end else if (which == 1) begin
          model_second_empty[b] = 1'b1;
        end
        path_join(at, model_group[s], b, which);
        model_join(model_group[s], b, s);
        model_appends++;
      end
    end
  endtask

  // Appends of a phase 0 cycle: both activations of the slot writing a link
  // of one kind fill its buffer, and a kind without a link write empties it
  task automatic model_link_buffers();
    for (int l = 0; l < 3; l++) begin
      model_empty_beside[l] = model_append_write[0][l] && model_second_empty[l];
      model_second_empty[l] = 1'b0;
      if (!model_append_write[0][l] && !model_append_write[1][l]) model_buffer[l] = 1'b0;
      if (model_append_write[0][l] && model_append_write[1][l]) begin
        if (model_buffer[l]) model_mismatch($sformatf("link buffer of list kind %0d filled twice", l));
        model_buffer[l]      = 1'b1;
        model_buffer_addr[l] = model_second_tail[l];
        model_buffered++;
      end
      model_append_write[0][l] = 1'b0;
      model_append_write[1][l] = 1'b0;
    end
  endtask

  // A head read of a kind whose buffer stays occupied through the cycle,
  // because an append writes the link port, is answered by the buffer
  task automatic model_held_read(input longint at);
    int i;
    int l;
    i = model_find_slot(at + 2);
    if (i < 0 || !model_slots[i].picked || model_slots[i].list == LIST_NONE) return;
    l = model_slots[i].list;
    if (!model_buffer[l] || !(model_append_write[0][l] || model_append_write[1][l])) return;
    model_slots[i].link_read = (model_slots[i].sub == model_buffer_addr[l]) ? LINK_HELD_HIT : LINK_HELD_OTHER;
    if (model_tracing(at))
      $display("model %0d: head %0d of list kind %0d read with subscriber %0d's link held", at, model_slots[i].sub,
               l, model_buffer_addr[l]);
  endtask

  // ==========================================================================
  // One cycle of the model
  // ==========================================================================
  task automatic model_cycle(input longint at);
    bit phase0;
    bit phase1;
    bit cfg_taken;
    phase0 = model_phase0(at);
    phase1 = model_phase_base >= 0 && !phase0;

    // Margins of the subscribers whose wake-ups are applied in this cycle,
    // before its pick, and the filter state of its releases and wake-ups
    model_wake_margin.delete();
    model_wake_ch.delete();
    model_config_sum.delete();
    model_start_prio.delete();
    model_start_back0.delete();
    model_start_normal.delete();
    foreach (model_events[i]) begin
      if (model_events[i].at > at) break;
      if (model_events[i].kind == EVENT_WAKE && model_events[i].first == 1) begin
        model_wake_margin[model_events[i].second] = model_margin(1, model_events[i].second);
        model_wake_ch[model_events[i].second]     = model_ch[nid(1, model_events[i].second)];
        model_start_state(model_events[i].second);
      end
      if (model_events[i].kind == EVENT_WAKE && model_events[i].first == 0 &&
          !model_start_prio.exists(model_events[i].second / QPS))
        model_start_state(model_events[i].second / QPS);
      if (model_events[i].kind == EVENT_HEADROOM && model_flight_valid[model_events[i].first])
        model_start_state(model_flight[model_events[i].first].sub);
      if (model_events[i].kind == EVENT_CONFIG && model_events[i].first == 1) begin
        model_config_sum[model_events[i].second] = model_sum[nid(1, model_events[i].second)];
        model_start_state(model_events[i].second);
      end
      if (model_events[i].kind == EVENT_CONFIG && model_events[i].first == 0 &&
          !model_start_prio.exists(model_events[i].second / QPS))
        model_start_state(model_events[i].second / QPS);
    end
    model_released_group = -1;
    model_moved_node[0]  = -1;
    model_moved_node[1]  = -1;
    model_take_fill(at);
    if (phase1) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        model_group_empty[g] = !model_normal_lists(g);
        model_deficit_set[g] = 1'b0;
      end
      for (int l = 0; l < 3; l++) model_edit_write[l] = 1'b0;
    end

    // Stages
    if (phase0) begin
      model_head_read(at);
      model_port_select(at);
      // A configuration return waits a cycle and is then taken beside the
      // next headroom return
      cfg_taken = 1'b0;
      if (model_hr_tag.size() > 0 && model_hr_cfg[0] && model_hr_arrival[0] < at) begin
        model_event_t e;
        cfg_taken = 1'b1;
        e.kind   = EVENT_CLAMP_END;
        e.at     = at;
        e.first  = 0;
        e.second = 0;
        e.third  = 0;
        e.hr     = '0;
        e.data   = '0;
        model_post(e);
        e.kind   = EVENT_CONFIG;
        e.first  = model_hr_level[0];
        e.second = model_hr_node[0];
        e.at     = (e.first == 2) ? at + 2 : at + 1;
        e.hr     = model_hr_value.pop_front();
        e.data   = '0;
        void'(model_hr_tag.pop_front());
        void'(model_hr_arrival.pop_front());
        void'(model_hr_cfg.pop_front());
        void'(model_hr_level.pop_front());
        void'(model_hr_node.pop_front());
        model_post(e);
      end
      if (model_hr_tag.size() > 0 && !model_hr_cfg[0] && model_hr_arrival[0] <= at) begin
        model_event_t e;
        e.kind  = EVENT_HEADROOM;
        e.at    = at + 2;
        e.first = model_hr_tag.pop_front();
        e.hr    = model_hr_value.pop_front();
        if (!cfg_taken && model_flight_valid[e.first]) begin
          int grp;
          grp = model_flight[e.first].group;
          e.hr[4 * HR_W +: HR_W] = HR_W'(model_clamp_peak(grp, $signed(e.hr[4 * HR_W +: HR_W])));
          e.hr[5 * HR_W +: HR_W] = HR_W'(model_clamp_commit(grp, $signed(e.hr[5 * HR_W +: HR_W])));
        end
        e.data  = '0;
        void'(model_hr_arrival.pop_front());
        void'(model_hr_cfg.pop_front());
        void'(model_hr_level.pop_front());
        void'(model_hr_node.pop_front());
        model_post(e);
      end
    end
    if (phase1) model_apply_idle_passes(at);
    if (phase1) model_sub_level(at);
    if (phase1 && !model_lost) begin
      model_group_check(at);
      model_group_outcome(at);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (model_group_empty[g] && !model_deficit_set[g]) model_fresh[nid(2, g)] = 1'b1;
      end
    end

    // Updates of this cycle
    if (phase0) model_apply_pick_passes(at);
    model_append(at);
    if (phase0) begin
      model_held_read(at);
      model_link_buffers();
    end
    while (model_events.size() > 0 && model_events[0].at <= at) model_apply(model_events.pop_front());
    model_apply_fill(at);
    model_served_kind  = -1;
    model_second_kind  = -1;
    model_notices_wait = model_act_sub[ACT_CLASS0].size() + model_act_sub[ACT_NOTICE].size();
    model_express_wait = model_act_sub[ACT_EXPRESS].size();
    if (phase1 && !model_lost) model_activate(at);
    model_pushes(at);
    model_filter(at);

    while (model_slots.size() > 0 && model_slots[0].report <= at) void'(model_slots.pop_front());
    if (model_records.exists(at - 8)) model_records.delete(at - 8);
    if (model_notice_at.exists(at)) model_notice_at.delete(at);
    if (model_notice_class.exists(at)) model_notice_class.delete(at);
  endtask

  task automatic model_step();
    model_sample();
    if (model_now == 0) model_now = cycle;
    while (!model_lost && model_now <= cycle - MODEL_LAG) begin
      model_cycle(model_now);
      model_now++;
    end
  endtask
