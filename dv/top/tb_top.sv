// ============================================================================
// tb_top.sv : Electra-TM top-level testbench
// ============================================================================

module tb_top;

  import etm_tb_pkg::*;
  import etm_ecc_ref_pkg::*;

`include "etm_params.vh"
`include "etm_defs.vh"

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  localparam int  AXI_TIMEOUT = 20000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  logic        enq_tvalid = 1'b0;
  wire         enq_tready;
  logic [63:0] enq_tdata = '0;
  wire         deq_tvalid;
  logic        deq_ready_drive = 1'b0;
  bit          deq_port_gate = 1'b0;
  logic [3:0]  deq_port_ready = 4'b0;
  wire         deq_tready;
  wire  [63:0] deq_tdata;
  wire  [1:0]  deq_tdest;
  wire  [0:0]  deq_tuser;
  logic [3:0]  port_pause = 4'b0;
  wire         free_tvalid;
  logic        free_tready = 1'b0;
  wire  [31:0] free_tdata;

  logic        awvalid = 1'b0;
  wire         awready;
  logic [15:0] awaddr = '0;
  logic        wvalid = 1'b0;
  wire         wready;
  logic [31:0] wdata = '0;
  logic [3:0]  wstrb = '0;
  wire         bvalid;
  logic        bready = 1'b0;
  wire  [1:0]  bresp;
  logic        arvalid = 1'b0;
  wire         arready;
  logic [15:0] araddr = '0;
  wire         rvalid;
  logic        rready = 1'b0;
  wire  [31:0] rdata;
  wire  [1:0]  rresp;
  wire         irq;

  // With the port gate set, TREADY follows the ready of the presented port
  assign deq_tready = deq_port_gate ? deq_tvalid && deq_port_ready[deq_tdest] : deq_ready_drive;

  // One time unit per half period, so that no timescale is needed
  always #1 clk = ~clk;

  etm_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enq_tvalid (enq_tvalid),
      .s_axis_enq_tready (enq_tready),
      .s_axis_enq_tdata  (enq_tdata),
      .m_axis_deq_tvalid (deq_tvalid),
      .m_axis_deq_tready (deq_tready),
      .m_axis_deq_tdata  (deq_tdata),
      .m_axis_deq_tdest  (deq_tdest),
      .m_axis_deq_tuser  (deq_tuser),
      .port_pause        (port_pause),
      .m_axis_free_tvalid(free_tvalid),
      .m_axis_free_tready(free_tready),
      .m_axis_free_tdata (free_tdata),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .irq               (irq)
  );

  // ==========================================================================
  // Time base
  // ==========================================================================
  // The block's time counter is 0 in the cycle that starts two edges after
  // the edge that raised rst_n. Sampled at an edge, a cycle ends there.
  longint edge_count = 0;
  longint reset_mark = 0;
  bit     in_reset = 1'b1;
  bit     model_live = 1'b0;

  always @(posedge clk) edge_count <= edge_count + 1;

  function automatic longint now();
    return edge_count - reset_mark - 3;
  endfunction

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  typedef struct {
    int queue;
    int depth;
    int len_min;
    int len_max;
    int color;
  } feed_t;

  int          tb_errors = 0;
  int          tb_checks = 0;
  int          enq_valid_pct = 100;
  int          deq_ready_pct = 100;
  int          free_ready_pct = 100;
  bit   [63:0] enq_fifo[$];
  int          next_handle = 32'h1000_0000;
  bit          expect_tuser[int];
  int          released_handles[$];
  longint      tuser_releases = 0;
  int          handle_queue[int];
  int          backlog[int];
  feed_t       feeds[$];
  int          feed_pos = 0;
  bit          feeding = 1'b0;
  bit          init_seen = 1'b0;
  bit          mode_now = 1'b0;
  int          timeout_cycles;
  string       test_name;

  // Release statistics, per queue and in total
  longint      releases = 0;
  longint      enqueues = 0;
  longint      decisions = 0;
  longint      spent_decisions = 0;
  longint      release_count[int];
  longint      release_bytes[int];
  longint      release_first[int];
  longint      release_last[int];
  longint      latency_max[int];
  longint      latency_sum[int];
  longint      latency_count[int];
  bit          probe_queue[int];
  int          trace_queue = -1;
  longint      trace_times[$];
  int          warmup_releases = 0;
  int          warmup_queue[int];
  longint      mark_bytes[int];
  longint      mark_time[int];

  // Decisions as seen on the monitor, kept while logging is on
  typedef struct {
    longint   cycle;
    bit       spent;
    bit       prio;
    int       queue;
    int       sub;
    bit [2:0] cflag;
  } decision_t;

  decision_t   decision_log[$];
  bit          log_decisions = 1'b0;

  // Stream state of the previous cycle
  bit          prev_deq_valid = 1'b0;
  bit          prev_deq_ready = 1'b0;
  bit   [63:0] prev_deq_data = '0;
  bit   [1:0]  prev_deq_dest = '0;
  bit          prev_free_valid = 1'b0;
  bit          prev_free_ready = 1'b0;
  bit   [31:0] prev_free_data = '0;
  bit   [3:0]  prev_pause = '0;

  // Table command in progress, as the scheduler will apply it
  int           table_cmd_id = 0;
  int           table_cmd_write = 0;
  int           table_cmd_index = 0;
  logic [127:0] table_cmd_entry = '0;
  longint       commit_start = 0;
  bit           commit_tok_seen = 1'b0;
  bit           sch_request_seen = 1'b0;

  function automatic longint headroom(int index);
    return longint'(signed'(dut.tok_sch_hr[26*index+:26]));
  endfunction

  function automatic void note(int errors, string what);
    if (errors > 0) begin
      tb_errors += errors;
      $error("%s: %0d mismatch(es) against the model", what, errors);
    end
  endfunction

  function automatic void expect_true(bit good, string what);
    tb_checks++;
    if (!good) begin
      tb_errors++;
      $error("%s", what);
    end
  endfunction

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 3000000;
    repeat (timeout_cycles) @(posedge clk);
    $display("MODEL: %0d descriptors outstanding", etm_model_outstanding(now()));
    void'(etm_model_report_outstanding(10));
    $fatal(1, "watchdog: test %s ran past %0d cycles", test_name, timeout_cycles);
  end

  // ==========================================================================
  // Stream drivers and monitors
  // ==========================================================================
  always @(posedge clk) begin
    longint t;
    longint enqueue_time;
    int     errors;
    int     queue;
    int     handle;

    t = now();
    if (in_reset) begin
      // Every stream idle while the block is in reset
      if (!rst_n || edge_count - reset_mark < 2) begin
        tb_checks++;
        if (enq_tready || deq_tvalid || free_tvalid || awready || wready || arready ||
            bvalid || rvalid) begin
          tb_errors++;
          $error("stream or AXI4-Lite handshake signal high during reset");
        end
      end
      enq_tvalid <= 1'b0;
      deq_ready_drive <= 1'b0;
      free_tready <= 1'b0;
      prev_deq_valid = 1'b0;
      prev_free_valid = 1'b0;
    end else if (model_live) begin

      // Enqueue handshake
      if (enq_tvalid && enq_tready) begin
        if (!init_seen) begin
          init_seen = 1'b1;
          etm_model_init_done(t);
        end
        handle = enq_tdata[31:0];
        note(etm_model_enqueue(handle, int'(enq_tdata[47:32]), int'(enq_tdata[61:48]),
                               int'(enq_tdata[63:62]), t), "enqueue");
        void'(enq_fifo.pop_front());
        enqueues++;
      end

      // Dequeue stream rules
      if (prev_deq_valid && !prev_deq_ready) begin
        tb_checks++;
        if (!deq_tvalid || deq_tdata != prev_deq_data || deq_tdest != prev_deq_dest) begin
          tb_errors++;
          $error("dequeue descriptor withdrawn or changed before its handshake");
        end
      end
      if (deq_tvalid && (!prev_deq_valid || prev_deq_ready))
        note(etm_model_present(deq_tdata, int'(deq_tdest), t), "dequeue presentation");

      // Release
      if (deq_tvalid && deq_tready) begin
        queue = int'(deq_tdata[47:32]);
        // A data error planted by the test is expected in TUSER, so the model
        // is told only whether TUSER differs from that expectation.
        handle = deq_tdata[31:0];
        tuser_releases += deq_tuser;
        released_handles.push_back(handle);
        errors = etm_model_release(deq_tdata, int'(deq_tdest),
                                   int'(deq_tuser) ^ int'(expect_tuser.exists(handle)), t,
                                   enqueue_time);
        note(errors, "release");
        releases++;
        if (backlog.exists(queue)) backlog[queue]--;
        if (!release_count.exists(queue)) begin
          release_count[queue] = 0;
          release_bytes[queue] = 0;
          release_first[queue] = t;
        end
        release_count[queue]++;
        release_bytes[queue] += etm_model_last_debit();
        release_last[queue] = t;
        if (release_count[queue] == (warmup_queue.exists(queue) ? warmup_queue[queue] :
                                                                   warmup_releases)) begin
          mark_bytes[queue] = release_bytes[queue];
          mark_time[queue] = t;
        end
        if (queue == trace_queue) trace_times.push_back(t);
        if (probe_queue.exists(queue)) begin
          if (!latency_count.exists(queue)) begin
            latency_count[queue] = 0;
            latency_sum[queue] = 0;
            latency_max[queue] = 0;
          end
          latency_count[queue]++;
          latency_sum[queue] += t - enqueue_time;
          if (t - enqueue_time > latency_max[queue]) latency_max[queue] = t - enqueue_time;
        end
      end

      // Free-return stream rules and handles
      if (prev_free_valid && !prev_free_ready) begin
        tb_checks++;
        if (!free_tvalid || free_tdata != prev_free_data) begin
          tb_errors++;
          $error("free-return handle withdrawn or changed before its handshake");
        end
      end
      if (free_tvalid && free_tready) begin
        handle = free_tdata;
        note(etm_model_free(handle, t), "free return");
        if (handle_queue.exists(handle) && backlog.exists(handle_queue[handle]))
          backlog[handle_queue[handle]]--;
      end

      // Decision monitor
      if (dut.sch_mon_valid) begin
        decisions++;
        if (dut.sch_mon_spent) spent_decisions++;
        if (log_decisions) begin
          decision_t entry;
          entry.cycle = t;
          entry.spent = dut.sch_mon_spent;
          entry.prio = dut.sch_mon_data[DEC_PRIO_BIT];
          entry.queue = int'(dut.sch_mon_data[DEC_QUEUE_LSB+:16]);
          entry.sub = int'(dut.sch_mon_data[DEC_SUB_LSB+:14]);
          entry.cflag = dut.sch_mon_data[DEC_CFLAG_LSB+:3];
          decision_log.push_back(entry);
        end
        note(etm_model_decision(dut.sch_mon_data[63:0], longint'(dut.sch_mon_data[DEC_W-1:64]),
                                int'(dut.sch_mon_spent), t), "decision");
      end

      // Scheduler events at the internal interfaces
      if (dut.qtb_sch_len_valid)
        etm_model_sched_notice(t, int'(dut.qtb_sch_len_queue), int'(dut.qtb_sch_len_len));
      if (dut.sch_dsc_refill_valid)
        etm_model_sched_refill(t, int'(dut.sch_dsc_refill_chain), int'(dut.sch_dsc_refill_start),
                               int'(dut.sch_dsc_refill_queue));
      if (dut.dsc_sch_refill_sent) etm_model_sched_sent(t, int'(dut.dsc_sch_refill_sent_chain));
      if (dut.dsc_sch_refill_valid) etm_model_sched_fill(t, int'(dut.dsc_sch_refill_queue));
      if (dut.deq_rel_valid)
        etm_model_sched_release(t, int'(dut.deq_rel_data[DEC_TAG_LSB+:7]),
                                int'(dut.deq_rel_data[DEC_PORT_LSB+:2]),
                                int'(dut.deq_rel_data[DEC_PRIO_BIT]),
                                int'(dut.deq_rel_data[DEC_DEBIT_LSB+:DEBIT_W]));
      for (int p = 0; p < 4; p++)
        etm_model_sched_budget(t, p, longint'(signed'(dut.deq_sch_budget[p*HR_W+:HR_W])));
      if (dut.tok_sch_valid && dut.tok_sch_cfg)
        note(etm_model_sched_config(t, int'(dut.tok_sch_level), int'(dut.tok_sch_node),
                                    headroom(2 * int'(dut.tok_sch_level)),
                                    headroom(2 * int'(dut.tok_sch_level) + 1)),
             "configuration return");
      else if (dut.tok_sch_valid)
        etm_model_sched_headroom(t, int'(dut.tok_sch_tag), headroom(0), headroom(1), headroom(2),
                                 headroom(3), headroom(4), headroom(5));
      for (int l = 0; l < 3; l++)
        if (dut.whl_sch_wake_valid[l] && dut.sch_whl_wake_ready[l])
          etm_model_sched_wake(t, l, int'(dut.whl_sch_wake_node[l]), int'(dut.whl_sch_wake_kind[l]),
                               longint'(signed'(dut.whl_sch_wake_hr[l])));
      // The request as held by the configuration unit, a commit's included
      if (dut.cfg_tbl_sch_valid && !sch_request_seen)
        etm_model_sched_request(t, int'(dut.cfg_tbl_id), int'(dut.cfg_tbl_write),
                                int'(dut.cfg_tbl_index), dut.cfg_tbl_wdata[31:0],
                                dut.cfg_tbl_wdata[63:32], dut.cfg_tbl_wdata[95:64],
                                dut.cfg_tbl_wdata[127:96]);
      sch_request_seen = dut.cfg_tbl_sch_valid;
      if (dut.sch_tbl_done)
        etm_model_sched_table(t, int'(dut.sch_tbl_busy), int'(dut.cfg_tbl_id),
                              int'(dut.cfg_tbl_write), int'(dut.cfg_tbl_index),
                              dut.cfg_tbl_wdata[31:0], dut.cfg_tbl_wdata[63:32],
                              dut.cfg_tbl_wdata[95:64], dut.cfg_tbl_wdata[127:96]);

      // End of a commit's shadow read
      if (dut.u_cfg.seq_done && dut.u_cfg.seq_commit && !dut.cfg_tbl_write &&
          dut.cfg_tbl_id >= TBL_QUEUE_SHADOW)
        note(etm_model_commit_read(t, int'(dut.cfg_tbl_id) - TBL_QUEUE_SHADOW,
                                   int'(dut.cfg_tbl_index)), "shadow commit");

      // Commit writes, from the token engine request to the end of the command
      if (dut.u_cfg.seq_commit && dut.cfg_tbl_write && dut.cfg_tbl_tok_valid && !commit_tok_seen) begin
        commit_start = t;
        note(etm_model_commit_open(t, int'(dut.cfg_tbl_id), int'(dut.cfg_tbl_index)),
             "shadow commit");
      end
      commit_tok_seen = dut.u_cfg.seq_commit && dut.cfg_tbl_write && dut.cfg_tbl_tok_valid;
      if (dut.u_cfg.seq_done && dut.u_cfg.seq_commit && dut.cfg_tbl_write)
        note(etm_model_commit(commit_start, t, int'(dut.cfg_tbl_id), int'(dut.cfg_tbl_index)),
             "shadow commit");
      if (dut.u_sch.app_valid != 0 || dut.u_sch.app_second_valid != 0)
        etm_model_sched_append(t, int'(dut.u_sch.app_valid), int'(dut.u_sch.aux_sub),
                               int'(dut.u_sch.app_second_valid), int'(dut.u_sch.app_second_sub));
      note(etm_model_sched_tick(t, int'(dut.sch_mon_valid), int'(dut.sch_mon_spent),
                                dut.sch_mon_data[63:0], longint'(dut.sch_mon_data[DEC_W-1:64])),
           "scheduler discipline");

      // Pause inputs as driven
      for (int p = 0; p < 4; p++)
        if (port_pause[p] != prev_pause[p]) void'(etm_model_pause(p, int'(port_pause[p]), t));
      prev_pause = port_pause;

      note(etm_model_step(t), "admission");

      prev_deq_valid = deq_tvalid;
      prev_deq_ready = deq_tready;
      prev_deq_data = deq_tdata;
      prev_deq_dest = deq_tdest;
      prev_free_valid = free_tvalid;
      prev_free_ready = free_tready;
      prev_free_data = free_tdata;

      // Backlog feeder
      if (feeding && enq_fifo.size() < 2 && feeds.size() > 0) begin
        for (int i = 0; i < feeds.size(); i++) begin
          feed_t f;
          feed_pos = (feed_pos + 1) % feeds.size();
          f = feeds[feed_pos];
          if (!backlog.exists(f.queue)) backlog[f.queue] = 0;
          if (backlog[f.queue] < f.depth) begin
            void'(push_descriptor(f.queue, $urandom_range(f.len_max, f.len_min), f.color));
            break;
          end
        end
      end

      // Next transfers
      if (!(enq_tvalid && !enq_tready)) begin
        if (enq_fifo.size() > 0 && $urandom_range(99) < enq_valid_pct) begin
          enq_tvalid <= 1'b1;
          enq_tdata <= enq_fifo[0];
        end else begin
          enq_tvalid <= 1'b0;
        end
      end
      deq_ready_drive <= $urandom_range(99) < deq_ready_pct;
      free_tready <= $urandom_range(99) < free_ready_pct;
    end
  end

  // ==========================================================================
  // Traffic helpers
  // ==========================================================================
  function automatic int push_descriptor(int queue, int length, int color = 0);
    int handle = next_handle;
    next_handle++;
    enq_fifo.push_back({color[1:0], length[13:0], queue[15:0], handle});
    handle_queue[handle] = queue;
    if (!backlog.exists(queue)) backlog[queue] = 0;
    backlog[queue]++;
    return handle;
  endfunction

  task automatic enqueue(int queue, int length, int color = 0);
    void'(push_descriptor(queue, length, color));
  endtask

  task automatic add_feed(int queue, int depth, int len_min, int len_max, int color = 0);
    feed_t f;
    f.queue = queue;
    f.depth = depth;
    f.len_min = len_min;
    f.len_max = len_max;
    f.color = color;
    feeds.push_back(f);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_enqueued(int limit = 200000);
    int waited = 0;
    while (enq_fifo.size() > 0 || enq_tvalid) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        expect_true(0, $sformatf("enqueue stream stuck with %0d descriptors left", enq_fifo.size()));
        return;
      end
    end
  endtask

  // Every accepted descriptor leaves or comes back, exactly once
  task automatic wait_drained(int limit = 200000);
    int waited = 0;
    feeding = 1'b0;
    wait_enqueued(limit);
    while (etm_model_outstanding(now()) > 0) begin
      repeat (32) @(posedge clk);
      waited += 32;
      if (waited > limit) begin
        tb_errors++;
        $error("%0d descriptors neither released nor returned after %0d cycles",
               etm_model_outstanding(now()), limit);
        void'(etm_model_report_outstanding(10));
        return;
      end
    end
    tb_checks++;
  endtask

  task automatic clear_stats();
    release_count.delete();
    release_bytes.delete();
    release_first.delete();
    release_last.delete();
    latency_max.delete();
    latency_sum.delete();
    latency_count.delete();
    mark_bytes.delete();
    mark_time.delete();
    warmup_queue.delete();
    trace_times.delete();
    decision_log.delete();
    releases = 0;
    enqueues = 0;
    decisions = 0;
    spent_decisions = 0;
  endtask

  task automatic figure(string name, real value, string unit, real target, bit higher_better);
    bit met = higher_better ? value >= target : value <= target;
    $display("FIGURE %s %0.4f %s target %0.4f %s", name, value, unit, target,
             met ? "MET" : "MISSED");
    tb_checks++;
    if (!met) begin
      tb_errors++;
      $error("target %s missed: %0.4f %s against %0.4f", name, value, unit, target);
    end
  endtask

  // ==========================================================================
  // AXI4-Lite task layer
  // ==========================================================================
  task automatic reg_write(input int addr, input int data, input int strb, output int resp);
    longint accepted;
    int     cycles = 0;
    int     delay = $urandom_range(3);
    int     order = $urandom_range(2);
    bit     aw_done = 1'b0;
    bit     w_done = 1'b0;

    @(posedge clk);
    if (order != 2) begin
      awvalid <= 1'b1;
      awaddr <= addr[15:0];
    end
    if (order != 1) begin
      wvalid <= 1'b1;
      wdata <= data;
      wstrb <= strb[3:0];
    end
    forever begin
      @(posedge clk);
      cycles++;
      if (bvalid) expect_true(0, "BVALID before the write address and data were taken");
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (aw_done && w_done) begin
        accepted = now();
        etm_model_reg_accept(addr, data, strb, accepted);
        break;
      end
      if (!aw_done && !awvalid && cycles >= delay) begin
        awvalid <= 1'b1;
        awaddr <= addr[15:0];
      end
      if (!w_done && !wvalid && cycles >= delay) begin
        wvalid <= 1'b1;
        wdata <= data;
        wstrb <= strb[3:0];
      end
      if (cycles > AXI_TIMEOUT) $fatal(1, "write to 0x%04x not accepted", addr);
    end

    bready <= $urandom_range(1);
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (bvalid && bready) begin
        resp = int'(bresp);
        break;
      end
      bready <= $urandom_range(3) != 0;
      if (cycles > AXI_TIMEOUT) $fatal(1, "write to 0x%04x got no response", addr);
    end
    bready <= 1'b0;
    note(etm_model_reg_write(addr, data, strb, resp, accepted, now()),
         $sformatf("write of 0x%08x to 0x%04x", data, addr));
  endtask

  task automatic reg_read(input int addr, output int data, output int resp);
    longint      start;
    int          cycles = 0;
    bit          held = 1'b0;
    logic [31:0] held_data;

    @(posedge clk);
    start = now() + 1;
    arvalid <= 1'b1;
    araddr <= addr[15:0];
    forever begin
      @(posedge clk);
      cycles++;
      if (rvalid && !(arvalid && arready) && cycles == 1)
        expect_true(0, "RVALID before the read address was taken");
      if (arvalid && arready) begin
        arvalid <= 1'b0;
        break;
      end
      if (cycles > AXI_TIMEOUT) $fatal(1, "read of 0x%04x not accepted", addr);
    end

    rready <= $urandom_range(1);
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (held) expect_true(rvalid && rdata == held_data, "read data changed before RREADY");
      if (rvalid && rready) begin
        data = rdata;
        resp = int'(rresp);
        break;
      end
      held = rvalid;
      held_data = rdata;
      rready <= $urandom_range(3) != 0;
      if (cycles > AXI_TIMEOUT) $fatal(1, "read of 0x%04x got no data", addr);
    end
    rready <= 1'b0;
    note(etm_model_reg_read(addr, data, resp, start, now()),
         $sformatf("read of 0x%04x", addr));
  endtask

  task automatic wr(int addr, int data);
    int resp;
    reg_write(addr, data, 4'hF, resp);
  endtask

  task automatic rd(int addr, output int data);
    int resp;
    reg_read(addr, data, resp);
  endtask

  task automatic table_write(int table_id, int index, logic [127:0] entry, output int resp);
    wr(REG_TBL_INDEX, index);
    for (int i = 0; i < 4; i++) wr(REG_TBL_DATA0 + 4 * i, entry[32*i+:32]);
    table_cmd_id = table_id;
    table_cmd_write = 1;
    table_cmd_index = index;
    table_cmd_entry = entry;
    reg_write(REG_TBL_CMD, 32'h100 | table_id, 4'hF, resp);
  endtask

  task automatic table_read(int table_id, int index, output logic [127:0] entry,
                            input bit clear = 1'b0);
    int resp;
    int word;
    wr(REG_TBL_INDEX, index);
    table_cmd_id = table_id;
    table_cmd_write = 0;
    table_cmd_index = index;
    reg_write(REG_TBL_CMD, table_id | (int'(clear) << 9), 4'hF, resp);
    for (int i = 0; i < 4; i++) begin
      rd(REG_TBL_DATA0 + 4 * i, word);
      entry[32*i+:32] = word;
    end
  endtask

  // ==========================================================================
  // Configuration helpers
  // ==========================================================================
  function automatic logic [127:0] shaping(int peak, int committed, int peak_burst,
                                           int committed_burst, int weight);
    logic [127:0] entry = '0;
    entry[TE_PRATE_LSB+:16] = peak[15:0];
    entry[TE_CRATE_LSB+:16] = committed[15:0];
    entry[TE_PBURST_LSB+:12] = peak_burst[11:0];
    entry[TE_CBURST_LSB+:12] = committed_burst[11:0];
    entry[TE_WEIGHT_LSB+:8] = weight[7:0];
    return entry;
  endfunction

  task automatic set_queue(int queue, int peak = 16'hFFFF, int committed = 0,
                           int peak_burst = 12'hFFF, int committed_burst = 12'hFFF,
                           int weight = 1, int enable = 1, int static_max = NUM_DESCRIPTORS);
    logic [127:0] entry = shaping(peak, committed, peak_burst, committed_burst, weight);
    int           resp;
    entry[TE_QSTATIC_LSB+:17] = static_max[16:0];
    entry[TE_QENABLE_BIT] = enable[0];
    table_write(TBL_QUEUE_CFG, queue, entry, resp);
  endtask

  task automatic set_sub(int sub, int group = 0, int prio = 0, int adjust = 0,
                         int peak = 16'hFFFF, int committed = 0, int peak_burst = 12'hFFF,
                         int committed_burst = 12'hFFF, int weight = 1,
                         int static_max = NUM_DESCRIPTORS);
    logic [127:0] entry = shaping(peak, committed, peak_burst, committed_burst, weight);
    int           resp;
    entry[TE_GROUP_LSB+:9] = group[8:0];
    entry[TE_PRIO_EN_BIT] = prio[0];
    entry[TE_ADJ_LSB+:8] = adjust[7:0];
    entry[TE_SSTATIC_LSB+:17] = static_max[16:0];
    table_write(TBL_SUB_CFG, sub, entry, resp);
  endtask

  task automatic group_write(int group, int port, int peak, int committed, int peak_burst,
                             int committed_burst, int weight, output int resp);
    logic [127:0] entry = shaping(peak, committed, peak_burst, committed_burst, weight);
    entry[TE_PORT_LSB+:2] = port[1:0];
    table_write(TBL_GROUP_CFG, group, entry, resp);
  endtask

  task automatic set_group(int group, int port = 0, int peak = 16'hFFFF, int committed = 0,
                           int peak_burst = 12'hFFF, int committed_burst = 12'hFFF,
                           int weight = 1);
    int resp;
    group_write(group, port, peak, committed, peak_burst, committed_burst, weight, resp);
  endtask

  task automatic set_port(int port, int rate = 16'h07D0, int burst = 16384, int overhead = 20,
                          int quantum = 256);
    wr(REG_PORT_BASE + 16 * port + REG_PORT_RATE, rate);
    wr(REG_PORT_BASE + 16 * port + REG_PORT_BURST, burst);
    wr(REG_PORT_BASE + 16 * port + REG_PORT_OVERHEAD, overhead);
    wr(REG_PORT_BASE + 16 * port + REG_PORT_QUANTUM, quantum);
  endtask

  // Bucket tables against the model, read while the node is quiet
  task automatic check_buckets(int level, int index);
    logic [127:0] entry;
    table_read(TBL_QUEUE_BUCKET + level, index, entry);
  endtask

  // ==========================================================================
  // Reset, initialization and enable
  // ==========================================================================
  task automatic apply_reset(int cycles = 8);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    bready <= 1'b0;
    rready <= 1'b0;
    enq_fifo.delete();
    backlog.delete();
    feeds.delete();
    feeding = 1'b0;
    init_seen = 1'b0;
    mode_now = 1'b0;
    expect_tuser.delete();
    released_handles.delete();
    tuser_releases = 0;
    clear_stats();
    etm_model_reset();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    $display("reset released at %0t", $time);
    reset_mark = edge_count;
    @(posedge clk);
    @(posedge clk);
    in_reset = 1'b0;
    model_live = 1'b1;
  endtask

  task automatic wait_init();
    int status = 0;
    int waited = 0;
    while (!status[0]) begin
      rd(REG_STATUS, status);
      if (status[0]) break;
      repeat (64) @(posedge clk);
      waited += 64;
      if (waited > 8 * NUM_QUEUES + 20000) $fatal(1, "STATUS.INIT_DONE never rose");
    end
    if (!init_seen) begin
      init_seen = 1'b1;
      etm_model_init_done(now());
    end
  endtask



  // The port mode changes only while the block is disabled
  task automatic set_enable(bit enable, bit mode_100g = 1'b0);
    if (mode_100g != mode_now) wr(REG_CTRL, {30'b0, mode_100g, 1'b0});
    mode_now = mode_100g;
    wr(REG_CTRL, {30'b0, mode_100g, enable});
  endtask

  task automatic start(bit randomize_ready = 1'b1);
    apply_reset();
    wait_init();
    if (randomize_ready) begin
      deq_ready_pct = 100;
      free_ready_pct = 100;
    end
  endtask

  task automatic finish_test();
    int model_errors = etm_model_errors();
    int checks = etm_model_checks() + tb_checks;
    $display("decisions %0d (spent %0d), releases %0d, model checks %0d", decisions,
             spent_decisions, releases, etm_model_checks());
    $display("FIGURE discipline exact=%0d window=%0d wrong=%0d", etm_model_discipline(DISC_EXACT),
             etm_model_discipline(DISC_WINDOW), etm_model_discipline(DISC_WRONG));
    $display("discipline: %0d wrong, %0d spent, %0d predicted slots unused",
             etm_model_discipline(DISC_WRONG), etm_model_discipline(DISC_SPENT),
             etm_model_discipline(DISC_UNUSED));
    if (tb_errors == 0 && model_errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      if (model_errors > 0 && tb_errors == 0) $error("model found %0d mismatches", model_errors);
      $display("TEST FAILED errors=%0d model errors=%0d checks=%0d", tb_errors, model_errors,
               checks);
    end
    $finish;
  endtask

`include "tb_tests.svh"
`include "tb_sts_tests.svh"
`include "tb_shadow_tests.svh"
`include "tb_backpressure_tests.svh"
`include "tb_storm_tests.svh"
`include "tb_closure_tests.svh"
`include "tb_cover_tests.svh"
`include "tb_fwd_tests.svh"
`include "tb_turn_tests.svh"
`include "tb_group_tests.svh"
`include "tb_commit_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================
  initial begin
    automatic int verbose = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("VERBOSE=%d", verbose)) etm_model_set_verbose(verbose);
    void'(etm_model_init(NUM_SUBSCRIBERS, QUEUES_PER_SUBSCRIBER, NUM_DESCRIPTORS));
    $display("test %s: %0d subscribers, %0d queues each, %0d descriptors", test_name,
             NUM_SUBSCRIBERS, QUEUES_PER_SUBSCRIBER, NUM_DESCRIPTORS);
    if (test_name.substr(0, 3) == "sts_") run_sts_test(test_name);
    else if (test_name.substr(0, 5) == "storm_") run_storm_test(test_name);
    else if (test_name.substr(0, 5) == "cover_") run_cover_test(test_name);
    else if (test_name.substr(0, 3) == "fwd_") run_fwd_test(test_name);
    else if (test_name.substr(0, 4) == "turn_") run_turn_test(test_name);
    else if (test_name.substr(0, 5) == "group_") run_group_test(test_name);
    else if (test_name.substr(0, 9) == "committed_" || test_name.substr(0, 10) == "peak_lower_" ||
             test_name.substr(0, 10) == "peak_clamp_")
      run_commit_test(test_name);
    else run_test(test_name);
    finish_test();
  end

endmodule
