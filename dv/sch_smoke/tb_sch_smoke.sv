// ============================================================================
// tb_sch_smoke.sv : scheduler smoke testbench
// ============================================================================

module tb_sch_smoke;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer QPS    = QUEUES_PER_SUBSCRIBER;
  localparam integer HR_MAX = (1 << (HR_W - 1)) - 1;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg                    cfg_enable = 1'b0;
  reg                    cfg_mode_100g = 1'b0;
  reg  [4*8-1:0]         cfg_port_overhead = '0;
  reg  [4*16-1:0]        cfg_port_quantum = {4{16'd256}};
  reg                    cfg_tbl_valid = 1'b0;
  reg                    cfg_tbl_write = 1'b0;
  reg  [3:0]             cfg_tbl_id = '0;
  reg  [15:0]            cfg_tbl_index = '0;
  reg  [127:0]           cfg_tbl_wdata = '0;
  wire                   sch_tbl_done;
  wire                   sch_tbl_busy;
  wire [127:0]           sch_tbl_rdata;
  reg                    len_valid = 1'b0;
  reg  [15:0]            len_queue = '0;
  reg  [15:0]            len_desc = '0;
  reg  [13:0]            len_len = '0;
  wire                   refill_valid;
  wire [2:0]             refill_chain;
  wire                   refill_start;
  wire [15:0]            refill_queue;
  wire [15:0]            refill_desc;
  wire [3:0]             refill_count;
  wire                   refill_hold;
  reg                    sent_valid = 1'b0;
  reg  [2:0]             sent_chain = '0;
  reg                    fill_valid = 1'b0;
  reg  [15:0]            fill_queue = '0;
  reg  [15:0]            fill_next = '0;
  reg  [13:0]            fill_len = '0;
  wire                   dec_valid;
  wire [DEC_W-1:0]       dec_data;
  wire                   mon_valid;
  wire                   mon_spent;
  wire [DEC_W-1:0]       mon_data;
  reg                    rel_valid = 1'b0;
  reg  [FET_W-1:0]       rel_data = '0;
  reg                    tok_valid = 1'b0;
  reg  [6:0]             tok_tag = '0;
  reg  [6*HR_W-1:0]      tok_hr = '0;
  reg  [2:0]             wake_valid = '0;
  wire [2:0]             wake_ready;
  reg  [15:0]            wake_node[0:2];
  reg                    wake_kind[0:2];
  reg  [HR_W-1:0]        wake_hr[0:2];
  wire                   init_done;

  etm_sch u_dut (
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
      .qtb_sch_len_valid   (len_valid),
      .qtb_sch_len_queue   (len_queue),
      .qtb_sch_len_desc    (len_desc),
      .qtb_sch_len_len     (len_len),
      .sch_dsc_refill_valid(refill_valid),
      .sch_dsc_refill_chain(refill_chain),
      .sch_dsc_refill_start(refill_start),
      .sch_dsc_refill_queue(refill_queue),
      .sch_dsc_refill_desc (refill_desc),
      .sch_dsc_refill_count(refill_count),
      .sch_dsc_refill_hold (refill_hold),
      .dsc_sch_refill_sent (sent_valid),
      .dsc_sch_refill_sent_chain(sent_chain),
      .dsc_sch_refill_valid(fill_valid),
      .dsc_sch_refill_queue(fill_queue),
      .dsc_sch_refill_next (fill_next),
      .dsc_sch_refill_len  (fill_len),
      .sch_dec_valid       (dec_valid),
      .sch_dec_data        (dec_data),
      .sch_mon_valid       (mon_valid),
      .sch_mon_spent       (mon_spent),
      .sch_mon_data        (mon_data),
      .deq_rel_valid       (rel_valid),
      .deq_rel_data        (rel_data),
      .deq_sch_budget      ({4{26'h0FFFFFF}}),
      .tok_sch_valid       (tok_valid),
      .tok_sch_cfg         (1'b0),
      .sch_tok_room        (),
      .tok_sch_wait        (2'b00),
      .tok_sch_level       (2'd0),
      .tok_sch_node        (16'd0),
      .tok_sch_tag         (tok_tag),
      .tok_sch_hr          (tok_hr),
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
      .sch_init_done       (init_done),
      .sch_fatal           (),
      .sch_ecc_clear       (2'b00),
      .sch_ecc_status      ()
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  longint cycle = 0;
  int     checks = 0;
  int     errors = 0;
  int     mode = 0;
  int     watchdog = 300000;
  bit     trace = 1'b0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wake_node[0] = 0; wake_node[1] = 0; wake_node[2] = 0;
    wake_kind[0] = 0; wake_kind[1] = 0; wake_kind[2] = 0;
    wake_hr[0] = 0; wake_hr[1] = 0; wake_hr[2] = 0;
  end

  // ==========================================================================
  // Queue table and descriptor store stand-ins
  // ==========================================================================
  typedef struct {
    int desc;
    int len;
  } entry_t;

  entry_t pending[int][$];
  int     link_next[int];
  int     link_len[int];
  bit     linked[int];
  int     tail_of[int];
  int     next_desc = 1;
  int     enqueued = 0;

  // One notice per slot at most
  longint last_notice = -10;

  task automatic enqueue(input int queue, input int len);
    int d;
    while (cycle - last_notice < 2) @(posedge clk);
    d = next_desc;
    next_desc = (next_desc % 60000) + 1;
    if (pending.exists(queue) && pending[queue].size() > 0) begin
      link_next[tail_of[queue]] = d;
      link_len[tail_of[queue]]  = len;
    end
    pending[queue].push_back('{d, len});
    tail_of[queue] = d;
    linked[d] = 1'b1;
    enqueued++;
    if (trace) $display("%0d ENQ q=%0d d=%0d len=%0d", cycle, queue, d, len);
    len_valid <= 1'b1;
    len_queue <= queue[15:0];
    len_desc  <= d[15:0];
    len_len   <= len[13:0];
    last_notice = cycle;
    @(posedge clk);
    len_valid <= 1'b0;
  endtask

  // Refill chains: one read per slot, answered three cycles later
  typedef struct {
    longint due;
    int     queue;
    int     desc;
  } refill_t;
  refill_t refills[$];
  longint last_refill = -10;
  int     chain_queue[8];
  int     chain_pos[8];
  int     chain_left[8];

  always @(posedge clk) begin
    fill_valid <= 1'b0;
    sent_valid <= 1'b0;
    if (rst_n && refill_valid) begin
      if (refill_start) begin
        check(chain_left[refill_chain] == 0, "refill chain started with reads left");
        chain_queue[refill_chain] = refill_queue;
        chain_pos[refill_chain]   = refill_desc;
        chain_left[refill_chain]  = refill_count;
      end else begin
        chain_left[refill_chain] += refill_count;
      end
    end
    if (rst_n && !refill_hold && cycle - last_refill >= 2) begin
      int k;
      int d;
      k = -1;
      for (int n = 7; n >= 0; n--) if (chain_left[n] != 0) k = n;
      if (k >= 0) begin
        last_refill = cycle;
        d = chain_pos[k];
        check(linked.exists(d) && linked[d], $sformatf("refill reads unlinked descriptor %0d", d));
        check(link_next.exists(d), "refill of a descriptor without successor");
        chain_left[k]--;
        chain_pos[k] = link_next.exists(d) ? link_next[d] : -1;
        sent_valid <= 1'b1;
        sent_chain <= 3'(k);
        refills.push_back('{cycle + 3, chain_queue[k], d});
      end
    end
    if (refills.size() > 0 && refills[0].due <= cycle) begin
      refill_t r;
      r = refills.pop_front();
      fill_valid <= 1'b1;
      fill_queue <= r.queue[15:0];
      fill_next  <= link_next[r.desc][15:0];
      fill_len   <= link_len[r.desc][13:0];
    end
  end

  // Peak buckets of shaped subscribers
  real    shaped[int];
  real    shaped_p[int];
  longint shaped_ts[int];
  int     shaped_flight[int];
  int     shaped_flight_debit[int];
  int     shaped_hr[int];
  bit     shaped_parked[int];
  longint shaped_wake_at[int];
  real    shaped_burst = 256.0;
  int     wake_q[$];

  // ==========================================================================
  // Decisions, releases and headroom returns
  // ==========================================================================
  typedef struct {
    longint          due;
    logic [DEC_W-1:0] dec;
  } release_t;
  release_t releases[$];
  logic [DEC_W-1:0] tok_dec_q[$];
  longint   tok_due_q[$];
  longint   last_dec = -10;
  longint   last_rel = -10;
  int       decisions = 0;
  int       spent = 0;
  int       outstanding_prio[4];
  int       outstanding_norm[4];
  bit       tag_busy[128];
  int       dec_by_sub[int];
  int       release_gap = 2;
  bit       hold_releases = 1'b0;

  // Headroom policy of the parking test
  int       park_sub = 3;
  int       park_flight = 0;
  bit       park_parked = 1'b0;
  longint   park_since = 0;
  int       park_wakes = 0;

  initial begin
    for (int p = 0; p < 4; p++) begin
      outstanding_prio[p] = 0;
      outstanding_norm[p] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_valid) begin
      int q;
      int s;
      int tag;
      int port;
      entry_t e;
      q    = dec_data[DEC_QUEUE_LSB+:QUEUE_W];
      s    = dec_data[DEC_SUB_LSB+:SUB_W];
      tag  = dec_data[DEC_TAG_LSB+:TAG_W];
      port = dec_data[DEC_PORT_LSB+:PORT_W];
      decisions++;
      if (trace) $display("%0d DEC q=%0d s=%0d g=%0d port=%0d prio=%0d len=%0d tag=%0d", cycle, q, s,
                          dec_data[DEC_GROUP_LSB+:9], port, dec_data[DEC_PRIO_BIT],
                          dec_data[DEC_LEN_LSB+:LEN_W], tag);
      check(cycle - last_dec >= 2, "two decisions in one slot");
      last_dec = cycle;
      check(s == q / QPS, "subscriber field does not match the queue");
      check(!tag_busy[tag], $sformatf("tag %0d reused while in flight", tag));
      tag_busy[tag] = 1'b1;
      check(pending.exists(q) && pending[q].size() > 0,
            $sformatf("decision for empty queue %0d", q));
      if (pending.exists(q) && pending[q].size() > 0) begin
        e = pending[q].pop_front();
        check(dec_data[DEC_LEN_LSB+:LEN_W] == e.len,
              $sformatf("queue %0d length %0d, expected %0d", q,
                        dec_data[DEC_LEN_LSB+:LEN_W], e.len));
        check(dec_data[DEC_DEBIT_LSB+:DEBIT_W] ==
              e.len + cfg_port_overhead[port*8+:8],
              "debit is not length plus overhead");
      end
      if (dec_data[DEC_PRIO_BIT]) begin
        outstanding_prio[port]++;
        check(outstanding_prio[port] <= PRIO_CREDIT, "priority credit overrun");
      end else begin
        outstanding_norm[port]++;
        check(outstanding_norm[port] <= NORMAL_CREDIT, "normal credit overrun");
      end
      if (mode == 3 && s == park_sub) begin
        check(!park_parked, "decision for a parked subscriber");
        park_flight++;
      end
      if (shaped.exists(s)) begin
        check(!shaped_parked[s], $sformatf("decision for parked subscriber %0d", s));
        check(shaped_hr[s] - shaped_flight_debit[s] >= 0,
              $sformatf("subscriber %0d picked beyond its headroom", s));
        shaped_flight[s]++;
        shaped_flight_debit[s] += dec_data[DEC_DEBIT_LSB+:DEBIT_W];
      end
      dec_by_sub[s] = dec_by_sub.exists(s) ? dec_by_sub[s] + 1 : 1;
      releases.push_back('{cycle + 8 + $urandom_range(0, 6), dec_data});
    end
  end

  // Releases in decision order, at most one per slot
  always @(posedge clk) begin
    rel_valid <= 1'b0;
    tok_valid <= 1'b0;
    if (releases.size() > 0 && releases[0].due <= cycle && cycle - last_rel >= release_gap &&
        !hold_releases) begin
      release_t r;
      int port;
      r = releases.pop_front();
      last_rel = cycle;
      rel_valid <= 1'b1;
      rel_data  <= {{(FET_W - DEC_W) {1'b0}}, r.dec};
      port = r.dec[DEC_PORT_LSB+:PORT_W];
      if (r.dec[DEC_PRIO_BIT]) outstanding_prio[port]--;
      else outstanding_norm[port]--;
      tok_dec_q.push_back(r.dec);
      tok_due_q.push_back(cycle + 4);
    end
    if (tok_due_q.size() > 0 && tok_due_q[0] <= cycle) begin
      logic [DEC_W-1:0] d;
      logic [HR_W-1:0]  sp;
      int s;
      void'(tok_due_q.pop_front());
      d = tok_dec_q.pop_front();
      s = d[DEC_SUB_LSB+:SUB_W];
      sp = HR_MAX;
      if (shaped.exists(s)) begin
        sp = shaped_release(s, d[DEC_DEBIT_LSB+:DEBIT_W]);
      end
      if (mode == 3 && s == park_sub) begin
        park_flight--;
        sp = -26'sd100;
        if (park_flight == 0) begin
          park_parked = 1'b1;
          park_since = cycle;
        end
      end
      tok_valid <= 1'b1;
      tok_tag   <= d[DEC_TAG_LSB+:TAG_W];
      tok_hr    <= {{HR_W{1'b1}}, HR_MAX[HR_W-1:0], {HR_W{1'b1}}, sp, {HR_W{1'b1}},
                    HR_MAX[HR_W-1:0]};
      tag_busy[d[DEC_TAG_LSB+:TAG_W]] = 1'b0;
    end
  end

  // Lazy refill and debit at release

  function automatic int shaped_release(input int s, input int debit);
    real p;
    p = shaped_p[s] + shaped[s] * real'(cycle - shaped_ts[s]);
    if (p > shaped_burst) p = shaped_burst;
    p = p - real'(debit);
    shaped_p[s]  = p;
    shaped_ts[s] = cycle;
    shaped_flight[s]--;
    shaped_flight_debit[s] -= debit;
    shaped_hr[s] = $floor(p);
    if (p < 0.0 && shaped_flight[s] == 0) begin
      shaped_parked[s]  = 1'b1;
      shaped_wake_at[s] = cycle + longint'($ceil(-p / shaped[s])) + 1;
    end
    return shaped_hr[s];
  endfunction

  always @(posedge clk) begin
    foreach (shaped_wake_at[s]) begin
      if (shaped_parked[s] && shaped_wake_at[s] != 0 && cycle >= shaped_wake_at[s]) begin
        shaped_wake_at[s] = 0;
        wake_q.push_back(s);
      end
    end
    if (mode == 5) begin
      if (wake_valid[1] && wake_ready[1]) begin
        wake_valid[1] <= 1'b0;
      end else if (!wake_valid[1] && wake_q.size() > 0) begin
        int s;
        real p;
        s = wake_q.pop_front();
        p = shaped_p[s] + shaped[s] * real'(cycle - shaped_ts[s]);
        if (p > shaped_burst) p = shaped_burst;
        shaped_p[s]  = p;
        shaped_ts[s] = cycle;
        shaped_hr[s] = $floor(p);
        shaped_parked[s] = 1'b0;
        wake_valid[1] <= 1'b1;
        wake_node[1]  <= s[15:0];
        wake_kind[1]  <= 1'b0;
        wake_hr[1]    <= shaped_hr[s][HR_W-1:0];
      end
    end
  end

  // Wake a parked subscriber after 60 cycles
  always @(posedge clk) begin
    if (wake_valid[1] && wake_ready[1]) begin
      wake_valid[1] <= 1'b0;
      park_parked = 1'b0;
      park_wakes++;
    end else if (mode == 3 && park_parked && cycle - park_since > 60 && !wake_valid[1]) begin
      wake_valid[1] <= 1'b1;
      wake_node[1]  <= park_sub[15:0];
      wake_kind[1]  <= 1'b0;
      wake_hr[1]    <= '0;
    end
  end

  // Monitor: one pulse per used slot
  longint last_mon = -10;
  always @(posedge clk) begin
    if (rst_n && mon_valid) begin
      check(cycle - last_mon >= 2, "two monitor pulses in one slot");
      last_mon = cycle;
      if (mon_spent) spent++;
      check(mon_spent == !dec_valid, "monitor spent flag disagrees with the decision");
    end else if (rst_n) begin
      check(!dec_valid, "decision without monitor pulse");
    end
  end

  // ==========================================================================
  // Table access
  // ==========================================================================
  int table_wait_limit = 100;
  int table_wait_most  = 0;

  task automatic table_op(input bit write, input logic [3:0] id, input int index,
                          input logic [127:0] data, output logic [127:0] rdata,
                          output bit busy);
    int waited;
    logic [127:0] wdata;
    // No token engine answers a write here, so the rate codes are both
    // unlimited, which holds no node
    wdata = data;
    wdata[TE_PRATE_LSB +: 16] = 16'hFFFF;
    wdata[TE_CRATE_LSB +: 16] = 16'hFFFF;
    @(posedge clk);
    cfg_tbl_valid <= 1'b1;
    cfg_tbl_write <= write;
    cfg_tbl_id    <= id;
    cfg_tbl_index <= index[15:0];
    cfg_tbl_wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!sch_tbl_done && waited < table_wait_limit);
    check(sch_tbl_done, "table access not answered");
    if (waited > table_wait_most) table_wait_most = waited;
    rdata = sch_tbl_rdata;
    busy  = sch_tbl_busy;
    cfg_tbl_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic set_sub(input int sub, input int group, input bit prio_en, input int weight);
    logic [127:0] w;
    logic [127:0] r;
    bit b;
    w = '0;
    w[TE_GROUP_LSB+:9]  = group[8:0];
    w[TE_PRIO_EN_BIT]   = prio_en;
    w[TE_WEIGHT_LSB+:8] = weight[7:0];
    table_op(1'b1, TBL_SUB_CFG, sub, w, r, b);
    check(!b, "idle subscriber write refused");
  endtask

  task automatic set_group(input int group, input int port);
    logic [127:0] w;
    logic [127:0] r;
    bit b;
    w = '0;
    w[TE_PORT_LSB+:2]   = port[1:0];
    w[TE_WEIGHT_LSB+:8] = 8'd1;
    table_op(1'b1, TBL_GROUP_CFG, group, w, r, b);
    check(!b, "idle group write refused");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((decisions < enqueued || releases.size() > 0 || tok_due_q.size() > 0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(decisions == enqueued, $sformatf("%0d of %0d descriptors left", decisions, enqueued));
  endtask

  task automatic test_basic();
    int nsub;
    nsub = (NUM_SUBSCRIBERS < 64) ? NUM_SUBSCRIBERS : 64;
    for (int s = 0; s < 16; s++) set_group(s, s % 4);
    for (int s = 0; s < nsub; s++) begin
      if (s % 5 == 0 || s % 16 != 0) begin
        set_sub(s, s % 16, (s % 3 == 0), 1 + s % 4);
      end
    end
    cfg_enable <= 1'b1;
    for (int i = 0; i < 3000; i++) begin
      enqueue($urandom_range(0, nsub * QPS - 1), $urandom_range(64, 1500));
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 20)) @(posedge clk);
    end
    drain(50000);
  endtask

  task automatic test_single();
    int     base;
    int     q;
    q = (QPS > 1) ? 1 : 0;
    release_gap = 2;
    for (int i = 0; i < 400; i++) enqueue(q, 64);
    cfg_enable <= 1'b1;
    repeat (100) @(posedge clk);
    base = decisions;
    repeat (400) @(posedge clk);
    $display("FIGURE single queue: %0d decisions in 200 slots", decisions - base);
    check(decisions - base >= 40, "single queue starved");
    drain(50000);
  endtask

  task automatic test_prio();
    set_sub(2, 0, 1'b1, 1);
    cfg_enable <= 1'b1;
    for (int i = 0; i < 300; i++) enqueue(2 * QPS + (QPS > 1 ? 1 : 0), 1000);
    for (int i = 0; i < 40; i++) begin
      enqueue(2 * QPS, 64);
      repeat (30) @(posedge clk);
    end
    drain(50000);
  endtask

  task automatic test_park();
    cfg_enable <= 1'b1;
    for (int i = 0; i < 200; i++) begin
      enqueue(park_sub * QPS, 200);
      enqueue(5 * QPS, 200);
    end
    drain(100000);
    check(park_wakes > 0, "parked subscriber never woken");
  endtask

  task automatic test_shaped();
    int q;
    int nsub;
    nsub = 16;
    for (int g = 0; g < 4; g++) set_group(g, g);
    for (int s = 0; s < nsub; s++) begin
      set_sub(s, s % 4, 1'b0, 1);
      shaped[s] = 0.15;
      shaped_p[s] = 0.0;
      shaped_ts[s] = 0;
      shaped_flight[s] = 0;
      shaped_flight_debit[s] = 0;
      shaped_hr[s] = 0;
      shaped_parked[s] = 1'b0;
      shaped_wake_at[s] = 0;
    end
    // An unshaped subscriber in group 0 beside the shaped ones
    set_sub(40, 0, 1'b0, 1);
    cfg_enable <= 1'b1;
    for (int i = 0; i < 2500; i++) begin
      q = $urandom_range(0, nsub - 1) * QPS + (QPS > 1 ? 1 : 0);
      if (pending.exists(q) && pending[q].size() >= 3) q = 40 * QPS;
      enqueue(q, 64);
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
    drain(150000);
    for (int s = 0; s < nsub; s++) begin
      check(dec_by_sub.exists(s) && dec_by_sub[s] > 0, $sformatf("shaped subscriber %0d never served", s));
    end
  endtask

  task automatic test_cfg();
    logic [127:0] w;
    logic [127:0] r;
    bit b;
    w = '0;
    w[TE_GROUP_LSB+:9]  = 9'd7;
    w[TE_PRIO_EN_BIT]   = 1'b1;
    w[TE_ADJ_LSB+:8]    = 8'hF0;
    w[TE_WEIGHT_LSB+:8] = 8'd9;
    w[40+:8]            = 8'hAA;
    table_op(1'b1, TBL_SUB_CFG, 4, w, r, b);
    check(!b, "idle subscriber refused");
    table_op(1'b0, TBL_SUB_CFG, 4, '0, r, b);
    w[40+:8] = 8'h00;
    check(r == w, $sformatf("subscriber read back %h", r));
    table_op(1'b0, TBL_SUB_CFG, 5, '0, r, b);
    check(r[TE_WEIGHT_LSB+:8] == 8'd1 && r[TE_GROUP_LSB+:9] == 0, "subscriber reset values");
    table_op(1'b0, TBL_QUEUE_CFG, 3, '0, r, b);
    check(r == (128'd1 << TE_WEIGHT_LSB), "queue weight reset value");
    // Busy guard: backlog on subscriber 6, then change its group
    enqueue(6 * QPS, 100);
    repeat (10) @(posedge clk);
    w = '0;
    w[TE_GROUP_LSB+:9]  = 9'd3;
    w[TE_WEIGHT_LSB+:8] = 8'd1;
    table_op(1'b1, TBL_SUB_CFG, 6, w, r, b);
    check(b, "group change on a backlogged subscriber accepted");
    table_op(1'b0, TBL_SUB_CFG, 6, '0, r, b);
    check(r[TE_GROUP_LSB+:9] == 0, "refused write changed the table");
    w[TE_GROUP_LSB+:9]  = 9'd0;
    w[TE_WEIGHT_LSB+:8] = 8'd5;
    table_op(1'b1, TBL_SUB_CFG, 6, w, r, b);
    check(!b, "weight-only write refused");
    cfg_enable <= 1'b1;
    drain(20000);
    repeat (40) @(posedge clk);
    w[TE_GROUP_LSB+:9] = 9'd3;
    table_op(1'b1, TBL_SUB_CFG, 6, w, r, b);
    check(!b, "group change on an idle subscriber refused");
    // Priority enable change with decisions in flight and no backlog left
    hold_releases = 1'b1;
    for (int i = 0; i < 6; i++) enqueue(7 * QPS, 100);
    repeat (60) @(posedge clk);
    w = '0;
    w[TE_PRIO_EN_BIT]   = 1'b1;
    w[TE_WEIGHT_LSB+:8] = 8'd1;
    table_op(1'b1, TBL_SUB_CFG, 7, w, r, b);
    check(b, "priority enable change with decisions in flight accepted");
    hold_releases = 1'b0;
    drain(20000);
    w = '0;
    w[TE_PORT_LSB+:2]   = 2'd2;
    w[TE_WEIGHT_LSB+:8] = 8'd4;
    table_op(1'b1, TBL_GROUP_CFG, 11, w, r, b);
    table_op(1'b0, TBL_GROUP_CFG, 11, '0, r, b);
    check(r == w, "group read back");
  endtask

  // Notices one per slot to fresh queues of many subscribers, so that
  // notice and release activations together pass one per slot while table
  // reads take activation slots. No length may be lost or moved.
  task automatic test_storm();
    int nsub;
    logic [127:0] r;
    bit b;
    nsub = (NUM_SUBSCRIBERS < 512) ? NUM_SUBSCRIBERS : 512;
    for (int g = 0; g < 16; g++) set_group(g, g % 4);
    cfg_enable <= 1'b1;
    // Table accesses wait while the notice activations keep their queue
    // above its mark, which a storm to fresh queues can hold for long.
    table_wait_limit = 20000;
    fork
      for (int i = 0; i < 2000; i++) begin
        enqueue($urandom_range(0, nsub * QPS - 1), $urandom_range(64, 9216));
      end
      for (int i = 0; i < 150; i++) begin
        table_op(1'b0, TBL_QUEUE_CFG, $urandom_range(0, nsub * QPS - 1), '0, r, b);
        check(r == (128'd1 << TE_WEIGHT_LSB), "queue weight read during the notice burst");
      end
    join
    $display("FIGURE storm: longest table access %0d cycles", table_wait_most);
    drain(200000);
  endtask

  initial begin
    void'($value$plusargs("mode=%d", mode));
    trace = $test$plusargs("trace");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (4) @(posedge clk);
    case (mode)
      0: test_basic();
      1: test_single();
      2: test_prio();
      3: test_park();
      5: test_shaped();
      6: test_storm();
      default: test_cfg();
    endcase
    repeat (20) @(posedge clk);
    $display("decisions %0d spent %0d", decisions, spent);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
