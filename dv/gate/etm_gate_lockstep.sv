// ============================================================================
// etm_gate_lockstep.sv : netlist beside the RTL, outputs compared
// ============================================================================

module etm_gate_lockstep #(
    parameter int MISMATCH_LIMIT = 10
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axis_enq_tvalid,
    input wire        s_axis_enq_tready,
    input wire [63:0] s_axis_enq_tdata,
    input wire        m_axis_deq_tvalid,
    input wire        m_axis_deq_tready,
    input wire [63:0] m_axis_deq_tdata,
    input wire [1:0]  m_axis_deq_tdest,
    input wire [0:0]  m_axis_deq_tuser,
    input wire [3:0]  port_pause,
    input wire        m_axis_free_tvalid,
    input wire        m_axis_free_tready,
    input wire [31:0] m_axis_free_tdata,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire [2:0]  s_axil_awprot,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0]  s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [1:0]  s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [15:0] s_axil_araddr,
    input wire [2:0]  s_axil_arprot,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [1:0]  s_axil_rresp,
    input wire        irq
);

  // ==========================================================================
  // Netlist on the same inputs
  // ==========================================================================
  wire        gate_enq_tready;
  wire        gate_deq_tvalid;
  wire [63:0] gate_deq_tdata;
  wire [1:0]  gate_deq_tdest;
  wire [0:0]  gate_deq_tuser;
  wire        gate_free_tvalid;
  wire [31:0] gate_free_tdata;
  wire        gate_awready;
  wire        gate_wready;
  wire        gate_bvalid;
  wire [1:0]  gate_bresp;
  wire        gate_arready;
  wire        gate_rvalid;
  wire [31:0] gate_rdata;
  wire [1:0]  gate_rresp;
  wire        gate_irq;

  etm_top_netlist u_netlist (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enq_tvalid (s_axis_enq_tvalid),
      .s_axis_enq_tready (gate_enq_tready),
      .s_axis_enq_tdata  (s_axis_enq_tdata),
      .m_axis_deq_tvalid (gate_deq_tvalid),
      .m_axis_deq_tready (m_axis_deq_tready),
      .m_axis_deq_tdata  (gate_deq_tdata),
      .m_axis_deq_tdest  (gate_deq_tdest),
      .m_axis_deq_tuser  (gate_deq_tuser),
      .port_pause        (port_pause),
      .m_axis_free_tvalid(gate_free_tvalid),
      .m_axis_free_tready(m_axis_free_tready),
      .m_axis_free_tdata (gate_free_tdata),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (gate_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (gate_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (gate_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (gate_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (gate_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (gate_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (gate_rdata),
      .s_axil_rresp      (gate_rresp),
      .irq               (gate_irq)
  );

  // ==========================================================================
  // Comparison
  // ==========================================================================
  // Outputs are sampled at the falling edge, when both sides have settled.
  // Control outputs must match in every cycle from the first reset on, and
  // payloads while their valid is high.
  wire [8:0] rtl_control = {s_axis_enq_tready, m_axis_deq_tvalid, m_axis_free_tvalid,
                            s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                            s_axil_rvalid, irq};
  wire [8:0] gate_control = {gate_enq_tready, gate_deq_tvalid, gate_free_tvalid, gate_awready,
                             gate_wready, gate_bvalid, gate_arready, gate_rvalid, gate_irq};

  bit     reset_seen = 1'b0;
  longint compares = 0;
  longint mismatches = 0;
  longint cycle = 0;

  function automatic void compare(string name, logic [63:0] rtl_value, logic [63:0] gate_value);
    compares++;
    if ($isunknown(gate_value) || $isunknown(rtl_value) || gate_value !== rtl_value) begin
      mismatches++;
      $error("netlist %s is %h where the RTL gives %h, cycle %0d", name, gate_value, rtl_value,
             cycle);
      if (mismatches >= MISMATCH_LIMIT) $fatal(1, "netlist left the RTL %0d times", mismatches);
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) reset_seen = 1'b1;
    if (reset_seen) begin
      compare("control outputs", 64'(rtl_control), 64'(gate_control));
      if (m_axis_deq_tvalid) begin
        compare("dequeue TDATA", m_axis_deq_tdata, gate_deq_tdata);
        compare("dequeue TDEST and TUSER", 64'({m_axis_deq_tdest, m_axis_deq_tuser}),
                64'({gate_deq_tdest, gate_deq_tuser}));
      end
      if (m_axis_free_tvalid) compare("free-return TDATA", 64'(m_axis_free_tdata),
                                      64'(gate_free_tdata));
      if (s_axil_bvalid) compare("BRESP", 64'(s_axil_bresp), 64'(gate_bresp));
      if (s_axil_rvalid) compare("RDATA and RRESP", 64'({s_axil_rresp, s_axil_rdata}),
                                 64'({gate_rresp, gate_rdata}));
    end
  end

  final begin
    $display("GATE LOCKSTEP compares=%0d mismatches=%0d", compares, mismatches);
  end

endmodule

bind etm_top etm_gate_lockstep u_gate_lockstep (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_enq_tvalid (s_axis_enq_tvalid),
    .s_axis_enq_tready (s_axis_enq_tready),
    .s_axis_enq_tdata  (s_axis_enq_tdata),
    .m_axis_deq_tvalid (m_axis_deq_tvalid),
    .m_axis_deq_tready (m_axis_deq_tready),
    .m_axis_deq_tdata  (m_axis_deq_tdata),
    .m_axis_deq_tdest  (m_axis_deq_tdest),
    .m_axis_deq_tuser  (m_axis_deq_tuser),
    .port_pause        (port_pause),
    .m_axis_free_tvalid(m_axis_free_tvalid),
    .m_axis_free_tready(m_axis_free_tready),
    .m_axis_free_tdata (m_axis_free_tdata),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awprot     (s_axil_awprot),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arprot     (s_axil_arprot),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .irq               (irq)
);
