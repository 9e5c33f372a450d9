// ============================================================================
// tb_fv.sv : random simulation of the proof harnesses
// ============================================================================

// ============================================================================
// Free list
// ============================================================================
module tb_fv_dsc;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        want_alloc;
  logic        want_release;
  logic        want_link;
  logic        want_fetch;
  logic        want_refill;
  logic [15:0] pick_release;
  logic [15:0] pick_link;
  logic [15:0] pick_next;
  logic [15:0] pick_fetch;
  logic [15:0] pick_refill;
  logic [47:0] pick_data;
  int          cycles = 20000;
  int          alloc_pct = 60;
  int          release_pct = 40;
  int          fetch_pct = 50;
  int          refill_pct = 25;

  always #5 clk = ~clk;

  etm_fv_dsc u_harness (.*);

  // Phases that drain the pool, refill it and hover around empty
  always @(posedge clk) begin
    want_alloc   <= ($urandom % 100) < alloc_pct;
    want_release <= ($urandom % 100) < release_pct;
    want_link    <= $urandom % 2;
    want_fetch   <= ($urandom % 100) < fetch_pct;
    want_refill  <= ($urandom % 100) < refill_pct;
    pick_release <= $urandom;
    pick_link    <= $urandom;
    pick_next    <= $urandom;
    pick_fetch   <= $urandom;
    pick_refill  <= $urandom;
    pick_data    <= {$urandom, $urandom};
  end

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("fetch=%d", fetch_pct));
    void'($value$plusargs("refill=%d", refill_pct));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      alloc_pct   = (phase % 2 == 0) ? 90 : 20;
      release_pct = (phase % 2 == 0) ? 5 : 90;
      repeat (cycles / 8) @(posedge clk);
    end
`ifdef ETM_FV_INV
    // The strengthening invariants of the induction, bound at the proof size
    if (u_harness.u_dut.u_fv_chk.checks == 0 || u_harness.u_inv.checks == 0)
      $error("no property was evaluated");
    else if (u_harness.u_dut.u_fv_chk.failures == 0 && u_harness.u_inv.failures == 0)
      $display("TEST PASSED checks=%0d", u_harness.u_dut.u_fv_chk.checks +
               u_harness.u_inv.checks);
`else
    if (u_harness.u_dut.u_fv_chk.checks == 0) $error("no property was evaluated");
    else if (u_harness.u_dut.u_fv_chk.failures == 0)
      $display("TEST PASSED checks=%0d", u_harness.u_dut.u_fv_chk.checks);
`endif
    $finish;
  end

  initial begin
    #(200 * cycles);
    $fatal(1, "watchdog: run did not end");
  end

endmodule

// ============================================================================
// Per-queue order
// ============================================================================
module tb_fv_qtb;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        want_enq;
  logic        want_dec;
  logic [15:0] pick_enq_queue;
  logic [15:0] pick_dec_queue;
  logic [47:0] pick_data;
  int          cycles = 20000;
  int          queues = 4;
  int          enq_pct = 50;

  always #5 clk = ~clk;

  etm_fv_qtb u_harness (.*);

  // Few queues, so enqueues and dequeues meet on one queue often
  always @(posedge clk) begin
    want_enq       <= ($urandom % 100) < enq_pct;
    want_dec       <= $urandom % 2;
    pick_enq_queue <= $urandom % queues;
    pick_dec_queue <= $urandom % queues;
    pick_data      <= {$urandom, $urandom};
  end

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("queues=%d", queues));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      enq_pct = (phase % 2 == 0) ? 80 : 30;
      repeat (cycles / 8) @(posedge clk);
    end
`ifdef ETM_FV_INV
    // The strengthening invariants of the induction, bound at the proof size
    if (u_harness.u_dut.u_fv_chk.checks == 0 || u_harness.u_inv.checks == 0)
      $error("no property was evaluated");
    else if (u_harness.u_dut.u_fv_chk.failures == 0 && u_harness.u_inv.failures == 0)
      $display("TEST PASSED checks=%0d", u_harness.u_dut.u_fv_chk.checks +
               u_harness.u_inv.checks);
`else
    if (u_harness.u_dut.u_fv_chk.checks == 0) $error("no property was evaluated");
    else if (u_harness.u_dut.u_fv_chk.failures == 0)
      $display("TEST PASSED checks=%0d", u_harness.u_dut.u_fv_chk.checks);
`endif
    $finish;
  end

  initial begin
    #(400 * cycles);
    $fatal(1, "watchdog: run did not end");
  end

endmodule

// ============================================================================
// Wheel conservation
// ============================================================================
module tb_fv_whl;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [ 1:0] want_ins;
  logic [15:0] pick_node;
  logic [31:0] pick_pwait;
  logic [31:0] pick_cwait;
  logic        pick_pexact;
  logic        pick_cexact;
  logic        want_touch;
  logic [15:0] pick_touch;
  logic        want_result;
  logic [25:0] pick_hr;
  logic [31:0] pick_rwait;
  logic        pick_rexact;
  logic        pick_rstale;
  logic        want_notice;
  logic [15:0] pick_notice;
  logic        pick_wake_ready;
  logic        pick_eval_ready;
  int          cycles = 200000;
  int          far_pct = 2;

  always #5 clk = ~clk;

`ifdef ETM_FV_WHL_NODES
  etm_fv_whl #(.NUM_NODES(`ETM_FV_WHL_NODES)) u_harness (.*);
`else
  etm_fv_whl #(.NUM_NODES(16)) u_harness (.*);
`endif

  // Mostly waits within the fine wheel, a few into the coarse wheel
  function automatic logic [31:0] wait_time();
    if (($urandom % 100) < far_pct) return $urandom % 300000;
    return $urandom % 3000;
  endfunction

  always @(posedge clk) begin
    want_ins        <= ($urandom % 8 == 0) ? 2'($urandom) : 2'b00;
    pick_node       <= $urandom % 16;
    pick_pwait      <= wait_time();
    pick_cwait      <= wait_time();
    pick_pexact     <= $urandom % 8 != 0;
    pick_cexact     <= $urandom % 8 != 0;
    want_touch      <= $urandom % 64 == 0;
    pick_touch      <= $urandom % 16;
    want_result     <= $urandom % 4 == 0;
    pick_hr         <= ($urandom % 2) ? 26'($urandom % 5000) : -26'($urandom % 5000 + 1);
    pick_rwait      <= wait_time();
    pick_rexact     <= $urandom % 8 != 0;
    pick_rstale     <= $urandom % 8 == 0;
    want_notice     <= $urandom % 8 == 0;
    pick_notice     <= $urandom % 16;
    pick_wake_ready <= $urandom % 4 != 0;
    pick_eval_ready <= $urandom % 4 != 0;
  end

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("far=%d", far_pct));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
`ifdef ETM_FV_INV
    // The strengthening invariants of the induction
    if (u_harness.u_dut.g_lane[0].u_lane.u_fv_chk.checks == 0 ||
        u_harness.u_dut.g_lane[1].u_lane.u_fv_chk.checks == 0 || u_harness.u_inv.checks == 0)
      $error("no property was evaluated");
    else if (u_harness.u_dut.g_lane[0].u_lane.u_fv_chk.failures == 0 &&
             u_harness.u_dut.g_lane[1].u_lane.u_fv_chk.failures == 0 &&
             u_harness.u_inv.failures == 0)
      $display("TEST PASSED checks=%0d", u_harness.u_dut.g_lane[0].u_lane.u_fv_chk.checks +
               u_harness.u_dut.g_lane[1].u_lane.u_fv_chk.checks + u_harness.u_inv.checks);
`else
    if (u_harness.u_dut.g_lane[0].u_lane.u_fv_chk.checks == 0 ||
        u_harness.u_dut.g_lane[1].u_lane.u_fv_chk.checks == 0)
      $error("no property was evaluated");
    else if (u_harness.u_dut.g_lane[0].u_lane.u_fv_chk.failures == 0 &&
             u_harness.u_dut.g_lane[1].u_lane.u_fv_chk.failures == 0)
      $display("TEST PASSED checks=%0d", u_harness.u_dut.g_lane[0].u_lane.u_fv_chk.checks +
               u_harness.u_dut.g_lane[1].u_lane.u_fv_chk.checks);
`endif
    $finish;
  end

  initial begin
    #(20 * cycles + 1000);
    $fatal(1, "watchdog: run did not end");
  end

endmodule
