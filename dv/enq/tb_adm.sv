// ============================================================================
// tb_adm.sv : admission unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_adm;

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer WATCHDOG = 3000000;
  localparam integer TBL_WAIT = 400;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  logic                  enq_tvalid;
  wire                   enq_tready;
  logic [     ENQ_W-1:0] enq_tdata;
  wire                   free_tvalid;
  logic                  free_tready;
  wire  [    FREE_W-1:0] free_tdata;
  logic [     LEN_W-1:0] cfg_max_len;
  logic [   COUNT_W-1:0] cfg_pool_size;
  logic [   COUNT_W-1:0] cfg_prio_reserve;
  logic [          11:0] cfg_dyn_shift;
  logic                  tbl_valid;
  logic                  tbl_write;
  logic [  TBL_ID_W-1:0] tbl_id;
  logic [          15:0] tbl_index;
  logic [TBL_DATA_W-1:0] tbl_wdata;
  wire                   tbl_done;
  wire  [TBL_DATA_W-1:0] tbl_rdata;
  logic                  free_valid;
  logic [    DESC_W-1:0] free_desc;
  wire                   alloc;
  wire                   dsc_wr_valid;
  wire  [    DESC_W-1:0] dsc_wr_desc;
  wire  [    DATA_W-1:0] dsc_wr_data;
  wire                   qtb_valid;
  wire  [   QUEUE_W-1:0] qtb_queue;
  wire  [    DESC_W-1:0] qtb_desc;
  wire  [     LEN_W-1:0] qtb_len;
  logic                  rel_valid;
  logic [     FET_W-1:0] rel_data;
  wire                   evt_valid;
  wire  [     EVT_W-1:0] evt_data;
  wire                   drop_invalid;
  wire  [   COUNT_W-1:0] used_count;
  wire                   adm_init_done;

  // Closed-node lists as the configuration unit gives them, eight per level
  logic [CLOSED_LEVELS*CLOSED_SLOTS-1:0]            closed_valid = '0;
  logic [CLOSED_LEVELS*CLOSED_SLOTS*ECC_ADDR_W-1:0] closed_index = '0;

  etm_adm u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enq_tvalid (enq_tvalid),
      .s_axis_enq_tready (enq_tready),
      .s_axis_enq_tdata  (enq_tdata),
      .enq_stop          (1'b0),
      .qtb_adm_hold      (1'b0),
      .cfg_closed_valid  (closed_valid),
      .cfg_closed_index  (closed_index),
      .m_axis_free_tvalid(free_tvalid),
      .m_axis_free_tready(free_tready),
      .m_axis_free_tdata (free_tdata),
      .init_done         (adm_init_done),
      .cfg_max_len       (cfg_max_len),
      .cfg_pool_size     (cfg_pool_size),
      .cfg_prio_reserve  (cfg_prio_reserve),
      .cfg_dyn_shift     (cfg_dyn_shift),
      .cfg_tbl_valid     (tbl_valid),
      .cfg_tbl_write     (tbl_write),
      .cfg_tbl_id        (tbl_id),
      .cfg_tbl_index     (tbl_index),
      .cfg_tbl_wdata     (tbl_wdata),
      .adm_tbl_done      (tbl_done),
      .adm_tbl_rdata     (tbl_rdata),
      .dsc_free_valid    (free_valid),
      .dsc_free_desc     (free_desc),
      .adm_alloc         (alloc),
      .adm_dsc_wr_valid  (dsc_wr_valid),
      .adm_dsc_wr_desc   (dsc_wr_desc),
      .adm_dsc_wr_data   (dsc_wr_data),
      .adm_qtb_valid     (qtb_valid),
      .adm_qtb_queue     (qtb_queue),
      .adm_qtb_desc      (qtb_desc),
      .adm_qtb_len       (qtb_len),
      .deq_rel_valid     (rel_valid),
      .deq_rel_data      (rel_data),
      .adm_evt_valid     (evt_valid),
      .adm_evt_data      (evt_data),
      .adm_drop_invalid  (drop_invalid),
      .adm_used_count    (used_count),
      .adm_init_done     (adm_init_done)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    bit          admit;
    logic [3:0]  reason;
    int unsigned queue;
    int unsigned handle;
    int unsigned len;
    int unsigned color;
  } outcome_t;

  int unsigned       m_qocc     [     NUM_QUEUES];
  int unsigned       m_socc     [NUM_SUBSCRIBERS];
  bit                m_qen      [     NUM_QUEUES];
  int unsigned       m_qmax     [     NUM_QUEUES];
  int unsigned       m_smax     [NUM_SUBSCRIBERS];
  bit                m_prio     [NUM_SUBSCRIBERS];
  int unsigned       m_group    [NUM_SUBSCRIBERS];
  int unsigned       m_used;
  int unsigned       m_free;
  int unsigned       reason_seen[             16];

  outcome_t          expect_out [              $];
  int unsigned       expect_free[              $];
  int unsigned       outstanding[              $];
  logic        [3:0] got_reasons[              $];

  function automatic bit listed(input int level, input int unsigned node);
    for (int s = 0; s < CLOSED_SLOTS; s++)
      if (closed_valid[level*CLOSED_SLOTS+s] &&
          closed_index[(level*CLOSED_SLOTS+s)*ECC_ADDR_W+:ECC_ADDR_W] == node[ECC_ADDR_W-1:0])
        return 1'b1;
    return 1'b0;
  endfunction

  task automatic set_listed(input int level, input int slot, input int unsigned node);
    closed_valid[level*CLOSED_SLOTS+slot] = 1'b1;
    closed_index[(level*CLOSED_SLOTS+slot)*ECC_ADDR_W+:ECC_ADDR_W] = node[ECC_ADDR_W-1:0];
  endtask

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_qocc[q] = 0;
      m_qen[q]  = 1'b1;
      m_qmax[q] = NUM_DESCRIPTORS;
    end
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) begin
      m_socc[s] = 0;
      m_smax[s] = NUM_DESCRIPTORS;
      m_prio[s] = 1'b0;
      m_group[s] = 0;
    end
    m_used = 0;
    expect_out.delete();
    expect_free.delete();
    outstanding.delete();
  endfunction

  function automatic outcome_t model_decide(input int unsigned queue, input int unsigned len,
                                            input int unsigned color, input int unsigned handle);
    outcome_t result;
    int unsigned sub, cls, free_count, shift, limit;
    result.queue = queue;
    result.len = len;
    result.color = color;
    result.handle = handle;
    result.reason = DROP_NONE;
    sub = queue / QUEUES_PER_SUBSCRIBER;
    cls = queue % QUEUES_PER_SUBSCRIBER;
    free_count = (cfg_pool_size > m_used) ? cfg_pool_size - m_used : 0;
    shift         = (color == 0) ? cfg_dyn_shift[3:0] :
                    (color == 1) ? cfg_dyn_shift[7:4] : cfg_dyn_shift[11:8];
    if (queue >= NUM_QUEUES) result.reason = DROP_INVALID_QUEUE;
    else if (len == 0) result.reason = DROP_ZERO_LENGTH;
    else if (len > cfg_max_len) result.reason = DROP_OVERSIZE;
    else if (color == 3) result.reason = DROP_COLOR;
    else if (!m_qen[queue]) result.reason = DROP_QUEUE_DISABLED;
    else if (listed(0, queue) || listed(1, sub) || listed(2, m_group[sub]))
      result.reason = DROP_CLOSED;
    else begin
      // Interface Specification, section 4: the pool check comes between the
      // queue's static and dynamic checks
      if (m_prio[sub] && cls == 0) limit = cfg_pool_size;
      else limit = (cfg_pool_size > cfg_prio_reserve) ? cfg_pool_size - cfg_prio_reserve : 0;
      if (m_qocc[queue] >= m_qmax[queue]) result.reason = DROP_QUEUE_STATIC;
      else if (m_used >= limit) result.reason = DROP_POOL;
      else if (m_qocc[queue] >= (free_count >> shift)) result.reason = DROP_QUEUE_DYNAMIC;
      else if (m_socc[sub] >= m_smax[sub]) result.reason = DROP_SUB_STATIC;
      else if (m_free == 0) result.reason = DROP_NO_DESCRIPTOR;
    end
    result.admit = (result.reason == DROP_NONE);
    if (result.admit) begin
      m_qocc[queue]++;
      m_socc[sub]++;
      m_used++;
      m_free--;
    end
    return result;
  endfunction

  // ==========================================================================
  // Free descriptor stand-in
  // ==========================================================================
  int unsigned pool_avail;
  int unsigned next_desc;

  assign free_valid = (pool_avail != 0);
  assign free_desc  = next_desc[DESC_W-1:0];

  // ==========================================================================
  // Monitor: outcomes are checked before the handshake of the same cycle
  // ==========================================================================
  bit hs_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      hs_last <= 1'b0;
    end else begin
      hs_last <= enq_tvalid && enq_tready;

      check(!(qtb_valid && evt_valid), "admit and drop in one cycle");

      if (qtb_valid) begin
        outcome_t e;
        if (expect_out.size() == 0) begin
          check(0, "admit without a pending enqueue");
        end else begin
          e = expect_out.pop_front();
          got_reasons.push_back(DROP_NONE);
          check(
              e.admit, $sformatf(
              "queue %0d handle %0h admitted, expected drop reason %0d", e.queue, e.handle, e.reason
              ));
          check(qtb_queue == e.queue && qtb_len == e.len, "admitted queue or length wrong");
          check(alloc && dsc_wr_valid, "admit without allocation and data write");
          check(qtb_desc == free_desc && dsc_wr_desc == free_desc,
                "admit does not use the offered descriptor");
          check(dsc_wr_data == {e.color[1:0], e.len[LEN_W-1:0], e.handle}, "descriptor data wrong");
          outstanding.push_back(e.queue);
        end
        pool_avail <= pool_avail - 1;
        next_desc  <= (next_desc + 1) % NUM_DESCRIPTORS;
      end else begin
        check(!alloc && !dsc_wr_valid, "allocation without admit");
      end

      if (evt_valid) begin
        outcome_t e;
        if (expect_out.size() == 0) begin
          check(0, "drop without a pending enqueue");
        end else begin
          e = expect_out.pop_front();
          got_reasons.push_back(evt_data[EVT_REASON_LSB+:REASON_W]);
          check(!e.admit, $sformatf(
                "queue %0d handle %0h dropped with reason %0d, expected admit",
                e.queue,
                e.handle,
                evt_data[EVT_REASON_LSB+:REASON_W]
                ));
          check(evt_data == {e.color[1:0], e.reason, e.queue[15:0]}, $sformatf(
                "drop event %h, expected color %0d reason %0d queue %0d",
                evt_data,
                e.color,
                e.reason,
                e.queue
                ));
          check(drop_invalid == (e.reason == DROP_INVALID_QUEUE), "invalid-queue pulse wrong");
          expect_free.push_back(e.handle);
        end
      end else begin
        check(!drop_invalid, "invalid-queue pulse without a drop");
      end

      if (free_tvalid && free_tready) begin
        if (expect_free.size() == 0) check(0, "free return without a drop");
        else check(free_tdata == expect_free.pop_front(), "free return handle out of order");
      end

      if (enq_tvalid && enq_tready) begin
        outcome_t e;
        e = model_decide(
          enq_tdata[ENQ_QUEUE_LSB+:QUEUE_W],
          enq_tdata[ENQ_LEN_LSB+:LEN_W],
          enq_tdata[ENQ_COLOR_LSB+:COLOR_W],
          enq_tdata[ENQ_HANDLE_LSB+:HANDLE_W]
        );
        reason_seen[e.reason]++;
        expect_out.push_back(e);
      end

      // Releases count for handshakes of later cycles only
      if (rel_valid) begin
        int unsigned q;
        q = rel_data[DEC_QUEUE_LSB+:QUEUE_W];
        m_qocc[q]--;
        m_socc[q/QUEUES_PER_SUBSCRIBER]--;
        m_used--;
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================
  logic        [ENQ_W-1:0] beats           [$];
  int unsigned             enq_rate = 100;
  int unsigned             free_rate = 100;
  int unsigned             rel_rate = 0;
  bit                      rel_gap;

  function automatic logic [ENQ_W-1:0] beat(input int unsigned queue, input int unsigned len,
                                            input int unsigned color);
    logic [ENQ_W-1:0] word;
    word                           = '0;
    word[ENQ_HANDLE_LSB+:HANDLE_W] = $urandom();
    word[ENQ_QUEUE_LSB+:QUEUE_W]   = queue[QUEUE_W-1:0];
    word[ENQ_LEN_LSB+:LEN_W]       = len[LEN_W-1:0];
    word[ENQ_COLOR_LSB+:COLOR_W]   = color[COLOR_W-1:0];
    return word;
  endfunction

  always @(negedge clk) begin
    if (!enq_tvalid || hs_last) begin
      if (beats.size() != 0 && $urandom_range(99) < enq_rate) begin
        enq_tvalid <= 1'b1;
        enq_tdata  <= beats.pop_front();
      end else begin
        enq_tvalid <= 1'b0;
      end
    end
    free_tready <= ($urandom_range(99) < free_rate);

    rel_valid   <= 1'b0;
    rel_gap     <= 1'b0;
    if (rst_n && !rel_valid && !rel_gap && outstanding.size() != 0 && $urandom_range(
            99
        ) < rel_rate) begin
      int unsigned pick;
      pick = $urandom_range(outstanding.size() - 1);
      rel_data                         <= '0;
      rel_data[DEC_QUEUE_LSB+:QUEUE_W] <= outstanding[pick][QUEUE_W-1:0];
      rel_valid                        <= 1'b1;
      rel_gap                          <= ($urandom_range(3) == 0);
      outstanding.delete(pick);
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned rate;
    rate      = free_rate;
    free_rate = 100;
    while (beats.size() != 0 || enq_tvalid || expect_out.size() != 0 || expect_free.size() != 0)
      @(posedge clk);
    free_rate = rate;
    cycles(4);
  endtask

  task automatic release_all();
    int unsigned rate;
    rate     = rel_rate;
    rel_rate = 100;
    while (outstanding.size() != 0) @(posedge clk);
    rel_rate = rate;
    cycles(6);
  endtask

  task automatic table_access(input bit write, input logic [3:0] id, input int unsigned index,
                              input logic [TBL_DATA_W-1:0] wdata,
                              output logic [TBL_DATA_W-1:0] rdata);
    int unsigned waited;
    @(negedge clk);
    tbl_valid <= 1'b1;
    tbl_write <= write;
    tbl_id    <= id;
    tbl_index <= index[15:0];
    tbl_wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!tbl_done && waited < TBL_WAIT);
    check(tbl_done, $sformatf("table access not done within %0d cycles", TBL_WAIT));
    rdata = tbl_rdata;
    @(negedge clk);
    tbl_valid <= 1'b0;
    @(posedge clk);
    check(!tbl_done, "table done held longer than one cycle");
  endtask

  task automatic queue_cfg(input int unsigned queue, input bit enable, input int unsigned limit);
    logic [TBL_DATA_W-1:0] word, unused;
    word                          = '0;
    word[TE_QENABLE_BIT]          = enable;
    word[TE_QSTATIC_LSB+:COUNT_W] = limit[COUNT_W-1:0];
    word[TE_PRATE_LSB+:16]        = 16'hA5A5;  // not ours, must be ignored
    table_access(1'b1, TBL_QUEUE_CFG, queue, word, unused);
    m_qen[queue]  = enable;
    m_qmax[queue] = limit;
  endtask

  task automatic sub_cfg(input int unsigned sub, input bit prio, input int unsigned limit);
    logic [TBL_DATA_W-1:0] word, unused;
    word                          = '0;
    word[TE_PRIO_EN_BIT]          = prio;
    word[TE_SSTATIC_LSB+:COUNT_W] = limit[COUNT_W-1:0];
    word[TE_GROUP_LSB+:9]         = 9'(sub % 3);  // kept for the closed-group check
    table_access(1'b1, TBL_SUB_CFG, sub, word, unused);
    m_smax[sub]  = limit;
    m_prio[sub]  = prio;
    m_group[sub] = sub % 3;
  endtask

  task automatic check_tables(input int unsigned queue);
    logic [TBL_DATA_W-1:0] want, got, unused;
    int unsigned sub;
    sub                           = queue / QUEUES_PER_SUBSCRIBER;
    want                          = '0;
    want[TE_QENABLE_BIT]          = m_qen[queue];
    want[TE_QSTATIC_LSB+:COUNT_W] = m_qmax[queue][COUNT_W-1:0];
    table_access(1'b0, TBL_QUEUE_CFG, queue, '0, got);
    check(got == want, $sformatf("queue %0d table read %h, expected %h", queue, got, want));
    want                          = '0;
    want[TE_PRIO_EN_BIT]          = m_prio[sub];
    want[TE_SSTATIC_LSB+:COUNT_W] = m_smax[sub][COUNT_W-1:0];
    table_access(1'b0, TBL_SUB_CFG, sub, '0, got);
    check(got == want, $sformatf("subscriber %0d table read %h, expected %h", sub, got, want));
    table_access(1'b0, TBL_GROUP_CFG, 0, '0, got);
    check(got == '0, "foreign table read is not zero");
    table_access(1'b1, TBL_GROUP_CFG, 0, '1, unused);
  endtask

  task automatic give(input int unsigned count);
    pool_avail = pool_avail + count;
    m_free     = m_free + count;
  endtask

  task automatic defaults();
    cfg_max_len      = DEFAULT_MAX_LEN;
    cfg_pool_size    = NUM_DESCRIPTORS;
    cfg_prio_reserve = 0;
    cfg_dyn_shift    = 12'h000;
  endtask

  task automatic do_reset(input int unsigned hold);
    rst_n = 1'b0;
    model_reset();
    pool_avail = 0;
    m_free     = 0;
    give(NUM_DESCRIPTORS);
    cycles(hold);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait for the end of initialization and check that a waiting beat is
  // accepted in the very cycle ready first rises.
  task automatic wait_init_first_beat();
    check(!enq_tready, "ready high in the first cycle after reset");
    while (!adm_init_done) begin
      @(posedge clk);
      check(!enq_tready || adm_init_done, "ready high during initialization");
    end
    if (enq_tvalid) begin
      check(enq_tready, "waiting beat not taken in the first cycle after initialization");
    end
  endtask

  task automatic expect_sequence(input logic [3:0] want[$], input string name);
    drain();
    check(got_reasons.size() == want.size(), $sformatf(
          "%s: %0d outcomes, expected %0d", name, got_reasons.size(), want.size()));
    for (int i = 0; i < want.size() && i < got_reasons.size(); i++) begin
      check(got_reasons[i] == want[i], $sformatf(
            "%s: outcome %0d reason %0d, expected %0d", name, i, got_reasons[i], want[i]));
    end
    got_reasons.delete();
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  // One class-0 queue in each of five subscribers from first_sub on
  task automatic order_checks(input int unsigned first_sub);
    int unsigned qa, qb, qc, qd, qe;
    qa               = (first_sub + 0) * QUEUES_PER_SUBSCRIBER;
    qb               = (first_sub + 1) * QUEUES_PER_SUBSCRIBER;
    qc               = (first_sub + 2) * QUEUES_PER_SUBSCRIBER;
    qd               = (first_sub + 3) * QUEUES_PER_SUBSCRIBER;
    qe               = (first_sub + 4) * QUEUES_PER_SUBSCRIBER;
    cfg_pool_size    = 6;
    cfg_prio_reserve = 2;
    cfg_dyn_shift    = 12'h000;
    cycles(2);
    beats.push_back(beat(qa, 64, COLOR_GREEN));
    beats.push_back(beat(qb, 64, COLOR_GREEN));
    beats.push_back(beat(qc, 64, COLOR_GREEN));
    beats.push_back(beat(qd, 64, COLOR_GREEN));
    expect_sequence('{DROP_NONE, DROP_NONE, DROP_NONE, DROP_NONE}, "order fill");

    // USED 4 at the normal limit, FREE 2: a subscriber at its static maximum
    // and below the dynamic threshold is a pool drop, and a queue at its
    // static maximum wins over the full pool
    sub_cfg(first_sub + 1, 1'b0, 1);
    queue_cfg(qa, 1'b1, 1);
    beats.push_back(beat(qb, 64, COLOR_GREEN));
    beats.push_back(beat(qa, 64, COLOR_GREEN));
    expect_sequence('{DROP_POOL, DROP_QUEUE_STATIC}, "order static and pool");
    queue_cfg(qa, 1'b1, NUM_DESCRIPTORS);
    sub_cfg(first_sub + 1, 1'b0, NUM_DESCRIPTORS);

    // Pool of 5 without reserve: USED 4, FREE 1. A queue holding one is at
    // its dynamic threshold with room in the pool, then the pool fills and
    // the same queue is a pool drop.
    cfg_pool_size    = 5;
    cfg_prio_reserve = 0;
    cycles(2);
    beats.push_back(beat(qa, 64, COLOR_GREEN));
    beats.push_back(beat(qe, 64, COLOR_GREEN));
    beats.push_back(beat(qa, 64, COLOR_GREEN));
    beats.push_back(beat(qe, 64, COLOR_RED));
    expect_sequence('{DROP_QUEUE_DYNAMIC, DROP_NONE, DROP_POOL, DROP_POOL},
                    "order dynamic behind pool");
    release_all();
    defaults();
    cycles(2);
  endtask

  task automatic directed();
    logic [3:0] want[$];
    int unsigned q0, q1, q2, qx, sub, gsub, base;
    base = (NUM_SUBSCRIBERS / 2) * QUEUES_PER_SUBSCRIBER;
    q0   = base;
    q1   = base + QUEUES_PER_SUBSCRIBER - 1;
    q2   = base + QUEUES_PER_SUBSCRIBER;
    sub  = base / QUEUES_PER_SUBSCRIBER;

    // Header checks and colors
    got_reasons.delete();
    beats.push_back(beat(q0, 1, COLOR_GREEN));
    beats.push_back(beat(q0, 0, COLOR_GREEN));
    beats.push_back(beat(q0, cfg_max_len, COLOR_YELLOW));
    beats.push_back(beat(q0, cfg_max_len + 1, COLOR_RED));
    beats.push_back(beat(q0, 64, COLOR_BAD));
    beats.push_back(beat(q0, 64, COLOR_RED));
    beats.push_back(beat(q0, 0, COLOR_BAD));
    want = '{
        DROP_NONE,
        DROP_ZERO_LENGTH,
        DROP_NONE,
        DROP_OVERSIZE,
        DROP_COLOR,
        DROP_NONE,
        DROP_ZERO_LENGTH
    };
    if (NUM_QUEUES < 65536) begin
      beats.push_back(beat(NUM_QUEUES, 64, COLOR_GREEN));
      beats.push_back(beat(65535, 0, COLOR_BAD));
      want.push_back(DROP_INVALID_QUEUE);
      want.push_back(DROP_INVALID_QUEUE);
    end
    expect_sequence(want, "header");
    release_all();

    // Queues of a listed queue, subscriber or group, and the lists cleared.
    // The listed group is not the group of q0's subscriber.
    gsub = (m_group[sub] == (sub + 8) % 3) ? sub + 9 : sub + 8;
    qx   = (sub + 2) * QUEUES_PER_SUBSCRIBER;
    sub_cfg(gsub, 1'b0, NUM_DESCRIPTORS);
    set_listed(0, 3, qx);
    set_listed(1, 0, sub + 1);
    set_listed(2, 7, m_group[gsub]);
    set_listed(2, 2, m_group[sub]);
    closed_valid[2*CLOSED_SLOTS+2] = 1'b0;
    beats.push_back(beat(qx, 100, COLOR_GREEN));
    beats.push_back(beat(q2, 100, COLOR_GREEN));
    beats.push_back(beat(gsub * QUEUES_PER_SUBSCRIBER, 100, COLOR_GREEN));
    beats.push_back(beat(q0, 100, COLOR_GREEN));
    beats.push_back(beat(qx, 0, COLOR_GREEN));
    expect_sequence('{DROP_CLOSED, DROP_CLOSED, DROP_CLOSED, DROP_NONE, DROP_ZERO_LENGTH},
                    "closed");
    closed_valid = '0;
    beats.push_back(beat(qx, 100, COLOR_GREEN));
    beats.push_back(beat(gsub * QUEUES_PER_SUBSCRIBER, 100, COLOR_GREEN));
    expect_sequence('{DROP_NONE, DROP_NONE}, "opened");
    release_all();

    // Disabled queue, then enabled again
    queue_cfg(q0, 1'b0, NUM_DESCRIPTORS);
    check_tables(q0);
    beats.push_back(beat(q0, 100, COLOR_GREEN));
    beats.push_back(beat(q0, 0, COLOR_GREEN));
    expect_sequence('{DROP_QUEUE_DISABLED, DROP_ZERO_LENGTH}, "disabled");
    queue_cfg(q0, 1'b1, NUM_DESCRIPTORS);

    // Queue static maximum at its boundary
    queue_cfg(q0, 1'b1, 3);
    check_tables(q0);
    repeat (4) beats.push_back(beat(q0, 200, COLOR_GREEN));
    expect_sequence('{DROP_NONE, DROP_NONE, DROP_NONE, DROP_QUEUE_STATIC}, "queue static");
    release_all();
    repeat (3) beats.push_back(beat(q0, 200, COLOR_GREEN));
    expect_sequence('{DROP_NONE, DROP_NONE, DROP_NONE}, "queue static after release");
    release_all();
    queue_cfg(q0, 1'b1, 0);
    beats.push_back(beat(q0, 200, COLOR_GREEN));
    expect_sequence('{DROP_QUEUE_STATIC}, "queue static zero");
    queue_cfg(q0, 1'b1, NUM_DESCRIPTORS);

    // Dynamic threshold per color: pool 64, shifts green 2, yellow 3, red 4
    cfg_pool_size = 64;
    cfg_dyn_shift = 12'h432;
    cycles(2);
    repeat (4) beats.push_back(beat(q0, 64, COLOR_RED));
    // red: free 64 -> 4, 63 -> 3, 62 -> 3, 61 -> 3 with occupancy 0, 1, 2, 3
    expect_sequence('{DROP_NONE, DROP_NONE, DROP_NONE, DROP_QUEUE_DYNAMIC}, "red threshold");
    beats.push_back(beat(q0, 64, COLOR_YELLOW));
    beats.push_back(beat(q0, 64, COLOR_YELLOW));
    beats.push_back(beat(q0, 64, COLOR_YELLOW));
    beats.push_back(beat(q0, 64, COLOR_YELLOW));
    beats.push_back(beat(q0, 64, COLOR_YELLOW));
    beats.push_back(beat(q0, 64, COLOR_YELLOW));
    // yellow: occupancy 3..8 against (64 - occ) >> 3 = 7, 7, 7, 7, 7, 7
    expect_sequence(
        '{DROP_NONE, DROP_NONE, DROP_NONE, DROP_NONE, DROP_QUEUE_DYNAMIC, DROP_QUEUE_DYNAMIC},
        "yellow threshold");
    repeat (8) beats.push_back(beat(q0, 64, COLOR_GREEN));
    // green: occupancy 7..14 against (64 - occ) >> 2 = 14, 14, 13, 13, 13, 13, 12
    expect_sequence(
        '{
            DROP_NONE,
            DROP_NONE,
            DROP_NONE,
            DROP_NONE,
            DROP_NONE,
            DROP_NONE,
            DROP_QUEUE_DYNAMIC,
            DROP_QUEUE_DYNAMIC
        },
        "green threshold");
    // Another queue still sees the shrinking pool
    beats.push_back(beat(q2, 64, COLOR_GREEN));
    expect_sequence('{DROP_NONE}, "dynamic other queue");
    release_all();
    cfg_pool_size = NUM_DESCRIPTORS;
    cfg_dyn_shift = 12'h000;
    cycles(2);

    // Subscriber static maximum over two classes
    sub_cfg(sub, 1'b0, 2);
    check_tables(q1);
    beats.push_back(beat(q0, 64, COLOR_GREEN));
    beats.push_back(beat(q1, 64, COLOR_GREEN));
    beats.push_back(beat(q1, 64, COLOR_GREEN));
    beats.push_back(beat(q2, 64, COLOR_GREEN));
    expect_sequence('{DROP_NONE, DROP_NONE, DROP_SUB_STATIC, DROP_NONE}, "subscriber static");
    release_all();
    sub_cfg(sub, 1'b0, NUM_DESCRIPTORS);

    // Pool of 6 with a priority reserve of 2, one descriptor per queue so that
    // the dynamic threshold stays out of the way until the pool is empty
    cfg_pool_size    = 6;
    cfg_prio_reserve = 2;
    cycles(2);
    for (int i = 0; i < 3; i++) sub_cfg(sub + 4 + i, 1'b1, NUM_DESCRIPTORS);
    check_tables((sub + 4) * QUEUES_PER_SUBSCRIBER);
    for (int i = 0; i < 5; i++)
      beats.push_back(beat((sub + 8 + i) * QUEUES_PER_SUBSCRIBER, 64, COLOR_GREEN));
    for (int i = 0; i < 3; i++)
      beats.push_back(beat((sub + 4 + i) * QUEUES_PER_SUBSCRIBER, 64, COLOR_GREEN));
    // With the pool full the dynamic threshold is zero as well, but the pool
    // check comes first: a priority descriptor at POOL_SIZE is a pool drop
    want = '{
        DROP_NONE,
        DROP_NONE,
        DROP_NONE,
        DROP_NONE,
        DROP_POOL,
        DROP_NONE,
        DROP_NONE,
        DROP_POOL
    };
    if (QUEUES_PER_SUBSCRIBER > 1) begin
      beats.push_back(beat((sub + 4) * QUEUES_PER_SUBSCRIBER + 1, 64, COLOR_GREEN));
      want.push_back(DROP_POOL);
    end
    expect_sequence(want, "pool reserve");
    release_all();
    cfg_pool_size = 7;
    cycles(2);
    for (int i = 0; i < 5; i++)
      beats.push_back(beat((sub + 8 + i) * QUEUES_PER_SUBSCRIBER, 64, COLOR_GREEN));
    beats.push_back(beat((sub + 4) * QUEUES_PER_SUBSCRIBER, 64, COLOR_GREEN));
    // used 6 of 7: free 1 keeps the threshold open, normal traffic sees the pool
    beats.push_back(
        beat((sub + 14) * QUEUES_PER_SUBSCRIBER + QUEUES_PER_SUBSCRIBER - 1, 64, COLOR_GREEN));
    beats.push_back(beat((sub + 5) * QUEUES_PER_SUBSCRIBER, 64, COLOR_GREEN));
    want = '{
        DROP_NONE,
        DROP_NONE,
        DROP_NONE,
        DROP_NONE,
        DROP_NONE,
        DROP_NONE,
        DROP_POOL,
        DROP_NONE
    };
    expect_sequence(want, "pool priority boundary");
    release_all();
    for (int i = 0; i < 3; i++) sub_cfg(sub + 4 + i, 1'b0, NUM_DESCRIPTORS);

    // Check order where several conditions hold: QUEUE_STATIC before POOL,
    // POOL before QUEUE_DYNAMIC and SUB_STATIC. Pool of 6 with a reserve of 2
    // and shift 0: four normal descriptors reach the normal limit with FREE 2.
    order_checks(sub + 8);
    sub_cfg(sub, 1'b1, NUM_DESCRIPTORS);

    // Free descriptors run out while priority traffic arrives
    cfg_pool_size    = NUM_DESCRIPTORS + NUM_DESCRIPTORS / 2;
    cfg_prio_reserve = 4;
    cycles(2);
    pool_avail = 3;
    m_free     = 3;
    repeat (2) beats.push_back(beat(q2, 64, COLOR_GREEN));
    repeat (3) beats.push_back(beat(q0, 64, COLOR_GREEN));
    expect_sequence('{DROP_NONE, DROP_NONE, DROP_NONE, DROP_NO_DESCRIPTOR, DROP_NO_DESCRIPTOR},
                    "exhaustion");
    give(1);
    beats.push_back(beat(q0, 64, COLOR_GREEN));
    beats.push_back(beat(q2, 64, COLOR_GREEN));
    expect_sequence('{DROP_NONE, DROP_NO_DESCRIPTOR}, "exhaustion priority first");
    release_all();
    give(NUM_DESCRIPTORS);
    sub_cfg(sub, 1'b0, NUM_DESCRIPTORS);
    defaults();
    cycles(2);

    // Free return held off: enqueue ready must fall and no handle is lost
    free_rate = 0;
    repeat (24) beats.push_back(beat(q0, 0, COLOR_GREEN));
    begin
      int unsigned waited, low_seen;
      waited   = 0;
      low_seen = 0;
      while (waited < 200) begin
        @(posedge clk);
        waited++;
        if (!enq_tready && !hs_last) low_seen++;
      end
      check(low_seen > 100, "enqueue ready not held low by a full free return FIFO");
      check(beats.size() > 0, "beats accepted beyond the free return FIFO");
    end
    free_rate = 100;
    drain();
    got_reasons.delete();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task automatic random_traffic(input int unsigned count, input int unsigned span);
    int unsigned base, queue, len, color, roll;
    base = $urandom_range(NUM_SUBSCRIBERS - 4) * QUEUES_PER_SUBSCRIBER;
    for (int i = 0; i < count; i++) begin
      roll  = $urandom_range(99);
      queue = base + $urandom_range(span - 1);
      if (roll < 2) queue = (NUM_QUEUES < 65536) ? $urandom_range(65535, NUM_QUEUES) : queue;
      len   = (roll >= 2 && roll < 4) ? 0 : (roll >= 4 && roll < 6) ? cfg_max_len + 1 :
              $urandom_range(cfg_max_len, 1);
      color = ($urandom_range(19) == 0) ? 3 : $urandom_range(2);
      beats.push_back(beat(queue, len, color));
    end
  endtask

  task automatic random_config();
    int unsigned green, yellow, red;
    green            = $urandom_range(1);
    yellow           = $urandom_range(2);
    red              = $urandom_range(3);
    cfg_pool_size    = $urandom_range(64, 8);
    cfg_prio_reserve = $urandom_range(6);
    cfg_dyn_shift    = {red[3:0], yellow[3:0], green[3:0]};
    cycles(2);
  endtask

  // Table reads under full traffic finish in time
  task automatic table_under_traffic();
    logic [TBL_DATA_W-1:0] got;
    for (int i = 0; i < 8; i++) begin
      cycles($urandom_range(20));
      table_access(1'b0, TBL_QUEUE_CFG, 5, '0, got);
      check(got[TE_QSTATIC_LSB+:COUNT_W] == m_qmax[5], "queue table read under traffic");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  string       mode;
  int unsigned rounds;
  int unsigned handshakes;
  int unsigned window;

  always @(posedge clk) if (rst_n && enq_tvalid && enq_tready) handshakes++;

  initial begin
    enq_tvalid  = 1'b0;
    enq_tdata   = '0;
    free_tready = 1'b1;
    tbl_valid   = 1'b0;
    tbl_write   = 1'b0;
    tbl_id      = '0;
    tbl_index   = '0;
    tbl_wdata   = '0;
    rel_valid   = 1'b0;
    rel_data    = '0;
    next_desc   = 0;
    handshakes  = 0;
    defaults();
    if (!$value$plusargs("test=%s", mode)) mode = "directed";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;

    do_reset(5);
    wait_init_first_beat();

    if (mode == "directed") begin
      directed();
      // Sustained rate: one descriptor per slot to one queue and subscriber
      cfg_pool_size = NUM_DESCRIPTORS;
      rel_rate      = 45;
      repeat (400) beats.push_back(beat(3, 64, COLOR_GREEN));
      @(posedge clk);
      window     = cycle;
      handshakes = 0;
      while (beats.size() != 0) @(posedge clk);
      window = cycle - window;
      check(handshakes * 2 + 4 >= window, $sformatf(
            "%0d handshakes in %0d cycles, below one per slot", handshakes, window));
      table_under_traffic();
      drain();
      release_all();
      check(used_count == 0, "used count not zero after every release");
    end else if (mode == "random") begin
      for (int r = 0; r < rounds; r++) begin
        random_config();
        enq_rate  = $urandom_range(100, 40);
        free_rate = $urandom_range(100, 20);
        rel_rate  = $urandom_range(60, 10);
        random_traffic(1500, $urandom_range(2 * QUEUES_PER_SUBSCRIBER, 1));
        table_under_traffic();
        drain();
        rel_rate = 0;
        cycles(6);
        check(used_count == m_used, $sformatf("used count %0d, model %0d", used_count, m_used));
        release_all();
        check(used_count == 0, "used count not zero after every release");
      end
    end else if (mode == "reset") begin
      for (int r = 0; r < rounds; r++) begin
        random_config();
        rel_rate  = 30;
        free_rate = 70;
        random_traffic(600, 2 * QUEUES_PER_SUBSCRIBER);
        cycles($urandom_range(800, 100));
        rel_rate = 0;
        // Reset in mid-traffic with a beat waiting on the stream
        #0.3;
        beats.delete();
        rst_n = 1'b0;
        @(posedge clk);
        #0.1;
        enq_tvalid = 1'b1;
        enq_tdata  = beat(7, 100, COLOR_YELLOW);
        do_reset($urandom_range(6, 1));
        defaults();
        wait_init_first_beat();
        drain();
        check(used_count == 1, $sformatf(
              "used count %0d after the first enqueue after reset, model %0d", used_count, m_used));
        release_all();
      end
    end else begin
      $fatal(1, "unknown test mode %s", mode);
    end

    drain();
    for (int i = 0; i < 16; i++)
    if (reason_seen[i] != 0) $display("reason %0d seen %0d", i, reason_seen[i]);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
