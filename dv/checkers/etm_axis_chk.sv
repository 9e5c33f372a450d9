// ============================================================================
// etm_axis_chk.sv : AXI4-Stream source rule checker
// ============================================================================

module etm_axis_chk #(
    parameter integer DATA_W = 64,
    parameter integer DEST_W = 1,
    parameter integer USER_W = 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tvalid,
    input wire              tready,
    input wire [DATA_W-1:0] tdata,
    input wire [DEST_W-1:0] tdest,
    input wire [USER_W-1:0] tuser
);

  // Streams without TDEST or TUSER tie those inputs to zero

  a_tvalid_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
    else $error("TVALID unknown out of reset");

  a_tvalid_held : assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> tvalid)
    else $error("TVALID dropped before the handshake");

  a_tdata_stable : assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> $stable(tdata))
    else $error("TDATA changed before the handshake");

  a_tdest_stable : assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> $stable(tdest))
    else $error("TDEST changed before the handshake");

  a_tuser_stable : assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> $stable(tuser))
    else $error("TUSER changed before the handshake");

  a_payload_known : assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> !$isunknown({tdata, tdest, tuser}))
    else $error("Payload unknown while TVALID is asserted");

endmodule
