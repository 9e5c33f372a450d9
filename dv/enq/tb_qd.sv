// ============================================================================
// tb_qd.sv : queue table and descriptor store cluster testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_qd;

  import etm_ecc_ref_pkg::*;

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer WATCHDOG = 4000000;
  localparam integer FET_LATENCY = 6;
  localparam integer REF_LATENCY = 4;
  localparam integer REUSE_LATENCY = 4;
`ifdef TB_QD_QUEUES
  localparam integer TB_QUEUES = `TB_QD_QUEUES;
`else
  localparam integer TB_QUEUES = 6;
`endif
  localparam integer CHAINS = HCACHE_CHAINS;

  // ==========================================================================
  // Clock, reset and DUT cluster
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  wire                dsc_free_valid;
  wire  [ DESC_W-1:0] dsc_free_desc;
  logic               adm_alloc;
  logic               adm_dsc_wr_valid;
  logic [ DESC_W-1:0] adm_dsc_wr_desc;
  logic [ DATA_W-1:0] adm_dsc_wr_data;
  logic               adm_qtb_valid;
  logic [QUEUE_W-1:0] adm_qtb_queue;
  logic [ DESC_W-1:0] adm_qtb_desc;
  logic [  LEN_W-1:0] adm_qtb_len;
  wire                qtb_dsc_link_valid;
  wire  [ DESC_W-1:0] qtb_dsc_link_desc;
  wire  [ DESC_W-1:0] qtb_dsc_link_next;
  wire  [  LEN_W-1:0] qtb_dsc_link_len;
  wire                qtb_dsc_fetch_valid;
  wire  [ DESC_W-1:0] qtb_dsc_fetch_desc;
  wire                dsc_qtb_fetch_valid;
  wire  [ DATA_W-1:0] dsc_qtb_fetch_data;
  wire                dsc_qtb_fetch_err;
  wire  [ DESC_W-1:0] dsc_qtb_fetch_next;
  logic               sch_dsc_refill_valid;
  logic [HCACHE_CHAIN_W-1:0] sch_dsc_refill_chain;
  logic               sch_dsc_refill_start;
  logic [QUEUE_W-1:0] sch_dsc_refill_queue;
  logic [ DESC_W-1:0] sch_dsc_refill_desc;
  logic [HCACHE_PTR_W-1:0] sch_dsc_refill_count;
  logic               sch_dsc_refill_hold;
  wire                dsc_sch_refill_sent;
  wire  [HCACHE_CHAIN_W-1:0] dsc_sch_refill_sent_chain;
  wire                dsc_sch_refill_valid;
  wire  [QUEUE_W-1:0] dsc_sch_refill_queue;
  wire  [ DESC_W-1:0] dsc_sch_refill_desc;
  wire  [ DESC_W-1:0] dsc_sch_refill_next;
  wire  [  LEN_W-1:0] dsc_sch_refill_len;
  wire                qtb_sch_len_valid;
  wire  [QUEUE_W-1:0] qtb_sch_len_queue;
  wire  [ DESC_W-1:0] qtb_sch_len_desc;
  wire  [  LEN_W-1:0] qtb_sch_len_len;
  logic               sch_dec_valid;
  logic [  DEC_W-1:0] sch_dec_data;
  wire                qtb_deq_valid;
  wire  [  FET_W-1:0] qtb_deq_data;
  logic               deq_rel_valid;
  logic [  FET_W-1:0] deq_rel_data;
  wire                dsc_init_done;
  wire                qtb_init_done;
  wire                dsc_qtb_fetch_next_err;
  wire                dsc_fatal;
  wire                qtb_fatal;
  wire  [ECC_DSC_TABLES*ECC_ST_W-1:0] dsc_ecc_status;
  wire  [ECC_QTB_TABLES*ECC_ST_W-1:0] qtb_ecc_status;
  logic [ECC_DSC_TABLES-1:0] dsc_ecc_clear = '0;
  logic [ECC_QTB_TABLES-1:0] qtb_ecc_clear = '0;

  etm_dsc u_dsc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dsc_free_valid      (dsc_free_valid),
      .dsc_free_desc       (dsc_free_desc),
      .adm_alloc           (adm_alloc),
      .adm_dsc_wr_valid    (adm_dsc_wr_valid),
      .adm_dsc_wr_desc     (adm_dsc_wr_desc),
      .adm_dsc_wr_data     (adm_dsc_wr_data),
      .qtb_dsc_link_valid  (qtb_dsc_link_valid),
      .qtb_dsc_link_desc   (qtb_dsc_link_desc),
      .qtb_dsc_link_next   (qtb_dsc_link_next),
      .qtb_dsc_link_len    (qtb_dsc_link_len),
      .qtb_dsc_fetch_valid (qtb_dsc_fetch_valid),
      .qtb_dsc_fetch_desc  (qtb_dsc_fetch_desc),
      .dsc_qtb_fetch_valid (dsc_qtb_fetch_valid),
      .dsc_qtb_fetch_data  (dsc_qtb_fetch_data),
      .dsc_qtb_fetch_err   (dsc_qtb_fetch_err),
      .dsc_qtb_fetch_next  (dsc_qtb_fetch_next),
      .dsc_qtb_fetch_next_err(dsc_qtb_fetch_next_err),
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
      .dsc_sch_refill_desc (dsc_sch_refill_desc),
      .dsc_sch_refill_next (dsc_sch_refill_next),
      .dsc_sch_refill_len  (dsc_sch_refill_len),
      .deq_rel_valid       (deq_rel_valid),
      .deq_rel_data        (deq_rel_data),
      .dsc_fatal(dsc_fatal),
      .cfg_dsc_ecc_clear(dsc_ecc_clear),
      .dsc_ecc_status(dsc_ecc_status),
      .dsc_init_done       (dsc_init_done)
  );

  etm_qtb u_qtb (
      .clk                (clk),
      .rst_n              (rst_n),
      .adm_qtb_valid      (adm_qtb_valid),
      .adm_qtb_queue      (adm_qtb_queue),
      .adm_qtb_desc       (adm_qtb_desc),
      .adm_qtb_len        (adm_qtb_len),
      .qtb_dsc_link_valid (qtb_dsc_link_valid),
      .qtb_dsc_link_desc  (qtb_dsc_link_desc),
      .qtb_dsc_link_next  (qtb_dsc_link_next),
      .qtb_dsc_link_len   (qtb_dsc_link_len),
      .qtb_sch_len_valid  (qtb_sch_len_valid),
      .qtb_sch_len_queue  (qtb_sch_len_queue),
      .qtb_sch_len_desc   (qtb_sch_len_desc),
      .qtb_sch_len_len    (qtb_sch_len_len),
      .sch_dec_valid      (sch_dec_valid),
      .sch_dec_data       (sch_dec_data),
      .qtb_dsc_fetch_valid(qtb_dsc_fetch_valid),
      .qtb_dsc_fetch_desc (qtb_dsc_fetch_desc),
      .dsc_qtb_fetch_valid(dsc_qtb_fetch_valid),
      .dsc_qtb_fetch_data (dsc_qtb_fetch_data),
      .dsc_qtb_fetch_err  (dsc_qtb_fetch_err),
      .dsc_qtb_fetch_next (dsc_qtb_fetch_next),
      .dsc_qtb_fetch_next_err(dsc_qtb_fetch_next_err),
      .qtb_deq_valid      (qtb_deq_valid),
      .qtb_deq_data       (qtb_deq_data),
      .qtb_adm_hold(),
      .qtb_fatal(qtb_fatal),
      .cfg_qtb_ecc_clear(qtb_ecc_clear),
      .qtb_ecc_status(qtb_ecc_status),
      .qtb_init_done      (qtb_init_done)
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
  // Reference model of the queues as the scheduler sees them
  // ==========================================================================
  typedef struct {
    int unsigned queue;
    int unsigned desc;
    int unsigned len;
  } notice_t;

  typedef struct {
    logic [FET_W-1:0] record;
    int unsigned      issued;
  } fetch_t;

  typedef struct {
    logic [FET_W-1:0] record;
    int unsigned      due;
  } release_t;

  typedef struct {
    int unsigned queue;
    int unsigned desc;
    int unsigned next;
    int unsigned len;
    int unsigned asked;
  } refill_t;

  typedef struct {
    int unsigned queue;
    int unsigned at;
  } request_t;

  int unsigned              qnum         [      TB_QUEUES];
  int unsigned              known        [      TB_QUEUES] [$];
  int unsigned              enqueued     [      TB_QUEUES];
  int unsigned              fetched      [      TB_QUEUES];
  int unsigned              planned      [      TB_QUEUES];
  logic        [DATA_W-1:0] desc_data    [NUM_DESCRIPTORS];
  bit                       desc_bad     [NUM_DESCRIPTORS];
  bit                       owned        [NUM_DESCRIPTORS];
  int unsigned              owned_count;

  notice_t                  expect_notice[              $];
  fetch_t                   expect_fetch [              $];
  release_t                 releases     [              $];
  // Refill chains as the bench drives them: answers expected in order per
  // chain, descriptors still to be read, and the chain of every sent read
  bit                       chain_busy   [         CHAINS];
  int                       chain_tbq    [         CHAINS];
  int unsigned              chain_end    [         CHAINS];
  refill_t                  chain_expect [         CHAINS] [$];
  int unsigned              chain_unread [         CHAINS] [$];
  int unsigned              sent_chains  [              $];
  int unsigned              refill_rate = 0;
  int unsigned              last_read;
  int                       kick_chain = -1;
  int                       start_tbq = -1;
  int unsigned              start_count;
  bit                       quiet = 1'b0;
  int unsigned              refill_reads;
  int unsigned              refill_tail_links;
  int unsigned              refill_tail_starts;
  int unsigned              refill_tail_ends;
  int                       desc_tbq     [NUM_DESCRIPTORS];
  int unsigned              refill_most_live;
  request_t                 enq_req      [              $];
  request_t                 deq_req      [              $];
  int unsigned              rel_cycles   [              $];
  bit                       watch_refusal;
  int unsigned              refusals;
  int unsigned              offers;

  function automatic int tb_index(input int unsigned queue);
    for (int i = 0; i < TB_QUEUES; i++) if (qnum[i] == queue) return i;
    return -1;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < TB_QUEUES; i++) begin
      known[i].delete();
      enqueued[i] = 0;
      fetched[i]  = 0;
      planned[i]  = 0;
    end
    for (int d = 0; d < NUM_DESCRIPTORS; d++) begin
      owned[d]    = 1'b0;
      desc_bad[d] = 1'b0;
    end
    owned_count = 0;
    expect_notice.delete();
    expect_fetch.delete();
    releases.delete();
    for (int k = 0; k < CHAINS; k++) begin
      chain_busy[k] = 1'b0;
      chain_expect[k].delete();
      chain_unread[k].delete();
    end
    sent_chains.delete();
    enq_req.delete();
    deq_req.delete();
    rel_cycles.delete();
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (qtb_sch_len_valid) begin
        notice_t n;
        int      i;
        if (expect_notice.size() == 0) begin
          check(0, "length notice without an enqueue");
        end else begin
          n = expect_notice.pop_front();
          check(
              qtb_sch_len_queue == n.queue && qtb_sch_len_desc == n.desc &&
                qtb_sch_len_len == n.len,
              $sformatf(
              "notice %0d/%0d/%0d, expected queue %0d desc %0d len %0d",
              qtb_sch_len_queue,
              qtb_sch_len_desc,
              qtb_sch_len_len,
              n.queue,
              n.desc,
              n.len
              ));
          i = tb_index(n.queue);
          known[i].push_back(n.desc);
          for (int k = 0; k < CHAINS; k++) begin
            if (chain_busy[k] && chain_tbq[k] == i && chain_end[k] == known[i][known[i].size()-2] &&
                refill_rate != 0)
              kick_chain = k;
          end
        end
      end

      if (qtb_deq_valid) begin
        fetch_t   f;
        release_t r;
        if (expect_fetch.size() == 0) begin
          check(0, "fetched record without a decision");
        end else begin
          f = expect_fetch.pop_front();
          check(qtb_deq_data == f.record, $sformatf(
                "fetched record %h, expected %h", qtb_deq_data, f.record));
          check(cycle - f.issued <= FET_LATENCY, $sformatf("fetch took %0d cycles", cycle - f.issued
                ));
          r.record = qtb_deq_data;
          r.due    = cycle + $urandom_range(40, 10);
          releases.push_back(r);
        end
      end

      // Sent reads, in issue order across chains
      if (dsc_sch_refill_sent) begin
        int unsigned k;
        k = dsc_sch_refill_sent_chain;
        sent_chains.push_back(k);
        refill_reads++;
        last_read = cycle;
        if (chain_unread[k].size() == 0) check(0, $sformatf("read sent on chain %0d with none asked", k));
        else void'(chain_unread[k].pop_front());
      end

      if (dsc_sch_refill_valid) begin
        refill_t     e;
        int unsigned k;
        if (sent_chains.size() == 0) begin
          check(0, "refill answer without a sent read");
        end else begin
          k = sent_chains.pop_front();
          if (chain_expect[k].size() == 0) begin
            check(0, $sformatf("refill answer on chain %0d with none expected", k));
          end else begin
            e = chain_expect[k].pop_front();
            check(
                dsc_sch_refill_queue == e.queue && dsc_sch_refill_desc == e.desc &&
                  dsc_sch_refill_next == e.next && dsc_sch_refill_len == e.len,
                $sformatf(
                "refill %0d/%0d/%0d/%0d on chain %0d, expected queue %0d desc %0d next %0d len %0d",
                dsc_sch_refill_queue,
                dsc_sch_refill_desc,
                dsc_sch_refill_next,
                dsc_sch_refill_len,
                k,
                e.queue,
                e.desc,
                e.next,
                e.len
                ));
            if (chain_expect[k].size() == 0) chain_busy[k] = 1'b0;
          end
        end
      end

      // Chain reads, starts and ends in the cycle their queue links a new tail
      if (qtb_dsc_link_valid) begin
        int li;
        li = desc_tbq[qtb_dsc_link_desc];
        if (u_dsc.u_refill.issue && chain_tbq[u_dsc.u_refill.issue_chain] == li)
          refill_tail_links++;
        if (sch_dsc_refill_valid && sch_dsc_refill_start && chain_tbq[sch_dsc_refill_chain] == li)
          refill_tail_starts++;
        if (dsc_sch_refill_valid && tb_index(dsc_sch_refill_queue) == li) refill_tail_ends++;
      end
    end
  end

  // A descriptor may leave its queue only after every read of its link is
  // sent, as the scheduler's cache-tail rule ensures.
  function automatic bit unread(input int unsigned desc);
    for (int k = 0; k < CHAINS; k++) begin
      for (int n = 0; n < chain_unread[k].size(); n++) if (chain_unread[k][n] == desc) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Free descriptors as the bench counts them
  // ==========================================================================
  // A release counts as free from REUSE_LATENCY cycles on. Every slot with an
  // enqueue waiting and a descriptor free by this count must see one offered.
  function automatic int unsigned bench_free();
    while (rel_cycles.size() != 0 && cycle - rel_cycles[0] >= REUSE_LATENCY)
      void'(rel_cycles.pop_front());
    return NUM_DESCRIPTORS - owned_count - rel_cycles.size();
  endfunction

  // ==========================================================================
  // Drivers standing in for admission, the scheduler and the release
  // ==========================================================================
  int unsigned last_enq;
  int unsigned last_deq;
  int unsigned last_ref;
  int unsigned last_rel;
  int unsigned want_slots;
  bit          drive_enable;

  function automatic bit queue_chained(input int i);
    for (int k = 0; k < CHAINS; k++) if (chain_busy[k] && chain_tbq[k] == i) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int where(input int i, input int unsigned desc);
    for (int n = 0; n < known[i].size(); n++) if (known[i][n] == desc) return n;
    return -1;
  endfunction

  function automatic bit deq_pending(input int i);
    foreach (deq_req[n]) if (deq_req[n].queue == i) return 1'b1;
    return 1'b0;
  endfunction

  // Ask chain k for the links of known[i][m] onwards, n of them
  function automatic void ask(input int k, input int i, input int m, input int n);
    refill_t e;
    for (int j = 0; j < n; j++) begin
      e.queue = qnum[i];
      e.desc  = known[i][m+j];
      e.next  = known[i][m+j+1];
      e.len   = desc_data[known[i][m+j+1]][HANDLE_W+:LEN_W];
      e.asked = cycle;
      chain_expect[k].push_back(e);
      chain_unread[k].push_back(known[i][m+j]);
    end
    chain_end[k] = known[i][m+n];
  endfunction

  always @(negedge clk) begin
    adm_alloc            <= 1'b0;
    adm_dsc_wr_valid     <= 1'b0;
    adm_qtb_valid        <= 1'b0;
    sch_dec_valid        <= 1'b0;
    sch_dsc_refill_valid <= 1'b0;
    sch_dsc_refill_start <= 1'b0;
    deq_rel_valid        <= 1'b0;

    if (rst_n && drive_enable) begin
      // Refusal check ahead of the enqueue that it concerns
      if (watch_refusal && enq_req.size() != 0 && enq_req[0].at <= cycle &&
          cycle - last_enq >= 2 && bench_free() != 0) begin
        offers++;
        check(dsc_free_valid, $sformatf("no descriptor offered with %0d free", bench_free()));
        refusals += !dsc_free_valid;
      end

      // Enqueue: pop the offered descriptor, write it and link it
      if (enq_req.size() != 0 && enq_req[0].at <= cycle && cycle - last_enq >= 2 &&
          dsc_free_valid) begin
        request_t              req;
        logic     [DATA_W-1:0] data;
        notice_t               n;
        int unsigned desc, color, len;
        req   = enq_req.pop_front();
        desc  = dsc_free_desc;
        color = $urandom_range(3);
        len   = $urandom_range(MAX_LEN_LIMIT, 1);
        data  = {color[COLOR_W-1:0], len[LEN_W-1:0], $urandom()};
        check(!owned[desc], $sformatf("descriptor %0d offered while in use", desc));
        owned[desc] = 1'b1;
        owned_count++;
        desc_data[desc] = data;
        desc_tbq[desc]  = req.queue;
        desc_bad[desc]  = 1'b0;
        adm_alloc        <= 1'b1;
        adm_dsc_wr_valid <= 1'b1;
        adm_dsc_wr_desc  <= desc[DESC_W-1:0];
        adm_dsc_wr_data  <= data;
        adm_qtb_valid    <= 1'b1;
        adm_qtb_queue    <= qnum[req.queue][QUEUE_W-1:0];
        adm_qtb_desc     <= desc[DESC_W-1:0];
        adm_qtb_len      <= data[HANDLE_W+:LEN_W];
        n.queue = qnum[req.queue];
        n.desc  = desc;
        n.len   = data[HANDLE_W+:LEN_W];
        expect_notice.push_back(n);
        enqueued[req.queue]++;
        last_enq = cycle;
      end

      // Decision on the head of a queue whose notice has arrived
      if (deq_req.size() != 0 && deq_req[0].at <= cycle && cycle - last_deq >= 2 &&
          known[deq_req[0].queue].size() != 0 && !unread(known[deq_req[0].queue][0])) begin
        request_t                req;
        logic        [DEC_W-1:0] dec;
        fetch_t                  f;
        int unsigned             desc;
        req = deq_req.pop_front();
        desc = known[req.queue].pop_front();
        dec = {$urandom(), $urandom(), $urandom()};
        dec[DEC_QUEUE_LSB+:QUEUE_W] = qnum[req.queue][QUEUE_W-1:0];
        f.record = {
          desc_bad[desc],
          desc_data[desc][DATA_W-1-:COLOR_W],
          desc_data[desc][HANDLE_W-1:0],
          desc[DESC_W-1:0],
          dec
        };
        f.issued = cycle;
        expect_fetch.push_back(f);
        sch_dec_valid <= 1'b1;
        sch_dec_data  <= dec;
        fetched[req.queue]++;
        last_deq = cycle;
      end

      // Refill chains: a chain that has asked for every known link of its
      // queue is extended on the notice of a new tail, otherwise a chain is
      // started or extended at random
      begin
        int k;
        int live;
        live = 0;
        for (int c = 0; c < CHAINS; c++) live += chain_busy[c];
        if (live > refill_most_live) refill_most_live = live;
        k = 0;
        for (int c = 0; c < CHAINS; c++) k += (chain_unread[c].size() != 0);
        want_slots += (cycle % 2 == 0) && (k != 0);
        k = quiet ? -1 : kick_chain;
        kick_chain = -1;
        if (k < 0 && !quiet && $urandom_range(99) < refill_rate) k = $urandom_range(CHAINS - 1);
        if (start_tbq >= 0 && !chain_busy[0]) begin
          // Chain 0 from the head of the given queue
          chain_busy[0] = 1'b1;
          chain_tbq[0]  = start_tbq;
          ask(0, start_tbq, 0, start_count);
          sch_dsc_refill_valid <= 1'b1;
          sch_dsc_refill_chain <= HCACHE_CHAIN_W'(0);
          sch_dsc_refill_start <= 1'b1;
          sch_dsc_refill_queue <= qnum[start_tbq][QUEUE_W-1:0];
          sch_dsc_refill_desc  <= known[start_tbq][0][DESC_W-1:0];
          sch_dsc_refill_count <= HCACHE_PTR_W'(start_count);
          last_ref  = cycle;
          start_tbq = -1;
        end else if (k >= 0 && !chain_busy[k]) begin
          int i, m, n;
          i = $urandom_range(TB_QUEUES - 1);
          if (!queue_chained(i) && known[i].size() >= 2) begin
            // Half the starts are at the queue's tail but one
            m = ($urandom_range(1) == 1) ? known[i].size() - 2 : $urandom_range(known[i].size() - 2);
            n = $urandom_range((known[i].size() - 1 - m > HCACHE_DEPTH) ? HCACHE_DEPTH :
                               known[i].size() - 1 - m, 1);
            chain_busy[k] = 1'b1;
            chain_tbq[k]  = i;
            ask(k, i, m, n);
            sch_dsc_refill_valid <= 1'b1;
            sch_dsc_refill_chain <= HCACHE_CHAIN_W'(k);
            sch_dsc_refill_start <= 1'b1;
            sch_dsc_refill_queue <= qnum[i][QUEUE_W-1:0];
            sch_dsc_refill_desc  <= known[i][m][DESC_W-1:0];
            sch_dsc_refill_count <= HCACHE_PTR_W'(n);
            last_ref = cycle;
          end
        end else if (k >= 0) begin
          int i, m, n, room;
          i = chain_tbq[k];
          m = where(i, chain_end[k]);
          room = HCACHE_DEPTH - chain_unread[k].size();
          if (m >= 0 && known[i].size() - 1 - m > 0 && room > 0) begin
            n = $urandom_range((known[i].size() - 1 - m > room) ? room : known[i].size() - 1 - m, 1);
            ask(k, i, m, n);
            sch_dsc_refill_valid <= 1'b1;
            sch_dsc_refill_chain <= HCACHE_CHAIN_W'(k);
            sch_dsc_refill_count <= HCACHE_PTR_W'(n);
            last_ref = cycle;
          end
        end
      end

      // Release, in any order, at least ten cycles after the fetch
      if (releases.size() != 0 && cycle - last_rel >= 2) begin
        int pick;
        pick = $urandom_range(releases.size() - 1);
        if (releases[pick].due > cycle) pick = 0;
        if (releases[pick].due <= cycle) begin
          int unsigned desc;
          desc = releases[pick].record[FET_DESC_LSB+:DESC_W];
          check(owned[desc], $sformatf("release of descriptor %0d not in use", desc));
          owned[desc] = 1'b0;
          owned_count--;
          rel_cycles.push_back(cycle);
          deq_rel_valid <= 1'b1;
          deq_rel_data  <= releases[pick].record;
          releases.delete(pick);
          last_rel = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic enq(input int unsigned queue, input int unsigned at);
    request_t r;
    r.queue = queue;
    r.at    = at;
    enq_req.push_back(r);
  endtask

  task automatic deq(input int unsigned queue, input int unsigned at);
    request_t r;
    r.queue = queue;
    r.at    = at;
    deq_req.push_back(r);
  endtask

  function automatic bit chains_busy();
    for (int k = 0; k < CHAINS; k++) if (chain_busy[k]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic settle();
    quiet = 1'b1;
    while (enq_req.size() != 0 || deq_req.size() != 0 || expect_notice.size() != 0 ||
           expect_fetch.size() != 0 || chains_busy())
      @(posedge clk);
    quiet = 1'b0;
    cycles(4);
  endtask

  task automatic drain_all();
    settle();
    for (int i = 0; i < TB_QUEUES; i++) begin
      repeat (known[i].size()) deq(i, 0);
      planned[i] = 0;
    end
    settle();
    while (releases.size() != 0) @(posedge clk);
    cycles(8);
    for (int i = 0; i < TB_QUEUES; i++) begin
      check(enqueued[i] == fetched[i], $sformatf(
            "queue %0d: %0d enqueued, %0d fetched", qnum[i], enqueued[i], fetched[i]));
    end
    check(owned_count == 0, "descriptors still in use after the drain");
  endtask

  task automatic do_reset(input int unsigned hold);
    rst_n        = 1'b0;
    drive_enable = 1'b0;
    cycles(hold);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!(qtb_init_done && dsc_init_done)) @(posedge clk);
    last_enq     = cycle - 2;
    last_deq     = cycle - 2;
    last_ref     = cycle - 2;
    last_rel     = cycle - 2;
    drive_enable = 1'b1;
  endtask

  // Enqueue in the first cycle after initialization ends
  task automatic first_enqueue();
    enq(0, 0);
    planned[0]++;
    @(posedge clk);
    check(adm_qtb_valid, "enqueue not taken in the first cycle after initialization");
    settle();
  endtask

  // ==========================================================================
  // Collisions on one queue at a given depth and slot offset
  // ==========================================================================
  task automatic collide(input int unsigned depth, input int offset, input int unsigned parity);
    int unsigned t0;
    settle();
    repeat (depth) enq(1, 0);
    settle();
    check(known[1].size() == depth, "prefill not noticed");
    t0 = cycle + 4;
    if ((t0 % 2) != parity) t0++;
    if (depth == 0) begin
      // The dequeue follows the notice of the first enqueue as closely as
      // the scheduler can, with further enqueues around it
      enq(1, t0);
      enq(1, t0 + 2 + offset + 4);
      enq(1, t0 + 4 + offset + 4);
      deq(1, t0);
      deq(1, t0);
    end else begin
      for (int i = 0; i < 3; i++) enq(1, t0 + 2 * i);
      for (int i = 0; i < depth + 1; i++) deq(1, t0 + offset + 4 + 2 * i);
    end
    settle();
    drain_all();
  endtask

  // ==========================================================================
  // Random traffic over a few queues
  // ==========================================================================
  task automatic random_traffic(input int unsigned count, input int unsigned enq_bias);
    // A decision is only planned behind an enqueue of its queue, because it
    // waits for that notice
    for (int n = 0; n < count; n++) begin
      int unsigned i;
      i = $urandom_range(TB_QUEUES - 1);
      if ($urandom_range(99) < enq_bias || planned[i] == 0) begin
        enq(i, 0);
        planned[i]++;
      end else begin
        deq(i, 0);
        planned[i]--;
      end
      while (enq_req.size() > 4 || deq_req.size() > 4) @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Every descriptor handed out once, twice round, through the free list
  // ==========================================================================
  task automatic exhaust();
    for (int pass = 0; pass < 2; pass++) begin
      settle();
      refill_rate = 60 * pass;
      while (owned_count < NUM_DESCRIPTORS) begin
        if (enq_req.size() < 2) enq($urandom_range(TB_QUEUES - 1), 0);
        @(posedge clk);
      end
      enq_req.delete();
      settle();
      cycles(20);
      check(!dsc_free_valid, "free descriptor offered with every descriptor in use");
      check(owned_count == NUM_DESCRIPTORS, $sformatf(
            "%0d descriptors handed out, %0d exist", owned_count, NUM_DESCRIPTORS));
      refill_rate = 40;
      drain_all();
      refill_rate = 0;
    end
  endtask

  // ==========================================================================
  // Store at line rate with the pool nearly used up
  // ==========================================================================
  // An enqueue, a decision, a refill and a release are offered on every slot
  // with only a few descriptors spare. With one or two spare the pool runs
  // dry often, so each release is reused as soon as the store can offer it.
  task automatic line_rate(input int unsigned slots, input int unsigned spare);
    int unsigned busy_slots;
    settle();
    while (owned_count < NUM_DESCRIPTORS - spare) begin
      if (enq_req.size() < 2) enq($urandom_range(TB_QUEUES - 1), 0);
      @(posedge clk);
    end
    enq_req.delete();
    settle();
    refill_rate = 100;
    watch_refusal = 1'b1;
    busy_slots = 0;
    offers = 0;
    refusals = 0;
    for (int n = 0; n < slots; n++) begin
      int unsigned i;
      i = $urandom_range(TB_QUEUES - 1);
      if (enq_req.size() < 2) enq(i, 0);
      // Decisions go only to queues whose head has no refill read owed, as
      // the scheduler's picks do. Queued behind a chain that started at its
      // queue's head, a decision would hold all later ones to that chain's
      // share of the refill reads.
      if (deq_req.size() < 2) begin
        int ready[$];
        for (int j = 0; j < TB_QUEUES; j++) begin
          if (known[j].size() > 4 && !unread(known[j][0]) && !deq_pending(j)) ready.push_back(j);
        end
        if (ready.size() != 0) deq(ready[$urandom_range(ready.size()-1)], 0);
      end
      busy_slots += (last_enq == cycle - 1 || last_enq == cycle - 2) &&
                    (last_deq == cycle - 1 || last_deq == cycle - 2) &&
                    (last_read == cycle - 1 || last_read == cycle - 2);
      cycles(2);
    end
    watch_refusal = 1'b0;
    enq_req.delete();
    deq_req.delete();
    check(offers > slots / 8, $sformatf("only %0d enqueue slots with a free descriptor", offers));
    if (spare >= 8)
      check(busy_slots > slots * 3 / 4, $sformatf(
            "only %0d of %0d slots with enqueue, decision and refill", busy_slots, slots));
    $display("line rate, %0d spare: %0d of %0d slots with enqueue, decision and refill, %0d offers, %0d refused",
             spare, busy_slots, slots, offers, refusals);
    refill_rate = 40;
    drain_all();
    refill_rate = 0;
  endtask

  // ==========================================================================
  // Memory protection
  // ==========================================================================
  // Tables in the order of the status buses: store data, free list, fetch
  // link, refill link, then queue depth, head and tail. Bits are flipped in the RAM
  // models, and a word is clean when it is the code word of its data bits.
  localparam int ECC_TB_TABLES = 7;
  localparam int T_DATA = 0;
  localparam int T_FREE = 1;
  localparam int T_LINK = 2;
  localparam int T_RLINK = 3;
  localparam int T_DEPTH = 4;
  localparam int T_HEAD = 5;
  localparam int T_TAIL = 6;

  function automatic int table_width(input int t);
    case (t)
      T_DATA:  return DATA_W;
      T_RLINK: return DESC_W + LEN_W;
      T_DEPTH: return COUNT_W;
      default: return DESC_W;
    endcase
  endfunction

  function automatic int table_depth(input int t);
    return (t < T_DEPTH) ? NUM_DESCRIPTORS : NUM_QUEUES;
  endfunction

  function automatic bit [ECC_MODEL_W-1:0] stored(input int t, input int a);
    case (t)
      T_DATA:  return u_dsc.u_data_ram.u_ram.g_flops.mem[a];
      T_FREE:  return u_dsc.u_free_ram.u_ram.g_flops.mem[a];
      T_LINK:  return u_dsc.u_fetch_link_ram.u_ram.g_flops.mem[a];
      T_RLINK: return u_dsc.u_refill.u_refill_link_ram.u_ram.g_flops.mem[a];
      T_DEPTH: return u_qtb.u_depth_ram.u_ram.g_flops.mem[a];
      T_HEAD:  return u_qtb.u_head_ram.u_ram.g_flops.mem[a];
      default: return u_qtb.u_tail_ram.u_ram.g_flops.mem[a];
    endcase
  endfunction

  task automatic flip(input int t, input int a, input int b);
    case (t)
      T_DATA:  u_dsc.u_data_ram.u_ram.g_flops.mem[a][b] = !u_dsc.u_data_ram.u_ram.g_flops.mem[a][b];
      T_FREE:  u_dsc.u_free_ram.u_ram.g_flops.mem[a][b] = !u_dsc.u_free_ram.u_ram.g_flops.mem[a][b];
      T_LINK:
      u_dsc.u_fetch_link_ram.u_ram.g_flops.mem[a][b] = !u_dsc.u_fetch_link_ram.u_ram.g_flops.mem[a][b];
      T_RLINK:
      u_dsc.u_refill.u_refill_link_ram.u_ram.g_flops.mem[a][b] =
          !u_dsc.u_refill.u_refill_link_ram.u_ram.g_flops.mem[a][b];
      T_DEPTH: u_qtb.u_depth_ram.u_ram.g_flops.mem[a][b] = !u_qtb.u_depth_ram.u_ram.g_flops.mem[a][b];
      T_HEAD:  u_qtb.u_head_ram.u_ram.g_flops.mem[a][b] = !u_qtb.u_head_ram.u_ram.g_flops.mem[a][b];
      default: u_qtb.u_tail_ram.u_ram.g_flops.mem[a][b] = !u_qtb.u_tail_ram.u_ram.g_flops.mem[a][b];
    endcase
  endtask

  function automatic bit word_clean(input int t, input int a);
    return ecc_ref_clean(stored(t, a), table_width(t));
  endfunction

  function automatic bit [ECC_ST_W-1:0] ecc_status(input int t);
    if (t < T_DEPTH) return dsc_ecc_status[t*ECC_ST_W+:ECC_ST_W];
    return qtb_ecc_status[(t-T_DEPTH)*ECC_ST_W+:ECC_ST_W];
  endfunction

  function automatic int corr_count(input int t);
    return ecc_status(t)[ECC_ST_CORR_LSB+:ECC_COUNT_W];
  endfunction

  function automatic int uncorr_count(input int t);
    return ecc_status(t)[ECC_ST_UNCORR_LSB+:ECC_COUNT_W];
  endfunction

  task automatic clear_ecc();
    @(negedge clk);
    dsc_ecc_clear = '1;
    qtb_ecc_clear = '1;
    @(negedge clk);
    dsc_ecc_clear = '0;
    qtb_ecc_clear = '0;
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      check(corr_count(t) == 0 && uncorr_count(t) == 0 && !ecc_status(t)[ECC_ST_VALID_BIT],
            $sformatf("table %0d not cleared", t));
    end
  endtask

  // Two full scrub passes of the largest table without reads
  task automatic scrub_wait();
    cycles(2 * ((NUM_DESCRIPTORS > NUM_QUEUES) ? NUM_DESCRIPTORS : NUM_QUEUES) + 16);
  endtask

  function automatic bit in_bench(input int queue);
    return tb_index(queue) >= 0;
  endfunction

  task automatic check_all_clean(input string when);
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      int dirty = 0;
      for (int a = 0; a < table_depth(t); a++) dirty += !word_clean(t, a);
      check(dirty == 0, $sformatf("%s: %0d words of table %0d not clean", when, dirty, t));
    end
  endtask

  // Fatal pulses seen since the last reset
  int unsigned fatal_seen = 0;
  int unsigned dsc_fatal_seen = 0;

  always @(posedge clk) begin
    if (rst_n && (dsc_fatal || qtb_fatal)) fatal_seen++;
    if (rst_n && dsc_fatal) dsc_fatal_seen++;
  end

  // Idle queue of the bench's range that no test uses
  function automatic int idle_queue();
    int queue;
    do queue = $urandom_range(NUM_QUEUES - 1); while (in_bench(queue));
    return queue;
  endfunction

  // Single flips in idle words, found and corrected by the scrubbers alone
  task automatic ecc_idle_single();
    int flipped[ECC_TB_TABLES];
    int first[ECC_TB_TABLES];
    settle();
    repeat (30) enq($urandom_range(TB_QUEUES - 1), 0);
    settle();
    clear_ecc();
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      int used[int];
      flipped[t] = 0;
      first[t] = -1;
      repeat (12) begin
        int a = $urandom_range(table_depth(t) - 1);
        if (!used.exists(a)) begin
          used[a] = 1;
          flip(t, a, $urandom_range(ecc_ref_code_bits(table_width(t)) - 1));
          flipped[t]++;
        end
      end
    end
    scrub_wait();
    check_all_clean("single flips after two scrub passes");
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      check(corr_count(t) == flipped[t] && uncorr_count(t) == 0,
            $sformatf("table %0d: %0d corrected, %0d uncorrectable, %0d flipped", t, corr_count(t),
                      uncorr_count(t), flipped[t]));
      check(ecc_status(t)[ECC_ST_VALID_BIT] && !ecc_status(t)[ECC_ST_KIND_BIT],
            $sformatf("table %0d: no corrected address captured", t));
    end
    check(fatal_seen == 0, "fatal error from single flips");
    drain_all();
  endtask

  // Double flips in words nobody reads: counted, never fatal, left in place
  task automatic ecc_idle_double();
    int addr[ECC_TB_TABLES];
    settle();
    clear_ecc();
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      int code_w = ecc_ref_code_bits(table_width(t));
      int b = $urandom_range(code_w - 1);
      if (t < T_DEPTH) addr[t] = $urandom_range(NUM_DESCRIPTORS - 1);
      else addr[t] = idle_queue();
      flip(t, addr[t], b);
      flip(t, addr[t], (b + 1 + $urandom_range(code_w - 2)) % code_w);
    end
    scrub_wait();
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      check(uncorr_count(t) >= 1 && corr_count(t) == 0,
            $sformatf("table %0d: %0d uncorrectable, %0d corrected", t, uncorr_count(t), corr_count(t)));
      check(ecc_status(t)[ECC_ST_VALID_BIT] && ecc_status(t)[ECC_ST_KIND_BIT] &&
            ecc_status(t)[ECC_ST_ADDR_LSB+:ECC_ADDR_W] == addr[t],
            $sformatf("table %0d: captured address %0d, flipped %0d", t,
                      ecc_status(t)[ECC_ST_ADDR_LSB+:ECC_ADDR_W], addr[t]));
      check(!word_clean(t, addr[t]), $sformatf("table %0d: uncorrectable word rewritten", t));
    end
    check(fatal_seen == 0, "fatal error from words nobody reads");
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      bit [ECC_MODEL_W-1:0] clean = ecc_ref_encode('0, table_width(t));
      case (t)
        T_DATA:  u_dsc.u_data_ram.u_ram.g_flops.mem[addr[t]] = clean;
        T_FREE:  u_dsc.u_free_ram.u_ram.g_flops.mem[addr[t]] = clean;
        T_LINK:  u_dsc.u_fetch_link_ram.u_ram.g_flops.mem[addr[t]] = clean;
        T_RLINK: u_dsc.u_refill.u_refill_link_ram.u_ram.g_flops.mem[addr[t]] = clean;
        T_DEPTH: u_qtb.u_depth_ram.u_ram.g_flops.mem[addr[t]] = clean;
        T_HEAD:  u_qtb.u_head_ram.u_ram.g_flops.mem[addr[t]] = clean;
        default: u_qtb.u_tail_ram.u_ram.g_flops.mem[addr[t]] = clean;
      endcase
    end
    clear_ecc();
  endtask

  // Single flips on clean words of every table during traffic
  task automatic ecc_traffic_single();
    int injected[ECC_TB_TABLES];
    int total = 0;
    settle();
    clear_ecc();
    for (int t = 0; t < ECC_TB_TABLES; t++) injected[t] = 0;
    refill_rate = 40;
    fork
      random_traffic(3000, 55);
      forever begin
        int t = $urandom_range(ECC_TB_TABLES - 1);
        int a;
        cycles($urandom_range(12, 2));
        @(negedge clk);
        if (t >= T_DEPTH) a = qnum[$urandom_range(TB_QUEUES - 1)];
        else a = $urandom_range(table_depth(t) - 1);
        if (word_clean(t, a)) begin
          flip(t, a, $urandom_range(ecc_ref_code_bits(table_width(t)) - 1));
          injected[t]++;
        end
      end
    join_any
    disable fork;
    drain_all();
    scrub_wait();
    check_all_clean("single flips in traffic");
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      check(uncorr_count(t) == 0 && corr_count(t) <= injected[t],
            $sformatf("table %0d in traffic: %0d corrected, %0d uncorrectable, %0d injected", t,
                      corr_count(t), uncorr_count(t), injected[t]));
      total += corr_count(t);
    end
    check(total > 100, $sformatf("only %0d corrections in traffic", total));
    check(fatal_seen == 0, "fatal error from single flips in traffic");
    $display("single flips in traffic: %0d injected, %0d corrected",
             injected.sum(), total);
  endtask

  // A double flip in the data of a queued descriptor: flagged at fetch, the
  // handle as stored, and the descriptor still fetched and released
  task automatic ecc_data_double();
    int d;
    settle();
    clear_ecc();
    repeat (4) enq(2, 0);
    settle();
    d = known[2][1];
    flip(T_DATA, d, 0);
    flip(T_DATA, d, 5);
    desc_data[d][0] = !desc_data[d][0];
    desc_data[d][5] = !desc_data[d][5];
    desc_bad[d] = 1'b1;
    drain_all();
    check(uncorr_count(T_DATA) >= 1, "data error not counted");
    check(fatal_seen == 0, "data error taken as fatal");
  endtask

  // A double flip in a pointer stops the cluster, then a reset recovers it
  task automatic ecc_pointer(input int t);
    int unsigned seen;
    int queue;
    settle();
    queue = qnum[3];
    repeat (3) enq(3, 0);
    settle();
    fatal_seen = 0;
    dsc_fatal_seen = 0;
    case (t)
      T_LINK: begin
        flip(T_LINK, known[3][0], 1);
        flip(T_LINK, known[3][0], 2);
        deq(3, 0);
      end
      T_RLINK: begin
        // Chain over the head's link and the next. The second read would
        // follow the bad successor, so neither it nor an answer may come.
        int unsigned reads = refill_reads;
        int unsigned answers = 0;
        flip(T_RLINK, known[3][0], 3);
        flip(T_RLINK, known[3][0], DESC_W + 1);
        start_count = 2;
        start_tbq   = 3;
        seen = cycle;
        while (cycle - seen < 40) begin
          @(posedge clk);
          answers += dsc_sch_refill_valid;
        end
        check(refill_reads - reads == 1 && answers == 0,
              $sformatf("uncorrectable refill link: %0d reads sent, %0d answers", refill_reads - reads,
                        answers));
      end
      T_HEAD: begin
        flip(T_HEAD, queue, 0);
        flip(T_HEAD, queue, 3);
        deq(3, 0);
      end
      T_TAIL: begin
        flip(T_TAIL, queue, 4);
        flip(T_TAIL, queue, 7);
        enq(3, 0);
      end
      T_DEPTH: begin
        flip(T_DEPTH, queue, 0);
        flip(T_DEPTH, queue, 9);
        enq(3, 0);
      end
      default: begin
        // Entry the free list reads next, filled by more releases than the
        // prefetch FIFO holds
        repeat (5) enq(3, 0);
        settle();
        repeat (8) deq(3, 0);
        settle();
        while (releases.size() != 0) @(posedge clk);
        cycles(8);
        check(u_dsc.free_count_q != 0, "no entry waiting in the free list RAM");
        flip(T_FREE, u_dsc.free_rd_ptr_q, 0);
        flip(T_FREE, u_dsc.free_rd_ptr_q, 6);
        repeat (8) enq(4, 0);
      end
    endcase
    seen = cycle;
    while (fatal_seen == 0 && cycle - seen < 200) @(posedge clk);
    cycles(4);
    check(fatal_seen != 0, $sformatf("pointer error in table %0d not fatal", t));
    check((dsc_fatal_seen != 0) == (t == T_FREE || t == T_RLINK),
          $sformatf("pointer error in table %0d reported by the wrong unit", t));
    check(uncorr_count(t) >= 1, $sformatf("pointer error in table %0d not counted", t));

    // Reset, then traffic from the first cycle after initialization
    do_reset(2);
    fatal_seen = 0;
    wait_init();
    first_enqueue();
    random_traffic(400, 60);
    drain_all();
    check(fatal_seen == 0, "fatal error after the reset");
    check_all_clean("after the reset");
  endtask

  // Scrub passes timed while the line-rate load runs. A pass counts only
  // when it starts and ends inside one load phase.
  wire [ECC_TB_TABLES-1:0] pass_done = {
    u_qtb.u_tail_ram.u_scrub.pass_done,
    u_qtb.u_head_ram.u_scrub.pass_done,
    u_qtb.u_depth_ram.u_scrub.pass_done,
    u_dsc.u_refill.u_refill_link_ram.u_scrub.pass_done,
    u_dsc.u_fetch_link_ram.u_scrub.pass_done,
    u_dsc.u_free_ram.u_scrub.pass_done,
    u_dsc.u_data_ram.u_scrub.pass_done
  };
  int unsigned pass_start[ECC_TB_TABLES];
  int unsigned pass_max[ECC_TB_TABLES];
  int unsigned pass_count[ECC_TB_TABLES];
  bit          pass_open[ECC_TB_TABLES];

  always @(posedge clk) begin
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      if (!watch_refusal) begin
        pass_open[t] = 1'b0;
      end else if (pass_done[t]) begin
        if (pass_open[t]) begin
          pass_count[t]++;
          if (cycle - pass_start[t] > pass_max[t]) pass_max[t] = cycle - pass_start[t];
        end
        pass_open[t]  = 1'b1;
        pass_start[t] = cycle;
      end
    end
  end

  // Every table but the depth table has a read free in each slot, so a pass
  // takes at most two cycles an entry, and the free list 8 more
  task automatic scrub_rate();
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      pass_max[t]   = 0;
      pass_count[t] = 0;
    end
    line_rate(3 * NUM_DESCRIPTORS, 8);
    for (int t = 0; t < ECC_TB_TABLES; t++) begin
      int unsigned bound = 2 * table_depth(t) + ((t == T_FREE) ? 8 : 0);
      $display("table %0d: %0d scrub passes under load, longest %0d cycles", t, pass_count[t],
               pass_max[t]);
      if (t != T_DEPTH) begin
        check(pass_count[t] != 0, $sformatf("table %0d: no scrub pass under load", t));
        check(pass_max[t] <= bound, $sformatf("table %0d: scrub pass of %0d cycles under load, bound %0d",
                                              t, pass_max[t], bound));
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  string       mode;
  int unsigned rounds;

  initial begin
    adm_alloc            = 1'b0;
    adm_dsc_wr_valid     = 1'b0;
    adm_qtb_valid        = 1'b0;
    sch_dec_valid        = 1'b0;
    sch_dsc_refill_valid = 1'b0;
    sch_dsc_refill_start = 1'b0;
    sch_dsc_refill_hold  = 1'b0;
    deq_rel_valid        = 1'b0;
    drive_enable         = 1'b0;
    watch_refusal        = 1'b0;
    refusals             = 0;
    refill_reads         = 0;
    refill_most_live     = 0;
    refill_tail_links    = 0;
    refill_tail_starts   = 0;
    refill_tail_ends     = 0;
    want_slots           = 0;
    offers               = 0;
    qnum[0]              = 0;
    qnum[1]              = NUM_QUEUES - 1;
    qnum[2]              = 1;
    qnum[3]              = NUM_QUEUES / 2;
    qnum[4]              = NUM_QUEUES / 2 + QUEUES_PER_SUBSCRIBER;
    qnum[5]              = NUM_QUEUES - 2;
    for (int i = 6; i < TB_QUEUES; i++) qnum[i] = NUM_QUEUES / 4 + i;
    if (!$value$plusargs("test=%s", mode)) mode = "collide";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;

    do_reset(5);
    wait_init();
    first_enqueue();

    if (mode == "collide") begin
      int depths[5] = '{0, 1, 2, 4, 5};
      foreach (depths[d]) begin
        for (int offset = -4; offset <= 4; offset++) begin
          for (int parity = 0; parity < 2; parity++) collide(depths[d], offset, parity);
        end
      end
      // Back-to-back decisions on one queue on every slot with enqueues between
      refill_rate = 50;
      repeat (6) enq(1, 0);
      settle();
      for (int i = 0; i < 40; i++) begin
        enq(1, cycle + 2 * i);
        deq(1, cycle + 2 * i + 1);
      end
      settle();
      drain_all();
    end else if (mode == "random") begin
      for (int r = 0; r < rounds; r++) begin
        refill_rate = $urandom_range(80, 10);
        random_traffic(3000, $urandom_range(70, 40));
        drain_all();
      end
    end else if (mode == "exhaust") begin
      exhaust();
    end else if (mode == "chains") begin
      // Every queue deep, with chains from all of them live at once and
      // enqueues landing on live chains
      for (int r = 0; r < rounds; r++) begin
        int unsigned reads0, want0;
        for (int i = 0; i < TB_QUEUES; i++) begin
          repeat (10) begin
            enq(i, 0);
            planned[i]++;
          end
        end
        settle();
        refill_rate = 100;
        reads0 = refill_reads;
        want0  = want_slots;
        random_traffic(3000, 52);
        $display("FIGURE chains round %0d: %0d refill reads in %0d slots with a read asked", r,
                 refill_reads - reads0, want_slots - want0);
        drain_all();
        refill_rate = 0;
      end
      $display("FIGURE chains: most live %0d, reads beside a link of their queue %0d, starts %0d, answers %0d",
               refill_most_live, refill_tail_links, refill_tail_starts, refill_tail_ends);
      check(refill_most_live == CHAINS, $sformatf("at most %0d chains live at once", refill_most_live));
      check(refill_tail_links != 0 && refill_tail_starts != 0 && refill_tail_ends != 0,
            "no chain read, start or answer met a link of its queue");
    end else if (mode == "ecc") begin
      ecc_idle_single();
      ecc_idle_double();
      ecc_traffic_single();
      ecc_data_double();
      ecc_pointer(T_LINK);
      ecc_pointer(T_RLINK);
      ecc_pointer(T_HEAD);
      ecc_pointer(T_TAIL);
      ecc_pointer(T_DEPTH);
      ecc_pointer(T_FREE);
    end else if (mode == "scrubrate") begin
      scrub_rate();
    end else if (mode == "linerate") begin
      for (int r = 0; r < rounds; r++) line_rate(4000, (r % 3 == 0) ? 8 : 3 - r % 3);
    end else if (mode == "reset") begin
      for (int r = 0; r < rounds; r++) begin
        refill_rate = 40;
        fork
          random_traffic(2000, 60);
          begin
            cycles($urandom_range(1500, 200));
            #0.4;
            do_reset($urandom_range(5, 1));
          end
        join_any
        disable fork;
        while (!rst_n) @(posedge clk);
        enq_req.delete();
        deq_req.delete();
        check(!qtb_init_done || NUM_QUEUES == 1,
              "queue table ready in the first cycle after reset");
        wait_init();
        first_enqueue();
        random_traffic(500, 60);
        drain_all();
      end
    end else begin
      $fatal(1, "unknown test mode %s", mode);
    end

    drain_all();
    $display("refill reads %0d", refill_reads);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
