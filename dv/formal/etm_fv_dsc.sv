// ============================================================================
// etm_fv_dsc.sv : descriptor store harness for the free-list proof
// ============================================================================

// Free inputs are wider than the built indices and some unit outputs are
// not looked at, so unused bits are expected here.
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_dsc (
    input wire        clk,
    input wire        rst_n,
    input wire        want_alloc,
    input wire        want_release,
    input wire        want_link,
    input wire        want_fetch,
    input wire        want_refill,
    input wire [15:0] pick_release,
    input wire [15:0] pick_link,
    input wire [15:0] pick_next,
    input wire [15:0] pick_fetch,
    input wire [15:0] pick_refill,
    input wire [47:0] pick_data
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every wish is masked to what admission, the queue table, the scheduler
  // and the dequeue arbiter may do, so the free inputs need no assumptions.
  wire                       dsc_free_valid;
  wire [         DESC_W-1:0] dsc_free_desc;
  reg  [NUM_DESCRIPTORS-1:0] held_q;
  reg                        link_q;
  reg                        fetch_q;
  reg                        refill_q;

  wire [DESC_IDX_W-1:0] release_index = pick_release[DESC_IDX_W-1:0];
  wire [DESC_IDX_W-1:0] link_index = pick_link[DESC_IDX_W-1:0];
  wire [DESC_IDX_W-1:0] next_index = pick_next[DESC_IDX_W-1:0];
  wire [DESC_IDX_W-1:0] fetch_index = pick_fetch[DESC_IDX_W-1:0];
  wire [DESC_IDX_W-1:0] refill_index = pick_refill[DESC_IDX_W-1:0];

  localparam integer PAD_W = DESC_W - DESC_IDX_W;
  wire [DESC_W-1:0] release_desc = {{PAD_W{1'b0}}, release_index};
  wire [DESC_W-1:0] link_desc = {{PAD_W{1'b0}}, link_index};
  wire [DESC_W-1:0] next_desc = {{PAD_W{1'b0}}, next_index};
  wire [DESC_W-1:0] fetch_desc = {{PAD_W{1'b0}}, fetch_index};
  wire [DESC_W-1:0] refill_desc = {{PAD_W{1'b0}}, refill_index};

  // Nothing is asked of the store before its RAMs have been cleared
  wire ready;
  wire adm_alloc = ready && want_alloc && dsc_free_valid;
  wire deq_rel_valid = ready && want_release && held_q[release_index];
  wire link_valid = ready && want_link && held_q[link_index] && held_q[next_index] && !link_q &&
                    !(deq_rel_valid && (release_index == link_index));
  wire fetch_valid = ready && want_fetch && held_q[fetch_index] && !fetch_q;
  wire refill_valid = ready && want_refill && held_q[refill_index] && !refill_q;

  // Allocations and releases may follow on consecutive cycles, the other
  // requests come at most once per slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= {NUM_DESCRIPTORS{1'b0}};
      link_q    <= 1'b0;
      fetch_q   <= 1'b0;
      refill_q  <= 1'b0;
    end else begin
      link_q    <= link_valid;
      fetch_q   <= fetch_valid;
      refill_q  <= refill_valid;
      if (adm_alloc) begin
        held_q[dsc_free_desc[DESC_IDX_W-1:0]] <= 1'b1;
      end
      if (deq_rel_valid) begin
        held_q[release_index] <= 1'b0;
      end
    end
  end

  // Release record with only the descriptor field set
  wire [FET_W-1:0] rel_data = {{(FET_W - FET_DESC_LSB - DESC_W) {1'b0}},
                               release_desc,
                               {FET_DESC_LSB{1'b0}}};

  // ==========================================================================
  // Descriptor store
  // ==========================================================================
  wire              dsc_qtb_fetch_valid;
  wire [DATA_W-1:0] dsc_qtb_fetch_data;
  wire              dsc_qtb_fetch_err;
  wire [DESC_W-1:0] dsc_qtb_fetch_next;
  wire              dsc_sch_refill_sent;
  wire [HCACHE_CHAIN_W-1:0] dsc_sch_refill_sent_chain;
  wire              dsc_sch_refill_valid;
  wire [QUEUE_W-1:0] dsc_sch_refill_queue;
  wire [DESC_W-1:0] dsc_sch_refill_desc;
  wire [DESC_W-1:0] dsc_sch_refill_next;
  wire [ LEN_W-1:0] dsc_sch_refill_len;
  wire              dsc_init_done;
  wire              dsc_qtb_fetch_next_err;
  wire              dsc_fatal;
  wire [ECC_DSC_TABLES*ECC_ST_W-1:0] dsc_ecc_status;

  assign ready = dsc_init_done;

  etm_dsc u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dsc_free_valid      (dsc_free_valid),
      .dsc_free_desc       (dsc_free_desc),
      .adm_alloc           (adm_alloc),
      .adm_dsc_wr_valid    (adm_alloc),
      .adm_dsc_wr_desc     (dsc_free_desc),
      .adm_dsc_wr_data     (pick_data[DATA_W-1:0]),
      .qtb_dsc_link_valid  (link_valid),
      .qtb_dsc_link_desc   (link_desc),
      .qtb_dsc_link_next   (next_desc),
      .qtb_dsc_link_len    (pick_data[LEN_W-1:0]),
      .qtb_dsc_fetch_valid (fetch_valid),
      .qtb_dsc_fetch_desc  (fetch_desc),
      .dsc_qtb_fetch_valid (dsc_qtb_fetch_valid),
      .dsc_qtb_fetch_data  (dsc_qtb_fetch_data),
      .dsc_qtb_fetch_err   (dsc_qtb_fetch_err),
      .dsc_qtb_fetch_next  (dsc_qtb_fetch_next),
      .dsc_qtb_fetch_next_err(dsc_qtb_fetch_next_err),
      .sch_dsc_refill_valid(refill_valid),
      .sch_dsc_refill_chain({HCACHE_CHAIN_W{1'b0}}),
      .sch_dsc_refill_start(1'b1),
      .sch_dsc_refill_queue(pick_link),
      .sch_dsc_refill_desc (refill_desc),
      .sch_dsc_refill_count({{(HCACHE_PTR_W - 1) {1'b0}}, 1'b1}),
      .sch_dsc_refill_hold (1'b0),
      .dsc_sch_refill_sent (dsc_sch_refill_sent),
      .dsc_sch_refill_sent_chain(dsc_sch_refill_sent_chain),
      .dsc_sch_refill_valid(dsc_sch_refill_valid),
      .dsc_sch_refill_queue(dsc_sch_refill_queue),
      .dsc_sch_refill_desc (dsc_sch_refill_desc),
      .dsc_sch_refill_next (dsc_sch_refill_next),
      .dsc_sch_refill_len  (dsc_sch_refill_len),
      .deq_rel_valid       (deq_rel_valid),
      .deq_rel_data        (rel_data),
      .dsc_fatal           (dsc_fatal),
      .cfg_dsc_ecc_clear   ({ECC_DSC_TABLES{1'b0}}),
      .dsc_ecc_status      (dsc_ecc_status),
      .dsc_init_done       (dsc_init_done)
  );

  // ==========================================================================
  // Reset of the proof
  // ==========================================================================
  // The lemmas of the induction are in etm_fv_dsc_inv.sv, bound here.
`ifdef FORMAL
  reg start_q = 1'b1;

  always @(posedge clk) begin
    start_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !start_q);
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
