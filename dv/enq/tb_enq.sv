// ============================================================================
// tb_enq.sv : admission, store and queue table path testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_enq;

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer WATCHDOG = 3000000;
  localparam integer ENQ_LATENCY = 6;
  localparam integer TB_QUEUES = 4;

  // ==========================================================================
  // Clock, reset and the enqueue path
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
  wire                   tbl_done;
  wire  [TBL_DATA_W-1:0] tbl_rdata;

  wire                   dsc_free_valid;
  wire  [    DESC_W-1:0] dsc_free_desc;
  wire                   adm_alloc;
  wire                   adm_dsc_wr_valid;
  wire  [    DESC_W-1:0] adm_dsc_wr_desc;
  wire  [    DATA_W-1:0] adm_dsc_wr_data;
  wire                   adm_qtb_valid;
  wire  [   QUEUE_W-1:0] adm_qtb_queue;
  wire  [    DESC_W-1:0] adm_qtb_desc;
  wire  [     LEN_W-1:0] adm_qtb_len;
  wire                   adm_evt_valid;
  wire  [     EVT_W-1:0] adm_evt_data;
  wire                   adm_drop_invalid;
  wire  [   COUNT_W-1:0] adm_used_count;
  wire                   adm_init_done;
  wire                   qtb_dsc_link_valid;
  wire  [    DESC_W-1:0] qtb_dsc_link_desc;
  wire  [    DESC_W-1:0] qtb_dsc_link_next;
  wire  [     LEN_W-1:0] qtb_dsc_link_len;
  wire                   qtb_dsc_fetch_valid;
  wire  [    DESC_W-1:0] qtb_dsc_fetch_desc;
  wire                   dsc_qtb_fetch_valid;
  wire  [    DATA_W-1:0] dsc_qtb_fetch_data;
  wire                   dsc_qtb_fetch_err;
  wire  [    DESC_W-1:0] dsc_qtb_fetch_next;
  wire                   dsc_sch_refill_valid;
  wire  [   QUEUE_W-1:0] dsc_sch_refill_queue;
  wire  [    DESC_W-1:0] dsc_sch_refill_next;
  wire  [     LEN_W-1:0] dsc_sch_refill_len;
  wire                   qtb_sch_len_valid;
  wire  [   QUEUE_W-1:0] qtb_sch_len_queue;
  wire  [    DESC_W-1:0] qtb_sch_len_desc;
  wire  [     LEN_W-1:0] qtb_sch_len_len;
  logic                  sch_dec_valid;
  logic [     DEC_W-1:0] sch_dec_data;
  wire                   qtb_deq_valid;
  wire  [     FET_W-1:0] qtb_deq_data;
  logic                  deq_rel_valid;
  logic [     FET_W-1:0] deq_rel_data;
  wire                   dsc_init_done;
  wire                   qtb_init_done;
  wire                   dsc_qtb_fetch_next_err;
  wire                   dsc_fatal;
  wire                   qtb_fatal;
  wire                   qtb_adm_hold;
  wire  [ECC_DSC_TABLES*ECC_ST_W-1:0] dsc_ecc_status;
  wire  [ECC_QTB_TABLES*ECC_ST_W-1:0] qtb_ecc_status;
  wire                   init_done = adm_init_done & dsc_init_done & qtb_init_done;

  etm_adm u_adm (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enq_tvalid (enq_tvalid),
      .s_axis_enq_tready (enq_tready),
      .s_axis_enq_tdata  (enq_tdata),
      .enq_stop          (1'b0),
      .qtb_adm_hold      (qtb_adm_hold),
      .cfg_closed_valid  ('0),
      .cfg_closed_index  ('0),
      .m_axis_free_tvalid(free_tvalid),
      .m_axis_free_tready(free_tready),
      .m_axis_free_tdata (free_tdata),
      .init_done         (init_done),
      .cfg_max_len       (cfg_max_len),
      .cfg_pool_size     (cfg_pool_size),
      .cfg_prio_reserve  (cfg_prio_reserve),
      .cfg_dyn_shift     (cfg_dyn_shift),
      .cfg_tbl_valid     (tbl_valid),
      .cfg_tbl_write     (1'b0),
      .cfg_tbl_id        (TBL_QUEUE_CFG),
      .cfg_tbl_index     (16'd0),
      .cfg_tbl_wdata     ({TBL_DATA_W{1'b0}}),
      .adm_tbl_done      (tbl_done),
      .adm_tbl_rdata     (tbl_rdata),
      .dsc_free_valid    (dsc_free_valid),
      .dsc_free_desc     (dsc_free_desc),
      .adm_alloc         (adm_alloc),
      .adm_dsc_wr_valid  (adm_dsc_wr_valid),
      .adm_dsc_wr_desc   (adm_dsc_wr_desc),
      .adm_dsc_wr_data   (adm_dsc_wr_data),
      .adm_qtb_valid     (adm_qtb_valid),
      .adm_qtb_queue     (adm_qtb_queue),
      .adm_qtb_desc      (adm_qtb_desc),
      .adm_qtb_len       (adm_qtb_len),
      .deq_rel_valid     (deq_rel_valid),
      .deq_rel_data      (deq_rel_data),
      .adm_evt_valid     (adm_evt_valid),
      .adm_evt_data      (adm_evt_data),
      .adm_drop_invalid  (adm_drop_invalid),
      .adm_used_count    (adm_used_count),
      .adm_init_done     (adm_init_done)
  );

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
      .sch_dsc_refill_valid(1'b0),
      .sch_dsc_refill_queue({QUEUE_W{1'b0}}),
      .sch_dsc_refill_desc ({DESC_W{1'b0}}),
      .sch_dsc_refill_chain(1'b0),
      .dsc_sch_refill_valid(dsc_sch_refill_valid),
      .dsc_sch_refill_queue(dsc_sch_refill_queue),
      .dsc_sch_refill_next (dsc_sch_refill_next),
      .dsc_sch_refill_len  (dsc_sch_refill_len),
      .deq_rel_valid       (deq_rel_valid),
      .deq_rel_data        (deq_rel_data),
      .dsc_fatal(dsc_fatal),
      .cfg_dsc_ecc_clear({ECC_DSC_TABLES{1'b0}}),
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
      .qtb_adm_hold(qtb_adm_hold),
      .qtb_fatal(qtb_fatal),
      .cfg_qtb_ecc_clear({ECC_QTB_TABLES{1'b0}}),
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
  // Handle conservation and per-queue order
  // ==========================================================================
  typedef struct {
    int unsigned handle;
    int unsigned queue;
    int unsigned len;
    int unsigned color;
    int unsigned cycle;
  } beat_t;

  int unsigned             qnum         [      TB_QUEUES];
  beat_t                   accepted     [              $];
  beat_t                   by_desc      [NUM_DESCRIPTORS];
  int unsigned             order        [      TB_QUEUES] [$];
  int unsigned             known        [      TB_QUEUES] [$];
  int unsigned             dropped      [              $];
  int unsigned             in_flight;
  int unsigned             fetched;
  int unsigned             freed;
  int unsigned             nodesc_drops;
  logic        [FET_W-1:0] releases     [              $];

  function automatic int tb_index(input int unsigned queue);
    for (int i = 0; i < TB_QUEUES; i++) if (qnum[i] == queue) return i;
    return -1;
  endfunction

  function automatic void model_reset();
    accepted.delete();
    dropped.delete();
    releases.delete();
    for (int i = 0; i < TB_QUEUES; i++) begin
      order[i].delete();
      known[i].delete();
    end
    in_flight = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (adm_qtb_valid || adm_evt_valid) begin
        beat_t b;
        b = accepted.pop_front();
        if (adm_qtb_valid) begin
          check(adm_dsc_wr_data[HANDLE_W-1:0] == b.handle, "admitted handle out of order");
          by_desc[adm_qtb_desc] = b;
          order[tb_index(b.queue)].push_back(b.handle);
          in_flight++;
        end else begin
          dropped.push_back(b.handle);
          if (adm_evt_data[EVT_REASON_LSB+:REASON_W] == DROP_NO_DESCRIPTOR) nodesc_drops++;
        end
      end

      if (qtb_sch_len_valid) begin
        beat_t b;
        int    i;
        b = by_desc[qtb_sch_len_desc];
        i = tb_index(qtb_sch_len_queue);
        check(i >= 0 && b.queue == qtb_sch_len_queue && b.len == qtb_sch_len_len,
              "notice does not match its enqueue");
        check(cycle - b.cycle <= ENQ_LATENCY, $sformatf(
              "notice %0d cycles after the enqueue handshake", cycle - b.cycle));
        if (i >= 0) known[i].push_back(qtb_sch_len_desc);
      end

      if (qtb_deq_valid) begin
        int unsigned desc, want;
        beat_t b;
        int    i;
        desc = qtb_deq_data[FET_DESC_LSB+:DESC_W];
        b    = by_desc[desc];
        i    = tb_index(qtb_deq_data[DEC_QUEUE_LSB+:QUEUE_W]);
        want = order[i].pop_front();
        check(qtb_deq_data[FET_HANDLE_LSB+:HANDLE_W] == want, $sformatf(
              "queue %0d sends handle %h, expected %h",
              qnum[i],
              qtb_deq_data[FET_HANDLE_LSB+:HANDLE_W],
              want
              ));
        check(qtb_deq_data[FET_COLOR_LSB+:COLOR_W] == b.color && !qtb_deq_data[FET_ERR_BIT],
              "fetched color or error flag wrong");
        releases.push_back(qtb_deq_data);
        fetched++;
      end

      if (free_tvalid && free_tready) begin
        check(dropped.size() != 0 && free_tdata == dropped.pop_front(),
              "free return handle out of order");
        freed++;
      end
    end
  end

  // ==========================================================================
  // Stream source, scheduler and release stand-ins
  // ==========================================================================
  int unsigned beats_left;
  int unsigned dec_rate;
  int unsigned rel_hold;
  int unsigned last_dec;
  int unsigned last_rel;
  bit          hs_last;
  bit          run;

  always @(posedge clk) begin
    hs_last <= rst_n && enq_tvalid && enq_tready;
    if (rst_n && enq_tvalid && enq_tready) begin
      beat_t b;
      b.handle = enq_tdata[ENQ_HANDLE_LSB+:HANDLE_W];
      b.queue  = enq_tdata[ENQ_QUEUE_LSB+:QUEUE_W];
      b.len    = enq_tdata[ENQ_LEN_LSB+:LEN_W];
      b.color  = enq_tdata[ENQ_COLOR_LSB+:COLOR_W];
      b.cycle  = cycle;
      accepted.push_back(b);
    end
  end

  always @(negedge clk) begin
    free_tready   <= ($urandom_range(3) != 0);
    sch_dec_valid <= 1'b0;
    deq_rel_valid <= 1'b0;
    if ((!enq_tvalid || hs_last) && rst_n) begin
      if (beats_left != 0 && run) begin
        int unsigned queue, len, color;
        queue = qnum[$urandom_range(TB_QUEUES-1)];
        len   = ($urandom_range(30) == 0) ? 0 : $urandom_range(DEFAULT_MAX_LEN, 1);
        color = $urandom_range(2);
        enq_tvalid <= 1'b1;
        enq_tdata  <= {color[1:0], len[LEN_W-1:0], queue[QUEUE_W-1:0], $urandom()};
        beats_left--;
      end else begin
        enq_tvalid <= 1'b0;
      end
    end

    if (rst_n && run && cycle - last_dec >= 2 && $urandom_range(99) < dec_rate) begin
      int i;
      i = $urandom_range(TB_QUEUES - 1);
      if (known[i].size() != 0) begin
        logic [DEC_W-1:0] dec;
        void'(known[i].pop_front());
        dec                         = {$urandom(), $urandom(), $urandom()};
        dec[DEC_QUEUE_LSB+:QUEUE_W] = qnum[i][QUEUE_W-1:0];
        sch_dec_valid <= 1'b1;
        sch_dec_data  <= dec;
        last_dec = cycle;
      end
    end

    if (rst_n && run && releases.size() > rel_hold && cycle - last_rel >= 2 && $urandom_range(
            1
        ) == 0) begin
      deq_rel_valid <= 1'b1;
      deq_rel_data  <= releases.pop_front();
      in_flight--;
      last_rel = cycle;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    dec_rate = 100;
    rel_hold = 0;
    while (beats_left != 0 || enq_tvalid || accepted.size() != 0 || dropped.size() != 0 ||
           in_flight != 0)
      @(posedge clk);
    cycles(8);
    check(adm_used_count == 0, "used count not zero after the drain");
  endtask

  // A beat is placed on the stream during reset. It must wait through
  // initialization and be taken on the first cycle the whole path is ready.
  task automatic do_reset(input int unsigned hold);
    int unsigned queue;
    queue = qnum[0];
    rst_n = 1'b0;
    run   = 1'b0;
    cycles(hold);
    model_reset();
    #0.1;
    enq_tvalid = 1'b1;
    enq_tdata  = {COLOR_GREEN, 14'd64, queue[QUEUE_W-1:0], 32'hF00D0000 + cycle};
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic first_beat();
    check(!enq_tready, "ready high before initialization");
    while (!init_done) begin
      @(posedge clk);
      check(!(enq_tready && !init_done), "ready high during initialization");
    end
    check(enq_tready, "ready low in the first cycle after initialization");
    run = 1'b1;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  string       mode;
  int unsigned rounds;

  initial begin
    enq_tvalid       = 1'b0;
    enq_tdata        = '0;
    tbl_valid        = 1'b0;
    sch_dec_valid    = 1'b0;
    deq_rel_valid    = 1'b0;
    cfg_max_len      = DEFAULT_MAX_LEN;
    cfg_pool_size    = NUM_DESCRIPTORS;
    cfg_prio_reserve = 0;
    cfg_dyn_shift    = 12'h000;
    beats_left       = 0;
    dec_rate         = 100;
    rel_hold         = 0;
    run              = 1'b0;
    fetched          = 0;
    freed            = 0;
    nodesc_drops     = 0;
    qnum[0]          = 0;
    qnum[1]          = 1;
    qnum[2]          = QUEUES_PER_SUBSCRIBER;
    qnum[3]          = NUM_QUEUES - 1;
    if (!$value$plusargs("test=%s", mode)) mode = "flow";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;

    do_reset(4);
    first_beat();

    if (mode == "flow") begin
      // Traffic with decisions and releases at full rate
      beats_left = 4000;
      dec_rate   = 100;
      drain();
      // Store exhausted: releases held back until every descriptor is out
      // A pool twice the store keeps the pool and threshold checks open
      cfg_pool_size    = (NUM_DESCRIPTORS < 65536) ? 2 * NUM_DESCRIPTORS : 131071;
      cfg_prio_reserve = 0;
      cfg_dyn_shift    = 12'h000;
      rel_hold         = NUM_DESCRIPTORS + 1;
      dec_rate         = 100;
      beats_left       = NUM_DESCRIPTORS + NUM_DESCRIPTORS / 8 + 200;
      while (beats_left != 0 || enq_tvalid) @(posedge clk);
      cycles(20);
      check(nodesc_drops > 0, "no drop for an empty store");
      check(adm_used_count == NUM_DESCRIPTORS, "store not filled");
      drain();
      beats_left = 500;
      drain();
    end else if (mode == "reset") begin
      for (int r = 0; r < rounds; r++) begin
        beats_left = 3000;
        dec_rate   = 60;
        cycles($urandom_range(3000, 300));
        #0.4;
        do_reset($urandom_range(4, 1));
        beats_left = 0;
        first_beat();
        beats_left = 400;
        drain();
      end
    end else begin
      $fatal(1, "unknown test mode %s", mode);
    end

    $display("fetched %0d, returned %0d, no-descriptor drops %0d", fetched, freed, nodesc_drops);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
