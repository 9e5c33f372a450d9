// ============================================================================
// etm_dsc.v : descriptor data, links and free list
// ============================================================================

module etm_dsc (
    clk,
    rst_n,
    dsc_free_valid,
    dsc_free_desc,
    adm_alloc,
    adm_dsc_wr_valid,
    adm_dsc_wr_desc,
    adm_dsc_wr_data,
    qtb_dsc_link_valid,
    qtb_dsc_link_desc,
    qtb_dsc_link_next,
    qtb_dsc_link_len,
    qtb_dsc_fetch_valid,
    qtb_dsc_fetch_desc,
    dsc_qtb_fetch_valid,
    dsc_qtb_fetch_data,
    dsc_qtb_fetch_err,
    dsc_qtb_fetch_next,
    dsc_qtb_fetch_next_err,
    sch_dsc_refill_valid,
    sch_dsc_refill_chain,
    sch_dsc_refill_start,
    sch_dsc_refill_queue,
    sch_dsc_refill_desc,
    sch_dsc_refill_count,
    sch_dsc_refill_hold,
    dsc_sch_refill_sent,
    dsc_sch_refill_sent_chain,
    dsc_sch_refill_valid,
    dsc_sch_refill_queue,
    dsc_sch_refill_desc,
    dsc_sch_refill_next,
    dsc_sch_refill_len,
    deq_rel_valid,
    deq_rel_data,
    dsc_fatal,
    cfg_dsc_ecc_clear,
    dsc_ecc_status,
    dsc_init_done
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer LINK_W = DESC_W + LEN_W;
  localparam integer PREFETCH_DEPTH = 4;
  localparam integer PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam [COUNT_W-1:0] POOL_SIZE = NUM_DESCRIPTORS[COUNT_W-1:0];
  localparam [PREFETCH_CNT_W-1:0] PREFETCH_SLOTS = PREFETCH_DEPTH[PREFETCH_CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  output reg dsc_free_valid;
  output wire [DESC_W-1:0] dsc_free_desc;
  input wire adm_alloc;
  input wire adm_dsc_wr_valid;
  input wire [DESC_W-1:0] adm_dsc_wr_desc;
  input wire [DATA_W-1:0] adm_dsc_wr_data;

  input wire qtb_dsc_link_valid;
  input wire [DESC_W-1:0] qtb_dsc_link_desc;
  input wire [DESC_W-1:0] qtb_dsc_link_next;
  input wire [LEN_W-1:0] qtb_dsc_link_len;
  input wire qtb_dsc_fetch_valid;
  input wire [DESC_W-1:0] qtb_dsc_fetch_desc;
  output reg dsc_qtb_fetch_valid;
  output wire [DATA_W-1:0] dsc_qtb_fetch_data;
  output wire dsc_qtb_fetch_err;
  output wire [DESC_W-1:0] dsc_qtb_fetch_next;
  output wire dsc_qtb_fetch_next_err;

  input wire sch_dsc_refill_valid;
  input wire [HCACHE_CHAIN_W-1:0] sch_dsc_refill_chain;
  input wire sch_dsc_refill_start;
  input wire [QUEUE_W-1:0] sch_dsc_refill_queue;
  input wire [DESC_W-1:0] sch_dsc_refill_desc;
  input wire [HCACHE_PTR_W-1:0] sch_dsc_refill_count;
  input wire sch_dsc_refill_hold;
  output wire dsc_sch_refill_sent;
  output wire [HCACHE_CHAIN_W-1:0] dsc_sch_refill_sent_chain;
  output wire dsc_sch_refill_valid;
  output wire [QUEUE_W-1:0] dsc_sch_refill_queue;
  output wire [DESC_W-1:0] dsc_sch_refill_desc;
  output wire [DESC_W-1:0] dsc_sch_refill_next;
  output wire [LEN_W-1:0] dsc_sch_refill_len;

  input wire deq_rel_valid;
  input wire [FET_W-1:0] deq_rel_data;

  output wire dsc_fatal;
  input wire [ECC_DSC_TABLES-1:0] cfg_dsc_ecc_clear;
  output wire [ECC_DSC_TABLES*ECC_ST_W-1:0] dsc_ecc_status;
  output wire dsc_init_done;

  // The protected RAMs clear themselves after reset. Fresh descriptors come
  // from a counter, so the free list needs no sweep of its own.
  wire data_init_done;
  wire fetch_link_init_done;
  wire free_init_done;
  wire refill_link_init_done;

  assign dsc_init_done = data_init_done && fetch_link_init_done && free_init_done &&
                         refill_link_init_done;

  // ==========================================================================
  // Data RAM
  // ==========================================================================
  // The fetch latency is one cycle. Data and successor come straight from
  // the RAM output registers in the cycle after the request.
  // An uncorrectable data word is passed on as the data-error flag of the
  // fetched record. The scrubbers take every cycle without an owner read.
  wire [DATA_W-1:0] data_rd_data;
  wire              data_rd_corr;

  /* verilator lint_off PINCONNECTEMPTY */
  etm_ecc_ram #(
      .DEPTH   (NUM_DESCRIPTORS),
      .WIDTH   (DATA_W),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_data_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (qtb_dsc_fetch_valid),
      .rd_addr     (qtb_dsc_fetch_desc[DESC_IDX_W-1:0]),
      .rd_data     (data_rd_data),
      .wr_en       (adm_dsc_wr_valid),
      .wr_addr     (adm_dsc_wr_desc[DESC_IDX_W-1:0]),
      .wr_data     (adm_dsc_wr_data),
      .rd_corr     (data_rd_corr),
      .rd_uncorr   (dsc_qtb_fetch_err),
      .repair_data ({DATA_W{1'b0}}),
      .scrub_spare (1'b1),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (cfg_dsc_ecc_clear[ECC_TBL_DSC_DATA]),
      .err_status  (dsc_ecc_status[ECC_TBL_DSC_DATA*ECC_ST_W+:ECC_ST_W]),
      .init_done   (data_init_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dsc_qtb_fetch_data = data_rd_data;

  // ==========================================================================
  // Link write stage
  // ==========================================================================
  // The link request is registered at the port and written a cycle later.
  // It arrives late, behind the queue table's check of the fetched
  // successor, and the store's inputs carry hold buffers for the length of
  // its clock tree. A fetch of the staged descriptor takes the staged
  // successor, so a link is seen by every fetch from the cycle after its
  // request, as before.
  reg               link_valid_q;
  reg  [DESC_IDX_W-1:0] link_desc_q;
  reg  [    LINK_W-1:0] link_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= qtb_dsc_link_valid;
    end
  end

  always @(posedge clk) begin
    if (qtb_dsc_link_valid) begin
      link_desc_q <= qtb_dsc_link_desc[DESC_IDX_W-1:0];
      link_data_q <= {qtb_dsc_link_len, qtb_dsc_link_next};
    end
  end

  reg              fetch_forward_q;
  reg [DESC_W-1:0] fetch_forward_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_forward_q <= 1'b0;
    end else begin
      fetch_forward_q <= qtb_dsc_fetch_valid && link_valid_q &&
                         qtb_dsc_fetch_desc[DESC_IDX_W-1:0] == link_desc_q;
    end
  end

  always @(posedge clk) begin
    if (qtb_dsc_fetch_valid) begin
      fetch_forward_next_q <= link_data_q[DESC_W-1:0];
    end
  end

  // ==========================================================================
  // Link RAM, fetch copy
  // ==========================================================================
  // Both link copies take every link write, so the fetch and the refill each
  // have a read port of their own. The fetch never uses the successor
  // length, so its copy holds the successor only.
  // An uncorrectable successor is reported to the queue table, which alone
  // knows whether the successor is used. A forwarded read meets the staged
  // write in the RAM and reports no error.
  wire [DESC_W-1:0] fetch_link_rd_data;
  wire              fetch_link_rd_corr;

  /* verilator lint_off PINCONNECTEMPTY */
  etm_ecc_ram #(
      .DEPTH   (NUM_DESCRIPTORS),
      .WIDTH   (DESC_W),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_fetch_link_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (qtb_dsc_fetch_valid),
      .rd_addr     (qtb_dsc_fetch_desc[DESC_IDX_W-1:0]),
      .rd_data     (fetch_link_rd_data),
      .wr_en       (link_valid_q),
      .wr_addr     (link_desc_q),
      .wr_data     (link_data_q[DESC_W-1:0]),
      .rd_corr     (fetch_link_rd_corr),
      .rd_uncorr   (dsc_qtb_fetch_next_err),
      .repair_data ({DESC_W{1'b0}}),
      .scrub_spare (1'b1),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (cfg_dsc_ecc_clear[ECC_TBL_DSC_FLINK]),
      .err_status  (dsc_ecc_status[ECC_TBL_DSC_FLINK*ECC_ST_W+:ECC_ST_W]),
      .init_done   (fetch_link_init_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dsc_qtb_fetch_next = fetch_forward_q ? fetch_forward_next_q : fetch_link_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_qtb_fetch_valid <= 1'b0;
    end else begin
      dsc_qtb_fetch_valid <= qtb_dsc_fetch_valid;
    end
  end

  // ==========================================================================
  // Refill path
  // ==========================================================================
  // Refill chains and the refill copy of the link RAM
  wire refill_uncorr;

  etm_dsc_refill u_refill (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_valid(link_valid_q),
      .link_desc (link_desc_q),
      .link_data (link_data_q),
      .req_valid (sch_dsc_refill_valid),
      .req_chain (sch_dsc_refill_chain),
      .req_start (sch_dsc_refill_start),
      .req_queue (sch_dsc_refill_queue),
      .req_desc  (sch_dsc_refill_desc),
      .req_count (sch_dsc_refill_count),
      .hold      (sch_dsc_refill_hold),
      .sent_valid(dsc_sch_refill_sent),
      .sent_chain(dsc_sch_refill_sent_chain),
      .ans_valid (dsc_sch_refill_valid),
      .ans_queue (dsc_sch_refill_queue),
      .ans_desc  (dsc_sch_refill_desc),
      .ans_next  (dsc_sch_refill_next),
      .ans_len   (dsc_sch_refill_len),
      .ans_uncorr(refill_uncorr),
      .err_clear (cfg_dsc_ecc_clear[ECC_TBL_DSC_RLINK]),
      .err_status(dsc_ecc_status[ECC_TBL_DSC_RLINK*ECC_ST_W+:ECC_ST_W]),
      .init_done (refill_link_init_done)
  );

  // ==========================================================================
  // Free list RAM
  // ==========================================================================
  // Released descriptors are queued in a FIFO RAM as deep as the pool, so a
  // push never waits. A read is issued while the prefetch FIFO has room for
  // it, one cycle before its data is pushed there.
  wire [DESC_W-1:0] rel_desc = deq_rel_data[FET_DESC_LSB+:DESC_W];

  reg [DESC_IDX_W-1:0] free_wr_ptr_q;
  reg [DESC_IDX_W-1:0] free_rd_ptr_q;
  reg [COUNT_W-1:0] free_count_q;
  reg free_read_q;

  wire prefetch_empty;
  wire prefetch_full;
  wire [DESC_W-1:0] prefetch_head;
  wire [PREFETCH_CNT_W-1:0] prefetch_count;
  wire prefetch_pop;

  wire free_push = deq_rel_valid;
  wire [PREFETCH_CNT_W-1:0] prefetch_claimed = prefetch_count +
                                                {{(PREFETCH_CNT_W - 1) {1'b0}}, free_read_q};
  wire free_read = (free_count_q != {COUNT_W{1'b0}}) && (prefetch_claimed < PREFETCH_SLOTS);
  wire free_full = (free_count_q == POOL_SIZE);
  wire [DESC_W-1:0] free_rd_data;
  wire free_rd_corr;
  wire free_rd_uncorr;

  /* verilator lint_off PINCONNECTEMPTY */
  etm_ecc_ram #(
      .DEPTH   (NUM_DESCRIPTORS),
      .WIDTH   (DESC_W),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_free_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (free_read),
      .rd_addr     (free_rd_ptr_q),
      .rd_data     (free_rd_data),
      .wr_en       (free_push),
      .wr_addr     (free_wr_ptr_q),
      .wr_data     (rel_desc),
      .rd_corr     (free_rd_corr),
      .rd_uncorr   (free_rd_uncorr),
      .repair_data ({DESC_W{1'b0}}),
      .scrub_spare (1'b1),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (cfg_dsc_ecc_clear[ECC_TBL_DSC_FREE]),
      .err_status  (dsc_ecc_status[ECC_TBL_DSC_FREE*ECC_ST_W+:ECC_ST_W]),
      .init_done   (free_init_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A free-list entry that cannot be corrected is a lost descriptor number.
  // It stops the block and is kept out of the prefetch FIFO. A lost refill
  // successor stops the block as well.
  assign dsc_fatal = free_rd_uncorr || refill_uncorr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wr_ptr_q <= {DESC_IDX_W{1'b0}};
      free_rd_ptr_q <= {DESC_IDX_W{1'b0}};
      free_count_q  <= {COUNT_W{1'b0}};
      free_read_q   <= 1'b0;
    end else begin
      free_read_q <= free_read;
      free_count_q <= free_count_q + {{(COUNT_W - 1) {1'b0}}, free_push} -
                      {{(COUNT_W - 1) {1'b0}}, free_read};
      if (free_push) begin
        free_wr_ptr_q <= free_wr_ptr_q + 1'b1;
      end
      if (free_read) begin
        free_rd_ptr_q <= free_rd_ptr_q + 1'b1;
      end
    end
  end

  etm_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(DESC_W)
  ) u_prefetch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (free_read_q && !free_rd_uncorr),
      .push_data(free_rd_data),
      .pop      (prefetch_pop),
      .pop_data (prefetch_head),
      .empty    (prefetch_empty),
      .full     (prefetch_full),
      .count    (prefetch_count)
  );

  // ==========================================================================
  // Free descriptor output
  // ==========================================================================
  // Released descriptors go out first, then fresh numbers. The output holds
  // until admission pops it, because admission decides on it one cycle
  // before the pop.
  reg  [COUNT_W-1:0] fresh_q;
  reg  [ DESC_W-1:0] free_desc_q;

  wire               free_load = !dsc_free_valid || adm_alloc;
  wire               fresh_left = (fresh_q != POOL_SIZE);
  wire               take_fresh = free_load && prefetch_empty && fresh_left;

  assign prefetch_pop = free_load && !prefetch_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_free_valid <= 1'b0;
      free_desc_q    <= {DESC_W{1'b0}};
      fresh_q        <= {COUNT_W{1'b0}};
    end else if (free_load) begin
      dsc_free_valid <= prefetch_pop || take_fresh;
      if (prefetch_pop) begin
        free_desc_q <= prefetch_head;
      end else if (take_fresh) begin
        free_desc_q <= fresh_q[DESC_W-1:0];
        fresh_q     <= fresh_q + 1'b1;
      end
    end
  end

  assign dsc_free_desc = free_desc_q;

  // Status bits for the bound checker and record fields of other units
  wire unused_dsc = &{
    1'b0,
    prefetch_full,
    free_full,
    deq_rel_data,
    data_rd_corr,
    fetch_link_rd_corr,
    free_rd_corr,
    adm_dsc_wr_desc,
    qtb_dsc_link_desc,
    qtb_dsc_fetch_desc
  };

endmodule
