// ============================================================================
// etm_cfg_axil.v : AXI4-Lite slave front end
// ============================================================================

module etm_cfg_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    wr_valid,
    wr_addr,
    wr_data,
    wr_strb,
    wr_done,
    wr_error,
    rd_valid,
    rd_addr,
    rd_done,
    rd_error,
    rd_data
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer DATA_W = 32;
  localparam integer STRB_W = DATA_W / 8;

  localparam [1:0] RESP_OKAY   = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXI_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXI_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire wr_valid;
  output wire [AXI_ADDR_W-1:0] wr_addr;
  output wire [DATA_W-1:0] wr_data;
  output wire [STRB_W-1:0] wr_strb;
  input wire wr_done;
  input wire wr_error;
  output wire rd_valid;
  output wire [AXI_ADDR_W-1:0] rd_addr;
  input wire rd_done;
  input wire rd_error;
  input wire [DATA_W-1:0] rd_data;

  // ==========================================================================
  // Write address and data holding registers
  // ==========================================================================
  reg                  aw_held_q;
  reg [AXI_ADDR_W-1:0] aw_addr_q;
  reg                  w_held_q;
  reg [DATA_W-1:0]     w_data_q;
  reg [STRB_W-1:0]     w_strb_q;
  reg                  wr_busy_q;
  reg                  bvalid_q;
  reg [1:0]            bresp_q;

  // Ready is gated by the reset itself so that the port takes a transfer in
  // the first cycle after reset and none while reset is asserted.
  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready  = rst_n && !w_held_q;

  wire aw_take  = s_axil_awvalid && s_axil_awready;
  wire w_take   = s_axil_wvalid && s_axil_wready;
  wire wr_issue = aw_held_q && w_held_q && !wr_busy_q && !bvalid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= {AXI_ADDR_W{1'b0}};
    end else if (aw_take) begin
      aw_held_q <= 1'b1;
      aw_addr_q <= s_axil_awaddr;
    end else if (wr_issue) begin
      aw_held_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
      w_data_q <= {DATA_W{1'b0}};
      w_strb_q <= {STRB_W{1'b0}};
    end else if (w_take) begin
      w_held_q <= 1'b1;
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end else if (wr_issue) begin
      w_held_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Write request and response
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      if (wr_issue) begin
        wr_busy_q <= 1'b1;
      end else if (wr_done) begin
        wr_busy_q <= 1'b0;
      end

      if (wr_done) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign wr_valid      = wr_issue;
  assign wr_addr       = aw_addr_q;
  assign wr_data       = w_data_q;
  assign wr_strb       = w_strb_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;

  // ==========================================================================
  // Read address, request and response
  // ==========================================================================
  reg                  ar_held_q;
  reg [AXI_ADDR_W-1:0] ar_addr_q;
  reg                  rd_busy_q;
  reg                  rvalid_q;

  assign s_axil_arready = rst_n && !ar_held_q;

  wire ar_take  = s_axil_arvalid && s_axil_arready;
  wire rd_issue = ar_held_q && !rd_busy_q && !rvalid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= {AXI_ADDR_W{1'b0}};
    end else if (ar_take) begin
      ar_held_q <= 1'b1;
      ar_addr_q <= s_axil_araddr;
    end else if (rd_issue) begin
      ar_held_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_busy_q <= 1'b1;
      end else if (rd_done) begin
        rd_busy_q <= 1'b0;
      end

      if (rd_done) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Read data is held by the register file until the next request, which
  // is not issued before the response has been taken.
  assign rd_valid      = rd_issue;
  assign rd_addr       = ar_addr_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata  = rd_data;
  assign s_axil_rresp  = rd_error ? RESP_SLVERR : RESP_OKAY;

endmodule
