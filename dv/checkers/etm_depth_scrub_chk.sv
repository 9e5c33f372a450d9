// ============================================================================
// etm_depth_scrub_chk.sv : depth table scrub read bound at the top level
// ============================================================================

module etm_depth_scrub_chk #(
    parameter int GAP = 65536
) (
    input wire clk,
    input wire rst_n,
    input wire depth_read
);

  // Admission leaves the enqueue gap that the queue table asks for, so the
  // depth RAM has a cycle without an owner read at least once in GAP cycles.
  a_depth_spare_read :
  assert property (@(posedge clk) disable iff (!rst_n) not (depth_read [* GAP]))
  else $error("depth RAM read in %0d cycles in a row", GAP);

endmodule

bind etm_top etm_depth_scrub_chk u_depth_scrub_chk (
    .clk       (clk),
    .rst_n     (rst_core_n),
    .depth_read(u_qtb.depth_read)
);
