// ============================================================================
// etm_dsc_chk.sv : descriptor ownership and free list checker
// ============================================================================

module etm_dsc_chk #(
    parameter integer NUM_DESC = 65536
) (
    input wire        clk,
    input wire        rst_n,
    input wire        free_valid,
    input wire [15:0] free_desc,
    input wire        alloc,
    input wire        link_valid,
    input wire [15:0] link_desc,
    input wire [15:0] link_next,
    input wire        fetch_valid,
    input wire [15:0] fetch_desc,
    input wire        refill_issue,
    input wire [15:0] refill_addr,
    input wire        rel_valid,
    input wire [15:0] rel_desc,
    input wire        free_push,
    input wire        free_full,
    input wire        prefetch_push,
    input wire        prefetch_full
);

  // Shadow ownership: set while a descriptor is out of the free pool
  logic taken[NUM_DESC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_DESC; i++) taken[i] = 1'b0;
    end else begin
      if (alloc) begin
        if (taken[free_desc]) $error("descriptor %0d handed out twice", free_desc);
        taken[free_desc] = 1'b1;
      end
      if (link_valid && !(taken[link_desc] && taken[link_next]))
        $error("link %0d -> %0d touches a free descriptor", link_desc, link_next);
      if (fetch_valid && !taken[fetch_desc]) $error("fetch of free descriptor %0d", fetch_desc);
      if (refill_issue && !taken[refill_addr]) $error("refill of free descriptor %0d", refill_addr);
      if (rel_valid) begin
        if (!taken[rel_desc]) $error("release of free descriptor %0d", rel_desc);
        taken[rel_desc] = 1'b0;
      end
    end
  end

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !alloc |=> free_valid && $stable(
      free_desc
  ))
  else $error("free descriptor output changed without a pop");

  a_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_valid)
  else $error("pop without a free descriptor");

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_push && free_full))
  else $error("free list RAM overflow");

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(prefetch_push && prefetch_full))
  else $error("free list prefetch FIFO overflow");

  // The refill copy keeps one read of every slot for the scrubber
  a_refill_slot :
  assert property (@(posedge clk) disable iff (!rst_n) refill_issue |=> !refill_issue)
  else $error("two refill reads in one slot");

endmodule

bind etm_dsc etm_dsc_chk #(
    .NUM_DESC(NUM_DESCRIPTORS)
) u_dsc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .free_valid   (dsc_free_valid),
    .free_desc    (dsc_free_desc),
    .alloc        (adm_alloc),
    .link_valid   (qtb_dsc_link_valid),
    .link_desc    (qtb_dsc_link_desc),
    .link_next    (qtb_dsc_link_next),
    .fetch_valid  (qtb_dsc_fetch_valid),
    .fetch_desc   (qtb_dsc_fetch_desc),
    .refill_issue (u_refill.issue),
    .refill_addr  (16'(u_refill.pos_view[u_refill.issue_chain])),
    .rel_valid    (deq_rel_valid),
    .rel_desc     (deq_rel_data[FET_DESC_LSB+:DESC_W]),
    .free_push    (free_push),
    .free_full    (free_full),
    .prefetch_push(free_read_q),
    .prefetch_full(prefetch_full)
);
