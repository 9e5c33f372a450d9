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
    sch_dsc_refill_valid,
    sch_dsc_refill_queue,
    sch_dsc_refill_desc,
    sch_dsc_refill_chain,
    dsc_sch_refill_valid,
    dsc_sch_refill_queue,
    dsc_sch_refill_next,
    dsc_sch_refill_len,
    deq_rel_valid,
    deq_rel_data,
    dsc_init_done
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer LINK_W = DESC_W + LEN_W;
  localparam integer RECYCLE_DEPTH = 16;
  localparam integer SPILL_DEPTH = 2;
  localparam integer PREFETCH_DEPTH = 4;
  localparam integer REFILL_DEPTH = 2;
  localparam integer REFILL_W = 1 + QUEUE_W + DESC_W;
  localparam integer RECYCLE_CNT_W = $clog2(RECYCLE_DEPTH + 1);
  localparam integer SPILL_CNT_W = $clog2(SPILL_DEPTH + 1);
  localparam integer PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam integer REFILL_CNT_W = $clog2(REFILL_DEPTH + 1);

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

  input wire sch_dsc_refill_valid;
  input wire [QUEUE_W-1:0] sch_dsc_refill_queue;
  input wire [DESC_W-1:0] sch_dsc_refill_desc;
  input wire sch_dsc_refill_chain;
  output reg dsc_sch_refill_valid;
  output reg [QUEUE_W-1:0] dsc_sch_refill_queue;
  output wire [DESC_W-1:0] dsc_sch_refill_next;
  output wire [LEN_W-1:0] dsc_sch_refill_len;

  input wire deq_rel_valid;
  input wire [FET_W-1:0] deq_rel_data;

  output reg dsc_init_done;

  // Nothing to sweep, because fresh descriptors come from a counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_init_done <= 1'b0;
    end else begin
      dsc_init_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Data RAM
  // ==========================================================================
  // The fetch latency is one cycle. Data and successor come straight from
  // the RAM output registers in the cycle after the request.
  wire [DATA_W-1:0] data_rd_data;

  etm_ram #(
      .DEPTH(NUM_DESCRIPTORS),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk    (clk),
      .rd_en  (qtb_dsc_fetch_valid),
      .rd_addr(qtb_dsc_fetch_desc[DESC_IDX_W-1:0]),
      .rd_data(data_rd_data),
      .wr_en  (adm_dsc_wr_valid),
      .wr_addr(adm_dsc_wr_desc[DESC_IDX_W-1:0]),
      .wr_data(adm_dsc_wr_data)
  );

  assign dsc_qtb_fetch_data = data_rd_data;
  assign dsc_qtb_fetch_err  = 1'b0;

  // ==========================================================================
  // Release into the recycle FIFO, overflow to the linked list
  // ==========================================================================
  wire [       DESC_W-1:0] rel_desc = deq_rel_data[FET_DESC_LSB+:DESC_W];

  wire                     recycle_empty;
  wire                     recycle_full;
  wire [       DESC_W-1:0] recycle_head;
  wire [RECYCLE_CNT_W-1:0] recycle_count;
  wire                     recycle_pop;
  wire                     recycle_push = deq_rel_valid && !recycle_full;

  etm_fifo #(
      .DEPTH(RECYCLE_DEPTH),
      .WIDTH(DESC_W)
  ) u_recycle_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (recycle_push),
      .push_data(rel_desc),
      .pop      (recycle_pop),
      .pop_data (recycle_head),
      .empty    (recycle_empty),
      .full     (recycle_full),
      .count    (recycle_count)
  );

  wire                   spill_empty;
  wire                   spill_full;
  wire [     DESC_W-1:0] spill_head;
  wire [SPILL_CNT_W-1:0] spill_count;
  wire                   spill_pop;

  etm_fifo #(
      .DEPTH(SPILL_DEPTH),
      .WIDTH(DESC_W)
  ) u_spill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (deq_rel_valid && recycle_full),
      .push_data(rel_desc),
      .pop      (spill_pop),
      .pop_data (spill_head),
      .empty    (spill_empty),
      .full     (spill_full),
      .count    (spill_count)
  );

  // ==========================================================================
  // Refill requests
  // ==========================================================================
  wire                    refill_empty;
  wire                    refill_full;
  wire [    REFILL_W-1:0] refill_head;
  wire [REFILL_CNT_W-1:0] refill_count;
  wire                    refill_issue = !refill_empty && !qtb_dsc_fetch_valid;

  etm_fifo #(
      .DEPTH(REFILL_DEPTH),
      .WIDTH(REFILL_W)
  ) u_refill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sch_dsc_refill_valid),
      .push_data({sch_dsc_refill_chain, sch_dsc_refill_queue, sch_dsc_refill_desc}),
      .pop      (refill_issue),
      .pop_data (refill_head),
      .empty    (refill_empty),
      .full     (refill_full),
      .count    (refill_count)
  );

  // ==========================================================================
  // Link RAM ports
  // ==========================================================================
  // A fetch always gets the read port, because its latency is fixed. A
  // refill takes the next free cycle and the free list only an idle one.
  // Queue links win the write port over free list pushes, because their
  // length notice is already on its way to the scheduler.
  reg [DESC_W-1:0] list_head_q;
  reg [DESC_W-1:0] list_tail_q;
  reg [COUNT_W-1:0] list_count_q;
  reg list_pending_q;

  wire prefetch_full;
  wire [DESC_W-1:0] link_next;

  // While the successor of the last pop is on the RAM output it is the head,
  // so pops can follow on consecutive cycles.
  wire [DESC_W-1:0] list_front = list_pending_q ? link_next : list_head_q;
  wire              list_pop   = (list_count_q != {COUNT_W{1'b0}}) &&
                                 !qtb_dsc_fetch_valid && refill_empty && !prefetch_full;
  wire list_push = !spill_empty && !qtb_dsc_link_valid;
  wire [COUNT_W-1:0] list_left = list_count_q - {{(COUNT_W - 1) {1'b0}}, list_pop};
  wire list_write = list_push && (list_left != {COUNT_W{1'b0}});

  assign spill_pop = list_push;

  // A chained refill reads the successor returned by the previous refill,
  // taken from the RAM output in its answer cycle and from a copy later, so
  // one deep queue can be refilled on every slot.
  reg  [DESC_IDX_W-1:0] chain_next_q;
  wire              refill_chain = refill_head[REFILL_W-1];
  wire [DESC_IDX_W-1:0] refill_addr = !refill_chain        ? refill_head[DESC_IDX_W-1:0] :
                                      dsc_sch_refill_valid ? link_next[DESC_IDX_W-1:0] :
                                                             chain_next_q;

  wire [DESC_IDX_W-1:0] link_rd_addr = qtb_dsc_fetch_valid ? qtb_dsc_fetch_desc[DESC_IDX_W-1:0] :
                                       refill_issue ? refill_addr :
                                       list_front[DESC_IDX_W-1:0];
  wire [LINK_W-1:0] link_rd_data;
  wire [DESC_IDX_W-1:0] link_wr_addr = qtb_dsc_link_valid ? qtb_dsc_link_desc[DESC_IDX_W-1:0] :
                                                            list_tail_q[DESC_IDX_W-1:0];
  wire [LINK_W-1:0]     link_wr_data = qtb_dsc_link_valid ?
                                       {qtb_dsc_link_len, qtb_dsc_link_next} :
                                       {{LEN_W{1'b0}}, spill_head};

  etm_ram #(
      .DEPTH(NUM_DESCRIPTORS),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (qtb_dsc_fetch_valid || refill_issue || list_pop),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data),
      .wr_en  (qtb_dsc_link_valid || list_write),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data)
  );

  assign link_next = link_rd_data[DESC_W-1:0];
  wire [ LEN_W-1:0] link_len = link_rd_data[DESC_W+:LEN_W];

  always @(posedge clk) begin
    if (dsc_sch_refill_valid) begin
      chain_next_q <= link_next[DESC_IDX_W-1:0];
    end
  end

  // Fetch and refill returns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_qtb_fetch_valid  <= 1'b0;
      dsc_sch_refill_valid <= 1'b0;
    end else begin
      dsc_qtb_fetch_valid  <= qtb_dsc_fetch_valid;
      dsc_sch_refill_valid <= refill_issue;
    end
  end

  always @(posedge clk) begin
    if (refill_issue) begin
      dsc_sch_refill_queue <= refill_head[DESC_W+:QUEUE_W];
    end
  end

  assign dsc_qtb_fetch_next  = link_next;
  assign dsc_sch_refill_next = link_next;
  assign dsc_sch_refill_len  = link_len;

  // ==========================================================================
  // Linked free list
  // ==========================================================================
  // A pop reads the successor of the head, which becomes the head one cycle
  // later. A push onto a list that the same cycle empties writes no link.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_head_q    <= {DESC_W{1'b0}};
      list_tail_q    <= {DESC_W{1'b0}};
      list_count_q   <= {COUNT_W{1'b0}};
      list_pending_q <= 1'b0;
    end else begin
      list_count_q   <= list_left + {{(COUNT_W - 1) {1'b0}}, list_push};
      list_pending_q <= list_pop && (list_count_q != {{(COUNT_W - 1) {1'b0}}, 1'b1});

      if (list_push && !list_write) begin
        list_head_q <= spill_head;
      end else if (list_pending_q) begin
        list_head_q <= link_next;
      end

      if (list_push) begin
        list_tail_q <= spill_head;
      end
    end
  end

  wire                      prefetch_empty;
  wire [        DESC_W-1:0] prefetch_head;
  wire [PREFETCH_CNT_W-1:0] prefetch_count;
  wire                      prefetch_pop;

  etm_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(DESC_W)
  ) u_prefetch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (list_pop),
      .push_data(list_front),
      .pop      (prefetch_pop),
      .pop_data (prefetch_head),
      .empty    (prefetch_empty),
      .full     (prefetch_full),
      .count    (prefetch_count)
  );

  // ==========================================================================
  // Free descriptor output
  // ==========================================================================
  // Recycled descriptors go out first, then the list, then fresh numbers.
  // The output holds until admission pops it, because admission decides on
  // it one cycle before the pop.
  reg  [COUNT_W-1:0] fresh_q;
  reg  [ DESC_W-1:0] free_desc_q;

  wire               free_load = !dsc_free_valid || adm_alloc;
  wire               fresh_left = (fresh_q != NUM_DESCRIPTORS[COUNT_W-1:0]);
  wire               take_fresh = free_load && recycle_empty && prefetch_empty && fresh_left;

  assign recycle_pop  = free_load && !recycle_empty;
  assign prefetch_pop = free_load && recycle_empty && !prefetch_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_free_valid <= 1'b0;
      free_desc_q    <= {DESC_W{1'b0}};
      fresh_q        <= {COUNT_W{1'b0}};
    end else if (free_load) begin
      dsc_free_valid <= recycle_pop || prefetch_pop || take_fresh;
      if (recycle_pop) begin
        free_desc_q <= recycle_head;
      end else if (prefetch_pop) begin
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
    recycle_count,
    spill_full,
    spill_count,
    refill_full,
    refill_count,
    refill_head,
    prefetch_count,
    list_tail_q,
    deq_rel_data,
    adm_dsc_wr_desc,
    qtb_dsc_link_desc,
    qtb_dsc_fetch_desc
  };

endmodule
