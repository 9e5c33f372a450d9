// ============================================================================
// tb_sch.sv : scheduler testbench with neighbour models
// ============================================================================

module tb_sch;

`include "etm_params.vh"
`include "etm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer LARGEST_DEBIT = MAX_LEN_LIMIT + 127 + 255;
  localparam integer HR_MAX        = (1 << (HR_W - 1)) - 1;
  localparam integer HR_MIN        = -(1 << (HR_W - 1));
  localparam integer MAX_BURST     = 16744448;
  localparam integer NODES         = NUM_QUEUES + NUM_SUBSCRIBERS + NUM_GROUPS;
  localparam integer QPS           = QUEUES_PER_SUBSCRIBER;
  localparam longint NEVER         = 64'sh3fff_ffff_ffff_ffff;
  localparam longint FLOOR_FIX     = -(64'sd1 <<< 32);

  // A band change reaches a pick within the scheduler's 14 cycles from notice
  // to decision, plus one slot for the list engine.
  localparam integer LIST_DELAY    = 16;
  localparam integer PRIO_LATENCY  = 14;

  // ==========================================================================
  // Clock, reset and DUT ports
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  wire                        init_done;
  reg                         cfg_enable = 1'b0;
  reg                         cfg_mode_100g = 1'b0;
  reg  [4*OVERHEAD_W-1:0]     cfg_port_overhead = '0;
  reg  [4*QUANTUM_W-1:0]      cfg_port_quantum = '0;
  reg                         cfg_tbl_valid = 1'b0;
  reg                         cfg_tbl_write = 1'b0;
  reg  [TBL_ID_W-1:0]         cfg_tbl_id = '0;
  reg  [15:0]                 cfg_tbl_index = '0;
  reg  [TBL_DATA_W-1:0]       cfg_tbl_wdata = '0;
  wire                        sch_tbl_done;
  wire                        sch_tbl_busy;
  wire [TBL_DATA_W-1:0]       sch_tbl_rdata;
  reg                         qtb_sch_len_valid = 1'b0;
  reg  [QUEUE_W-1:0]          qtb_sch_len_queue = '0;
  reg  [DESC_W-1:0]           qtb_sch_len_desc = '0;
  reg  [LEN_W-1:0]            qtb_sch_len_len = '0;
  wire                        sch_dsc_refill_valid;
  wire [HCACHE_CHAIN_W-1:0]   sch_dsc_refill_chain;
  wire                        sch_dsc_refill_start;
  wire [QUEUE_W-1:0]          sch_dsc_refill_queue;
  wire [DESC_W-1:0]           sch_dsc_refill_desc;
  wire [HCACHE_PTR_W-1:0]     sch_dsc_refill_count;
  wire                        sch_dsc_refill_hold;
  reg                         dsc_sch_refill_sent = 1'b0;
  reg  [HCACHE_CHAIN_W-1:0]   dsc_sch_refill_sent_chain = '0;
  reg                         dsc_sch_refill_valid = 1'b0;
  reg  [QUEUE_W-1:0]          dsc_sch_refill_queue = '0;
  reg  [DESC_W-1:0]           dsc_sch_refill_next = '0;
  reg  [LEN_W-1:0]            dsc_sch_refill_len = '0;
  wire                        sch_dec_valid;
  wire [DEC_W-1:0]            sch_dec_data;
  wire                        sch_mon_valid;
  wire                        sch_mon_spent;
  wire [DEC_W-1:0]            sch_mon_data;
  reg                         deq_rel_valid = 1'b0;
  reg  [FET_W-1:0]            deq_rel_data = '0;
  reg                         tok_sch_valid = 1'b0;
  reg                         tok_sch_cfg = 1'b0;
  wire [1:0]                  sch_tok_room;
  reg  [1:0]                  tok_sch_wait = 2'b00;
  reg  [1:0]                  tok_sch_level = '0;
  reg  [15:0]                 tok_sch_node = '0;
  reg  [TAG_W-1:0]            tok_sch_tag = '0;
  reg  [6*HR_W-1:0]           tok_sch_hr = '0;
  reg  [2:0]                  wake_valid = '0;
  wire [2:0]                  wake_ready;
  reg  [15:0]                 wake_node[0:2];
  reg                         wake_kind[0:2];
  reg  [HR_W-1:0]             wake_hr[0:2];
  wire                        sch_init_done;

  assign init_done = sch_init_done;

  etm_sch u_sch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .cfg_enable          (cfg_enable),
      .cfg_mode_100g       (cfg_mode_100g),
      .cfg_port_overhead   (cfg_port_overhead),
      .cfg_port_quantum    (cfg_port_quantum),
      .cfg_tbl_valid       (cfg_tbl_valid),
      .cfg_tbl_write       (cfg_tbl_write),
      .cfg_tbl_id          (cfg_tbl_id),
      .cfg_tbl_index       (cfg_tbl_index),
      .cfg_tbl_wdata       (cfg_tbl_wdata),
      .sch_tbl_done        (sch_tbl_done),
      .sch_tbl_busy        (sch_tbl_busy),
      .sch_tbl_rdata       (sch_tbl_rdata),
      .qtb_sch_len_valid   (qtb_sch_len_valid),
      .qtb_sch_len_queue   (qtb_sch_len_queue),
      .qtb_sch_len_desc    (qtb_sch_len_desc),
      .qtb_sch_len_len     (qtb_sch_len_len),
      .sch_dsc_refill_valid(sch_dsc_refill_valid),
      .sch_dsc_refill_chain(sch_dsc_refill_chain),
      .sch_dsc_refill_start(sch_dsc_refill_start),
      .sch_dsc_refill_queue(sch_dsc_refill_queue),
      .sch_dsc_refill_desc (sch_dsc_refill_desc),
      .sch_dsc_refill_count(sch_dsc_refill_count),
      .sch_dsc_refill_hold (sch_dsc_refill_hold),
      .dsc_sch_refill_sent (dsc_sch_refill_sent),
      .dsc_sch_refill_sent_chain(dsc_sch_refill_sent_chain),
      .dsc_sch_refill_valid(dsc_sch_refill_valid),
      .dsc_sch_refill_queue(dsc_sch_refill_queue),
      .dsc_sch_refill_next (dsc_sch_refill_next),
      .dsc_sch_refill_len  (dsc_sch_refill_len),
      .sch_dec_valid       (sch_dec_valid),
      .sch_dec_data        (sch_dec_data),
      .sch_mon_valid       (sch_mon_valid),
      .sch_mon_spent       (sch_mon_spent),
      .sch_mon_data        (sch_mon_data),
      .deq_rel_valid       (deq_rel_valid),
      .deq_rel_data        (deq_rel_data),
      .deq_sch_budget      ({4{26'h0FFFFFF}}),
      .sch_tok_room        (sch_tok_room),
      .tok_sch_wait        (tok_sch_wait),
      .tok_sch_valid       (tok_sch_valid),
      .tok_sch_cfg         (tok_sch_cfg),
      .tok_sch_level       (tok_sch_level),
      .tok_sch_node        (tok_sch_node),
      .tok_sch_tag         (tok_sch_tag),
      .tok_sch_hr          (tok_sch_hr),
      .whl_q_wake_valid    (wake_valid[0]),
      .sch_whl_q_wake_ready(wake_ready[0]),
      .whl_q_wake_node     (wake_node[0]),
      .whl_q_wake_kind     (wake_kind[0]),
      .whl_q_wake_hr       (wake_hr[0]),
      .whl_s_wake_valid    (wake_valid[1]),
      .sch_whl_s_wake_ready(wake_ready[1]),
      .whl_s_wake_node     (wake_node[1]),
      .whl_s_wake_kind     (wake_kind[1]),
      .whl_s_wake_hr       (wake_hr[1]),
      .whl_g_wake_valid    (wake_valid[2]),
      .sch_whl_g_wake_ready(wake_ready[2]),
      .whl_g_wake_node     (wake_node[2]),
      .whl_g_wake_kind     (wake_kind[2]),
      .whl_g_wake_hr       (wake_hr[2]),
      .sch_init_done       (sch_init_done),
      .sch_fatal           (),
      .sch_ecc_clear       (2'b00),
      .sch_ecc_status      ()
  );

  // ==========================================================================
  // Result bookkeeping
  // ==========================================================================
  longint cycle = 0;
  int     checks = 0;
  int     errors = 0;
  longint max_cycles = 400000;
  string  test_name = "smoke";
  int     trace_group = -1;
  int     trace_sub = -1;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic fail(input string what);
    check(1'b0, what);
  endtask

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  // ==========================================================================
  // Configuration as seen by the testbench
  // ==========================================================================
  int sub_group [NUM_SUBSCRIBERS];
  bit sub_prio  [NUM_SUBSCRIBERS];
  int sub_adj   [NUM_SUBSCRIBERS];
  int grp_port  [NUM_GROUPS];
  int port_ovh  [4];

  function automatic int nid(input int level, input int index);
    if (level == 0) return index;
    if (level == 1) return NUM_QUEUES + index;
    return NUM_QUEUES + NUM_SUBSCRIBERS + index;
  endfunction

  // In 1x100G mode every group is served on port 0 whatever its port field
  function automatic int port_of(input int group);
    return cfg_mode_100g ? 0 : grp_port[group];
  endfunction

  function automatic int debit_of(input int queue, input int len);
    int sub;
    int value;
    sub   = queue / QPS;
    value = len + sub_adj[sub] + port_ovh[port_of(sub_group[sub])];
    return (value < 0) ? 0 : value;
  endfunction

  int     adj_old [NUM_SUBSCRIBERS];
  longint adj_when[NUM_SUBSCRIBERS];

  function automatic int old_debit_of(input int queue, input int len);
    int value;
    value = len + adj_old[queue / QPS] + port_ovh[port_of(sub_group[queue / QPS])];
    return (value < 0) ? 0 : value;
  endfunction

  function automatic bit is_prio_queue(input int queue);
    return (queue % QPS == 0) && sub_prio[queue / QPS];
  endfunction

  // ==========================================================================
  // Token engine model
  // ==========================================================================
  // Buckets and rates carry 8 fraction bits. A rate of -1 is unlimited.
  longint tb_p    [NODES];
  longint tb_c    [NODES];
  longint tb_ts   [NODES];
  longint p_rate  [NODES];
  longint c_rate  [NODES];
  longint p_burst [NODES];
  longint c_burst [NODES];

  // The scheduler keeps its old headroom until the first release after a rate
  // change, so picks made before that are not held to the new bucket.
  longint hr_known[NODES];

  // A test can leave one node to the cycle model alone. The margin checks of
  // this bench take a return when it is sent, which is early only for a
  // return that lowers the margin.
  int unchecked_node = -1;

  // A write that the scheduler saw on its table request first holds every
  // decision after the token engine's write cycle K to the new bucket.
  // Decisions whose subscriber level (group check) is at or before K are
  // exempt.
  bit     write_held = 1'b0;
  longint held_at[NODES];

  function automatic bit held_exempt(input int level, input int n, input longint report);
    return report <= held_at[n] + ((level == 2) ? 3 : 1);
  endfunction

  function automatic bit settled(input int n, input longint at);
    return hr_known[n] != NEVER && at - hr_known[n] > LIST_DELAY && n != unchecked_node;
  endfunction

  task automatic set_rates(input int level, input int index, input real peak, input int peak_burst,
                           input real committed, input int committed_burst);
    int n;
    n = nid(level, index);
    p_rate[n]   = (peak < 0.0) ? -1 : longint'(peak * 256.0);
    c_rate[n]   = (committed < 0.0) ? -1 : longint'(committed * 256.0);
    p_burst[n]  = longint'(peak_burst) * 256;
    c_burst[n]  = longint'(committed_burst) * 256;
    tb_p[n]     = p_burst[n];
    tb_c[n]     = c_burst[n];
    tb_ts[n]    = cycle;
    hr_known[n] = NEVER;
  endtask

  function automatic longint refill(input longint value, input longint rate, input longint burst,
                                    input longint elapsed);
    longint grown;
    if (rate < 0) return burst;
    grown = value + rate * elapsed;
    return (grown > burst) ? burst : grown;
  endfunction

  function automatic int clip_hr(input longint value);
    if (value > HR_MAX) return HR_MAX;
    if (value < HR_MIN) return HR_MIN;
    return int'(value);
  endfunction

  // ==========================================================================
  // Scheduler state model
  // ==========================================================================
  longint m_ph        [NODES];
  longint m_ch        [NODES];
  longint ch_ge0_seen [NODES];
  longint ch_lt0_seen [NODES];
  longint m_infl      [NODES];
  int     m_cnt       [NODES];
  longint last_tok    [NODES];
  longint g_last_pick [NUM_GROUPS];
  int     g_last_debit[NUM_GROUPS];

  typedef struct {
    int     desc;
    int     len;
    longint when;
  } pkt_t;
  pkt_t backlog[NUM_QUEUES][$];

  function automatic bit has_backlog(input int sub);
    for (int c = 0; c < QPS; c++)
      if (backlog[sub * QPS + c].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  typedef struct {
    bit       valid;
    int       queue;
    int       sub;
    int       group;
    int       port;
    bit       prio;
    int       debit;
    bit [2:0] cflag;
    bit [2:0] settled;
    bit       released;
    int       overtaken[3];
    longint   when;
  } flight_t;
  flight_t flight[NUM_TAGS];

  int credit_used[8];

  // The last cycles in which C_h was at or above zero and below zero
  task automatic set_ch(input int n, input longint value);
    if (m_ch[n] >= 0) ch_ge0_seen[n] = cycle;
    else ch_lt0_seen[n] = cycle;
    m_ch[n] = value;
  endtask

  // Committed headroom tests that accept any value held within the pick delay
  function automatic bit ch_ge0(input int n, input longint at);
    return m_ch[n] >= 0 || at - ch_ge0_seen[n] <= LIST_DELAY;
  endfunction

  function automatic bit ch_lt0(input int n, input longint at);
    return m_ch[n] < 0 || at - ch_lt0_seen[n] <= LIST_DELAY;
  endfunction

  function automatic longint group_lag(input int group, input longint at);
    if (at - g_last_pick[group] <= 2) return LARGEST_DEBIT - g_last_debit[group];
    return 0;
  endfunction

  function automatic bit peak_ok(input int level, input int index, input longint at);
    int n;
    n = nid(level, index);
    if (level == 2) return m_ph[n] - m_infl[n] - group_lag(index, at) >= 0;
    return m_ph[n] - m_infl[n] >= 0;
  endfunction

  // ==========================================================================
  // Descriptor store model
  // ==========================================================================
  bit d_used [NUM_DESCRIPTORS];
  int d_queue[NUM_DESCRIPTORS];
  bit d_link [NUM_DESCRIPTORS];
  int d_next [NUM_DESCRIPTORS];
  int d_nlen [NUM_DESCRIPTORS];
  int last_desc[NUM_QUEUES];
  int free_pool[$];

  // ==========================================================================
  // Stimulus and traffic settings
  // ==========================================================================
  typedef struct {
    int queue;
    int len;
  } enq_t;
  enq_t enq_q[$];

  int  keep_q[$];
  int  keep_depth = 8;
  int  keep_next = 0;
  int  len_mode = 0;
  int  len_fixed = 64;
  int  len_min = 64;
  int  len_max = 1500;
  int  len_of[NUM_QUEUES];
  int  queue_len[int];
  int  notice_gap_max = 2;
  int  rel_delay_min = 0;
  int  rel_delay_max = 8;
  int  tok_delay_max = 6;
  bit  rel_hold = 1'b0;
  bit  port_hold[4];
  int  stall_chance = 0;
  int  stall_max = 0;

  function automatic int next_len();
    int r;
    case (len_mode)
      0: return len_fixed;
      1: return $urandom_range(len_max, len_min);
      3: return ($urandom_range(9, 0) == 0) ? 9216 : $urandom_range(len_max, len_min);
      default: begin
        r = $urandom_range(99, 0);
        if (r < 70) return $urandom_range(256, 64);
        if (r < 90) return $urandom_range(1500, 257);
        return $urandom_range(len_max, 1501);
      end
    endcase
  endfunction

  task automatic enqueue(input int queue, input int len);
    enq_t e;
    e.queue = queue;
    e.len   = len;
    enq_q.push_back(e);
  endtask

  // ==========================================================================
  // Active subscribers
  // ==========================================================================
  int act_s[$];
  bit is_act_s[NUM_SUBSCRIBERS];

  task automatic activate(input int sub);
    if (!is_act_s[sub]) begin
      is_act_s[sub] = 1'b1;
      act_s.push_back(sub);
    end
  endtask

  // ==========================================================================
  // Measurement
  // ==========================================================================
  longint dec_count = 0;
  longint prio_count = 0;
  longint mon_count = 0;
  longint spent_count = 0;
  longint stale_spent = 0;
  longint notice_count = 0;
  longint release_count = 0;
  bit     meas_on = 1'b0;
  longint meas_decisions = 0;
  longint meas_spent = 0;
  longint meas_start = 0;
  longint meas_end = 0;
  longint meas_bytes[NUM_QUEUES];
  longint cflag_bytes[NUM_SUBSCRIBERS];
  bit     prio_latency_check = 1'b0;
  int     prio_latency_worst = 0;
  longint last_dec = -100;
  longint last_mon = -100;
  longint last_refill = -100;
  int     refill_gap = 2;
  bit     ever_enabled = 1'b0;
  longint last_enabled = 0;
  int     wake_pick_limit = 0;
  longint wake_seen[NUM_SUBSCRIBERS];

  // Moved decisions of one queue and applied peak wake-ups of one node
  int     pick_log_queue = -1;
  longint pick_log[$];
  int     wake_log_level = -1;
  int     wake_log_node  = -1;
  longint wake_log[$];

  task automatic start_measure();
    meas_on        = 1'b1;
    meas_start     = cycle;
    meas_decisions = 0;
    meas_spent     = 0;
    for (int q = 0; q < NUM_QUEUES; q++) meas_bytes[q] = 0;
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) cflag_bytes[s] = 0;
  endtask

  task automatic stop_measure();
    meas_on  = 1'b0;
    meas_end = cycle;
  endtask

  // ==========================================================================
  // Decision checks
  // ==========================================================================
  task automatic check_band(input int level, input int index, input int band, input bit flag,
                            input bit prio);
    int n;
    string name;
    n    = nid(level, index);
    name = (level == 0) ? "queue" : (level == 1) ? "subscriber" : "group";
    if (prio) begin
      check(band == BAND_PRIO, $sformatf("priority decision: %s %0d band %0d", name, index, band));
      if (flag) check(ch_ge0(n, cycle), $sformatf("%s %0d committed flag set in priority band with C_h %0d",
                                                 name, index, m_ch[n]));
      else check(ch_lt0(n, cycle), $sformatf("%s %0d committed flag clear in priority band with C_h %0d",
                                             name, index, m_ch[n]));
    end else if (band == BAND_COMMITTED) begin
      check(flag, $sformatf("%s %0d served committed without committed flag", name, index));
      check(ch_ge0(n, cycle), $sformatf("%s %0d in committed band with C_h %0d", name, index, m_ch[n]));
    end else if (band == BAND_EXCESS) begin
      check(!flag, $sformatf("%s %0d served excess with committed flag", name, index));
      check(ch_lt0(n, cycle), $sformatf("%s %0d in excess band with C_h %0d", name, index, m_ch[n]));
    end else begin
      fail($sformatf("normal decision: %s %0d band %0d", name, index, band));
    end
  endtask

  task automatic observe_decision();
    logic [DEC_W-1:0] dec;
    int tag, port, group, sub, queue, len, debit, gband, sband, qband;
    bit prio;
    bit [2:0] cflag;
    pkt_t head;
    logic [FET_W-1:0] fet;

    if (!sch_dec_valid) return;
    dec   = sch_dec_data;
    tag   = dec[DEC_TAG_LSB +: TAG_W];
    port  = dec[DEC_PORT_LSB +: PORT_W];
    prio  = dec[DEC_PRIO_BIT];
    group = dec[DEC_GROUP_LSB +: GROUP_W];
    sub   = dec[DEC_SUB_LSB +: SUB_W];
    queue = dec[DEC_QUEUE_LSB +: QUEUE_W];
    len   = dec[DEC_LEN_LSB +: LEN_W];
    debit = dec[DEC_DEBIT_LSB +: DEBIT_W];
    cflag = dec[DEC_CFLAG_LSB +: 3];
    gband = dec[DEC_GBAND_LSB +: BAND_W];
    sband = dec[DEC_SBAND_LSB +: BAND_W];
    qband = dec[DEC_QBAND_LSB +: BAND_W];
    dec_count++;
    if (prio) prio_count++;

    // Slot, enable and path
    check(cycle - last_dec >= 2, $sformatf("two decisions within one slot (cycles %0d and %0d)", last_dec, cycle));
    last_dec = cycle;
    check(ever_enabled && cycle - last_enabled <= LIST_DELAY && init_done,
          "decision while disabled or before init_done");
    if (queue >= NUM_QUEUES) begin
      fail($sformatf("decision for queue %0d beyond the build", queue));
      return;
    end
    check(sub == queue / QPS, $sformatf("decision queue %0d with subscriber %0d", queue, sub));
    check(group == sub_group[queue / QPS], $sformatf("decision subscriber %0d with group %0d, configured %0d",
                                                    sub, group, sub_group[queue / QPS]));
    check(port == port_of(sub_group[queue / QPS]), $sformatf("decision group %0d with port %0d, expected %0d",
                                                          group, port, port_of(sub_group[queue / QPS])));
    check(!cfg_mode_100g || port == 0, $sformatf("decision on port %0d in 1x100G mode", port));
    sub   = queue / QPS;
    group = sub_group[sub];
    port  = port_of(group);
    check(prio == is_prio_queue(queue), $sformatf("queue %0d decided with credit class %0d", queue, prio));

    // Exactly once, in order, length and debit
    if (backlog[queue].size() == 0) begin
      fail($sformatf("decision for queue %0d without backlog", queue));
      return;
    end
    head = backlog[queue].pop_front();
    check(len == head.len, $sformatf("queue %0d: length %0d, expected %0d (descriptor %0d)",
                                     queue, len, head.len, head.desc));
    // An adjustment write reaches picks within the table delay
    if (cycle - adj_when[sub] <= LIST_DELAY && debit == old_debit_of(queue, head.len)) begin
      debit = old_debit_of(queue, head.len);
    end else begin
      check(debit == debit_of(queue, head.len), $sformatf("queue %0d: debit %0d, expected %0d",
                                                          queue, debit, debit_of(queue, head.len)));
      debit = debit_of(queue, head.len);
    end

    // Credits and tag
    check(credit_used[port*2 + prio] < (prio ? PRIO_CREDIT : NORMAL_CREDIT),
          $sformatf("port %0d class %0d decided without credit", port, prio));
    credit_used[port*2 + prio]++;
    check(!flight[tag].valid, $sformatf("tag %0d reused while in flight", tag));

    // Peak headroom minus in-flight debits at every level
    if (settled(nid(0, queue), cycle)) check(peak_ok(0, queue, cycle), $sformatf("queue %0d picked with P_h %0d and %0d in flight",
                                              queue, m_ph[nid(0, queue)], m_infl[nid(0, queue)]));
    if (settled(nid(1, sub), cycle)) check(peak_ok(1, sub, cycle), $sformatf("subscriber %0d picked with P_h %0d and %0d in flight",
                                            sub, m_ph[nid(1, sub)], m_infl[nid(1, sub)]));
    if (settled(nid(2, group), cycle)) check(peak_ok(2, group, cycle), $sformatf("group %0d picked with P_h %0d, %0d in flight and lag %0d",
                                              group, m_ph[nid(2, group)], m_infl[nid(2, group)],
                                              group_lag(group, cycle)));

    // Bands and committed flags
    check_band(0, queue, qband, cflag[0], prio);
    check_band(1, sub, sband, cflag[1], prio);
    check_band(2, group, gband, cflag[2], prio);

    if (prio && prio_latency_check) begin
      if (cycle - head.when > prio_latency_worst) prio_latency_worst = int'(cycle - head.when);
      check(cycle - head.when <= PRIO_LATENCY, $sformatf("priority queue %0d picked %0d cycles after its notice",
                                                         queue, cycle - head.when));
    end
    if (wake_pick_limit > 0 && wake_seen[sub] != NEVER) begin
      check(cycle - wake_seen[sub] <= wake_pick_limit,
            $sformatf("subscriber %0d picked %0d cycles after its wake-up", sub, cycle - wake_seen[sub]));
      wake_seen[sub] = NEVER;
    end

    // In-flight entry
    flight[tag].valid = 1'b1;
    flight[tag].queue = queue;
    flight[tag].sub   = sub;
    flight[tag].group = group;
    flight[tag].port  = port;
    flight[tag].prio  = prio;
    flight[tag].debit = debit;
    flight[tag].cflag = cflag;
    flight[tag].settled = {settled(nid(2, group), cycle) && !held_exempt(2, nid(2, group), cycle),
                           settled(nid(1, sub), cycle) && !held_exempt(1, nid(1, sub), cycle),
                           settled(nid(0, queue), cycle) && !held_exempt(0, nid(0, queue), cycle)};
    flight[tag].when  = cycle;
    flight[tag].released = 1'b0;
    for (int level = 0; level < 3; level++) flight[tag].overtaken[level] = 0;
    m_infl[nid(0, queue)] += debit;
    m_infl[nid(1, sub)]   += debit;
    m_infl[nid(2, group)] += debit;
    m_cnt[nid(0, queue)]++;
    m_cnt[nid(1, sub)]++;
    m_cnt[nid(2, group)]++;
    if (sub == trace_sub)
      $display("trace %0d: pick tag %0d queue %0d debit %0d bands %0d/%0d/%0d cflag %b, sub P_h %0d C_h %0d in flight %0d",
               cycle, tag, queue, debit, gband, sband, qband, cflag, m_ph[nid(1, sub)], m_ch[nid(1, sub)],
               m_infl[nid(1, sub)]);
    if (group == trace_group)
      $display("trace %0d: pick tag %0d queue %0d debit %0d, group P_h %0d in flight %0d", cycle, tag, queue, debit,
               m_ph[nid(2, group)], m_infl[nid(2, group)]);
    g_last_pick[group]  = cycle;
    g_last_debit[group] = debit;

    if (queue == pick_log_queue) pick_log.push_back(cycle);
    if (meas_on) begin
      meas_decisions++;
      meas_bytes[queue] += debit;
      if (cflag[1]) cflag_bytes[sub] += debit;
    end

    // Fetched record to staging
    fet = '0;
    fet[DEC_W-1:0] = dec;
    fet[FET_DESC_LSB +: DESC_W] = head.desc;
    fet[FET_HANDLE_LSB +: HANDLE_W] = $urandom;
    stage_push(port*2 + prio, fet);
  endtask

  task automatic observe_monitor();
    if (!sch_mon_valid) return;
    mon_count++;
    check(cycle - last_mon >= 2, "two monitor pulses within one slot");
    last_mon = cycle;
    if (sch_mon_spent) begin
      spent_count++;
      if (meas_on) meas_spent++;
      if (meas_on && sch_mon_data[DEC_SBAND_LSB+:BAND_W] != 0 &&
          !has_backlog(int'(sch_mon_data[DEC_SUB_LSB+:SUB_W])))
        stale_spent++;
    end
  endtask

  // A done answers a request held until it
  task automatic observe_table();
    if (sch_tbl_done) check(cfg_tbl_valid, "table done without a request");
  endtask

  // ==========================================================================
  // Queue table stand-in: length notices
  // ==========================================================================
  longint last_notice = -100;
  int     notice_gap = 2;

  task automatic drive_notice();
    enq_t e;
    bit   have;
    int   idx;
    int   d;
    pkt_t p;

    qtb_sch_len_valid <= 1'b0;
    if (cycle - last_notice < notice_gap) return;
    if (free_pool.size() == 0) return;
    have = 1'b0;
    if (enq_q.size() > 0) begin
      e    = enq_q.pop_front();
      have = 1'b1;
    end else if (keep_q.size() > 0) begin
      int best;
      best = -1;
      for (int k = 0; k < keep_q.size(); k++) begin
        int q;
        q = keep_q[(keep_next + k) % keep_q.size()];
        if (backlog[q].size() < keep_depth && (best < 0 || backlog[q].size() < backlog[best].size())) best = q;
      end
      if (best >= 0) begin
        e.queue   = best;
        e.len     = queue_len.exists(best) ? queue_len[best] :
                    (len_of[best] > 0) ? len_of[best] : next_len();
        have      = 1'b1;
        keep_next = (keep_next + 1) % keep_q.size();
      end
    end
    if (!have) return;

    idx = $urandom_range(free_pool.size() - 1, 0);
    d   = free_pool[idx];
    free_pool.delete(idx);
    d_used[d]  = 1'b1;
    d_queue[d] = e.queue;
    d_link[d]  = 1'b0;
    if (last_desc[e.queue] >= 0) begin
      d_link[last_desc[e.queue]] = 1'b1;
      d_next[last_desc[e.queue]] = d;
      d_nlen[last_desc[e.queue]] = e.len;
    end
    last_desc[e.queue] = d;
    p.desc = d;
    p.len  = e.len;
    p.when = cycle + 1;
    backlog[e.queue].push_back(p);
    notice_count++;

    qtb_sch_len_valid <= 1'b1;
    qtb_sch_len_queue <= QUEUE_W'(e.queue);
    qtb_sch_len_desc  <= DESC_W'(d);
    qtb_sch_len_len   <= LEN_W'(e.len);
    last_notice = cycle;
    notice_gap  = (notice_gap_max > 2) ? $urandom_range(notice_gap_max, 2) : 2;
  endtask

  // ==========================================================================
  // Descriptor store stand-in: refill chains
  // ==========================================================================
  typedef struct {
    int     chain;
    int     queue;
    int     next;
    int     len;
    longint due;
  } refill_t;
  refill_t refill_q[$];
  longint  refill_last_due = 0;
  int      refill_count = 0;
  int      refill_chained = 0;
  bit      chain_live[HCACHE_CHAINS];
  bit      chain_first[HCACHE_CHAINS];
  int      chain_queue[HCACHE_CHAINS];
  int      chain_pos[HCACHE_CHAINS];
  int      chain_left[HCACHE_CHAINS];
  int      chain_flight[HCACHE_CHAINS];
  int      chain_rr = 0;

  task automatic observe_refill();
    refill_t r;
    int k;
    int d;
    dsc_sch_refill_sent <= 1'b0;

    // Requests start a chain at the cache-tail or add reads to it
    if (sch_dsc_refill_valid) begin
      k = sch_dsc_refill_chain;
      check(sch_dsc_refill_count != 0, $sformatf("refill request of no reads on chain %0d", k));
      if (sch_dsc_refill_start) begin
        check(chain_left[k] == 0 && chain_flight[k] == 0,
              $sformatf("chain %0d started with %0d reads left and %0d answers owed", k,
                        chain_left[k], chain_flight[k]));
        chain_live[k]  = 1'b1;
        chain_first[k] = 1'b1;
        chain_queue[k] = sch_dsc_refill_queue;
        chain_pos[k]   = sch_dsc_refill_desc;
        chain_left[k]  = sch_dsc_refill_count;
      end else begin
        check(chain_live[k], $sformatf("reads added to chain %0d, which was never started", k));
        chain_left[k] += sch_dsc_refill_count;
      end
    end

    // One read per slot, round robin over the chains with reads left
    if (sch_dsc_refill_hold || cycle - last_refill < refill_gap) return;
    k = -1;
    for (int n = HCACHE_CHAINS - 1; n >= 0; n--) begin
      if (chain_left[(chain_rr + n) % HCACHE_CHAINS] != 0) k = (chain_rr + n) % HCACHE_CHAINS;
    end
    if (k < 0) return;
    chain_rr = (k + 1) % HCACHE_CHAINS;
    d = chain_pos[k];
    last_refill = cycle;
    refill_count++;
    refill_chained += !chain_first[k];
    chain_first[k] = 1'b0;
    chain_left[k]--;
    chain_flight[k]++;
    dsc_sch_refill_sent       <= 1'b1;
    dsc_sch_refill_sent_chain <= HCACHE_CHAIN_W'(k);

    r.chain = k;
    r.queue = chain_queue[k];
    r.next  = 0;
    r.len   = 0;
    if (d >= NUM_DESCRIPTORS || !d_used[d]) begin
      fail($sformatf("refill of queue %0d reads descriptor %0d that is not linked", r.queue, d));
    end else if (d_queue[d] != r.queue) begin
      fail($sformatf("refill of queue %0d reads descriptor %0d of queue %0d", r.queue, d, d_queue[d]));
    end else if (!d_link[d]) begin
      fail($sformatf("refill of queue %0d reads descriptor %0d, which has no successor", r.queue, d));
    end else begin
      r.next = d_next[d];
      r.len  = d_nlen[d];
    end
    chain_pos[k] = r.next;
    r.due = cycle + 1 + $urandom_range(2, 0);
    if (r.due <= refill_last_due) r.due = refill_last_due + 1;
    refill_last_due = r.due;
    refill_q.push_back(r);
  endtask

  task automatic drive_refill();
    refill_t r;
    dsc_sch_refill_valid <= 1'b0;
    if (refill_q.size() == 0 || refill_q[0].due > cycle) return;
    r = refill_q.pop_front();
    chain_flight[r.chain]--;
    dsc_sch_refill_valid <= 1'b1;
    dsc_sch_refill_queue <= QUEUE_W'(r.queue);
    dsc_sch_refill_next  <= DESC_W'(r.next);
    dsc_sch_refill_len   <= LEN_W'(r.len);
  endtask

  // ==========================================================================
  // Dequeue arbiter stand-in: staging and release
  // ==========================================================================
  typedef struct {
    logic [FET_W-1:0] fet;
    longint           due;
  } stage_t;
  stage_t staging[8][$];
  longint rel_next = 0;
  int     rel_rr = 0;
  longint stall_until = 0;

  task automatic stage_push(input int index, input logic [FET_W-1:0] fet);
    stage_t st;
    st.fet = fet;
    // Fetch takes up to six cycles, and a descriptor is freed at least ten after its pick
    st.due = cycle + 10 + $urandom_range(rel_delay_max, rel_delay_min);
    staging[index].push_back(st);
  endtask

  task automatic drive_release();
    int pick;
    stage_t st;
    deq_rel_valid <= 1'b0;
    if (cycle < rel_next || rel_hold || cycle < stall_until) return;
    if (stall_chance > 0 && $urandom_range(9999, 0) < stall_chance) begin
      stall_until = cycle + $urandom_range(stall_max, 1);
      return;
    end
    pick = -1;
    for (int k = 0; k < 4 && pick < 0; k++) begin
      int p;
      p = (rel_rr + k) % 4;
      if (!port_hold[p] && staging[p*2+1].size() > 0 && staging[p*2+1][0].due <= cycle) pick = p*2 + 1;
    end
    for (int k = 0; k < 4 && pick < 0; k++) begin
      int p;
      p = (rel_rr + k) % 4;
      if (!port_hold[p] && staging[p*2].size() > 0 && staging[p*2][0].due <= cycle) pick = p*2;
    end
    if (pick < 0) return;
    st     = staging[pick].pop_front();
    rel_rr = (pick / 2 + 1) % 4;
    deq_rel_valid <= 1'b1;
    deq_rel_data  <= st.fet;
    rel_next = cycle + 2;
    release_model(st.fet);
  endtask

  // ==========================================================================
  // Token engine and wheel stand-ins
  // ==========================================================================
  typedef struct {
    int                 tag;
    logic [6*HR_W-1:0]  hr;
    longint             due;
    bit                 cfg;
    int                 level;
    int                 node;
  } tokres_t;
  tokres_t tok_q[$];
  longint  tok_last_due = 0;
  longint  tok_last_rel_due = 0;
  longint  tok_next = 0;
  longint  tok_next_rel = 0;

  // Node of a write whose wake-up on the bus is withdrawn, per level
  int      wake_withdraw[3] = '{-1, -1, -1};

  // Pending wake-ups, key = level x 2^17 + node x 2 + kind
  longint wake_due[int];
  int     wake_key[3];

  // A test can hold the group wheel's wake-ups of one group, and offer one
  // peak wake-up of it with the bucket as its headroom
  int     wake_hold_group  = -1;
  bit     wake_force       = 1'b0;
  longint wake_force_hr    = 0;
  longint wake_force_ph    = 0;
  bit     wake_forced      = 1'b0;
  int     wake_taken_held  = 0;

  // Subscriber wake-ups met with subscriber configuration returns
  int     sub_meet_node    = -1;
  longint sub_meet_at      = NEVER;
  longint sub_meet_offered = 0;

  function automatic int wkey(input int level, input int node, input int kind);
    return level * (1 << 17) + node * 2 + kind;
  endfunction

  task automatic release_model(input logic [FET_W-1:0] fet);
    int tag, port, queue, debit, d;
    bit prio;
    bit [2:0] cflag;
    int idx[3];
    tokres_t res;

    tag   = fet[DEC_TAG_LSB +: TAG_W];
    port  = fet[DEC_PORT_LSB +: PORT_W];
    prio  = fet[DEC_PRIO_BIT];
    queue = fet[DEC_QUEUE_LSB +: QUEUE_W];
    debit = fet[DEC_DEBIT_LSB +: DEBIT_W];
    cflag = fet[DEC_CFLAG_LSB +: 3];
    d     = fet[FET_DESC_LSB +: DESC_W];
    release_count++;

    credit_used[port*2 + prio]--;
    d_used[d] = 1'b0;
    d_link[d] = 1'b0;
    if (last_desc[queue] == d) last_desc[queue] = -1;
    free_pool.push_back(d);

    res.due = cycle + 1 + $urandom_range(tok_delay_max, 0);
    if (res.due < tok_last_rel_due + 2) res.due = tok_last_rel_due + 2;
    if (res.due <= tok_last_due) res.due = tok_last_due + 1;
    tok_last_due     = res.due;
    tok_last_rel_due = res.due;
    res.tag   = tag;
    res.hr    = '0;
    res.cfg   = 1'b0;
    res.level = 0;
    res.node  = 0;

    idx[0] = queue;
    idx[1] = queue / QPS;
    idx[2] = sub_group[queue / QPS];

    // A priority release can overtake an older normal decision of the same node.
    // Its debit is then owed by the older one, whose pick did not count it.
    flight[tag].released = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (!flight[t].valid || flight[t].released || flight[t].when > flight[tag].when) continue;
      if (flight[t].queue == idx[0]) flight[t].overtaken[0] += debit;
      if (flight[t].sub == idx[1]) flight[t].overtaken[1] += debit;
      if (flight[t].group == idx[2]) flight[t].overtaken[2] += debit;
    end

    for (int level = 0; level < 3; level++) begin
      int n;
      longint p;
      longint c;
      n = nid(level, idx[level]);
      p = refill(tb_p[n], p_rate[n], p_burst[n], cycle - tb_ts[n]);
      c = (c_rate[n] == 0) ? tb_c[n] : refill(tb_c[n], c_rate[n], c_burst[n], cycle - tb_ts[n]);
      tb_ts[n] = cycle;
      if (flight[tag].settled[level]) check(p + longint'(flight[tag].overtaken[level]) * 256 >= 0, $sformatf("release through level %0d node %0d with peak bucket %0d bytes",
                              level, idx[level], p >>> 8));
      p = p - longint'(debit) * 256;
      if (p < FLOOR_FIX) p = FLOOR_FIX;
      if (cflag[level] && c_rate[n] != 0) begin
        c = c - longint'(debit) * 256;
        if (c < FLOOR_FIX) c = FLOOR_FIX;
      end
      tb_p[n] = p;
      tb_c[n] = c;
      if ((level == 2 && idx[2] == trace_group) || (level == 1 && idx[1] == trace_sub))
        $display("trace %0d: release tag %0d debit %0d, bucket after %0d", cycle, tag, debit, p >>> 8);
      res.hr[(2*level) * HR_W +: HR_W]     = HR_W'(clip_hr(p >>> 8));
      res.hr[(2*level + 1) * HR_W +: HR_W] = HR_W'((c_rate[n] == 0) ? -1 : clip_hr(c >>> 8));

      // Wheel insertions
      if (p < 0) wake_due[wkey(level, idx[level], WAKE_PEAK)] = wake_time(p, p_rate[n], res.due);
      else if (wake_due.exists(wkey(level, idx[level], WAKE_PEAK))) wake_due.delete(wkey(level, idx[level], WAKE_PEAK));
      if (c_rate[n] != 0 && c < 0)
        wake_due[wkey(level, idx[level], WAKE_COMMITTED)] = wake_time(c, c_rate[n], res.due);
      else if (c >= 0 && wake_due.exists(wkey(level, idx[level], WAKE_COMMITTED)))
        wake_due.delete(wkey(level, idx[level], WAKE_COMMITTED));
    end
    tok_q.push_back(res);
  endtask

  // A wake-up leaves the wheel at or after the refill time, and never before
  // the headroom of the same release has had time to be applied.
  function automatic longint wake_time(input longint value, input longint rate, input longint tok_due);
    longint t;
    if (rate < 0) t = cycle;
    else t = cycle + ((-value) + rate - 1) / rate;
    if (t < tok_due + 16) t = tok_due + 16;
    return t;
  endfunction

  // A token engine write: the buckets are refilled at the old rates to the
  // write, capped at the lower of the old and new bursts, and returned to
  // the scheduler as a configuration return. Pending wake-ups move to the
  // new times, and one on the bus is withdrawn.
  task automatic write_rates(input int level, input int index, input real peak, input int peak_burst,
                             input real committed, input int committed_burst);
    int      n;
    longint  new_pb;
    longint  new_cb;
    longint  p;
    longint  c;
    tokres_t res;
    // The token engine starts no write of a queue or subscriber while the
    // scheduler has no room for its activation
    while (level < 2 && !sch_tok_room[level]) begin
      tok_sch_wait[level] <= 1'b1;
      @(posedge clk);
    end
    if (level < 2) tok_sch_wait[level] <= 1'b0;
    n      = nid(level, index);
    new_pb = longint'(peak_burst) * 256;
    new_cb = longint'(committed_burst) * 256;
    p = refill(tb_p[n], p_rate[n], p_burst[n], cycle - tb_ts[n]);
    c = (c_rate[n] == 0) ? tb_c[n] : refill(tb_c[n], c_rate[n], c_burst[n], cycle - tb_ts[n]);
    // An unlimited rate had unbounded tokens, so its bucket starts at the new burst
    if (p > new_pb || p_rate[n] < 0) p = new_pb;
    if (c > new_cb || c_rate[n] < 0) c = new_cb;
    tb_p[n]    = p;
    tb_c[n]    = c;
    tb_ts[n]   = cycle;
    p_rate[n]  = (peak < 0.0) ? -1 : longint'(peak * 256.0);
    c_rate[n]  = (committed < 0.0) ? -1 : longint'(committed * 256.0);
    p_burst[n] = new_pb;
    c_burst[n] = new_cb;
    if (write_held) held_at[n] = cycle;
    else hr_known[n] = NEVER;
    // Decisions in flight at the write are not held to the new bucket
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (flight[t].valid && ((level == 0 && flight[t].queue == index) ||
                              (level == 1 && flight[t].sub == index) ||
                              (level == 2 && flight[t].group == index)))
        flight[t].settled[level] = 1'b0;
    end

    res.due = cycle + 7;
    if (res.due <= tok_last_due) res.due = tok_last_due + 1;
    tok_last_due = res.due;
    res.tag   = 0;
    res.hr    = '0;
    res.cfg   = 1'b1;
    res.level = level;
    res.node  = index;
    res.hr[(2*level) * HR_W +: HR_W]     = HR_W'((p_rate[n] < 0) ? HR_MAX : clip_hr(p >>> 8));
    res.hr[(2*level + 1) * HR_W +: HR_W] = HR_W'((c_rate[n] == 0) ? -1 : clip_hr(c >>> 8));
    tok_q.push_back(res);

    if (p < 0) wake_due[wkey(level, index, WAKE_PEAK)] = wake_time(p, p_rate[n], res.due);
    else if (wake_due.exists(wkey(level, index, WAKE_PEAK))) wake_due.delete(wkey(level, index, WAKE_PEAK));
    if (c_rate[n] != 0 && c < 0)
      wake_due[wkey(level, index, WAKE_COMMITTED)] = wake_time(c, c_rate[n], res.due);
    else if (wake_due.exists(wkey(level, index, WAKE_COMMITTED)))
      wake_due.delete(wkey(level, index, WAKE_COMMITTED));
    wake_withdraw[level] = index;
  endtask

  task automatic drive_tok();
    tokres_t res;
    flight_t f;
    int idx[3];
    tok_sch_valid <= 1'b0;
    tok_sch_cfg   <= 1'b0;
    if (tok_q.size() == 0 || tok_q[0].due > cycle || cycle < tok_next) return;
    if (!tok_q[0].cfg && cycle < tok_next_rel) return;
    res = tok_q.pop_front();
    tok_next = cycle + 1;
    tok_sch_valid <= 1'b1;
    tok_sch_cfg   <= res.cfg;
    tok_sch_level <= 2'(res.level);
    tok_sch_node  <= 16'(res.node);
    tok_sch_tag   <= TAG_W'(res.tag);
    tok_sch_hr    <= res.hr;
    if (res.cfg) begin
      int n;
      n = nid(res.level, res.node);
      m_ph[n] = $signed(res.hr[(2*res.level) * HR_W +: HR_W]);
      set_ch(n, $signed(res.hr[(2*res.level + 1) * HR_W +: HR_W]));
      hr_known[n] = cycle;
      last_tok[n] = cycle;
      if ((res.level == 2 && res.node == trace_group) || (res.level == 1 && res.node == trace_sub))
        $display("trace %0d: configuration return P_h %0d C_h %0d", cycle, m_ph[n], m_ch[n]);

      // The scheduler takes this return in its next phase 0 cycle when the
      // last release return left four or more cycles ago. A wake-up put on
      // the bus in the next cycle is then on the bus in the slot of the return.
      if (res.level == 1 && sub_meet_node >= 0 && cycle >= tok_next_rel + 2) sub_meet_at = cycle + 1;
      return;
    end
    tok_next_rel = cycle + 2;

    f = flight[res.tag];
    if (!f.valid) begin
      fail($sformatf("headroom for tag %0d that is not in flight", res.tag));
      return;
    end
    idx[0] = f.queue;
    idx[1] = f.sub;
    idx[2] = f.group;
    for (int level = 0; level < 3; level++) begin
      int n;
      n = nid(level, idx[level]);
      m_ph[n] = $signed(res.hr[(2*level) * HR_W +: HR_W]);
      if (hr_known[n] == NEVER) hr_known[n] = cycle;
      if (level == 1 && idx[1] == trace_sub)
        $display("trace %0d: headroom tag %0d P_h %0d C_h %0d", cycle, res.tag, m_ph[n], m_ch[n]);
      if (level == 2 && idx[2] == trace_group)
        $display("trace %0d: headroom tag %0d P_h %0d", cycle, res.tag, m_ph[n]);
      set_ch(n, $signed(res.hr[(2*level + 1) * HR_W +: HR_W]));
      m_infl[n] -= f.debit;
      m_cnt[n]--;
      last_tok[n] = cycle;
    end
    flight[res.tag].valid = 1'b0;
  endtask

  task automatic drive_wake();
    bit met;
    for (int level = 0; level < 3; level++) begin
      // A write withdraws a wake-up of its node that is on the bus and not
      // taken, as the wheel does at the write's notice
      if (wake_withdraw[level] >= 0 && wake_valid[level] && !wake_ready[level] &&
          wake_key[level] % (1 << 17) / 2 == wake_withdraw[level]) begin
        wake_valid[level] <= 1'b0;
      end
      wake_withdraw[level] = -1;
      if (level == 2) begin
        meet_drive(met);
        if (met) continue;
      end
      // Handshake of the entry on the bus
      if (wake_valid[level] && wake_ready[level]) begin
        int node;
        int kind;
        int n;
        node = wake_key[level] % (1 << 17) / 2;
        kind = wake_key[level] % 2;
        n    = nid(level, node);
        if ((level == 2 && node == trace_group) || (level == 1 && node == trace_sub))
          $display("trace %0d: wake kind %0d, %0d in flight", cycle, kind, m_cnt[n]);
        if (kind == WAKE_COMMITTED) set_ch(n, 0);
        else if (m_cnt[n] == 0) begin
          m_ph[n] = (level == 2 && wake_forced) ? wake_force_ph : 0;
          if (level == 1 && has_backlog(node)) wake_seen[node] = cycle;
          if (level == wake_log_level && node == wake_log_node) wake_log.push_back(cycle);
        end
        wake_valid[level] <= 1'b0;
        if (level == 2 && wake_forced) wake_taken_held++;
        if (level == 2) wake_forced = 1'b0;
        continue;
      end
      if (wake_valid[level]) continue;

      if (level == 2 && wake_force) begin
        wake_force  = 1'b0;
        wake_forced = 1'b1;
        wake_due.delete(wkey(2, wake_hold_group, WAKE_PEAK));
        wake_key[2]       = wkey(2, wake_hold_group, WAKE_PEAK);
        wake_valid[2]     <= 1'b1;
        wake_node[2]      <= 16'(wake_hold_group);
        wake_kind[2]      <= WAKE_PEAK;
        wake_hr[2]        <= HR_W'(clip_hr(wake_force_hr));
        continue;
      end

      // Earliest due entry of this level
      begin
        int best;
        longint best_due;
        best = -1;
        best_due = NEVER;
        foreach (wake_due[key]) begin
          // Hold an entry while the node's latest headroom may still be in the scheduler's pipeline
          if (level == 2 && key % (1 << 17) / 2 == wake_hold_group) continue;
          if (key / (1 << 17) == level && wake_due[key] <= cycle && wake_due[key] < best_due &&
              cycle - last_tok[nid(level, key % (1 << 17) / 2)] > LIST_DELAY) begin
            // A wake-up of the met subscriber waits for the slot of a subscriber return
            if (level == 1 && key % (1 << 17) / 2 == sub_meet_node && cycle != sub_meet_at) continue;
            best     = key;
            best_due = wake_due[key];
          end
        end
        if (best >= 0) begin
          if (level == 1 && best % (1 << 17) / 2 == sub_meet_node) sub_meet_offered++;
          wake_due.delete(best);
          wake_key[level]   = best;
          wake_valid[level] <= 1'b1;
          wake_node[level]  <= 16'(best % (1 << 17) / 2);
          wake_kind[level]  <= best[0];
          wake_hr[level]    <= '0;
        end
      end
    end
  endtask

  `include "tb_sch_model.svh"
  `include "tb_sch_paths.svh"

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin
      model_step();
      if (cfg_enable) begin
        ever_enabled = 1'b1;
        last_enabled = cycle;
      end
      observe_decision();
      observe_monitor();
      observe_table();
      observe_refill();
      meet_observe();
      drive_wake();
      drive_refill();
      drive_release();
      drive_tok();
      drive_notice();
    end
  end

  // ==========================================================================
  // Configuration table access
  // ==========================================================================
  task automatic tbl_access(input bit write, input int id, input int index, input logic [TBL_DATA_W-1:0] wdata,
                            output bit busy, output logic [TBL_DATA_W-1:0] rdata);
    int waited_cycles;
    @(posedge clk);
    cfg_tbl_valid <= 1'b1;
    cfg_tbl_write <= write;
    cfg_tbl_id    <= TBL_ID_W'(id);
    cfg_tbl_index <= 16'(index);
    cfg_tbl_wdata <= wdata;
    waited_cycles = 0;
    do begin
      @(posedge clk);
      waited_cycles++;
    end while (!sch_tbl_done && waited_cycles < 2000);
    check(sch_tbl_done, $sformatf("table access id %0d index %0d: no done", id, index));
    busy  = sch_tbl_busy;
    rdata = sch_tbl_rdata;
    cfg_tbl_valid <= 1'b0;
    cfg_tbl_write <= 1'b0;
    @(posedge clk);
  endtask

  // Foreign fields are filled with noise so that read data shows only the scheduler's own.
  // The token engine stand-in takes its rates apart from the table, so the rate
  // codes of a table write are both unlimited, which holds no node.
  function automatic logic [TBL_DATA_W-1:0] noise();
    logic [TBL_DATA_W-1:0] v;
    v = {$urandom, $urandom, $urandom, $urandom};
    v[TE_PRATE_LSB +: 16] = 16'hFFFF;
    v[TE_CRATE_LSB +: 16] = 16'hFFFF;
    return v;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] sub_fields(input int group, input bit prio, input int adj,
                                                       input int weight);
    logic [TBL_DATA_W-1:0] v;
    v = '0;
    v[TE_GROUP_LSB +: GROUP_W]   = GROUP_W'(group);
    v[TE_PRIO_EN_BIT]            = prio;
    v[TE_ADJ_LSB +: ADJ_W]       = ADJ_W'(adj);
    v[TE_WEIGHT_LSB +: WEIGHT_W] = WEIGHT_W'(weight);
    return v;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] sub_mask();
    return sub_fields(-1, 1'b1, -1, -1);
  endfunction

  function automatic logic [TBL_DATA_W-1:0] group_fields(input int port, input int weight);
    logic [TBL_DATA_W-1:0] v;
    v = '0;
    v[TE_PORT_LSB +: PORT_W]     = PORT_W'(port);
    v[TE_WEIGHT_LSB +: WEIGHT_W] = WEIGHT_W'(weight);
    return v;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] queue_fields(input int weight);
    logic [TBL_DATA_W-1:0] v;
    v = '0;
    v[TE_WEIGHT_LSB +: WEIGHT_W] = WEIGHT_W'(weight);
    return v;
  endfunction

  task automatic write_sub(input int sub, input int group, input bit prio, input int adj, input int weight,
                           output bit busy);
    logic [TBL_DATA_W-1:0] rdata;
    logic [TBL_DATA_W-1:0] mask;
    mask = sub_mask();
    tbl_access(1'b1, TBL_SUB_CFG, sub, (noise() & ~mask) | sub_fields(group, prio, adj, weight), busy, rdata);
    if (!busy) begin
      adj_old[sub]   = sub_adj[sub];
      adj_when[sub]  = cycle;
      sub_group[sub] = group;
      sub_prio[sub]  = prio;
      sub_adj[sub]   = adj;
    end
  endtask

  task automatic write_group(input int group, input int port, input int weight, output bit busy);
    logic [TBL_DATA_W-1:0] rdata;
    logic [TBL_DATA_W-1:0] mask;
    mask = group_fields(-1, -1);
    tbl_access(1'b1, TBL_GROUP_CFG, group, (noise() & ~mask) | group_fields(port, weight), busy, rdata);
    if (!busy) begin
      grp_port[group]   = port;
    end
  endtask

  task automatic write_queue(input int queue, input int weight);
    logic [TBL_DATA_W-1:0] rdata;
    logic [TBL_DATA_W-1:0] mask;
    bit busy;
    mask = queue_fields(-1);
    tbl_access(1'b1, TBL_QUEUE_CFG, queue, (noise() & ~mask) | queue_fields(weight), busy, rdata);
    check(!busy, $sformatf("queue %0d weight write refused", queue));
  endtask

  task automatic setup_sub(input int sub, input int group, input bit prio, input int adj, input int weight);
    bit busy;
    write_sub(sub, group, prio, adj, weight, busy);
    check(!busy, $sformatf("set-up write of idle subscriber %0d refused", sub));
    activate(sub);
  endtask

  task automatic setup_group(input int group, input int port, input int weight);
    bit busy;
    write_group(group, port, weight, busy);
    check(!busy, $sformatf("set-up write of idle group %0d refused", group));
  endtask

  task automatic setup_port(input int port, input int overhead, input int quantum);
    port_ovh[port] = overhead;
    cfg_port_overhead[port*OVERHEAD_W +: OVERHEAD_W] = OVERHEAD_W'(overhead);
    cfg_port_quantum[port*QUANTUM_W +: QUANTUM_W]    = QUANTUM_W'(quantum);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // ==========================================================================
  // Reset and drain
  // ==========================================================================
  task automatic init_model();
    for (int n = 0; n < NODES; n++) begin
      m_ph[n]        = 0;
      m_ch[n]        = -1;
      ch_ge0_seen[n] = -NEVER;
      ch_lt0_seen[n] = -NEVER;
      m_infl[n]      = 0;
      m_cnt[n]       = 0;
      last_tok[n]    = -NEVER;
      held_at[n]     = -NEVER;
      p_rate[n]      = -1;
      c_rate[n]      = 0;
      p_burst[n]     = longint'(MAX_BURST) * 256;
      c_burst[n]     = longint'(MAX_BURST) * 256;
      tb_p[n]        = p_burst[n];
      tb_c[n]        = c_burst[n];
      tb_ts[n]       = 0;
      hr_known[n]    = -NEVER;
    end
    for (int q = 0; q < NUM_QUEUES; q++) last_desc[q] = -1;
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) begin
      sub_group[s] = 0;
      sub_prio[s]  = 1'b0;
      sub_adj[s]   = 0;
      adj_old[s]   = 0;
      adj_when[s]  = -NEVER;
      wake_seen[s] = NEVER;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grp_port[g]     = 0;
      g_last_pick[g]  = -100;
      g_last_debit[g] = 0;
    end
    for (int d = 0; d < NUM_DESCRIPTORS; d++) begin
      d_used[d] = 1'b0;
      free_pool.push_back(d);
    end
    for (int i = 0; i < 8; i++) credit_used[i] = 0;
    for (int p = 0; p < 4; p++) begin
      port_hold[p]     = 1'b0;
      setup_port(p, 0, 256);
    end
    for (int t = 0; t < NUM_TAGS; t++) flight[t].valid = 1'b0;
    for (int l = 0; l < 3; l++) begin
      wake_node[l] = '0;
      wake_kind[l] = 1'b0;
      wake_hr[l]   = '0;
    end
  endtask

  task automatic reset_dut();
    int waited_cycles;
    init_model();
    refill_q.delete();
    for (int k = 0; k < HCACHE_CHAINS; k++) begin
      chain_live[k]   = 1'b0;
      chain_left[k]   = 0;
      chain_flight[k] = 0;
    end
    model_reset();
    path_reset();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    waited_cycles = 0;
    while (!sch_init_done && waited_cycles < 100000) begin
      @(posedge clk);
      waited_cycles++;
    end
    check(sch_init_done, "sch_init_done never rose");
    $display("init_done after %0d cycles", waited_cycles);
  endtask

  function automatic int pending_work();
    int n;
    n = enq_q.size() + tok_q.size();
    for (int i = 0; i < 8; i++) n += staging[i].size();
    foreach (act_s[i]) begin
      for (int c = 0; c < QPS; c++) n += backlog[act_s[i] * QPS + c].size();
    end
    for (int t = 0; t < NUM_TAGS; t++) n += flight[t].valid;
    return n;
  endfunction

  task automatic drain(input int limit);
    int waited_cycles;
    keep_q.delete();
    rel_hold = 1'b0;
    for (int p = 0; p < 4; p++) port_hold[p] = 1'b0;
    stall_chance = 0;
    waited_cycles = 0;
    while (pending_work() > 0 && waited_cycles < limit) begin
      @(posedge clk);
      waited_cycles++;
    end
    check(pending_work() == 0, $sformatf("drain: %0d items left after %0d cycles", pending_work(), limit));
    if (pending_work() > 0) begin
      foreach (act_s[i]) begin
        for (int c = 0; c < QPS; c++) begin
          int q;
          q = act_s[i] * QPS + c;
          if (backlog[q].size() > 0)
            $display("  queue %0d: %0d unpicked, P_h %0d, in flight %0d, sub P_h %0d, group P_h %0d",
                     q, backlog[q].size(), m_ph[nid(0, q)], m_infl[nid(0, q)],
                     m_ph[nid(1, act_s[i])], m_ph[nid(2, sub_group[act_s[i]])]);
        end
      end
    end
    wait_cycles(40);
  endtask

  task automatic final_checks();
    for (int i = 0; i < 8; i++)
      check(credit_used[i] == 0, $sformatf("credits of port %0d class %0d not returned", i / 2, i % 2));
    check(dec_count > 0, "no decision at all");
    check(mon_count - spent_count == dec_count, $sformatf("%0d monitor pulses without spent for %0d decisions",
                                                          mon_count - spent_count, dec_count));
    check(refill_q.size() == 0, "refill answers left");
    check(model_exact > 0, "no decision predicted exactly");
    check(!model_lost, "model lost its place");
    $display("FIGURE %s exact_moved=%0d exact_spent=%0d release_holds=%0d activations=%0d", test_name, model_exact,
             model_exact_spent, model_holds, model_activations);
    $display("FIGURE %s freedoms ambiguous=%0d refill_holds=%0d", test_name, model_ambiguous, model_refill_holds);
    $display("FIGURE %s activations express=%0d class0_notice=%0d notice=%0d release=%0d queue_wake=%0d sub_wake=%0d fill=%0d",
             test_name, model_served_by_kind[ACT_EXPRESS], model_served_by_kind[ACT_CLASS0],
             model_served_by_kind[ACT_NOTICE], model_served_by_kind[ACT_RELEASE], model_served_by_kind[ACT_QUEUE_WAKE],
             model_served_by_kind[ACT_SUB_WAKE], model_served_by_kind[ACT_FILL]);
    $display("FIGURE %s activation_wait express=%0d/%0d class0_notice=%0d/%0d notice=%0d/%0d release=%0d/%0d queue_wake=%0d/%0d sub_wake=%0d/%0d fill=%0d/%0d",
             test_name, model_wait_by_kind[ACT_EXPRESS], model_wait_bound[ACT_EXPRESS], model_wait_by_kind[ACT_CLASS0],
             model_wait_bound[ACT_CLASS0], model_wait_by_kind[ACT_NOTICE], model_wait_bound[ACT_NOTICE],
             model_wait_by_kind[ACT_RELEASE], model_wait_bound[ACT_RELEASE], model_wait_by_kind[ACT_QUEUE_WAKE],
             model_wait_bound[ACT_QUEUE_WAKE], model_wait_by_kind[ACT_SUB_WAKE], model_wait_bound[ACT_SUB_WAKE],
             model_wait_by_kind[ACT_FILL], model_wait_bound[ACT_FILL]);
    $display("FIGURE %s activation_slack express=%0d class0_notice=%0d notice=%0d release=%0d queue_wake=%0d sub_wake=%0d fill=%0d over_bound=%0d",
             test_name, model_wait_slack[ACT_EXPRESS], model_wait_slack[ACT_CLASS0], model_wait_slack[ACT_NOTICE],
             model_wait_slack[ACT_RELEASE], model_wait_slack[ACT_QUEUE_WAKE], model_wait_slack[ACT_SUB_WAKE],
             model_wait_slack[ACT_FILL], model_over_bound);
    $display("FIGURE %s second_activations served=%0d same_subscriber=%0d table_slot=%0d shared_list=%0d",
             test_name, model_seconds, model_seconds_same, model_seconds_table, model_seconds_shared);
    $display("FIGURE %s list_writes two_appends=%0d buffered=%0d withheld=%0d delayed=%0d crowded=%0d busiest=%0d held_hits=%0d held_others=%0d empty_seconds=%0d",
             test_name, model_two_appends, model_buffered, model_withheld, model_delayed, model_crowded,
             model_busiest, model_held_hits, model_held_others, model_empty_seconds);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_sch_fwd_tests.svh"
  `include "tb_sch_drr_tests.svh"
  `include "tb_sch_tests.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("trace_group=%d", trace_group));
    void'($value$plusargs("trace_sub=%d", trace_sub));
    void'($value$plusargs("model_trace=%d", model_trace_from));
    void'($value$plusargs("model_trace_to=%d", model_trace_to));
    $display("test %s", test_name);
    reset_dut();
    run_test(test_name);
    final_checks();
    path_report();
    $display("FIGURE %s decisions=%0d spent=%0d notices=%0d refills=%0d chained=%0d cycles=%0d", test_name,
             dec_count, spent_count, notice_count, refill_count, refill_chained, cycle);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
