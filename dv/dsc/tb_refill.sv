// ============================================================================
// tb_refill.sv : head-length cache with the store's refill chains
// ============================================================================

`timescale 1ns / 1ps

module tb_refill;

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer WATCHDOG = 2000000;
  localparam integer TB_QUEUES = 12;
  localparam integer QPS = QUEUES_PER_SUBSCRIBER;
  localparam integer APPEND_W = HCACHE_APPEND_W;
  localparam integer REL_DELAY = 10;

  // ==========================================================================
  // Clock, reset and the two units
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  logic                         phase;
  logic                         init_active;
  logic [                 13:0] init_addr;
  logic                         len_valid;
  logic [                 15:0] len_queue;
  logic [                 15:0] len_desc;
  logic [                 13:0] len_len;
  wire                          refill_valid;
  wire  [                  2:0] refill_chain;
  wire                          refill_start;
  wire  [                 15:0] refill_queue;
  wire  [                 15:0] refill_desc;
  wire  [                  3:0] refill_count;
  wire                          refill_hold;
  wire                          sent_valid;
  wire  [                  2:0] sent_chain;
  wire                          fill_valid;
  wire  [                 15:0] fill_queue;
  wire  [                 15:0] fill_desc;
  wire  [                 15:0] fill_next;
  wire  [                 13:0] fill_len;
  wire                          chain_full;
  logic                         pick_rd_en;
  logic [                 13:0] pick_rd_sub;
  wire  [       8*APPEND_W-1:0] pick_append;
  wire  [8*HCACHE_DEPTH*14-1:0] pick_len;
  wire  [                  7:0] pick_reading;
  logic                         pick_wr_valid;
  logic [                 15:0] pick_wr_queue;
  logic [                  3:0] pick_wr_rptr;
  logic                         hold;
  wire                          act_valid;
  wire  [                 13:0] act_sub;
  wire                          act_class0;
  wire                          act_fill;
  wire  [                 33:0] arr_rd_data;
  logic                         link_valid;
  logic [                 15:0] link_desc;
  logic [                 15:0] link_next;
  logic [                 13:0] link_len;
  wire                          refill_uncorr;
  wire  [         ECC_ST_W-1:0] refill_ecc_status;
  wire                          refill_init_done;

  etm_sch_cache u_cache (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .init_active  (init_active),
      .init_addr    (init_addr),
      .len_valid    (len_valid),
      .len_queue    (len_queue),
      .len_desc     (len_desc),
      .len_len      (len_len),
      .refill_valid (refill_valid),
      .refill_chain (refill_chain),
      .refill_start (refill_start),
      .refill_queue (refill_queue),
      .refill_desc  (refill_desc),
      .refill_count (refill_count),
      .refill_hold  (refill_hold),
      .sent_valid   (sent_valid),
      .sent_chain   (sent_chain),
      .fill_valid   (fill_valid),
      .fill_queue   (fill_queue),
      .fill_next    (fill_next),
      .fill_len     (fill_len),
      .chain_full   (chain_full),
      .pick_rd_en   (pick_rd_en),
      .pick_rd_sub  (pick_rd_sub),
      .pick_append  (pick_append),
      .pick_len     (pick_len),
      .pick_reading (pick_reading),
      .pick_wr_valid(pick_wr_valid),
      .pick_wr_queue(pick_wr_queue),
      .pick_wr_rptr (pick_wr_rptr),
      .hold         (hold),
      .act_valid    (act_valid),
      .act_sub      (act_sub),
      .act_class0   (act_class0),
      .act_fill     (act_fill),
      .arr_rd_en    (1'b0),
      .arr_rd_sub   (14'd0),
      .arr_rd_data  (arr_rd_data),
      .cache_fatal     (),
      .scrub_hold      (),
      .cache_ecc_clear (2'b00),
      .cache_ecc_status()
  );

  etm_dsc_refill u_refill (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_valid(link_valid),
      .link_desc (link_desc[DESC_IDX_W-1:0]),
      .link_data ({link_len, link_next}),
      .req_valid (refill_valid),
      .req_chain (refill_chain),
      .req_start (refill_start),
      .req_queue (refill_queue),
      .req_desc  (refill_desc),
      .req_count (refill_count),
      .hold      (refill_hold),
      .sent_valid(sent_valid),
      .sent_chain(sent_chain),
      .ans_valid (fill_valid),
      .ans_queue (fill_queue),
      .ans_desc  (fill_desc),
      .ans_next  (fill_next),
      .ans_len   (fill_len),
      .ans_uncorr(refill_uncorr),
      .err_clear (1'b0),
      .err_status(refill_ecc_status),
      .init_done (refill_init_done)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  bit uncorr_seen = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && refill_uncorr) uncorr_seen = 1'b1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog");
      $display("TEST FAILED errors=%0d checks=%0d", errors + 1, checks);
      $finish;
    end
  end

  // ==========================================================================
  // Model: queue contents in order, the bench's read pointers
  // ==========================================================================
  int unsigned qnum     [      TB_QUEUES];
  int unsigned content  [      TB_QUEUES] [$];
  int unsigned rptr     [      TB_QUEUES];
  int unsigned dlen     [NUM_DESCRIPTORS];
  int unsigned free_pool[              $];
  int unsigned releases [              $];
  int unsigned rel_due  [              $];
  int unsigned picks;
  int unsigned notices;
  int          last_tail[      TB_QUEUES];

  function automatic int tb_index(input int unsigned queue);
    for (int i = 0; i < TB_QUEUES; i++) if (qnum[i] == queue) return i;
    return -1;
  endfunction

  function automatic void model_reset();
    free_pool.delete();
    releases.delete();
    rel_due.delete();
    for (int d = 0; d < NUM_DESCRIPTORS; d++) free_pool.push_back(d);
    for (int i = 0; i < TB_QUEUES; i++) begin
      content[i].delete();
      rptr[i]      = 0;
      last_tail[i] = -1;
    end
  endfunction

  // ==========================================================================
  // Drivers: slot phase and table sweep, queue table, subscriber level
  // ==========================================================================
  int unsigned enq_want           [$];
  int          pick_want = -1;
  int          pick_rate = 100;
  int          hold_rate = 0;
  int          arrival_rate = 100;
  bit          enable = 1'b0;
  int unsigned last_notice = 0;
  int          link_pending = -1;
  int unsigned link_cycle;
  int unsigned pick_sub_q;
  int unsigned pick_first;
  bit          pick_armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= 1'b0;
      init_active <= 1'b1;
      init_addr   <= 14'd0;
    end else begin
      phase <= !phase;
      if (init_active) begin
        init_addr <= init_addr + 1'b1;
        if (init_addr == NUM_SUBSCRIBERS - 1) init_active <= 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    link_valid    <= 1'b0;
    len_valid     <= 1'b0;
    pick_wr_valid <= 1'b0;
    pick_rd_en    <= 1'b0;
    // No draw while only the link copy is still clearing, so the random
    // stream after initialization does not depend on the pool size
    if (!rst_n || init_active || refill_init_done) hold <= ($urandom_range(99) < hold_rate);

    if (rst_n && !init_active && enable) begin
      // Releases return descriptors to the pool after the pick
      while (rel_due.size() != 0 && rel_due[0] <= cycle) begin
        void'(rel_due.pop_front());
        free_pool.push_back(releases.pop_front());
      end

      // Enqueue: the link of the old tail is written, the notice follows
      // in a later cycle, at most one per slot
      if (link_pending >= 0 && cycle > link_cycle) begin
        int i;
        int unsigned d;
        i = link_pending;
        d = content[i][content[i].size()-1];
        len_valid <= 1'b1;
        len_queue <= qnum[i][15:0];
        len_desc  <= d[15:0];
        len_len   <= dlen[d][13:0];
        link_pending = -1;
        last_notice  = cycle;
        notices++;
      end else if (link_pending < 0 && enq_want.size() != 0 && cycle - last_notice >= 2 &&
                   free_pool.size() != 0) begin
        int i;
        int unsigned d;
        int k;
        i = enq_want.pop_front();
        k = $urandom_range(free_pool.size() - 1);
        d = free_pool[k];
        free_pool.delete(k);
        dlen[d] = $urandom_range(16383, 1);
        if (last_tail[i] >= 0 && content[i].size() != 0) begin
          link_valid <= 1'b1;
          link_desc  <= 16'(last_tail[i]);
          link_next  <= d[15:0];
          link_len   <= dlen[d][13:0];
        end
        content[i].push_back(d);
        last_tail[i] = d;
        link_pending = i;
        link_cycle   = cycle;
      end

      // Pick: read every class of one subscriber in phase 0, take one
      // servable class in phase 1 and check its length against the model
      if (!phase) begin
        pick_armed = 1'b0;
        if (pick_want >= 0 && !chain_full && $urandom_range(99) < pick_rate) begin
          pick_sub_q = qnum[pick_want] / QPS;
          pick_first = qnum[pick_want] % QPS;
          pick_rd_en  <= 1'b1;
          pick_rd_sub <= 14'(pick_sub_q);
          pick_armed = 1'b1;
        end
      end else if (pick_armed) begin
        pick_armed = 1'b0;
        for (int n = 0; n < QPS; n++) begin
          int c, i;
          logic [APPEND_W-1:0] word;
          int unsigned wptr, unc, occ;
          c = (pick_first + n) % QPS;
          i = tb_index(pick_sub_q * QPS + c);
          if (i < 0) continue;
          word = pick_append[c*APPEND_W+:APPEND_W];
          wptr = word[HCACHE_AP_WPTR_LSB+:HCACHE_PTR_W];
          unc  = word[HCACHE_AP_UNC_LSB+:HCACHE_UNC_W];
          occ  = (wptr - rptr[i]) % (2 * HCACHE_DEPTH);
          if (occ > 1 || (occ == 1 && (unc == 0 || pick_reading[c]))) begin
            int unsigned len, d;
            len = pick_len[(c*HCACHE_DEPTH+(rptr[i]%HCACHE_DEPTH))*14+:14];
            check(content[i].size() != 0, $sformatf("queue %0d picked while empty", qnum[i]));
            if (content[i].size() != 0) begin
              d = content[i].pop_front();
              check(len == dlen[d], $sformatf(
                    "queue %0d: length %0d picked, head descriptor %0d has %0d",
                    qnum[i],
                    len,
                    d,
                    dlen[d]
                    ));
              releases.push_back(d);
              rel_due.push_back(cycle + REL_DELAY + $urandom_range(6));
              if (content[i].size() == 0) last_tail[i] = -1;
            end
            rptr[i] = (rptr[i] + 1) % (2 * HCACHE_DEPTH);
            pick_wr_valid <= 1'b1;
            pick_wr_queue <= 16'(qnum[i]);
            pick_wr_rptr  <= 4'(rptr[i]);
            picks++;
            break;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Cases reached, counted from the cache
  // ==========================================================================
  int unsigned live_notices;
  int unsigned ends_beside_pick;
  int unsigned restarts;
  int unsigned ended_at[int unsigned];

  always @(posedge clk) begin
    if (rst_n) begin
      live_notices += u_cache.op_valid && !u_cache.op_kind && u_cache.op_hit && u_cache.op_add;
      ends_beside_pick += u_cache.op_done && u_cache.pick_hit;
      if (u_cache.pk_new && ended_at.exists(
              u_cache.pk_queue_q
          ) && cycle - ended_at[u_cache.pk_queue_q] <= 3)
        restarts++;
      if (u_cache.op_done) ended_at[u_cache.op_queue] = cycle;
      if (u_cache.op_new && !u_cache.pick_hit)
        check(1'b0, $sformatf("queue %0d: a chain started away from a pick", u_cache.op_queue));
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset();
    enable = 1'b0;
    rst_n  = 1'b0;
    enq_want.delete();
    pick_want    = -1;
    pick_armed   = 1'b0;
    link_pending = -1;
    model_reset();
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    while (init_active || !refill_init_done) @(posedge clk);
    enable = 1'b1;
  endtask

  // Arrivals and picks over the given queues until count picks were made.
  // The queues are filled to the depth first, and arrivals then pause at
  // random so that the uncached count runs down to zero and back.
  task automatic traffic(input int unsigned count, input int unsigned depth, input int first,
                         input int last, input bit switching);
    int unsigned start;
    int turn;
    bit full;
    pick_want = -1;
    do begin
      @(negedge clk);
      full = 1'b1;
      for (int i = first; i <= last; i++) begin
        if (content[i].size() < depth) begin
          full = 1'b0;
          if (enq_want.size() < 2) enq_want.push_back(i);
        end
      end
    end while (!full);
    start = picks;
    turn  = first;
    while (picks - start < count) begin
      @(negedge clk);
      // Keep every queue near the depth
      if (enq_want.size() < 2 && $urandom_range(99) < arrival_rate) begin
        int best;
        best = first;
        for (int i = first; i <= last; i++) if (content[i].size() < content[best].size()) best = i;
        if (content[best].size() < depth) enq_want.push_back(best);
      end
      if (switching) begin
        if (phase) begin
          turn = (turn == last) ? first : turn + 1;
          for (int n = 0; n <= last - first && content[turn].size() == 0; n++)
          turn = (turn == last) ? first : turn + 1;
        end
        pick_want = (content[turn].size() != 0) ? turn : -1;
      end else begin
        pick_want = (content[first].size() != 0) ? first : -1;
      end
    end
    pick_want = -1;
  endtask

  task automatic drain(input int first, input int last);
    int unsigned waited;
    bit left;
    enq_want.delete();
    while (link_pending >= 0) @(posedge clk);
    for (int i = first; i <= last; i++) begin
      waited = 0;
      while (content[i].size() != 0 && waited < 20000) begin
        @(negedge clk);
        pick_want = i;
        waited++;
      end
      pick_want = -1;
      check(content[i].size() == 0, $sformatf(
            "queue %0d: %0d descriptors never picked", qnum[i], content[i].size()));
    end
    cycles(40);
  endtask

  string       mode;
  int unsigned rounds;

  initial begin
    link_valid       = 1'b0;
    len_valid        = 1'b0;
    pick_wr_valid    = 1'b0;
    pick_rd_en       = 1'b0;
    hold             = 1'b0;
    picks            = 0;
    notices          = 0;
    live_notices     = 0;
    ends_beside_pick = 0;
    restarts         = 0;
    // Queues of one subscriber in every class, and single queues elsewhere
    for (int i = 0; i < TB_QUEUES; i++) begin
      qnum[i] = (i < QPS) ? (5 * QPS + i) : ((17 + 13 * i) % NUM_SUBSCRIBERS) * QPS + (i % QPS);
    end
    if (!$value$plusargs("test=%s", mode)) mode = "cases";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    do_reset();

    for (int r = 0; r < rounds; r++) begin
      // One deep queue on every slot, arrivals landing on its live chain
      traffic(1500, 14, QPS, QPS, 1'b0);
      drain(QPS, QPS);
      // A queue at the cache depth with arrivals pausing, so arrivals and
      // picks cross the boundary between direct appends and refills
      arrival_rate = 60;
      hold_rate    = 30;
      traffic(1500, HCACHE_DEPTH + 1, QPS + 1, QPS + 1, 1'b0);
      drain(QPS + 1, QPS + 1);
      traffic(1500, HCACHE_DEPTH + 3, 0, TB_QUEUES - 1, 1'b1);
      drain(0, TB_QUEUES - 1);
      arrival_rate = 100;
      hold_rate    = 0;
      // Switching on every slot over every queue, deep
      traffic(4000, 14, 0, TB_QUEUES - 1, 1'b1);
      drain(0, TB_QUEUES - 1);
      // Switching at the cache depth with answers held back at times
      hold_rate = 30;
      pick_rate = 70;
      traffic(4000, HCACHE_DEPTH + 2, 0, TB_QUEUES - 1, 1'b1);
      hold_rate = 0;
      pick_rate = 100;
      drain(0, TB_QUEUES - 1);
      // One uncached descriptor behind a full cache, drained on every slot
      // with answers held back at random, so that the last answer often
      // lands beside a pick of its queue
      hold_rate = 50;
      repeat (40) begin
        traffic(0, HCACHE_DEPTH + 1, QPS + 2, QPS + 2, 1'b0);
        drain(QPS + 2, QPS + 2);
      end
      hold_rate = 0;
      if (mode == "reset") begin
        fork
          traffic(100000, 12, 0, TB_QUEUES - 1, 1'b1);
          cycles($urandom_range(3000, 500));
        join_any
        disable fork;
        do_reset();
        traffic(1000, 12, 0, TB_QUEUES - 1, 1'b1);
        drain(0, TB_QUEUES - 1);
      end
    end

    $display(
        "FIGURE refill bench: %0d picks, %0d notices, %0d notices on a live chain, %0d chain ends beside a pick, %0d chains restarted by a pick within 3 cycles of their end",
        picks, notices, live_notices, ends_beside_pick, restarts);
    check(live_notices != 0, "no notice landed on a live chain");
    check(ends_beside_pick != 0, "no chain ended beside a pick of its queue");
    check(restarts != 0, "no pick restarted a chain right after its end");
    check(refill_ecc_status[ECC_ST_CORR_LSB+:ECC_COUNT_W] == 0 &&
              refill_ecc_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W] == 0 && !uncorr_seen,
          "link errors counted with no fault injected");
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
