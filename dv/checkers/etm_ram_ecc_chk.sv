// ============================================================================
// etm_ram_ecc_chk.sv : protected RAM wrapper checker
// ============================================================================

module etm_ram_ecc_chk (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire rd_en,
    input wire wr_en,
    input wire rd_corr,
    input wire rd_uncorr,
    input wire scrub_rd,
    input wire fix_valid,
    input wire fix_written,
    input wire ram_wr_en
);

  a_no_write_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !wr_en)
  else $error("write to a protected RAM before its initialization ends");

  a_no_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !rd_en)
  else $error("read of a protected RAM before its initialization ends");

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_corr && rd_uncorr))
  else $error("read reported as corrected and uncorrectable");

  a_scrub_yields :
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_rd && rd_en))
  else $error("scrub read in a cycle of an owner read");

  a_fix_drains :
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid && !wr_en |-> fix_written && ram_wr_en)
  else $error("write-back held in a free write cycle");

endmodule

bind etm_ram_ecc etm_ram_ecc_chk u_ram_ecc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .rd_en      (rd_en),
    .wr_en      (wr_en),
    .rd_corr    (rd_corr),
    .rd_uncorr  (rd_uncorr),
    .scrub_rd   (scrub_rd),
    .fix_valid  (fix_valid_q),
    .fix_written(fix_written),
    .ram_wr_en  (ram_wr_en)
);
