// ============================================================================
// etm_fv_qtb.sv : queue table and store harness for per-queue order
// ============================================================================

// Free inputs are wider than the built indices and some unit outputs are
// not looked at, so unused bits are expected here.
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_qtb (
    input wire        clk,
    input wire        rst_n,
    input wire        want_enq,
    input wire        want_dec,
    input wire [15:0] pick_enq_queue,
    input wire [15:0] pick_dec_queue,
    input wire [47:0] pick_data
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer RELEASE_DELAY = 7;
  localparam integer NOTICE_W = COUNT_W;

  // ==========================================================================
  // Units
  // ==========================================================================
  wire               dsc_free_valid;
  wire [ DESC_W-1:0] dsc_free_desc;
  wire               qtb_dsc_link_valid;
  wire [ DESC_W-1:0] qtb_dsc_link_desc;
  wire [ DESC_W-1:0] qtb_dsc_link_next;
  wire [  LEN_W-1:0] qtb_dsc_link_len;
  wire               qtb_dsc_fetch_valid;
  wire [ DESC_W-1:0] qtb_dsc_fetch_desc;
  wire               dsc_qtb_fetch_valid;
  wire [ DATA_W-1:0] dsc_qtb_fetch_data;
  wire               dsc_qtb_fetch_err;
  wire [ DESC_W-1:0] dsc_qtb_fetch_next;
  wire               dsc_sch_refill_valid;
  wire [QUEUE_W-1:0] dsc_sch_refill_queue;
  wire [ DESC_W-1:0] dsc_sch_refill_next;
  wire [  LEN_W-1:0] dsc_sch_refill_len;
  wire               dsc_init_done;
  wire               dsc_qtb_fetch_next_err;
  wire               dsc_fatal;
  wire               qtb_fatal;
  wire [ECC_DSC_TABLES*ECC_ST_W-1:0] dsc_ecc_status;
  wire [ECC_QTB_TABLES*ECC_ST_W-1:0] qtb_ecc_status;
  wire               qtb_sch_len_valid;
  wire [QUEUE_W-1:0] qtb_sch_len_queue;
  wire [ DESC_W-1:0] qtb_sch_len_desc;
  wire [  LEN_W-1:0] qtb_sch_len_len;
  wire               qtb_deq_valid;
  wire [  FET_W-1:0] qtb_deq_data;
  wire               qtb_init_done;

  wire               adm_enq;
  wire [QUEUE_W-1:0] enq_queue;
  wire               sch_dec;
  wire [  DEC_W-1:0] dec_data;
  wire               deq_rel_valid;
  wire [  FET_W-1:0] deq_rel_data;

  etm_dsc u_dsc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dsc_free_valid      (dsc_free_valid),
      .dsc_free_desc       (dsc_free_desc),
      .adm_alloc           (adm_enq),
      .adm_dsc_wr_valid    (adm_enq),
      .adm_dsc_wr_desc     (dsc_free_desc),
      .adm_dsc_wr_data     (pick_data[DATA_W-1:0]),
      .qtb_dsc_link_valid  (qtb_dsc_link_valid),
      .qtb_dsc_link_desc   (qtb_dsc_link_desc),
      .qtb_dsc_link_next   (qtb_dsc_link_next),
      .qtb_dsc_link_len    (qtb_dsc_link_len),
      .qtb_dsc_fetch_valid (qtb_dsc_fetch_valid),
      .qtb_dsc_fetch_desc  (qtb_dsc_fetch_desc),
      .dsc_qtb_fetch_valid (dsc_qtb_fetch_valid),
      .dsc_qtb_fetch_data  (dsc_qtb_fetch_data),
      .dsc_qtb_fetch_err   (dsc_qtb_fetch_err),
      .dsc_qtb_fetch_next  (dsc_qtb_fetch_next),
      .dsc_qtb_fetch_next_err(dsc_qtb_fetch_next_err),
      .sch_dsc_refill_valid(1'b0),
      .sch_dsc_refill_queue({QUEUE_W{1'b0}}),
      .sch_dsc_refill_desc ({DESC_W{1'b0}}),
      .sch_dsc_refill_chain(1'b0),
      .dsc_sch_refill_valid(dsc_sch_refill_valid),
      .dsc_sch_refill_queue(dsc_sch_refill_queue),
      .dsc_sch_refill_next (dsc_sch_refill_next),
      .dsc_sch_refill_len  (dsc_sch_refill_len),
      .deq_rel_valid       (deq_rel_valid),
      .deq_rel_data        (deq_rel_data),
      .dsc_fatal           (dsc_fatal),
      .cfg_dsc_ecc_clear   ({ECC_DSC_TABLES{1'b0}}),
      .dsc_ecc_status      (dsc_ecc_status),
      .dsc_init_done       (dsc_init_done)
  );

  etm_qtb u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .adm_qtb_valid      (adm_enq),
      .adm_qtb_queue      (enq_queue),
      .adm_qtb_desc       (dsc_free_desc),
      .adm_qtb_len        (pick_data[LEN_W-1:0]),
      .qtb_dsc_link_valid (qtb_dsc_link_valid),
      .qtb_dsc_link_desc  (qtb_dsc_link_desc),
      .qtb_dsc_link_next  (qtb_dsc_link_next),
      .qtb_dsc_link_len   (qtb_dsc_link_len),
      .qtb_sch_len_valid  (qtb_sch_len_valid),
      .qtb_sch_len_queue  (qtb_sch_len_queue),
      .qtb_sch_len_desc   (qtb_sch_len_desc),
      .qtb_sch_len_len    (qtb_sch_len_len),
      .sch_dec_valid      (sch_dec),
      .sch_dec_data       (dec_data),
      .qtb_dsc_fetch_valid(qtb_dsc_fetch_valid),
      .qtb_dsc_fetch_desc (qtb_dsc_fetch_desc),
      .dsc_qtb_fetch_valid(dsc_qtb_fetch_valid),
      .dsc_qtb_fetch_data (dsc_qtb_fetch_data),
      .dsc_qtb_fetch_err  (dsc_qtb_fetch_err),
      .dsc_qtb_fetch_next (dsc_qtb_fetch_next),
      .dsc_qtb_fetch_next_err(dsc_qtb_fetch_next_err),
      .qtb_deq_valid      (qtb_deq_valid),
      .qtb_deq_data       (qtb_deq_data),
      .qtb_adm_hold       (),
      .qtb_fatal          (qtb_fatal),
      .cfg_qtb_ecc_clear  ({ECC_QTB_TABLES{1'b0}}),
      .qtb_ecc_status     (qtb_ecc_status),
      .qtb_init_done      (qtb_init_done)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================
  reg enq_q;

  assign adm_enq   = want_enq && dsc_free_valid && qtb_init_done && dsc_init_done && !enq_q;
  assign enq_queue = {{(QUEUE_W - QUEUE_IDX_W) {1'b0}}, pick_enq_queue[QUEUE_IDX_W-1:0]};

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  // A queue is decided on only while the notices received exceed the
  // decisions sent, as the scheduler sees it from its length notices.
  reg [NOTICE_W-1:0] notice_count_q[0:NUM_QUEUES-1];
  reg dec_q;
  integer q;

  wire [QUEUE_IDX_W-1:0] dec_index = pick_dec_queue[QUEUE_IDX_W-1:0];
  wire [QUEUE_IDX_W-1:0] notice_index = qtb_sch_len_queue[QUEUE_IDX_W-1:0];

  assign sch_dec  = want_dec && (notice_count_q[dec_index] != {NOTICE_W{1'b0}}) && !dec_q;
  assign dec_data = {{(DEC_W - DEC_QUEUE_LSB - QUEUE_W) {1'b0}},
                     {{(QUEUE_W - QUEUE_IDX_W) {1'b0}}, dec_index},
                     {DEC_QUEUE_LSB{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_q <= 1'b0;
      dec_q <= 1'b0;
      for (q = 0; q < NUM_QUEUES; q = q + 1) begin
        notice_count_q[q] <= {NOTICE_W{1'b0}};
      end
    end else begin
      enq_q <= adm_enq;
      dec_q <= sch_dec;
      for (q = 0; q < NUM_QUEUES; q = q + 1) begin
        notice_count_q[q] <= notice_count_q[q]
            + NOTICE_W'(qtb_sch_len_valid && notice_index == QUEUE_IDX_W'(q))
            - NOTICE_W'(sch_dec && dec_index == QUEUE_IDX_W'(q));
      end
    end
  end

  // ==========================================================================
  // Dequeue arbiter
  // ==========================================================================
  // Fetched descriptors are released a fixed time later, so a descriptor
  // returns to the free list no sooner than ten cycles after its decision.
  reg [RELEASE_DELAY-1:0] release_valid_q;
  reg [DESC_W-1:0] release_desc_q[0:RELEASE_DELAY-1];
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= {RELEASE_DELAY{1'b0}};
    end else begin
      release_valid_q <= {release_valid_q[RELEASE_DELAY-2:0], qtb_deq_valid};
    end
  end

  always @(posedge clk) begin
    release_desc_q[0] <= qtb_deq_data[FET_DESC_LSB+:DESC_W];
    for (s = 1; s < RELEASE_DELAY; s = s + 1) begin
      release_desc_q[s] <= release_desc_q[s-1];
    end
  end

  assign deq_rel_valid = release_valid_q[RELEASE_DELAY-1];
  assign deq_rel_data  = {{(FET_W - FET_DESC_LSB - DESC_W) {1'b0}},
                          release_desc_q[RELEASE_DELAY-1],
                          {FET_DESC_LSB{1'b0}}};

  // ==========================================================================
  // Reset of the proof
  // ==========================================================================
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
