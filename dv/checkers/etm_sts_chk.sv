// ============================================================================
// etm_sts_chk.sv : counter bank slot and access rules
// ============================================================================

module etm_sts_chk (
    input wire clk,
    input wire rst_n,
    input wire init_valid,
    input wire upd_valid,
    input wire sw_valid,
    input wire sw_taken,
    input wire ret_valid,
    input wire s3_valid
);

  a_one_update_per_slot : assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid |=> !upd_valid)
    else $error("Two traffic updates of one bank in consecutive cycles");

  a_software_spare_cycle : assert property (@(posedge clk) disable iff (!rst_n)
      sw_taken |-> !upd_valid)
    else $error("Software access took a traffic cycle");

  a_software_waits_one : assert property (@(posedge clk) disable iff (!rst_n)
      sw_valid && !sw_taken |=> sw_taken)
    else $error("Software access waited more than one cycle");

  a_quiet_during_init : assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !upd_valid && !sw_valid && !s3_valid)
    else $error("Counter access during the initialization sweep");

  a_return_after_take : assert property (@(posedge clk) disable iff (!rst_n)
      sw_taken |-> ##3 ret_valid)
    else $error("Software access returned no value three cycles after it was taken");

endmodule

bind etm_sts_bank etm_sts_chk u_sts_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_valid(init_valid),
    .upd_valid (upd_valid),
    .sw_valid  (sw_valid),
    .sw_taken  (sw_taken),
    .ret_valid (ret_valid),
    .s3_valid  (s3_valid)
);
