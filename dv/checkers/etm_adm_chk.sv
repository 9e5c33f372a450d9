// ============================================================================
// etm_adm_chk.sv : admission stream, FIFO and occupancy checker
// ============================================================================

module etm_adm_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        init_done,
    input wire        enq_tvalid,
    input wire        enq_tready,
    input wire [63:0] enq_tdata,
    input wire        free_tvalid,
    input wire        free_tready,
    input wire [31:0] free_tdata,
    input wire        rel_valid,
    input wire        rel_full,
    input wire        drop_push,
    input wire        drop_full,
    input wire        occ_release,
    input wire [16:0] queue_occupancy,
    input wire [16:0] sub_occupancy,
    input wire [16:0] used_count,
    input wire        alloc,
    input wire        free_valid,
    input wire        decide,
    input wire        pool_full,
    input wire [ 3:0] reason
);

  // Stream rules
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_tvalid && !enq_tready |=> enq_tvalid && $stable(
      enq_tdata
  ))
  else $error("enqueue source dropped or changed a pending beat");

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_tvalid && !free_tready |=> free_tvalid && $stable(
      free_tdata
  ))
  else $error("free return dropped or changed a pending beat");

  a_enq_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !enq_tready)
  else $error("enqueue ready before initialization");

  a_enq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) enq_tvalid && enq_tready |=> !enq_tready)
  else $error("two enqueues in one slot");

  // FIFOs
  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(rel_valid && rel_full))
  else $error("release FIFO overflow");

  a_drop_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop_push && drop_full))
  else $error("free return FIFO overflow");

  a_rel_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |=> !rel_valid)
  else $error("two releases in one slot");

  // Occupancy
  a_occ_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_release |-> queue_occupancy != 17'd0 && sub_occupancy != 17'd0 && used_count != 17'd0)
  else $error("release below zero occupancy");

  // Check order (Interface Specification, section 4): a descriptor that
  // reaches the pool check with the pool full is a pool drop
  a_pool_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && pool_full |-> reason != 4'd7 && reason != 4'd8 && reason != 4'd10 &&
                              reason != 4'd0)
  else $error("pool full but drop reason %0d", reason);

  a_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_valid)
  else $error("allocation without a free descriptor");

endmodule

bind etm_adm etm_adm_chk u_adm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .enq_tvalid     (s_axis_enq_tvalid),
    .enq_tready     (s_axis_enq_tready),
    .enq_tdata      (s_axis_enq_tdata),
    .free_tvalid    (m_axis_free_tvalid),
    .free_tready    (m_axis_free_tready),
    .free_tdata     (m_axis_free_tdata),
    .rel_valid      (deq_rel_valid),
    .rel_full       (rel_full),
    .drop_push      (drop_out),
    .drop_full      (free_full),
    .occ_release    (rel_now),
    .queue_occupancy(qocc),
    .sub_occupancy  (socc),
    .used_count     (used_q),
    .alloc          (adm_alloc),
    .free_valid     (dsc_free_valid),
    .decide         (d_valid_q && d_admit_q),
    .pool_full      (pool_full),
    .reason         (d_reason)
);
