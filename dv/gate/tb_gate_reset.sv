// ============================================================================
// tb_gate_reset.sv : netlist reset from unknown state
// ============================================================================

module tb_gate_reset;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam int RESET_CYCLES = 8;
  localparam int PRE_RESET_CYCLES = 4;
  localparam int SETTLE_CYCLES = 256;
  localparam int INIT_LIMIT = 8 * NUM_QUEUES + 20000;
  localparam int AXI_LIMIT = 1000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  logic        enq_tvalid = 1'b0;
  wire         enq_tready;
  logic [63:0] enq_tdata = '0;
  wire         deq_tvalid;
  logic        deq_tready = 1'b1;
  wire  [63:0] deq_tdata;
  wire  [1:0]  deq_tdest;
  wire  [0:0]  deq_tuser;
  logic [3:0]  port_pause = '0;
  wire         free_tvalid;
  logic        free_tready = 1'b1;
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

  always #1 clk = ~clk;

  etm_top_netlist dut (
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
  // Known-value check of the control outputs
  // ==========================================================================
  // The check starts one falling edge after rst_n is asserted, because the
  // asynchronous reset of the flops acts at once.
  localparam int OUTPUTS = 12;

  string  output_name[OUTPUTS] = '{"enq_tready", "deq_tvalid", "deq_tdest", "free_tvalid",
                                   "awready", "wready", "bvalid", "bresp", "arready", "rvalid",
                                   "rresp", "irq"};
  int     unknown_count[OUTPUTS];
  bit     checking = 1'b0;
  longint checks = 0;
  int     errors = 0;
  int     cycle = 0;

  wire [1:0] output_value[OUTPUTS];

  assign output_value[0]  = 2'(enq_tready);
  assign output_value[1]  = 2'(deq_tvalid);
  assign output_value[2]  = deq_tdest;
  assign output_value[3]  = 2'(free_tvalid);
  assign output_value[4]  = 2'(awready);
  assign output_value[5]  = 2'(wready);
  assign output_value[6]  = 2'(bvalid);
  assign output_value[7]  = bresp;
  assign output_value[8]  = 2'(arready);
  assign output_value[9]  = 2'(rvalid);
  assign output_value[10] = rresp;
  assign output_value[11] = 2'(irq);

  always @(negedge clk) begin
    cycle++;
    if (checking) begin
      for (int i = 0; i < OUTPUTS; i++) begin
        checks++;
        if ($isunknown(output_value[i])) begin
          errors++;
          if (unknown_count[i] == 0)
            $error("%s is %b at cycle %0d (rst_n %b)", output_name[i], output_value[i], cycle,
                   rst_n);
          unknown_count[i]++;
        end
      end
    end
  end

  // ==========================================================================
  // AXI4-Lite accesses
  // ==========================================================================
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    int waited = 0;
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr <= addr;
    wvalid <= 1'b1;
    wdata <= data;
    wstrb <= 4'hF;
    bready <= 1'b1;
    while (awvalid || wvalid) begin
      @(posedge clk);
      if (awready === 1'b1) awvalid <= 1'b0;
      if (wready === 1'b1) wvalid <= 1'b0;
      if (++waited > AXI_LIMIT) $fatal(1, "write to 0x%04x not accepted", addr);
    end
    while (bvalid !== 1'b1) begin
      @(posedge clk);
      if (++waited > AXI_LIMIT) $fatal(1, "write to 0x%04x got no response", addr);
    end
    @(posedge clk);
    bready <= 1'b0;
    checks++;
    if (bresp !== 2'b00) begin
      errors++;
      $error("write to 0x%04x answered %b", addr, bresp);
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    int waited = 0;
    @(posedge clk);
    arvalid <= 1'b1;
    araddr <= addr;
    rready <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > AXI_LIMIT) $fatal(1, "read of 0x%04x not accepted", addr);
    end while (arready !== 1'b1);
    arvalid <= 1'b0;
    while (rvalid !== 1'b1) begin
      @(posedge clk);
      if (++waited > AXI_LIMIT) $fatal(1, "read of 0x%04x got no data", addr);
    end
    data = rdata;
    @(posedge clk);
    rready <= 1'b0;
    checks++;
    if (rresp !== 2'b00) begin
      errors++;
      $error("read of 0x%04x answered %b", addr, rresp);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] value = '0;
    int waited = 0;

    // Clock runs with reset high so that nothing is cleared before rst_n falls
    repeat (PRE_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Read one cycle after reset, then wait for table initialization
    reg_read(REG_STATUS, value);
    while (value[0] !== 1'b1) begin
      repeat (64) @(posedge clk);
      waited += 64;
      if (waited > INIT_LIMIT) $fatal(1, "STATUS.INIT_DONE never rose");
      reg_read(REG_STATUS, value);
    end
    reg_write(REG_INT_ENABLE, 32'h0);
    reg_read(REG_INT_ENABLE, value);
    repeat (SETTLE_CYCLES) @(posedge clk);

    $display("reset from X: %0d cycles, %0d checks, %0d unknown", cycle, checks, errors);
    for (int i = 0; i < OUTPUTS; i++)
      if (unknown_count[i] > 0) $display("unknown %s %0d", output_name[i], unknown_count[i]);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("control outputs unknown in %0d checks", errors);
    end
    $finish;
  end

endmodule
