// ============================================================================
// etm_ram_ecc_chk.sv : protected RAM wrapper checker
// ============================================================================

module etm_ram_ecc_chk #(
    parameter integer ADDR_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    input wire wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire rd_corr,
    input wire rd_uncorr,
    input wire scrub_rd,
    input wire [ADDR_W-1:0] scrub_addr,
    input wire dec_corr,
    input wire fix_valid,
    input wire fix_written,
    input wire ram_wr_en,
    input wire [ADDR_W-1:0] ram_wr_addr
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

  // Write-back after an owner write
  // Every owner write and every read whose data decode as a single error is
  // kept with its cycle. A write-back of an address that the owner wrote in
  // or after the cycle of the read that found the error would put the old
  // word over the owner's data.
  longint              cycle_count;
  longint              owner_write_cycle[bit [ADDR_W-1:0]];
  longint              found_cycle[bit [ADDR_W-1:0]];
  reg                  read_last;
  reg     [ADDR_W-1:0] read_last_addr;
  longint              read_last_cycle;

  wire                 fix_write = init_done && ram_wr_en && !wr_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      read_last <= 1'b0;
      read_last_addr <= '0;
      read_last_cycle <= 0;
      owner_write_cycle.delete();
      found_cycle.delete();
    end else begin
      if (fix_write) begin
        a_fix_found :
        assert (found_cycle.exists(ram_wr_addr))
        else $error("write-back of address %0d, which no read found in error", ram_wr_addr);

        a_fix_not_overwritten :
        assert (!(found_cycle.exists(ram_wr_addr) && owner_write_cycle.exists(ram_wr_addr) &&
                  owner_write_cycle[ram_wr_addr] >= found_cycle[ram_wr_addr]))
        else
          $error("write-back of address %0d over an owner write of cycle %0d, read at cycle %0d",
                 ram_wr_addr, owner_write_cycle[ram_wr_addr], found_cycle[ram_wr_addr]);
      end

      if (init_done && wr_en) owner_write_cycle[wr_addr] = cycle_count;
      if (read_last && dec_corr) found_cycle[read_last_addr] = read_last_cycle;
      read_last <= init_done && (rd_en || scrub_rd);
      read_last_addr <= rd_en ? rd_addr : scrub_addr;
      read_last_cycle <= cycle_count;
      cycle_count <= cycle_count + 1;
    end
  end

endmodule

bind etm_ram_ecc etm_ram_ecc_chk #(
    .ADDR_W(ADDR_W)
) u_ram_ecc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .rd_en      (rd_en),
    .rd_addr    (rd_addr),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .rd_corr    (rd_corr),
    .rd_uncorr  (rd_uncorr),
    .scrub_rd   (scrub_rd),
    .scrub_addr (scrub_addr),
    .dec_corr   (dec_corr),
    .fix_valid  (fix_valid_q),
    .fix_written(fix_written),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr)
);
