// ============================================================================
// etm_axil_chk.sv : AXI4-Lite slave handshake rules
// ============================================================================

module etm_axil_chk #(
    parameter integer ADDR_W = 16,
    parameter integer DATA_W = 32
) (
    input wire                clk,
    input wire                rst_n,
    input wire                awvalid,
    input wire                awready,
    input wire [ADDR_W-1:0]   awaddr,
    input wire [2:0]          awprot,
    input wire                wvalid,
    input wire                wready,
    input wire [DATA_W-1:0]   wdata,
    input wire [DATA_W/8-1:0] wstrb,
    input wire                bvalid,
    input wire                bready,
    input wire [1:0]          bresp,
    input wire                arvalid,
    input wire                arready,
    input wire [ADDR_W-1:0]   araddr,
    input wire [2:0]          arprot,
    input wire                rvalid,
    input wire                rready,
    input wire [DATA_W-1:0]   rdata,
    input wire [1:0]          rresp,
    input wire                wr_valid
);

  // ==========================================================================
  // Valid held until ready, payload stable
  // ==========================================================================
  a_aw_hold : assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awprot))
    else $error("AW withdrawn or changed before AWREADY");

  a_w_hold : assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb))
    else $error("W withdrawn or changed before WREADY");

  a_b_hold : assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && !bready |=> bvalid && $stable(bresp))
    else $error("B withdrawn or changed before BREADY");

  a_ar_hold : assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arprot))
    else $error("AR withdrawn or changed before ARREADY");

  a_r_hold : assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
    else $error("R withdrawn or changed before RREADY");

  // ==========================================================================
  // Known control, legal responses
  // ==========================================================================
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid,
                   rready}))
    else $error("AXI4-Lite handshake signal unknown");

  a_bresp : assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp != 2'b01)
    else $error("EXOKAY on an AXI4-Lite write response");

  a_rresp : assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp != 2'b01)
    else $error("EXOKAY on an AXI4-Lite read response");

  // ==========================================================================
  // Responses only for accepted requests
  // ==========================================================================
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;
  int unsigned wr_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
      wr_count <= 0;
    end else begin
      aw_count <= aw_count + (awvalid && awready);
      w_count  <= w_count + (wvalid && wready);
      b_count  <= b_count + (bvalid && bready);
      ar_count <= ar_count + (arvalid && arready);
      r_count  <= r_count + (rvalid && rready);
      wr_count <= wr_count + wr_valid;
    end
  end

  a_b_after_aw_w : assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> (aw_count > b_count) && (w_count > b_count))
    else $error("write response without an accepted address and data");

  // A second address and data may be held while a response waits, but a write
  // reaches the registers only after every earlier response was taken
  a_write_after_response : assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> !bvalid && (wr_count == b_count))
    else $error("write applied before the previous write response was taken");

  a_r_after_ar : assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> ar_count > r_count)
    else $error("read response without an accepted address");

  // No transfer is accepted and no response is offered while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (!awready && !wready && !arready && !bvalid && !rvalid)
        else $error("AXI4-Lite slave active in reset");
    end
  end

endmodule
