// ============================================================================
// etm_qtb.v : queue head, tail and depth table
// ============================================================================

module etm_qtb (
    clk,
    rst_n,
    adm_qtb_valid,
    adm_qtb_queue,
    adm_qtb_desc,
    adm_qtb_len,
    qtb_dsc_link_valid,
    qtb_dsc_link_desc,
    qtb_dsc_link_next,
    qtb_dsc_link_len,
    qtb_sch_len_valid,
    qtb_sch_len_queue,
    qtb_sch_len_desc,
    qtb_sch_len_len,
    sch_dec_valid,
    sch_dec_data,
    qtb_dsc_fetch_valid,
    qtb_dsc_fetch_desc,
    dsc_qtb_fetch_valid,
    dsc_qtb_fetch_data,
    dsc_qtb_fetch_err,
    dsc_qtb_fetch_next,
    dsc_qtb_fetch_next_err,
    qtb_deq_valid,
    qtb_deq_data,
    qtb_adm_hold,
    qtb_fatal,
    cfg_qtb_ecc_clear,
    qtb_ecc_status,
    qtb_init_done
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer ENQ_REC_W = QUEUE_W + DESC_W + LEN_W;
  localparam integer IN_DEPTH = 2;
  localparam integer IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam integer DEPTH_ST_LSB = (ECC_TBL_QTB_DEPTH - ECC_TBL_QTB_DEPTH) * ECC_ST_W;
  localparam integer HEAD_ST_LSB = (ECC_TBL_QTB_HEAD - ECC_TBL_QTB_DEPTH) * ECC_ST_W;
  localparam integer TAIL_ST_LSB = (ECC_TBL_QTB_TAIL - ECC_TBL_QTB_DEPTH) * ECC_ST_W;

  // Enqueue gap request after this many cycles without a spare depth read
  localparam integer DEPTH_HOLD_AFTER = 65530;
  localparam integer DEPTH_BUSY_W = $clog2(DEPTH_HOLD_AFTER);
  localparam integer DEPTH_BUSY_LAST_INDEX = DEPTH_HOLD_AFTER - 1;
  localparam [DEPTH_BUSY_W-1:0] DEPTH_BUSY_LAST = DEPTH_BUSY_LAST_INDEX[DEPTH_BUSY_W-1:0];

  // Enqueues read in phase 0 and dequeues in phase 1
  localparam PHASE_ENQ = 1'b0;
  localparam PHASE_DEQ = 1'b1;

  input wire clk;
  input wire rst_n;

  input wire adm_qtb_valid;
  input wire [QUEUE_W-1:0] adm_qtb_queue;
  input wire [DESC_W-1:0] adm_qtb_desc;
  input wire [LEN_W-1:0] adm_qtb_len;

  output wire qtb_dsc_link_valid;
  output wire [DESC_W-1:0] qtb_dsc_link_desc;
  output wire [DESC_W-1:0] qtb_dsc_link_next;
  output wire [LEN_W-1:0] qtb_dsc_link_len;

  output reg qtb_sch_len_valid;
  output reg [QUEUE_W-1:0] qtb_sch_len_queue;
  output reg [DESC_W-1:0] qtb_sch_len_desc;
  output reg [LEN_W-1:0] qtb_sch_len_len;

  input wire sch_dec_valid;
  input wire [DEC_W-1:0] sch_dec_data;

  output reg qtb_dsc_fetch_valid;
  output reg [DESC_W-1:0] qtb_dsc_fetch_desc;
  input wire dsc_qtb_fetch_valid;
  input wire [DATA_W-1:0] dsc_qtb_fetch_data;
  input wire dsc_qtb_fetch_err;
  input wire [DESC_W-1:0] dsc_qtb_fetch_next;
  input wire dsc_qtb_fetch_next_err;

  output wire qtb_deq_valid;
  output wire [FET_W-1:0] qtb_deq_data;

  output reg qtb_adm_hold;
  output wire qtb_fatal;
  input wire [ECC_QTB_TABLES-1:0] cfg_qtb_ecc_clear;
  output wire [ECC_QTB_TABLES*ECC_ST_W-1:0] qtb_ecc_status;
  output wire qtb_init_done;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  // The protected RAMs clear themselves after reset, which sets every depth
  // to zero.
  reg phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_ENQ;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // A pointer error stops the table until reset. Requests still drain from
  // the input FIFOs but read and write nothing, and operations in flight
  // fetch, link and notify nothing from the cycle of the error on.
  reg  stop_q;
  wire stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else if (qtb_fatal) begin
      stop_q <= 1'b1;
    end
  end

  assign stop = stop_q || qtb_fatal;

  // ==========================================================================
  // Operation inputs
  // ==========================================================================
  // A request that arrives outside its phase waits one cycle in a FIFO.
  wire                 enq_slot = (phase_q == PHASE_ENQ);
  wire                 deq_slot = (phase_q == PHASE_DEQ);

  wire                 enq_fifo_empty;
  wire                 enq_fifo_full;
  wire [ENQ_REC_W-1:0] enq_fifo_head;
  wire [ IN_CNT_W-1:0] enq_fifo_count;
  wire                 enq_bypass = enq_slot && enq_fifo_empty && adm_qtb_valid;
  wire                 enq_fifo_pop = enq_slot && !enq_fifo_empty;

  etm_fifo #(
      .DEPTH(IN_DEPTH),
      .WIDTH(ENQ_REC_W)
  ) u_enq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (adm_qtb_valid && !enq_bypass && !stop_q),
      .push_data({adm_qtb_queue, adm_qtb_desc, adm_qtb_len}),
      .pop      (enq_fifo_pop),
      .pop_data (enq_fifo_head),
      .empty    (enq_fifo_empty),
      .full     (enq_fifo_full),
      .count    (enq_fifo_count)
  );

  wire                deq_fifo_empty;
  wire                deq_fifo_full;
  wire [   DEC_W-1:0] deq_fifo_head;
  wire [IN_CNT_W-1:0] deq_fifo_count;
  wire                deq_bypass = deq_slot && deq_fifo_empty && sch_dec_valid;
  wire                deq_fifo_pop = deq_slot && !deq_fifo_empty;

  etm_fifo #(
      .DEPTH(IN_DEPTH),
      .WIDTH(DEC_W)
  ) u_deq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sch_dec_valid && !deq_bypass && !stop_q),
      .push_data(sch_dec_data),
      .pop      (deq_fifo_pop),
      .pop_data (deq_fifo_head),
      .empty    (deq_fifo_empty),
      .full     (deq_fifo_full),
      .count    (deq_fifo_count)
  );

  wire [ENQ_REC_W-1:0]   enq_rec = enq_fifo_pop ? enq_fifo_head :
                                   {adm_qtb_queue, adm_qtb_desc, adm_qtb_len};
  wire enq_op = (enq_fifo_pop || enq_bypass) && !stop_q;
  wire [QUEUE_W-1:0] enq_queue = enq_rec[DESC_W+LEN_W+:QUEUE_W];

  wire [DEC_W-1:0] deq_rec = deq_fifo_pop ? deq_fifo_head : sch_dec_data;
  wire deq_op = (deq_fifo_pop || deq_bypass) && !stop_q;
  wire [QUEUE_W-1:0] deq_queue = deq_rec[DEC_QUEUE_LSB+:QUEUE_W];

  // ==========================================================================
  // Tables
  // ==========================================================================
  // Each RAM sees at most one read and one write per cycle. The depth RAM is
  // read by enqueues in phase 0 and by dequeues in phase 1, and each writes
  // it in the other phase. The head RAM is read in phase 1 and written by
  // enqueues in phase 1 and by the dequeue successor in phase 0.
  wire [COUNT_W-1:0] depth_rd_data;
  wire [DESC_W-1:0] head_rd_data;
  wire [DESC_W-1:0] tail_rd_data;

  wire depth_wr_en;
  wire [QUEUE_IDX_W-1:0] depth_wr_addr;
  wire [COUNT_W-1:0] depth_wr_data;
  wire head_wr_en;
  wire [QUEUE_IDX_W-1:0] head_wr_addr;
  wire [DESC_W-1:0] head_wr_data;
  wire tail_wr_en;
  wire [QUEUE_IDX_W-1:0] tail_wr_addr;
  wire [DESC_W-1:0] tail_wr_data;

  wire depth_rd_corr;
  wire depth_rd_uncorr;
  wire head_rd_corr;
  wire head_rd_uncorr;
  wire tail_rd_corr;
  wire tail_rd_uncorr;
  wire depth_init_done;
  wire head_init_done;
  wire tail_init_done;

  assign qtb_init_done = depth_init_done && head_init_done && tail_init_done;

  // The depth RAM is read in both phases, so its scrubber runs only in
  // slots without an enqueue or a dequeue in that phase.
  /* verilator lint_off PINCONNECTEMPTY */
  etm_ecc_ram #(
      .DEPTH   (NUM_QUEUES),
      .WIDTH   (COUNT_W),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_depth_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (enq_op || deq_op),
      .rd_addr     (enq_op ? enq_queue[QUEUE_IDX_W-1:0] : deq_queue[QUEUE_IDX_W-1:0]),
      .rd_data     (depth_rd_data),
      .wr_en       (depth_wr_en),
      .wr_addr     (depth_wr_addr),
      .wr_data     (depth_wr_data),
      .rd_corr     (depth_rd_corr),
      .rd_uncorr   (depth_rd_uncorr),
      .repair_data ({COUNT_W{1'b0}}),
      .scrub_spare (1'b1),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (cfg_qtb_ecc_clear[ECC_TBL_QTB_DEPTH-ECC_TBL_QTB_DEPTH]),
      .err_status  (qtb_ecc_status[DEPTH_ST_LSB+:ECC_ST_W]),
      .init_done   (depth_init_done)
  );

  etm_ecc_ram #(
      .DEPTH   (NUM_QUEUES),
      .WIDTH   (DESC_W),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_head_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (deq_op),
      .rd_addr     (deq_queue[QUEUE_IDX_W-1:0]),
      .rd_data     (head_rd_data),
      .wr_en       (head_wr_en),
      .wr_addr     (head_wr_addr),
      .wr_data     (head_wr_data),
      .rd_corr     (head_rd_corr),
      .rd_uncorr   (head_rd_uncorr),
      .repair_data ({DESC_W{1'b0}}),
      .scrub_spare (1'b1),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (cfg_qtb_ecc_clear[ECC_TBL_QTB_HEAD-ECC_TBL_QTB_DEPTH]),
      .err_status  (qtb_ecc_status[HEAD_ST_LSB+:ECC_ST_W]),
      .init_done   (head_init_done)
  );

  etm_ecc_ram #(
      .DEPTH   (NUM_QUEUES),
      .WIDTH   (DESC_W),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_tail_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (enq_op),
      .rd_addr     (enq_queue[QUEUE_IDX_W-1:0]),
      .rd_data     (tail_rd_data),
      .wr_en       (tail_wr_en),
      .wr_addr     (tail_wr_addr),
      .wr_data     (tail_wr_data),
      .rd_corr     (tail_rd_corr),
      .rd_uncorr   (tail_rd_uncorr),
      .repair_data ({DESC_W{1'b0}}),
      .scrub_spare (1'b1),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (cfg_qtb_ecc_clear[ECC_TBL_QTB_TAIL-ECC_TBL_QTB_DEPTH]),
      .err_status  (qtb_ecc_status[TAIL_ST_LSB+:ECC_ST_W]),
      .init_done   (tail_init_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Depth scrub slot
  // ==========================================================================
  // An enqueue and a dequeue in every slot leave the depth RAM no spare read
  // or write. After 65,530 busy cycles admission is asked for one enqueue
  // gap of four cycles, which leaves a phase 0 read free at most six cycles
  // later, so the scrubber reads at least once in 65,536 cycles and its
  // write-back finds the following cycle free. The gap is kept this rare
  // because each one costs an enqueue handshake while every slot is full.
  reg  [DEPTH_BUSY_W-1:0] depth_busy_q;
  wire                    depth_read = enq_op || deq_op;
  wire                    depth_busy_last = (depth_busy_q == DEPTH_BUSY_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_busy_q <= {DEPTH_BUSY_W{1'b0}};
      qtb_adm_hold <= 1'b0;
    end else begin
      if (!depth_read || depth_busy_last) begin
        depth_busy_q <= {DEPTH_BUSY_W{1'b0}};
      end else begin
        depth_busy_q <= depth_busy_q + 1'b1;
      end
      qtb_adm_hold <= depth_read && depth_busy_last;
    end
  end

  // Depth written in the previous cycle, forwarded past the RAM's old data
  reg                   depth_fwd_valid_q;
  reg [QUEUE_IDX_W-1:0] depth_fwd_addr_q;
  reg [    COUNT_W-1:0] depth_fwd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_fwd_valid_q <= 1'b0;
    end else begin
      depth_fwd_valid_q <= depth_wr_en;
    end
  end

  always @(posedge clk) begin
    depth_fwd_addr_q <= depth_wr_addr;
    depth_fwd_data_q <= depth_wr_data;
  end

  // ==========================================================================
  // Enqueue
  // ==========================================================================
  reg               e_valid_q;
  reg [QUEUE_W-1:0] e_queue_q;
  reg [ DESC_W-1:0] e_desc_q;
  reg [  LEN_W-1:0] e_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= enq_op;
    end
  end

  always @(posedge clk) begin
    {e_queue_q, e_desc_q, e_len_q} <= enq_rec;
  end

  wire [QUEUE_IDX_W-1:0] e_index = e_queue_q[QUEUE_IDX_W-1:0];
  wire [COUNT_W-1:0]     e_depth = (depth_fwd_valid_q && depth_fwd_addr_q == e_index) ?
                                   depth_fwd_data_q : depth_rd_data;
  wire e_empty = (e_depth == {COUNT_W{1'b0}});

  assign qtb_dsc_link_valid = e_valid_q && !e_empty && !stop;
  assign qtb_dsc_link_desc  = tail_rd_data;
  assign qtb_dsc_link_next  = e_desc_q;
  assign qtb_dsc_link_len   = e_len_q;

  assign tail_wr_en         = e_valid_q;
  assign tail_wr_addr       = e_index;
  assign tail_wr_data       = e_desc_q;

  // Length notice, one cycle after the link write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qtb_sch_len_valid <= 1'b0;
    end else begin
      qtb_sch_len_valid <= e_valid_q && !stop;
    end
  end

  always @(posedge clk) begin
    qtb_sch_len_queue <= e_queue_q;
    qtb_sch_len_desc  <= e_desc_q;
    qtb_sch_len_len   <= e_len_q;
  end

  // ==========================================================================
  // Dequeue
  // ==========================================================================
  reg             x_valid_q;
  reg [DEC_W-1:0] x_dec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
    end else begin
      x_valid_q <= deq_op;
    end
  end

  always @(posedge clk) begin
    x_dec_q <= deq_rec;
  end

  // Fetch and successor return stage
  reg g_valid_q;
  reg g_more_q;
  reg [QUEUE_IDX_W-1:0] g_index_q;
  reg [DESC_W-1:0] g_desc_q;
  reg [DEC_W-1:0] g_dec_q;

  wire [QUEUE_W-1:0] x_queue = x_dec_q[DEC_QUEUE_LSB+:QUEUE_W];
  wire [QUEUE_IDX_W-1:0] x_index = x_queue[QUEUE_IDX_W-1:0];
  wire [COUNT_W-1:0]     x_depth = (depth_fwd_valid_q && depth_fwd_addr_q == x_index) ?
                                   depth_fwd_data_q : depth_rd_data;

  // The successor of the previous dequeue of this queue arrives in this very
  // cycle, so it is taken from the store output ahead of the RAM. A head
  // written by an enqueue needs no forward, because its notice leaves after
  // the write and no dequeue can name that descriptor earlier.
  wire succ_hit = g_valid_q && g_more_q && (g_index_q == x_index);
  wire [DESC_W-1:0] x_head = succ_hit ? dsc_qtb_fetch_next : head_rd_data;
  wire x_more = (x_depth > {{(COUNT_W - 1) {1'b0}}, 1'b1});

  reg f_valid_q;
  reg f_more_q;
  reg [QUEUE_IDX_W-1:0] f_index_q;
  reg [DEC_W-1:0] f_dec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid_q           <= 1'b0;
      qtb_dsc_fetch_valid <= 1'b0;
      g_valid_q           <= 1'b0;
    end else begin
      f_valid_q           <= x_valid_q && !stop;
      qtb_dsc_fetch_valid <= x_valid_q && !stop;
      g_valid_q           <= f_valid_q;
    end
  end

  always @(posedge clk) begin
    qtb_dsc_fetch_desc <= x_head;
    f_more_q           <= x_more;
    f_index_q          <= x_index;
    f_dec_q            <= x_dec_q;
    g_more_q           <= f_more_q;
    g_index_q          <= f_index_q;
    g_desc_q           <= qtb_dsc_fetch_desc;
    g_dec_q            <= f_dec_q;
  end

  // ==========================================================================
  // Write ports
  // ==========================================================================
  assign depth_wr_en   = e_valid_q || x_valid_q;
  assign depth_wr_addr = e_valid_q ? e_index : x_index;
  assign depth_wr_data = e_valid_q ? e_depth + 1'b1 : x_depth - 1'b1;

  wire head_from_enq = e_valid_q && e_empty;
  wire head_from_deq = g_valid_q && g_more_q && !stop;

  assign head_wr_en = head_from_enq || head_from_deq;
  assign head_wr_addr = head_from_enq ? e_index : g_index_q;
  assign head_wr_data = head_from_enq ? e_desc_q : dsc_qtb_fetch_next;

  // ==========================================================================
  // Pointer errors
  // ==========================================================================
  // A depth, head, tail or successor that cannot be corrected stops the
  // block. A bad tail is not linked and a bad successor is not written as
  // the head. A value replaced by forwarding is not used, so its error is
  // not counted as fatal.
  wire depth_fatal = depth_rd_uncorr;
  wire head_fatal = x_valid_q && !succ_hit && head_rd_uncorr;
  wire tail_fatal = e_valid_q && !e_empty && tail_rd_uncorr;
  wire link_fatal = g_valid_q && g_more_q && dsc_qtb_fetch_next_err;

  assign qtb_fatal = depth_fatal || head_fatal || tail_fatal || link_fatal;

  // ==========================================================================
  // Fetched record
  // ==========================================================================
  assign qtb_deq_valid = g_valid_q;
  assign qtb_deq_data = {
    dsc_qtb_fetch_err,
    dsc_qtb_fetch_data[HANDLE_W+LEN_W+:COLOR_W],
    dsc_qtb_fetch_data[HANDLE_W-1:0],
    g_desc_q,
    g_dec_q
  };

  // Status bits for the bound checker and record fields of other units
  wire unused_qtb = &{
    1'b0,
    dsc_qtb_fetch_valid,
    dsc_qtb_fetch_data,
    enq_fifo_full,
    enq_fifo_count,
    deq_fifo_full,
    deq_fifo_count,
    enq_queue,
    deq_queue,
    x_queue,
    depth_rd_corr,
    head_rd_corr,
    tail_rd_corr
  };

endmodule
