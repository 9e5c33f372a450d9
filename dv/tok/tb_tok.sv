// ============================================================================
// tb_tok.sv : token engine testbench with bucket model
// ============================================================================

module tb_tok;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam longint FLOOR     = -(64'sd1 <<< 32);
  localparam longint NO_LIMIT  = 64'sd1 <<< 40;
  localparam longint SPAN      = 64'sd1 <<< 28;
  localparam longint SWEEP_AGE = 64'sd1 <<< 30;
  localparam int     MAX_NODES = 65536;
  localparam int     HR_DELAY  = 8;

  // ==========================================================================
  // Clock, reset, time base
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TIME_W-1:0] now = '0;
  logic [TIME_W-1:0] prev_now = '0;
  longint unsigned jump_pending = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 4000000;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n) begin
      prev_now     <= now;
      now          <= now + 1 + TIME_W'(jump_pending);
      jump_pending <= 0;
    end
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                    cfg_tbl_valid = 1'b0;
  logic                    cfg_tbl_write = 1'b0;
  logic [TBL_ID_W-1:0]     cfg_tbl_id = '0;
  logic [15:0]             cfg_tbl_index = '0;
  logic [TBL_DATA_W-1:0]   cfg_tbl_wdata = '0;
  logic [RATE_CODE_W-1:0]  cfg_tbl_recip_peak = '0;
  logic [RATE_CODE_W-1:0]  cfg_tbl_recip_commit = '0;
  wire                     tok_tbl_done;
  wire [TBL_DATA_W-1:0]    tok_tbl_rdata;
  logic                    deq_rel_valid = 1'b0;
  logic [FET_W-1:0]        deq_rel_data = '0;
  logic [TIME_W-1:0]       deq_rel_time = '0;
  wire                     tok_sch_valid;
  wire                     tok_sch_cfg;
  reg  [1:0]               sch_tok_room = 2'b11;
  wire [1:0]               tok_sch_wait;
  wire [1:0]               tok_sch_level;
  wire [15:0]              tok_sch_node;
  wire [TAG_W-1:0]         tok_sch_tag;
  wire [6*HR_W-1:0]        tok_sch_hr;
  wire                     tok_init_done;

  wire [1:0]        ins_valid[0:2];
  wire [15:0]       ins_node[0:2];
  wire [TIME_W-1:0] ins_ptime[0:2];
  wire              ins_pexact[0:2];
  wire [TIME_W-1:0] ins_ctime[0:2];
  wire              ins_cexact[0:2];
  wire              touch_valid[0:2];
  wire [15:0]       touch_node[0:2];
  logic             eval_valid[0:2];
  wire              eval_ready[0:2];
  logic [15:0]      eval_node[0:2];
  logic             eval_kind[0:2];
  wire              evres_valid[0:2];
  wire [15:0]       evres_node[0:2];
  wire              evres_kind[0:2];
  wire [HR_W-1:0]   evres_hr[0:2];
  wire [TIME_W-1:0] evres_time[0:2];
  wire              evres_exact[0:2];
  wire              evres_stale[0:2];
  wire              notice_valid[0:2];
  wire [15:0]       notice_node[0:2];

  etm_tok u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now),
      .cfg_tbl_valid       (cfg_tbl_valid),
      .cfg_tbl_write       (cfg_tbl_write),
      .cfg_tbl_id          (cfg_tbl_id),
      .cfg_tbl_index       (cfg_tbl_index),
      .cfg_tbl_wdata       (cfg_tbl_wdata),
      .cfg_tbl_recip_peak  (cfg_tbl_recip_peak),
      .cfg_tbl_recip_commit(cfg_tbl_recip_commit),
      .tok_tbl_done        (tok_tbl_done),
      .tok_tbl_rdata       (tok_tbl_rdata),
      .deq_rel_valid       (deq_rel_valid),
      .deq_rel_data        (deq_rel_data),
      .deq_rel_time        (deq_rel_time),
      .sch_tok_room        (sch_tok_room),
      .tok_sch_wait        (tok_sch_wait),
      .tok_sch_valid       (tok_sch_valid),
      .tok_sch_cfg         (tok_sch_cfg),
      .tok_sch_level       (tok_sch_level),
      .tok_sch_node        (tok_sch_node),
      .tok_sch_tag         (tok_sch_tag),
      .tok_sch_hr          (tok_sch_hr),
      .q_ins_valid         (ins_valid[0]),
      .q_ins_node          (ins_node[0]),
      .q_ins_ptime         (ins_ptime[0]),
      .q_ins_pexact        (ins_pexact[0]),
      .q_ins_ctime         (ins_ctime[0]),
      .q_ins_cexact        (ins_cexact[0]),
      .q_touch_valid       (touch_valid[0]),
      .q_touch_node        (touch_node[0]),
      .q_eval_valid        (eval_valid[0]),
      .q_eval_ready        (eval_ready[0]),
      .q_eval_node         (eval_node[0]),
      .q_eval_kind         (eval_kind[0]),
      .q_evres_valid       (evres_valid[0]),
      .q_evres_node        (evres_node[0]),
      .q_evres_kind        (evres_kind[0]),
      .q_evres_hr          (evres_hr[0]),
      .q_evres_time        (evres_time[0]),
      .q_evres_exact       (evres_exact[0]),
      .q_evres_stale       (evres_stale[0]),
      .q_notice_valid      (notice_valid[0]),
      .q_notice_node       (notice_node[0]),
      .s_ins_valid         (ins_valid[1]),
      .s_ins_node          (ins_node[1]),
      .s_ins_ptime         (ins_ptime[1]),
      .s_ins_pexact        (ins_pexact[1]),
      .s_ins_ctime         (ins_ctime[1]),
      .s_ins_cexact        (ins_cexact[1]),
      .s_touch_valid       (touch_valid[1]),
      .s_touch_node        (touch_node[1]),
      .s_eval_valid        (eval_valid[1]),
      .s_eval_ready        (eval_ready[1]),
      .s_eval_node         (eval_node[1]),
      .s_eval_kind         (eval_kind[1]),
      .s_evres_valid       (evres_valid[1]),
      .s_evres_node        (evres_node[1]),
      .s_evres_kind        (evres_kind[1]),
      .s_evres_hr          (evres_hr[1]),
      .s_evres_time        (evres_time[1]),
      .s_evres_exact       (evres_exact[1]),
      .s_evres_stale       (evres_stale[1]),
      .s_notice_valid      (notice_valid[1]),
      .s_notice_node       (notice_node[1]),
      .g_ins_valid         (ins_valid[2]),
      .g_ins_node          (ins_node[2]),
      .g_ins_ptime         (ins_ptime[2]),
      .g_ins_pexact        (ins_pexact[2]),
      .g_ins_ctime         (ins_ctime[2]),
      .g_ins_cexact        (ins_cexact[2]),
      .g_touch_valid       (touch_valid[2]),
      .g_touch_node        (touch_node[2]),
      .g_eval_valid        (eval_valid[2]),
      .g_eval_ready        (eval_ready[2]),
      .g_eval_node         (eval_node[2]),
      .g_eval_kind         (eval_kind[2]),
      .g_evres_valid       (evres_valid[2]),
      .g_evres_node        (evres_node[2]),
      .g_evres_kind        (evres_kind[2]),
      .g_evres_hr          (evres_hr[2]),
      .g_evres_time        (evres_time[2]),
      .g_evres_exact       (evres_exact[2]),
      .g_evres_stale       (evres_stale[2]),
      .g_notice_valid      (notice_valid[2]),
      .g_notice_node       (notice_node[2]),
      .tok_init_done       (tok_init_done),
      .tok_ecc_clear       ('0),
      .tok_ecc_status      ()
  );

  // ==========================================================================
  // Check accounting
  // ==========================================================================
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("t=%0d now=%0d: %s", cycle, now, what);
    end
  endtask

  // ==========================================================================
  // Bucket model
  // ==========================================================================
  // Tokens are kept in 1/256 bytes, as longint.
  int     num_nodes[0:2];
  longint m_tok[0:2][0:1][0:MAX_NODES-1];
  longint m_ts[0:2][0:MAX_NODES-1];
  bit [15:0] m_rate[0:2][0:1][0:MAX_NODES-1];
  bit [15:0] m_recip[0:2][0:1][0:MAX_NODES-1];
  bit [11:0] m_burst[0:2][0:1][0:MAX_NODES-1];
  bit        locked[0:2][0:MAX_NODES-1];

  function automatic longint burst_tokens(bit [11:0] code);
    return longint'(256 + code[7:0]) <<< (code[11:8] + 8);
  endfunction

  function automatic longint refill_tokens(bit [15:0] code, longint elapsed);
    int     e = code[15:11];
    longint product = longint'(2048 + code[10:0]) * elapsed;
    if (e == 0) return 0;
    if (e == 31) return NO_LIMIT;
    if (e >= 21) return product <<< (e - 21);
    return product >>> (21 - e);
  endfunction

  function automatic longint bucket_step(longint token, bit [15:0] rate, longint elapsed,
                                         longint cap, longint debit);
    longint value = token + refill_tokens(rate, elapsed);
    if (value > cap) value = cap;
    value = value - debit;
    if (value < FLOOR) value = FLOOR;
    return value;
  endfunction

  function automatic longint wait_cycles(longint token, bit [15:0] recip, output bit exact);
    int     e = recip[15:11];
    longint product;
    longint cycles;
    exact = 1'b1;
    if (token >= 0 || e == 0) return 0;
    if (e == 31) begin
      exact = 1'b0;
      return SPAN;
    end
    product = (-token) * longint'(2048 + recip[10:0]);
    if (e >= 27) cycles = product <<< (e - 27);
    else cycles = (product + (64'sd1 <<< (27 - e)) - 1) >>> (27 - e);
    if (cycles > SPAN) begin
      exact  = 1'b0;
      cycles = SPAN;
    end
    return cycles;
  endfunction

  // Reciprocal code rounded up, as the configuration unit computes it
  function automatic bit [15:0] recip_of(bit [15:0] rate);
    int     e = rate[15:11];
    int     mant = 2048 + rate[10:0];
    int     shift;
    longint recip_mant;
    int     recip_exp;
    if (e == 0) return RECIP_NEVER;
    if (e == 31) return RECIP_ZERO;
    if (mant == 2048) begin
      shift      = 22;
      recip_mant = 2048;
    end else begin
      shift      = 23;
      recip_mant = ((64'sd1 <<< 23) + mant - 1) / mant;
    end
    recip_exp = 48 - e - shift;
    if (recip_exp < 1) return {5'd1, 11'd0};
    return {5'(recip_exp), 11'(recip_mant - 2048)};
  endfunction

  function automatic real rate_value(bit [15:0] rate);
    real value = real'(2048 + rate[10:0]);
    for (int e = int'(rate[15:11]); e < 29; e++) value = value / 2.0;
    for (int e = 29; e < int'(rate[15:11]); e++) value = value * 2.0;
    return value;
  endfunction

  function automatic bit rate_zero(bit [15:0] rate);
    return rate[15:11] == 5'd0;
  endfunction

  function automatic bit rate_unlimited(bit [15:0] rate);
    return rate[15:11] == 5'h1F;
  endfunction

  function automatic longint elapsed_of(longint now_value, longint stamp);
    return (now_value - stamp) & 64'hFFFF_FFFF;
  endfunction

  function automatic longint headroom(longint token);
    return token >>> 8;
  endfunction

  function automatic bit [HR_W-1:0] hr_bits(longint value);
    return value[HR_W-1:0];
  endfunction

  task automatic model_init();
    for (int level = 0; level < 3; level++) begin
      for (int node = 0; node < MAX_NODES; node++) begin
        m_ts[level][node]         = 0;
        m_tok[level][0][node]     = burst_tokens(BURST_MAX);
        m_tok[level][1][node]     = burst_tokens(BURST_MAX);
        m_rate[level][0][node]    = RATE_UNLIMITED;
        m_rate[level][1][node]    = RATE_ZERO;
        m_recip[level][0][node]   = RECIP_ZERO;
        m_recip[level][1][node]   = RECIP_NEVER;
        m_burst[level][0][node]   = BURST_MAX;
        m_burst[level][1][node]   = BURST_MAX;
        locked[level][node]       = 1'b0;
      end
    end
  endtask

  // Wake-up bounds against the true rate. The reciprocal is rounded up, so
  // the bucket must be back at zero at the wake-up time, and the wait may
  // exceed the ideal one by the reciprocal's rounding and one cycle.
  task automatic check_wait_bounds(int level, int kind, int node, longint token, longint cycles);
    bit [15:0] rate = m_rate[level][kind][node];
    real ideal;
    if (rate_zero(rate) || rate[15:11] == 5'd31) return;
    if (m_recip[level][kind][node] != recip_of(rate)) return;
    check(token + refill_tokens(rate, cycles) >= 0,
          $sformatf("wake-up early: level %0d kind %0d node %0d token %0d wait %0d",
                    level, kind, node, token, cycles));
    if (rate_value(rate) <= 128.0) begin
      ideal = (real'(-token) / 256.0) / rate_value(rate);
      check(real'(cycles) <= ideal * (1.0 + 1.0 / 1024.0) + 1.0,
            $sformatf("wake-up late: level %0d kind %0d node %0d wait %0d ideal %f",
                      level, kind, node, cycles, ideal));
    end
  endtask

  // ==========================================================================
  // Expected results
  // ==========================================================================
  typedef struct {
    bit [TAG_W-1:0]  tag;
    bit [6*HR_W-1:0] hr;
    longint          sent;
  } sch_t;

  typedef struct {
    bit [1:0]        valid;
    bit [15:0]       node;
    bit [TIME_W-1:0] ptime;
    bit              pexact;
    bit [TIME_W-1:0] ctime;
    bit              cexact;
  } ins_t;

  typedef struct {
    bit [15:0]       node;
    bit              kind;
    bit [HR_W-1:0]   hr;
    bit              negative;
    bit [TIME_W-1:0] time_;
    bit              exact;
    longint          issued;
    bit              loose;
  } evres_t;

  // Release entry cycle and node per level, for the notices and the
  // stale marks of evaluation results
  typedef struct {
    longint at;
    int     node;
  } seen_t;

  seen_t  seen_rel[0:2][$];

  // Configuration writes as their notices and returns show them. The write's
  // lane cycle K is the notice cycle less one, or less two when a release
  // took the cycle after the write.
  typedef struct {
    longint          at;
    int              node;
    bit [2*HR_W-1:0] hr;
  } cfg_seen_t;

  typedef struct {
    int     level;
    int     node;
    longint issued;
    longint at;
    bit     stale;
  } stale_t;

  seen_t     seen_write[0:2][$];
  cfg_seen_t cfg_seen[0:2][$];
  stale_t    stale_wait[$];
  int        seen_cfg_returns = 0;
  int        seen_write_marks = 0;
  int     seen_notices = 0;
  int     seen_overtaken = 0;

  sch_t   exp_sch[$];
  ins_t   exp_ins[0:2][$];
  evres_t exp_evres[0:2][$];
  ins_t   touch_seen[0:2][$];
  int     releases_sent = 0;
  int     seen_peak_ins = 0;
  int     seen_commit_ins = 0;
  int     seen_inexact = 0;
  int     seen_cancels = 0;
  int     seen_write_requests = 0;
  int     seen_floor = 0;
  int     seen_cap = 0;
  int     seen_eval_negative = 0;
  int     evals_sent = 0;

  // ==========================================================================
  // Release
  // ==========================================================================
  longint last_release_cycle = -10;

  task automatic model_release(int path[3], int debit, bit [2:0] cflag, bit [TAG_W-1:0] tag,
                               longint rel_time);
    sch_t entry;
    entry.tag  = tag;
    entry.sent = longint'(cycle);
    for (int level = 0; level < 3; level++) begin
      int     node = path[level];
      longint elapsed = elapsed_of(rel_time, m_ts[level][node]);
      longint cdebit = cflag[level] ? longint'(debit) * 256 : 0;
      longint hr_p;
      longint hr_c;
      ins_t   ins;
      bit     exact;
      longint cycles;
      m_tok[level][0][node] = bucket_step(m_tok[level][0][node], m_rate[level][0][node], elapsed,
                                          burst_tokens(m_burst[level][0][node]),
                                          longint'(debit) * 256);
      m_tok[level][1][node] = bucket_step(m_tok[level][1][node], m_rate[level][1][node], elapsed,
                                          burst_tokens(m_burst[level][1][node]), cdebit);
      m_ts[level][node] = rel_time;
      seen_rel[level].push_back('{at: longint'(cycle), node: node});
      if (seen_rel[level].size() > 16) void'(seen_rel[level].pop_front());
      if (m_tok[level][0][node] == FLOOR) seen_floor++;
      if (m_tok[level][0][node] == burst_tokens(m_burst[level][0][node]) - longint'(debit) * 256 &&
          m_rate[level][0][node] != RATE_UNLIMITED && elapsed > 0) seen_cap++;
      hr_c = rate_zero(m_rate[level][1][node]) ? -1 : headroom(m_tok[level][1][node]);
      hr_p = rate_unlimited(m_rate[level][0][node]) ? (longint'(1) <<< (HR_W - 1)) - 1 :
                                                       headroom(m_tok[level][0][node]);
      entry.hr[(2*level)*HR_W+:HR_W]   = hr_bits(hr_p);
      entry.hr[(2*level+1)*HR_W+:HR_W] = hr_bits(hr_c);
      ins.valid  = {!rate_zero(m_rate[level][1][node]) && m_tok[level][1][node] < 0,
                    m_tok[level][0][node] < 0};
      ins.node   = 16'(node);
      ins.ptime  = '0;
      ins.pexact = 1'b1;
      ins.ctime  = '0;
      ins.cexact = 1'b1;
      if (ins.valid[0]) begin
        cycles     = wait_cycles(m_tok[level][0][node], m_recip[level][0][node], exact);
        ins.ptime  = TIME_W'(rel_time + cycles);
        ins.pexact = exact;
        if (exact) check_wait_bounds(level, 0, node, m_tok[level][0][node], cycles);
      end
      if (ins.valid[1]) begin
        bit [15:0] recip = rate_zero(m_rate[level][1][node]) ? RECIP_NEVER :
                           m_recip[level][1][node];
        cycles     = wait_cycles(m_tok[level][1][node], recip, exact);
        ins.ctime  = TIME_W'(rel_time + cycles);
        ins.cexact = exact;
        if (exact) check_wait_bounds(level, 1, node, m_tok[level][1][node], cycles);
      end
      // Every release sends a request per kind, an insertion below zero and
      // otherwise a cancel
      exp_ins[level].push_back(ins);
      if (ins.valid[0]) seen_peak_ins++;
      if (ins.valid[1]) seen_commit_ins++;
      if (ins.valid != 2'b11) seen_cancels++;
      if ((ins.valid[0] && !ins.pexact) || (ins.valid[1] && !ins.cexact)) seen_inexact++;
    end
    exp_sch.push_back(entry);
    releases_sent++;
  endtask

  // Drives one release in the coming cycle, at least one slot after the last
  task automatic send_release(int queue, int sub, int group, int debit, bit [2:0] cflag);
    int path[3];
    bit [TAG_W-1:0] tag = TAG_W'(releases_sent);
    while (longint'(cycle) < last_release_cycle + 2) @(negedge clk);
    path[0] = queue;
    path[1] = sub;
    path[2] = group;
    deq_rel_valid = 1'b1;
    deq_rel_time  = prev_now;
    deq_rel_data  = '0;
    deq_rel_data[DEC_TAG_LSB+:TAG_W]     = tag;
    deq_rel_data[DEC_QUEUE_LSB+:QUEUE_W] = QUEUE_W'(queue);
    deq_rel_data[DEC_SUB_LSB+:SUB_W]     = SUB_W'(sub);
    deq_rel_data[DEC_GROUP_LSB+:GROUP_W] = GROUP_W'(group);
    deq_rel_data[DEC_DEBIT_LSB+:DEBIT_W] = DEBIT_W'(debit);
    deq_rel_data[DEC_CFLAG_LSB+:3]       = cflag;
    deq_rel_data[DEC_LEN_LSB+:LEN_W]     = LEN_W'($urandom);
    deq_rel_data[FET_HANDLE_LSB+:32]     = $urandom;
    model_release(path, debit, cflag, tag, longint'(prev_now));
    last_release_cycle = longint'(cycle);
    @(negedge clk);
    deq_rel_valid = 1'b0;
  endtask

  // ==========================================================================
  // Evaluation requests
  // ==========================================================================
  // Evaluations of a node that is written meanwhile are checked for their
  // stale mark only, because the model takes the write after its bucket read
  int loose_node[0:2] = '{-1, -1, -1};

  task automatic model_eval(int level, int node, bit kind);
    evres_t res;
    longint elapsed = elapsed_of(longint'(now), m_ts[level][node]);
    longint token = bucket_step(m_tok[level][kind][node], m_rate[level][kind][node], elapsed,
                                burst_tokens(m_burst[level][kind][node]), 0);
    bit     czero = kind && rate_zero(m_rate[level][1][node]);
    bit     exact;
    longint cycles;
    longint hr = czero ? -1 : headroom(token);
    bit [15:0] recip = czero ? RECIP_NEVER : m_recip[level][kind][node];
    res.node     = 16'(node);
    res.kind     = kind;
    res.hr       = hr_bits(hr);
    res.negative = hr < 0;
    cycles       = wait_cycles(czero ? -1 : token, recip, exact);
    res.time_    = TIME_W'(longint'(now) + cycles);
    res.exact    = exact;
    res.issued   = longint'(cycle);
    res.loose    = (node == loose_node[level]);
    if (res.negative && exact && !czero) check_wait_bounds(level, kind, node, token, cycles);
    exp_evres[level].push_back(res);
    if (res.negative) seen_eval_negative++;
    evals_sent++;
  endtask

  always @(posedge clk) begin
    for (int level = 0; level < 3; level++) begin
      if (rst_n && eval_valid[level] && eval_ready[level]) begin
        model_eval(level, eval_node[level], eval_kind[level]);
        eval_valid[level] <= 1'b0;
      end
    end
  end

  task automatic start_eval(int level, int node, bit kind);
    eval_node[level]  = 16'(node);
    eval_kind[level]  = kind;
    eval_valid[level] = 1'b1;
  endtask

  // ==========================================================================
  // Output monitors
  // ==========================================================================
  // A release enters the lane in the cycle it is driven, and its notice
  // leaves in that cycle. It overtakes an evaluation that entered before it
  // and whose result has not left yet.
  // A write marks as a release does, and also the evaluations of its node
  // issued in the 16 cycles after it.
  function automatic bit overtaken(int level, int node, longint issued, longint at);
    foreach (seen_rel[level][k]) begin
      if (seen_rel[level][k].node == node && seen_rel[level][k].at > issued &&
          seen_rel[level][k].at < at) begin
        return 1'b1;
      end
    end
    foreach (seen_write[level][k]) begin
      if (seen_write[level][k].node == node &&
          ((seen_write[level][k].at > issued && seen_write[level][k].at < at) ||
           (issued > seen_write[level][k].at && issued <= seen_write[level][k].at + 16))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit release_at(int level, longint at);
    foreach (seen_rel[level][k]) begin
      if (seen_rel[level][k].at == at) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_notice(int level);
    bit expected = 1'b0;
    int node = 0;
    foreach (seen_rel[level][k]) begin
      if (seen_rel[level][k].at == longint'(cycle)) begin
        expected = 1'b1;
        node     = seen_rel[level][k].node;
      end
    end
    if (notice_valid[level] && !expected) begin
      automatic seen_t w;
      w.at   = release_at(level, longint'(cycle) - 1) ? longint'(cycle) - 2 : longint'(cycle) - 1;
      w.node = int'(notice_node[level]);
      seen_write[level].push_back(w);
      if (seen_write[level].size() > 4) void'(seen_write[level].pop_front());
    end else begin
      check(notice_valid[level] == expected && (!expected || int'(notice_node[level]) == node),
            $sformatf("level %0d notice %b node %0d, expected %b node %0d", level,
                      notice_valid[level], notice_node[level], expected, node));
    end
    if (expected) seen_notices++;
    if (evres_valid[level] && evres_stale[level]) seen_overtaken++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (tok_sch_valid && tok_sch_cfg) begin
        automatic cfg_seen_t c;
        c.at   = longint'(cycle);
        c.node = int'(tok_sch_node);
        c.hr   = tok_sch_hr[2*tok_sch_level*HR_W+:2*HR_W];
        cfg_seen[tok_sch_level].push_back(c);
      end else if (tok_sch_valid) begin
        if (exp_sch.size() == 0) begin
          check(1'b0, "headroom result without release");
        end else begin
          automatic sch_t entry = exp_sch.pop_front();
          check(tok_sch_tag == entry.tag,
                $sformatf("headroom tag %0d, expected %0d", tok_sch_tag, entry.tag));
          check(tok_sch_hr == entry.hr,
                $sformatf("headroom tag %0d: %h, expected %h", entry.tag, tok_sch_hr, entry.hr));
          check(longint'(cycle) - entry.sent <= HR_DELAY,
                $sformatf("headroom tag %0d after %0d cycles", entry.tag, cycle - entry.sent));
        end
      end
      for (int level = 0; level < 3; level++) begin
        if (touch_valid[level]) begin
          // A rate write's request, checked by the write against the model
          automatic ins_t req;
          check(ins_node[level] == touch_node[level], "write request for two nodes");
          req.valid  = ins_valid[level];
          req.node   = touch_node[level];
          req.ptime  = ins_ptime[level];
          req.pexact = ins_pexact[level];
          req.ctime  = ins_ctime[level];
          req.cexact = ins_cexact[level];
          touch_seen[level].push_back(req);
        end else if (ins_valid[level] != 2'b00 || ins_pexact[level] || ins_cexact[level]) begin
          if (exp_ins[level].size() == 0) begin
            check(1'b0, $sformatf("level %0d: insertion not expected", level));
          end else begin
            automatic ins_t ins = exp_ins[level].pop_front();
            check(ins_valid[level] == ins.valid && ins_node[level] == ins.node,
                  $sformatf("level %0d insertion node %0d valid %b, expected node %0d valid %b",
                            level, ins_node[level], ins_valid[level], ins.node, ins.valid));
            check((ins.valid[0] || ins_pexact[level]) && (ins.valid[1] || ins_cexact[level]),
                  $sformatf("level %0d node %0d: no cancel for a kind at or above zero", level,
                            ins.node));
            if (ins.valid[0]) begin
              check(ins_ptime[level] == ins.ptime && ins_pexact[level] == ins.pexact,
                    $sformatf("level %0d node %0d peak time %0d/%b, expected %0d/%b", level,
                              ins.node, ins_ptime[level], ins_pexact[level], ins.ptime,
                              ins.pexact));
            end
            if (ins.valid[1]) begin
              check(ins_ctime[level] == ins.ctime && ins_cexact[level] == ins.cexact,
                    $sformatf("level %0d node %0d committed time %0d/%b, expected %0d/%b",
                              level, ins.node, ins_ctime[level], ins_cexact[level], ins.ctime,
                              ins.cexact));
            end
          end
        end
        if (evres_valid[level]) begin
          if (exp_evres[level].size() == 0) begin
            check(1'b0, $sformatf("level %0d: evaluation result not expected", level));
          end else begin
            automatic evres_t res = exp_evres[level].pop_front();
            check(evres_node[level] == res.node && evres_kind[level] == res.kind &&
                  (res.loose || evres_hr[level] == res.hr),
                  $sformatf("level %0d evaluation node %0d kind %0d hr %0d, expected %0d %0d %0d",
                            level, evres_node[level], evres_kind[level],
                            $signed(evres_hr[level]), res.node, res.kind, $signed(res.hr)));
            // The stale mark is checked once the notice of a write that may
            // have made it is seen
            stale_wait.push_back('{level: level, node: int'(res.node), issued: res.issued,
                                   at: longint'(cycle), stale: evres_stale[level]});
            if (res.negative && !res.loose) begin
              check(evres_time[level] == res.time_ && evres_exact[level] == res.exact,
                    $sformatf("level %0d evaluation node %0d time %0d/%b, expected %0d/%b",
                              level, res.node, evres_time[level], evres_exact[level],
                              res.time_, res.exact));
            end
          end
        end
        check_notice(level);
      end
      while (stale_wait.size() > 0 && stale_wait[0].at <= longint'(cycle) - 2) begin
        automatic stale_t w = stale_wait.pop_front();
        check(w.stale == overtaken(w.level, w.node, w.issued, w.at),
              $sformatf("level %0d evaluation node %0d stale %b, issued in cycle %0d", w.level,
                        w.node, w.stale, w.issued));
        foreach (seen_write[w.level][k]) begin
          if (seen_write[w.level][k].node == w.node && w.issued > seen_write[w.level][k].at &&
              w.issued <= seen_write[w.level][k].at + 16) seen_write_marks++;
        end
      end
    end
  end

  // ==========================================================================
  // Table access
  // ==========================================================================
  function automatic bit eval_pending_on(int level, int node);
    return eval_valid[level] && int'(eval_node[level]) == node;
  endfunction

  longint          write_from = 0;
  bit [2*HR_W-1:0] write_hr[0:2];
  bit        force_recip = 1'b0;
  bit [15:0] forced_peak_recip = '0;
  bit [15:0] forced_commit_recip = '0;

  task automatic table_request(bit write, bit [3:0] id, int index, bit [127:0] wdata,
                               output bit [127:0] rdata, output longint t_req,
                               output longint t_done);
    int waited = 0;
    @(negedge clk);
    cfg_tbl_valid        = 1'b1;
    cfg_tbl_write        = write;
    cfg_tbl_id           = id;
    cfg_tbl_index        = 16'(index);
    cfg_tbl_wdata        = wdata;
    cfg_tbl_recip_peak   = force_recip ? forced_peak_recip : recip_of(wdata[TE_PRATE_LSB+:16]);
    cfg_tbl_recip_commit = force_recip ? forced_commit_recip :
                           recip_of(wdata[TE_CRATE_LSB+:16]);
    t_req                = longint'(now);
    do begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "table access to table %0d index %0d never done", id, index);
    end while (!tok_tbl_done);
    rdata  = tok_tbl_rdata;
    t_done = longint'(now);
    check(waited <= 400, $sformatf("table access took %0d cycles", waited));
    @(negedge clk);
    cfg_tbl_valid = 1'b0;
    cfg_tbl_write = 1'b0;
    cfg_tbl_wdata = $urandom;
  endtask

  task automatic lock_node(int level, int node);
    locked[level][node] = 1'b1;
    while (eval_pending_on(level, node)) @(negedge clk);
  endtask

  task automatic read_bucket(int level, int node, output longint peak, output longint commit,
                             output longint stamp);
    bit [127:0] rdata;
    longint t_req, t_done;
    table_request(1'b0, TBL_QUEUE_BUCKET + 4'(level), node, '0, rdata, t_req, t_done);
    peak   = (longint'($signed(rdata[TE_BP_LSB+:32])) <<< 8) + rdata[TE_BPFRAC_LSB+:8];
    commit = (longint'($signed(rdata[TE_BC_LSB+:32])) <<< 8) + rdata[TE_BCFRAC_LSB+:8];
    stamp  = rdata[TE_BTS_LSB+:32];
    check(rdata[TBL_DATA_W-1:TE_BPFRAC_LSB+8] == '0, "bucket read: unused bits set");
  endtask

  task automatic check_bucket(int level, int node);
    longint peak, commit, stamp;
    lock_node(level, node);
    read_bucket(level, node, peak, commit, stamp);
    check(peak == m_tok[level][0][node] && commit == m_tok[level][1][node] &&
          stamp == m_ts[level][node],
          $sformatf("bucket read level %0d node %0d: P %0d C %0d ts %0d, expected %0d %0d %0d",
                    level, node, peak, commit, stamp, m_tok[level][0][node],
                    m_tok[level][1][node], m_ts[level][node]));
    locked[level][node] = 1'b0;
  endtask

  task automatic check_config(int level, int node);
    bit [127:0] rdata, expected;
    longint t_req, t_done;
    lock_node(level, node);
    table_request(1'b0, TBL_QUEUE_CFG + 4'(level), node, '0, rdata, t_req, t_done);
    expected = '0;
    expected[TE_PRATE_LSB+:16]  = m_rate[level][0][node];
    expected[TE_CRATE_LSB+:16]  = m_rate[level][1][node];
    expected[TE_PBURST_LSB+:12] = m_burst[level][0][node];
    expected[TE_CBURST_LSB+:12] = m_burst[level][1][node];
    check(rdata == expected, $sformatf("config read level %0d node %0d: %h, expected %h",
                                       level, node, rdata, expected));
    locked[level][node] = 1'b0;
  endtask

  // The model's write: refill to the write cycle at the old rates, cap at the
  // lower burst (the new one after an unlimited rate), switch codes. The write moves the node's wake-ups to the
  // times of its new codes, and cancels the committed one when the committed
  // rate is now zero.
  task automatic model_write(int level, int node, bit [15:0] prate, bit [15:0] crate,
                             bit [11:0] pburst, bit [11:0] cburst, longint stamp,
                             output ins_t expected);
    longint elapsed = elapsed_of(stamp, m_ts[level][node]);
    bit     exact;
    longint cycles;
    for (int kind = 0; kind < 2; kind++) begin
      longint old_cap = burst_tokens(m_burst[level][kind][node]);
      longint new_cap = burst_tokens((kind != 0) ? cburst : pburst);
      longint cap     = (old_cap < new_cap && !rate_unlimited(m_rate[level][kind][node])) ?
                        old_cap : new_cap;
      m_tok[level][kind][node] = bucket_step(m_tok[level][kind][node], m_rate[level][kind][node],
                                             elapsed, cap, 0);
    end
    m_ts[level][node]       = stamp;
    m_rate[level][0][node]  = prate;
    m_rate[level][1][node]  = crate;
    m_recip[level][0][node] = force_recip ? forced_peak_recip : recip_of(prate);
    m_recip[level][1][node] = force_recip ? forced_commit_recip : recip_of(crate);
    m_burst[level][0][node] = pburst;
    m_burst[level][1][node] = cburst;
    write_hr[level][0+:HR_W]    = hr_bits(rate_unlimited(prate) ? (longint'(1) <<< (HR_W - 1)) - 1 :
                                          headroom(m_tok[level][0][node]));
    write_hr[level][HR_W+:HR_W] = hr_bits(rate_zero(crate) ? -1 : headroom(m_tok[level][1][node]));
    expected.node   = 16'(node);
    expected.valid  = {!rate_zero(crate), 1'b1};
    cycles          = wait_cycles(m_tok[level][0][node], m_recip[level][0][node], exact);
    expected.ptime  = TIME_W'(stamp + cycles);
    expected.pexact = exact;
    expected.ctime  = '0;
    expected.cexact = 1'b1;
    if (!rate_zero(crate)) begin
      cycles          = wait_cycles(m_tok[level][1][node], m_recip[level][1][node], exact);
      expected.ctime  = TIME_W'(stamp + cycles);
      expected.cexact = exact;
    end
  endtask

  task automatic check_write(int level, int node, ins_t expected);
    longint peak, commit, stamp;
    ins_t   req;
    check(touch_seen[level].size() == 1,
          $sformatf("%0d requests for one write", touch_seen[level].size()));
    if (touch_seen[level].size() == 1) begin
      req = touch_seen[level][0];
      check(req.node == expected.node && req.valid == expected.valid,
            $sformatf("write level %0d node %0d: request node %0d valid %b, expected %b", level,
                      node, req.node, req.valid, expected.valid));
      check(req.ptime == expected.ptime && req.pexact == expected.pexact,
            $sformatf("write level %0d node %0d: peak time %0d/%b, expected %0d/%b", level, node,
                      req.ptime, req.pexact, expected.ptime, expected.pexact));
      check(req.cexact == expected.cexact && (!expected.valid[1] || req.ctime == expected.ctime),
            $sformatf("write level %0d node %0d: committed time %0d/%b, expected %0d/%b", level,
                      node, req.ctime, req.cexact, expected.ctime, expected.cexact));
      seen_write_requests++;
    end
    // One notice and one configuration return, seven cycles after the lane
    // took the write, with the buckets as the write left them
    begin
      automatic int n_notes = 0;
      automatic longint k = 0;
      automatic bit [2*HR_W-1:0] want = write_hr[level];
      foreach (seen_write[level][i]) begin
        if (seen_write[level][i].node == node && seen_write[level][i].at >= write_from) begin
          n_notes++;
          k = seen_write[level][i].at;
        end
      end
      check(n_notes == 1, $sformatf("write level %0d node %0d: %0d notices", level, node, n_notes));
      check(cfg_seen[level].size() == 1,
            $sformatf("write level %0d node %0d: %0d configuration returns", level, node,
                      cfg_seen[level].size()));
      if (n_notes == 1 && cfg_seen[level].size() == 1) begin
        check(cfg_seen[level][0].node == node && cfg_seen[level][0].at == k + 7 &&
              cfg_seen[level][0].hr == want,
              $sformatf("write level %0d node %0d: return node %0d at %0d hr %h, expected at %0d hr %h",
                        level, node, cfg_seen[level][0].node, cfg_seen[level][0].at,
                        cfg_seen[level][0].hr, k + 7, want));
        seen_cfg_returns++;
      end
      cfg_seen[level].delete();
    end
    read_bucket(level, node, peak, commit, stamp);
    check(peak == m_tok[level][0][node] && commit == m_tok[level][1][node] &&
          stamp == m_ts[level][node],
          $sformatf("after write level %0d node %0d: P %0d C %0d ts %0d, expected %0d %0d %0d",
                    level, node, peak, commit, stamp, m_tok[level][0][node],
                    m_tok[level][1][node], m_ts[level][node]));
  endtask

  function automatic bit [127:0] config_word(bit [15:0] prate, bit [15:0] crate,
                                             bit [11:0] pburst, bit [11:0] cburst);
    bit [127:0] wdata = {$urandom, $urandom, $urandom, $urandom};
    wdata[TE_PRATE_LSB+:16]  = prate;
    wdata[TE_CRATE_LSB+:16]  = crate;
    wdata[TE_PBURST_LSB+:12] = pburst;
    wdata[TE_CBURST_LSB+:12] = cburst;
    return wdata;
  endfunction

  // A write is applied at one cycle between request and done. The bucket
  // read that follows gives that cycle as the timestamp, and the model takes
  // it from there.
  task automatic write_config(int level, int node, bit [15:0] prate, bit [15:0] crate,
                              bit [11:0] pburst, bit [11:0] cburst);
    bit [127:0] rdata;
    longint t_req, t_done, peak, commit, stamp;
    ins_t   expected;
    lock_node(level, node);
    touch_seen[level].delete();
    cfg_seen[level].delete();
    write_from = longint'(cycle);
    table_request(1'b1, TBL_QUEUE_CFG + 4'(level), node,
                  config_word(prate, crate, pburst, cburst), rdata, t_req, t_done);
    read_bucket(level, node, peak, commit, stamp);
    check(stamp >= t_req && stamp <= t_done,
          $sformatf("write time %0d outside %0d..%0d", stamp, t_req, t_done));
    model_write(level, node, prate, crate, pburst, cburst, stamp, expected);
    check_write(level, node, expected);
    locked[level][node] = 1'b0;
  endtask

  // A write and a release of one queue, the second of them 0 to 3 cycles
  // after the first. The write is accepted in its first cycle and applied in
  // the next cycle that no release takes, so only a release 2 or 3 cycles
  // behind the write comes after it.
  task automatic race_write(int queue, int offset, bit write_first, bit [15:0] prate,
                            bit [15:0] crate);
    int         path[3];
    bit [127:0] wdata = config_word(prate, crate, {4'd1, 8'd0}, {4'd1, 8'd0});
    bit         applied_first = write_first && offset >= 2;
    longint     stamp = 0;
    ins_t       expected;
    int         waited = 0;
    path[0] = queue;
    path[1] = sub_of(queue);
    path[2] = group_of(sub_of(queue));
    lock_node(0, queue);
    wait_drained();
    idle(4);
    touch_seen[0].delete();
    cfg_seen[0].delete();
    write_from = longint'(cycle);
    for (int c = 0; c <= offset; c++) begin
      @(negedge clk);
      if ((write_first && c == 0) || (!write_first && c == offset)) begin
        cfg_tbl_valid        = 1'b1;
        cfg_tbl_write        = 1'b1;
        cfg_tbl_id           = TBL_QUEUE_CFG;
        cfg_tbl_index        = 16'(queue);
        cfg_tbl_wdata        = wdata;
        cfg_tbl_recip_peak   = recip_of(prate);
        cfg_tbl_recip_commit = recip_of(crate);
        stamp                = longint'(now) + 1;
      end
      if ((!write_first && c == 0) || (write_first && c == offset)) begin
        if (applied_first) begin
          model_write(0, queue, prate, crate, {4'd1, 8'd0}, {4'd1, 8'd0}, stamp, expected);
        end
        deq_rel_valid = 1'b1;
        deq_rel_time  = prev_now;
        deq_rel_data  = '0;
        deq_rel_data[DEC_TAG_LSB+:TAG_W]     = TAG_W'(releases_sent);
        deq_rel_data[DEC_QUEUE_LSB+:QUEUE_W] = QUEUE_W'(queue);
        deq_rel_data[DEC_SUB_LSB+:SUB_W]     = SUB_W'(path[1]);
        deq_rel_data[DEC_GROUP_LSB+:GROUP_W] = GROUP_W'(path[2]);
        deq_rel_data[DEC_DEBIT_LSB+:DEBIT_W] = DEBIT_W'(700);
        deq_rel_data[DEC_CFLAG_LSB+:3]       = 3'b001;
        model_release(path, 700, 3'b001, TAG_W'(releases_sent), longint'(prev_now));
        last_release_cycle = longint'(cycle);
      end else begin
        deq_rel_valid = 1'b0;
      end
    end
    @(negedge clk);
    deq_rel_valid = 1'b0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 400) $fatal(1, "raced write never done");
    end while (!tok_tbl_done);
    @(negedge clk);
    cfg_tbl_valid = 1'b0;
    cfg_tbl_write = 1'b0;
    if (!applied_first) begin
      // A release in the write's first cycle pushes it one cycle on
      if (write_first && offset == 1) stamp++;
      model_write(0, queue, prate, crate, {4'd1, 8'd0}, {4'd1, 8'd0}, stamp, expected);
    end
    wait_drained();
    check_write(0, queue, expected);
    locked[0][queue] = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  int hot_queues = 8;
  int subs_per_group = 4;

  function automatic int sub_of(int queue);
    return queue / QUEUES_PER_SUBSCRIBER;
  endfunction

  function automatic int group_of(int sub);
    return (sub / subs_per_group) % NUM_GROUPS;
  endfunction

  function automatic bit [15:0] random_rate();
    int pick = $urandom_range(0, 15);
    if (pick == 0) return RATE_ZERO;
    if (pick == 1) return RATE_UNLIMITED;
    return {5'($urandom_range(4, 26)), 11'($urandom)};
  endfunction

  function automatic bit [11:0] random_burst();
    if ($urandom_range(0, 3) == 0) return 12'($urandom);
    return {4'($urandom_range(0, 5)), 8'($urandom)};
  endfunction

  function automatic int random_debit();
    int pick = $urandom_range(0, 19);
    if (pick == 0) return 0;
    if (pick == 1) return 32767;
    if (pick < 5) return $urandom_range(9000, 16383 + 127 + 255);
    return $urandom_range(40, 1600);
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_drained();
    int guard = 0;
    while (exp_sch.size() != 0 || exp_ins[0].size() != 0 || exp_ins[1].size() != 0 ||
           exp_ins[2].size() != 0 || exp_evres[0].size() != 0 || exp_evres[1].size() != 0 ||
           exp_evres[2].size() != 0 || eval_valid[0] || eval_valid[1] || eval_valid[2]) begin
      @(negedge clk);
      guard++;
      if (guard > 1000) $fatal(1, "results outstanding after traffic stopped");
    end
  endtask

  task automatic release_path(int queue, int debit, bit [2:0] cflag);
    send_release(queue, sub_of(queue), group_of(sub_of(queue)), debit, cflag);
  endtask

  function automatic bit path_locked(int queue);
    int sub = sub_of(queue);
    return locked[0][queue] || locked[1][sub] || locked[2][group_of(sub)];
  endfunction

  // ==========================================================================
  // Directed scenarios
  // ==========================================================================
  task automatic directed();
    longint peak, commit, stamp;
    int q;

    // Reset values
    for (int level = 0; level < 3; level++) begin
      check_bucket(level, 0);
      check_bucket(level, num_nodes[level] - 1);
      check_config(level, 0);
      check_config(level, num_nodes[level] - 1);
    end

    // Tables the engine does not hold, and bucket writes, are answered empty
    begin
      bit [127:0] rdata;
      longint t_req, t_done;
      table_request(1'b0, TBL_QUEUE_STATS, 3, '0, rdata, t_req, t_done);
      check(rdata == '0, "statistics read returned data");
      table_request(1'b1, TBL_SUB_BUCKET, 3, {4{32'h5A5A5A5A}}, rdata, t_req, t_done);
      check_bucket(1, 3);
    end

    // Default rates: unlimited peak refills to the burst, zero committed
    q = 4;
    release_path(q, 1500, 3'b000);
    release_path(q, 1500, 3'b111);
    release_path(q, 700, 3'b010);
    idle(20);
    check_bucket(0, q);
    check_bucket(1, sub_of(q));

    // Short gaps, cap and committed debit on a small burst
    write_config(0, 1, {5'd18, 11'd0}, {5'd16, 11'd512}, {4'd2, 8'd0}, {4'd1, 8'd128});
    write_config(1, sub_of(1), {5'd19, 11'd100}, {5'd17, 11'd0}, {4'd3, 8'd0}, {4'd2, 8'd0});
    write_config(2, group_of(sub_of(1)), {5'd20, 11'd7}, {5'd18, 11'd9}, {4'd4, 8'd0},
                 {4'd3, 8'd0});
    check_config(0, 1);
    for (int k = 0; k < 6; k++) begin
      release_path(1, 200 + 10 * k, 3'(k));
      idle($urandom_range(0, 12));
    end

    // An unlimited rate with a small burst, then a limited rate with a larger
    // burst: the bucket starts at the new burst
    write_config(0, 2, 16'hFFFF, 16'h0000, {4'd1, 8'd0}, {4'd1, 8'd0});
    release_path(2, 300, 3'b000);
    idle(10);
    write_config(0, 2, {5'd18, 11'd0}, {5'd16, 11'd0}, {4'd6, 8'd0}, {4'd6, 8'd0});
    check_bucket(0, 2);

    // Jumbo frame larger than its burst, then refill back to the cap
    release_path(1, 9216, 3'b111);
    idle(30);
    release_path(1, 64, 3'b001);
    jump_pending = 5000;
    idle(2);
    release_path(1, 64, 3'b111);
    check_bucket(0, 1);

    // Back-to-back slots through one queue, one subscriber, one group
    for (int k = 0; k < 24; k++) release_path(1, $urandom_range(60, 3000), 3'($urandom));
    for (int k = 0; k < 24; k++) release_path(8 + (k % 3), $urandom_range(60, 3000), 3'($urandom));
    for (int k = 0; k < 24; k++) begin
      send_release($urandom_range(0, num_nodes[0] - 1), $urandom_range(0, num_nodes[1] - 1), 5,
                   $urandom_range(60, 3000), 3'($urandom));
    end
    idle(20);
    check_bucket(2, 5);

    // Zero peak rate down to the floor, with the parked wake-up cut
    write_config(0, 2, RATE_ZERO, RATE_ZERO, {4'd0, 8'd0}, {4'd0, 8'd0});
    for (int k = 0; k < 520; k++) begin
      send_release(2, 100, 300, 32767, 3'b001);
    end
    idle(20);
    check_bucket(0, 2);

    // Slow rate: long gaps, inexact cut at the coarse span
    write_config(0, 3, {5'd1, 11'd0}, {5'd2, 11'd1000}, {4'd0, 8'd0}, {4'd8, 8'd0});
    release_path(3, 20000, 3'b001);
    release_path(3, 20000, 3'b001);
    release_path(3, 2000, 3'b001);
    for (int k = 0; k < 40; k++) release_path(3, 30000, 3'b001);
    jump_pending = 64'd1 << 27;
    idle(2);
    release_path(3, 100, 3'b001);
    jump_pending = 64'd100000000;
    idle(2);
    release_path(3, 100, 3'b001);
    check_bucket(0, 3);
    write_config(0, 5, {5'd3, 11'd5}, {5'd2, 11'd0}, {4'd15, 8'd255}, {4'd15, 8'd255});
    release_path(5, 100, 3'b001);
    jump_pending = 64'd80000000;
    idle(2);
    release_path(5, 3000, 3'b001);
    release_path(5, 3000, 3'b001);
    idle(20);

    // A wait of exactly the coarse span stays exact, one byte more is cut. A
    // zero committed rate never refills, whatever its reciprocal.
    force_recip         = 1'b1;
    forced_peak_recip   = {5'd27, 11'd0};
    forced_commit_recip = {5'd20, 11'd0};
    write_config(0, 6, RATE_ZERO, RATE_ZERO, {4'd0, 8'd0}, {4'd0, 8'd0});
    force_recip = 1'b0;
    release_path(6, 768, 3'b001);
    release_path(6, 1, 3'b001);
    for (int kind = 0; kind < 2; kind++) begin
      start_eval(0, 6, 1'(kind));
      while (eval_valid[0]) @(negedge clk);
    end
    idle(20);

    // Evaluations of negative and positive buckets
    for (int k = 0; k < 12; k++) begin
      int level = k % 3;
      int node = (level == 0) ? (k % 4) + 1 : (level == 1) ? sub_of(1) : group_of(sub_of(1));
      start_eval(level, node, k[0]);
      while (eval_valid[level]) @(negedge clk);
      idle($urandom_range(0, 40));
    end
    wait_drained();

    // Evaluations of a node from before its write to 24 cycles after it. The
    // write marks those still in the lane and those issued in the 16 cycles
    // after it, and gives the node's headroom in a configuration return.
    for (int level = 0; level < 3; level++) begin
      int node = (level == 0) ? 7 : (level == 1) ? sub_of(7) : group_of(sub_of(7));
      int marks = seen_write_marks;
      release_path(7, 2500, 3'b111);
      wait_drained();
      loose_node[level] = node;
      fork
        write_config(level, node, {5'd17, 11'd0}, {5'd16, 11'd0}, {4'd1, 8'd0}, {4'd1, 8'd0});
        begin
          for (int k = 0; k < 44; k++) begin
            if (!eval_valid[level]) start_eval(level, node, k[0]);
            @(negedge clk);
          end
        end
      join
      wait_drained();
      idle(4);
      loose_node[level] = -1;
      check(seen_write_marks > marks,
            $sformatf("level %0d: no evaluation marked in the window after a write", level));
    end

    // A queue or subscriber write waits while the scheduler has no room for
    // its activation, and a group write does not
    for (int level = 0; level < 3; level++) begin
      int node = (level == 0) ? 11 : (level == 1) ? sub_of(11) : group_of(sub_of(11));
      sch_tok_room = 2'b00;
      fork
        write_config(level, node, {5'd18, 11'd0}, {5'd15, 11'd0}, {4'd1, 8'd0}, {4'd1, 8'd0});
        begin
          repeat (60) @(negedge clk);
          if (level < 2)
            check(cfg_seen[level].size() == 0 && touch_seen[level].size() == 0 &&
                  tok_sch_wait == (2'b01 << level),
                  $sformatf("level %0d: write applied or not waiting (%b) without room", level,
                            tok_sch_wait));
          sch_tok_room = 2'b11;
        end
      join
    end

    // A release of the evaluated node one to twelve cycles after the
    // evaluation, or one cycle before it. Only the first nine overtake it.
    for (int gap = -1; gap <= 12; gap++) begin
      int marks = seen_overtaken;
      if (gap < 0) begin
        idle(3);
        fork
          release_path(1, 100, 3'b011);
          begin
            @(negedge clk);
            start_eval(0, 1, 1'b1);
          end
        join
        while (eval_valid[0]) @(negedge clk);
      end else begin
        start_eval(0, 1, 1'(gap));
        while (eval_valid[0]) @(negedge clk);
        idle(gap);
        release_path(1, 100, 3'b011);
      end
      wait_drained();
      idle(4);
      check((seen_overtaken != marks) == (gap >= 0 && gap < 9),
            $sformatf("release %0d cycles after an evaluation: stale %b", gap,
                      seen_overtaken != marks));
    end

    // A rate write and a release of one parked queue 0 to 3 cycles apart,
    // in both orders, raising and lowering the rates
    write_config(0, 9, {5'd12, 11'd0}, {5'd11, 11'd0}, {4'd1, 8'd0}, {4'd1, 8'd0});
    for (int offset = 0; offset <= 3; offset++) begin
      for (int order = 0; order < 2; order++) begin
        release_path(9, 3000, 3'b001);
        idle(10);
        race_write(9, offset, order[0], {5'd16, 11'd0}, {5'd15, 11'd0});
        release_path(9, 3000, 3'b001);
        idle(10);
        race_write(9, offset, order[0], {5'd12, 11'd0}, {5'd11, 11'd0});
      end
    end

    // A parked queue written to rate zero and back: waits cut at the span and
    // a committed cancel, then exact times again
    release_path(9, 3000, 3'b001);
    idle(10);
    write_config(0, 9, RATE_ZERO, RATE_ZERO, {4'd1, 8'd0}, {4'd1, 8'd0});
    write_config(0, 9, {5'd14, 11'd0}, {5'd13, 11'd0}, {4'd1, 8'd0}, {4'd1, 8'd0});
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  bit traffic_on = 1'b0;
  longint time_budget = 64'd1 << 28;
  longint time_used = 0;
  int jump_percent = 0;
  bit eval_storm = 1'b0;

  task automatic random_traffic(int cycles);
    traffic_on = 1'b1;
    fork
      begin : releases
        for (int k = 0; k < cycles; k++) begin
          int gap = ($urandom_range(0, 3) != 0) ? 0 : $urandom_range(0, 10);
          int queue;
          int tries = 0;
          idle(gap);
          while (longint'(cycle) < last_release_cycle + 2) @(negedge clk);
          if (jump_percent > 0 && $urandom_range(0, 999) < jump_percent &&
              time_used < time_budget) begin
            longint step = 64'd1 << $urandom_range(8, 24);
            jump_pending = step;
            time_used    = time_used + step;
          end
          do begin
            queue = ($urandom_range(0, 3) != 0) ? $urandom_range(0, hot_queues - 1) :
                                                  $urandom_range(0, num_nodes[0] - 1);
            tries++;
          end while (path_locked(queue) && tries < 20);
          if (!path_locked(queue)) release_path(queue, random_debit(), 3'($urandom));
        end
      end
      begin : evaluations
        while (traffic_on) begin
          @(negedge clk);
          for (int level = 0; level < 3; level++) begin
            if (!eval_valid[level] && $urandom_range(0, 7) == 0) begin
              int node = ($urandom_range(0, 1) != 0) ?
                         ((level == 0) ? $urandom_range(0, hot_queues - 1) :
                          (level == 1) ? sub_of($urandom_range(0, hot_queues - 1)) :
                                         group_of(sub_of($urandom_range(0, hot_queues - 1)))) :
                         $urandom_range(0, num_nodes[level] - 1);
              if (!locked[level][node]) start_eval(level, node, 1'($urandom));
            end
          end
        end
      end
      begin : tables
        while (traffic_on) begin
          int level = $urandom_range(0, 2);
          int node = ($urandom_range(0, 1) != 0) ?
                     ((level == 0) ? $urandom_range(0, hot_queues - 1) :
                      (level == 1) ? sub_of($urandom_range(0, hot_queues - 1)) :
                                     group_of(sub_of($urandom_range(0, hot_queues - 1)))) :
                     $urandom_range(0, num_nodes[level] - 1);
          int pick = $urandom_range(0, 5);
          idle($urandom_range(10, 200));
          if (!traffic_on) break;
          if (pick < 3) write_config(level, node, random_rate(), random_rate(), random_burst(),
                                     random_burst());
          else if (pick < 5) check_bucket(level, node);
          else check_config(level, node);
        end
      end
    join_any
    traffic_on = 1'b0;
    wait fork;
    wait_drained();
  endtask

  // ==========================================================================
  // Refresh sweep
  // ==========================================================================
  task automatic sweep_phase();
    int     nodes[3][4];
    longint t_jump;
    longint peak, commit, stamp;
    int     young;

    for (int level = 0; level < 3; level++) begin
      for (int k = 0; k < 4; k++) begin
        nodes[level][k] = $urandom_range(0, num_nodes[level] - 1);
      end
    end
    nodes[0][0] = 1;
    nodes[1][0] = sub_of(1);
    nodes[2][0] = group_of(sub_of(1));

    // Evaluations of a node at the default rates give the same result
    // whether or not the sweep refreshed it, so they can keep the lanes busy.
    if (eval_storm) begin
      for (int level = 0; level < 3; level++) begin
        write_config(level, num_nodes[level] - 1, RATE_UNLIMITED, RATE_ZERO, BURST_MAX, BURST_MAX);
      end
    end

    jump_pending = SWEEP_AGE + 1000;
    idle(2);
    t_jump = longint'(now);
    if (eval_storm) begin
      repeat (17 * num_nodes[0] + 200) begin
        @(negedge clk);
        for (int level = 0; level < 3; level++) begin
          if (!eval_valid[level]) start_eval(level, num_nodes[level] - 1, 1'($urandom));
        end
      end
      wait_drained();
    end else begin
      idle(num_nodes[0] + 200);
    end
    for (int level = 0; level < 3; level++) begin
      for (int k = 0; k < 4; k++) begin
        int node = nodes[level][k];
        longint elapsed;
        read_bucket(level, node, peak, commit, stamp);
        check(stamp >= t_jump - 1000 && stamp <= longint'(now),
              $sformatf("level %0d node %0d not refreshed: ts %0d", level, node, stamp));
        if (stamp != m_ts[level][node]) begin
          elapsed = elapsed_of(stamp, m_ts[level][node]);
          for (int kind = 0; kind < 2; kind++) begin
            m_tok[level][kind][node] = bucket_step(m_tok[level][kind][node],
                                                   m_rate[level][kind][node], elapsed,
                                                   burst_tokens(m_burst[level][kind][node]), 0);
          end
          m_ts[level][node] = stamp;
        end
        check(peak == m_tok[level][0][node] && commit == m_tok[level][1][node],
              $sformatf("refresh of level %0d node %0d: P %0d C %0d, expected %0d %0d", level,
                        node, peak, commit, m_tok[level][0][node], m_tok[level][1][node]));
      end
    end

    // A node released since then is not refreshed again
    young = 1;
    release_path(young, 100, 3'b001);
    idle(num_nodes[0] + 200);
    wait_drained();
    check_bucket(0, young);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    automatic int cycles = 3000;
    automatic bit do_sweep = 1'b0;
    for (int level = 0; level < 3; level++) begin
      eval_valid[level] = 1'b0;
      eval_node[level]  = '0;
      eval_kind[level]  = 1'b0;
    end
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("HOT=%d", hot_queues));
    void'($value$plusargs("JUMPS=%d", jump_percent));
    do_sweep = $test$plusargs("SWEEP");
    eval_storm = $test$plusargs("STORM");
    num_nodes[0] = NUM_QUEUES;
    num_nodes[1] = NUM_SUBSCRIBERS;
    num_nodes[2] = NUM_GROUPS;
    if (hot_queues > NUM_QUEUES) hot_queues = NUM_QUEUES;
    model_init();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!tok_init_done) @(negedge clk);
    check(cycle <= longint'(NUM_QUEUES > NUM_GROUPS ? NUM_QUEUES : NUM_GROUPS) + 20,
          "initialization too slow");

    directed();
    random_traffic(cycles);
    for (int level = 0; level < 3; level++) begin
      for (int k = 0; k < 6; k++) begin
        check_bucket(level, (level == 0) ? k : (level == 1) ? sub_of(k) : group_of(sub_of(k)));
      end
    end
    if (do_sweep) sweep_phase();

    wait_drained();
    idle(20);
    check(exp_sch.size() == 0, "headroom results missing");
    check(seen_notices == 3 * releases_sent,
          $sformatf("%0d notices for %0d releases on three levels", seen_notices, releases_sent));
    $display("releases %0d, evaluations %0d (negative %0d, overtaken %0d)", releases_sent,
             evals_sent, seen_eval_negative, seen_overtaken);
    $display("insertions peak %0d committed %0d inexact %0d, floor %0d, refilled to cap %0d",
             seen_peak_ins, seen_commit_ins, seen_inexact, seen_floor, seen_cap);
    $display("requests with a cancel %0d, write requests %0d", seen_cancels, seen_write_requests);
    $display("configuration returns %0d, evaluations marked after a write %0d", seen_cfg_returns,
             seen_write_marks);
    check(seen_cancels > 0, "no release left a bucket at or above zero");
    check(seen_cfg_returns == seen_write_requests,
          $sformatf("%0d configuration returns for %0d writes", seen_cfg_returns,
                    seen_write_requests));
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
