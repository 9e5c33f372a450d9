// ============================================================================
// etm_sch_cache.v : head-length cache, cache-tail and refill chains
// ============================================================================

module etm_sch_cache (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   phase,

    // Table initialization
    input  wire                                   init_active,
    // Subscriber buses are 14 bits wide and smaller builds use the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            init_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Length notices
    input  wire                                   len_valid,
    input  wire [15:0]                            len_queue,
    input  wire [15:0]                            len_desc,
    input  wire [13:0]                            len_len,

    // Refill requests, sent notices and answers
    output reg                                    refill_valid,
    output reg  [2:0]                             refill_chain,
    output reg                                    refill_start,
    output reg  [15:0]                            refill_queue,
    output reg  [15:0]                            refill_desc,
    output reg  [3:0]                             refill_count,
    output wire                                   refill_hold,
    input  wire                                   sent_valid,
    input  wire [2:0]                             sent_chain,
    input  wire                                   fill_valid,
    input  wire [15:0]                            fill_queue,
    input  wire [15:0]                            fill_next,
    input  wire [13:0]                            fill_len,

    // Decisions stop while few chains are free
    output reg                                    chain_full,

    // Pick side: append state and lengths of every class (phase 0 read)
    input  wire                                   pick_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            pick_rd_sub,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [8*37-1:0]                        pick_append,
    output wire [8*8*14-1:0]                      pick_len,
    output reg  [7:0]                             pick_reading,

    // Read pointer written by the pick (phase 1)
    input  wire                                   pick_wr_valid,
    input  wire [15:0]                            pick_wr_queue,
    input  wire [3:0]                             pick_wr_rptr,

    // New servable backlog
    input  wire                                   hold,
    output reg                                    act_valid,
    output reg  [13:0]                            act_sub,
    output reg                                    act_class0,
    output reg                                    act_fill,

    // Arrival counts for the activation and table guard (phase 1 read)
    input  wire                                   arr_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            arr_rd_sub,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [33:0]                            arr_rd_data,

    // Arrival counts for the release filter (phase 1 read)
    input  wire                                   rel_arr_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            rel_arr_rd_sub,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [33:0]                            rel_arr_rd_data,

    // Arrival counts for the second activation (phase 1 read)
    input  wire                                   second_arr_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            second_arr_rd_sub,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [33:0]                            second_arr_rd_data,

    // Memory protection of the append word and its copy
    output wire                                   cache_fatal,
    output wire                                   scrub_hold,
    input  wire [1:0]                             cache_ecc_clear,
    output wire [2*52-1:0]                        cache_ecc_status
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer QPS      = QUEUES_PER_SUBSCRIBER;
  localparam integer APPEND_W = HCACHE_APPEND_W;
  localparam integer DEPTH    = HCACHE_DEPTH;
  localparam integer PTR_W    = HCACHE_PTR_W;
  localparam integer CHAINS   = HCACHE_CHAINS;
  localparam integer CHAIN_W  = HCACHE_CHAIN_W;
  localparam integer OP_W     = 46;
  localparam integer FILL_DEPTH = 4;

  localparam [PTR_W-1:0] PTR_ONE   = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ZERO  = {PTR_W{1'b0}};
  localparam [3:0]       FREE_MIN  = 4'd3;

  localparam OP_NOTICE = 1'b0;
  localparam OP_FILL   = 1'b1;

  // Builds with one queue per subscriber have no class bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [CLASS_W-1:0] class_of(input [15:0] queue);
    if (CLASS_IDX_W > 0) begin
      class_of = queue[CLASS_W-1:0];
    end else begin
      class_of = {CLASS_W{1'b0}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Operation issue
  // ==========================================================================
  // Notices are taken in the cycle they arrive. They come at most once per
  // slot, so a notice never waits. Answers take the other cycles and wait
  // only while their activation queue is full.
  wire                 fill_empty;
  wire [OP_W-1:0]      fill_data;
  wire [2:0]           fill_count;

  reg                  op_valid;
  reg                  op_kind;
  reg  [OP_W-1:0]      op_data;

  wire                 fill_go     = !hold && !len_valid;
  wire                 fill_direct = fill_go && fill_empty && fill_valid;
  wire                 take_fill   = fill_go && !fill_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  etm_fifo #(
      .DEPTH(FILL_DEPTH),
      .WIDTH(OP_W)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fill_valid && !fill_direct),
      .push_data({fill_queue, fill_next, fill_len}),
      .pop      (take_fill),
      .pop_data (fill_data),
      .empty    (fill_empty),
      .full     (),
      .count    (fill_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A read issued before the hold reaches the store still answers, and at
  // most one does, so two free entries are enough.
  assign refill_hold = (fill_count >= 3'd2);

  // The notice arrives late, so the answer side is chosen without it and the
  // notice then takes its place: a notice only selects.
  wire            fill_take  = !hold && !fill_empty;
  wire            fill_issue = !hold && (!fill_empty || fill_valid);
  wire [OP_W-1:0] fill_issue_data = fill_take ? fill_data : {fill_queue, fill_next, fill_len};
  wire [OP_W-1:0] issue_data = len_valid ? {len_queue, len_desc, len_len} : fill_issue_data;
  wire            issue      = len_valid || fill_issue;

  wire [SUB_IDX_W-1:0]   issue_sub   = issue_data[30+CLASS_IDX_W+:SUB_IDX_W];
  wire [CLASS_W-1:0]     len_class   = class_of(len_queue);
  wire [CLASS_W-1:0]     fill_class  = class_of(fill_issue_data[45:30]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op_kind  <= OP_NOTICE;
    end else begin
      op_valid <= issue;
      op_kind  <= len_valid ? OP_NOTICE : OP_FILL;
    end
  end

  always @(posedge clk) begin
    op_data <= issue_data;
  end

  // ==========================================================================
  // RAMs, one bank per class indexed by subscriber
  // ==========================================================================
  wire [15:0]            op_queue = op_data[45:30];
  wire [SUB_IDX_W-1:0]   op_sub   = op_data[30+CLASS_IDX_W+:SUB_IDX_W];
  wire [CLASS_W-1:0]     op_class = class_of(op_queue);

  wire [APPEND_W-1:0] append_rd[0:QPS-1];
  wire [PTR_W-1:0]    rptr_rd  [0:QPS-1];
  wire [APPEND_W-1:0] pick_word[0:QPS-1];
  wire [APPEND_W-1:0]     op_append;
  wire                    op_len_wr;
  wire [HCACHE_IDX_W-1:0] op_slot;


  wire [SUB_IDX_W-1:0] pick_wr_sub   = pick_wr_queue[QUEUE_IDX_W-1-:SUB_IDX_W];
  wire [CLASS_W-1:0]   pick_wr_class = class_of(pick_wr_queue);

  // Longest scrub wait of an append bank, in cycles
  localparam integer APPEND_SCRUB_WAIT = 4096;

  wire [QPS-1:0]           append_uncorr;
  wire [QPS-1:0]           append_urgent;
  wire [QPS-1:0]           append_event_corr;
  wire [QPS-1:0]           append_event_uncorr;
  wire [QPS*SUB_IDX_W-1:0] append_event_addr;
  wire [QPS-1:0]           copy_uncorr;
  wire [QPS-1:0]           copy_event_corr;
  wire [QPS-1:0]           copy_event_uncorr;
  wire [QPS*SUB_IDX_W-1:0] copy_event_addr;

  genvar c;
  genvar e;
  generate
    for (c = 0; c < QPS; c = c + 1) begin : g_bank
      wire                 bank_op = op_valid && (op_class == c) && !append_uncorr[c];
      wire                 wr_en   = init_active || bank_op;
      wire [SUB_IDX_W-1:0] wr_addr = init_active ? init_addr[SUB_IDX_W-1:0] : op_sub;
      wire [APPEND_W-1:0]  wr_data = init_active ? {APPEND_W{1'b0}} : op_append;
      wire                 bank_rd = len_valid ? (len_class == c) : (fill_issue && fill_class == c);

      // The append RAM has no spare read at line rate, because notices and
      // answers can take both cycles of every slot for one class. Its
      // scrubber asks for the answer path to hold after a long wait.
      /* verilator lint_off PINCONNECTEMPTY */
      etm_ecc_ram #(
          .DEPTH       (NUM_SUBSCRIBERS),
          .WIDTH       (APPEND_W),
          .FORWARD     (1),
          .URGENT_AFTER(APPEND_SCRUB_WAIT),
          .WRITE_STAGE (1)
      ) u_append (
          .clk         (clk),
          .rst_n       (rst_n),
          .rd_en       (bank_rd),
          .rd_addr     (issue_sub),
          .rd_data     (append_rd[c]),
          .wr_en       (wr_en),
          .wr_addr     (wr_addr),
          .wr_data     (wr_data),
          .rd_corr     (),
          .rd_uncorr   (append_uncorr[c]),
          .repair_data ({APPEND_W{1'b0}}),
          .scrub_spare (!init_active),
          .scrub_urgent(append_urgent[c]),
          .event_corr  (append_event_corr[c]),
          .event_uncorr(append_event_uncorr[c]),
          .event_addr  (append_event_addr[c*SUB_IDX_W+:SUB_IDX_W])
      );

      etm_ecc_ram #(
          .DEPTH      (NUM_SUBSCRIBERS),
          .WIDTH      (APPEND_W),
          .FORWARD    (1),
          .WRITE_STAGE(1)
      ) u_append_copy (
          .clk         (clk),
          .rst_n       (rst_n),
          .rd_en       (pick_rd_en),
          .rd_addr     (pick_rd_sub[SUB_IDX_W-1:0]),
          .rd_data     (pick_word[c]),
          .wr_en       (wr_en),
          .wr_addr     (wr_addr),
          .wr_data     (wr_data),
          .rd_corr     (),
          .rd_uncorr   (copy_uncorr[c]),
          .repair_data ({APPEND_W{1'b0}}),
          .scrub_spare (!init_active),
          .scrub_urgent(),
          .event_corr  (copy_event_corr[c]),
          .event_uncorr(copy_event_uncorr[c]),
          .event_addr  (copy_event_addr[c*SUB_IDX_W+:SUB_IDX_W])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign pick_append[c*APPEND_W+:APPEND_W] = pick_word[c];

      etm_sch_ram #(
          .DEPTH(NUM_SUBSCRIBERS),
          .WIDTH(PTR_W)
      ) u_rptr (
          .clk    (clk),
          .rd_en  (bank_rd),
          .rd_addr(issue_sub),
          .rd_data(rptr_rd[c]),
          .wr_en  (init_active || (pick_wr_valid && pick_wr_class == c)),
          .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : pick_wr_sub),
          .wr_data(init_active ? PTR_ZERO : pick_wr_rptr)
      );

      for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
        etm_sch_ram #(
            .DEPTH(NUM_SUBSCRIBERS),
            .WIDTH(14)
        ) u_len (
            .clk    (clk),
            .rd_en  (pick_rd_en),
            .rd_addr(pick_rd_sub[SUB_IDX_W-1:0]),
            .rd_data(pick_len[(c*DEPTH+e)*14+:14]),
            .wr_en  (op_len_wr && (op_class == c) && (op_slot == e)),
            .wr_addr(op_sub),
            .wr_data(op_data[13:0])
        );
      end
    end
  endgenerate

  generate
    if (QPS < 8) begin : g_pad
      assign pick_append[8*APPEND_W-1:QPS*APPEND_W] = {((8 - QPS) * APPEND_W) {1'b0}};
      assign pick_len[8*DEPTH*14-1:QPS*DEPTH*14]    = {((8 - QPS) * DEPTH * 14) {1'b0}};
    end
  endgenerate

  // Every owner read of a bad word is fatal, because the word holds the
  // cache-tail pointer. The table address is the queue number. The flag
  // leaves from a register, a cycle after the read data, so the decoder is
  // not in front of the block's fatal flag. The operation or pick that reads
  // the bad word is stopped at once by its own flag.
  wire cache_bad = (|append_uncorr) || (|copy_uncorr);
  reg  cache_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_bad_q <= 1'b0;
    end else begin
      cache_bad_q <= cache_bad;
    end
  end

  assign cache_fatal = cache_bad_q;
  assign scrub_hold  = |append_urgent;

  etm_ecc_table #(
      .SOURCES(QPS),
      .ADDR_W (SUB_IDX_W)
  ) u_append_ecc (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cache_ecc_clear[0]),
      .corr_event  (append_event_corr),
      .uncorr_event(append_event_uncorr),
      .event_addr  (append_event_addr),
      .status      (cache_ecc_status[0+:ECC_ST_W])
  );

  etm_ecc_table #(
      .SOURCES(QPS),
      .ADDR_W (SUB_IDX_W)
  ) u_copy_ecc (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cache_ecc_clear[1]),
      .corr_event  (copy_event_corr),
      .uncorr_event(copy_event_uncorr),
      .event_addr  (copy_event_addr),
      .status      (cache_ecc_status[ECC_ST_W+:ECC_ST_W])
  );

  etm_sch_cache_arrive u_arrive (
      .clk               (clk),
      .init_active       (init_active),
      .init_addr         (init_addr),
      .issue             (issue),
      .issue_sub         (issue_sub),
      .op_valid          (op_valid),
      .op_notice         (op_kind == OP_NOTICE),
      .op_class0         (op_class == 0),
      .op_sub            (op_sub),
      .arr_rd_en         (arr_rd_en),
      .arr_rd_sub        (arr_rd_sub),
      .arr_rd_data       (arr_rd_data),
      .rel_arr_rd_en     (rel_arr_rd_en),
      .rel_arr_rd_sub    (rel_arr_rd_sub),
      .rel_arr_rd_data   (rel_arr_rd_data),
      .second_arr_rd_en  (second_arr_rd_en),
      .second_arr_rd_sub (second_arr_rd_sub),
      .second_arr_rd_data(second_arr_rd_data)
  );

  // ==========================================================================
  // Chain table
  // ==========================================================================
  reg  [CHAINS-1:0]  ch_busy;
  reg  [15:0]        ch_queue[0:CHAINS-1];
  reg  [PTR_W-1:0]   ch_owed [0:CHAINS-1];
  reg  [PTR_W-1:0]   ch_pend [0:CHAINS-1];
  reg  [PTR_W-1:0]   ch_sent [0:CHAINS-1];
  reg  [CHAINS-1:0]  ch_start;
  reg  [15:0]        ch_desc [0:CHAINS-1];
  reg  [CHAIN_W-1:0] send_rr;

  // State after the pick, which is ordered ahead of the operation written in
  // the same cycle
  wire [CHAINS-1:0]        mid_busy;
  wire [16*CHAINS-1:0]     mid_queue_all;
  wire [PTR_W*CHAINS-1:0]  mid_owed_all;
  wire [15:0]              mid_queue[0:CHAINS-1];
  wire [PTR_W-1:0]         mid_owed [0:CHAINS-1];
  wire [16*CHAINS-1:0]     ch_queue_all;
  wire [PTR_W*CHAINS-1:0]  ch_owed_all;

  reg  [CHAINS-1:0]  nxt_busy;
  reg  [15:0]        nxt_queue[0:CHAINS-1];
  reg  [PTR_W-1:0]   nxt_owed [0:CHAINS-1];
  reg  [PTR_W-1:0]   nxt_pend [0:CHAINS-1];
  reg  [PTR_W-1:0]   nxt_sent [0:CHAINS-1];
  reg  [CHAINS-1:0]  nxt_start;
  reg  [15:0]        nxt_desc [0:CHAINS-1];
  reg  [3:0]         free_now;
  reg  [3:0]         free_mid;
  reg  [3:0]         free_add;
  reg  [3:0]         free_keep;
  reg                full_next;
  reg  [PTR_W-1:0]   pend_pre[0:CHAINS-1];
  reg  [PTR_W*CHAINS-1:0] pend_pre_all;

  integer i;

  // ==========================================================================
  // Pick refill decision (cycle after the pick)
  // ==========================================================================
  wire [APPEND_W-1:0] pick_view;
  wire [PTR_W-1:0]    pk_burst;
  wire                pk_add;
  wire                pk_new;
  wire [CHAIN_W-1:0]  pk_chain;

  // Outputs that the chain table checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire                pk_valid_q;
  wire [15:0]         pk_queue_q;
  wire [APPEND_W-1:0] pk_word;
  wire                pk_hit;
  wire                pk_free_ok;
  wire [PTR_W-1:0]    pk_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  // A pick that reads an uncorrectable copy makes no refill decision, so no
  // chain starts from its cache-tail
  wire pick_bad;

  generate
    if (QPS > 1) begin : g_pick_word
      assign pick_view = pick_word[pick_wr_class];
      assign pick_bad  = copy_uncorr[pick_wr_class];
    end else begin : g_pick_one
      assign pick_view = pick_word[0];
      assign pick_bad  = copy_uncorr[0];
    end
  endgenerate

  generate
    for (c = 0; c < CHAINS; c = c + 1) begin : g_chain_bus
      assign ch_queue_all[16*c+:16]       = ch_queue[c];
      assign ch_owed_all[PTR_W*c+:PTR_W]  = ch_owed[c];
      assign mid_queue[c]                 = mid_queue_all[16*c+:16];
      assign mid_owed[c]                  = mid_owed_all[PTR_W*c+:PTR_W];
    end
  endgenerate

  etm_sch_cache_pick u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_wr_valid(pick_wr_valid),
      .pick_wr_queue(pick_wr_queue),
      .pick_wr_rptr (pick_wr_rptr),
      .pick_view    (pick_view),
      .pick_bad     (pick_bad),
      .op_valid     (op_valid),
      .op_queue     (op_queue),
      .op_append    (op_append),
      .ch_busy      (ch_busy),
      .ch_queue_all (ch_queue_all),
      .ch_owed_all  (ch_owed_all),
      .pk_valid_q   (pk_valid_q),
      .pk_queue_q   (pk_queue_q),
      .pk_word      (pk_word),
      .pk_hit       (pk_hit),
      .pk_free_ok   (pk_free_ok),
      .pk_owed      (pk_owed),
      .pk_burst     (pk_burst),
      .pk_add       (pk_add),
      .pk_new       (pk_new),
      .pk_chain     (pk_chain),
      .mid_busy     (mid_busy),
      .mid_queue_all(mid_queue_all),
      .mid_owed_all (mid_owed_all)
  );

  // ==========================================================================
  // Operation compute (write cycle)
  // ==========================================================================
  // An operation computing in phase 1 runs beside the pick of the same slot
  // and takes the pick's read pointer. The pick's refill decision follows in
  // the next cycle from the state this operation leaves, so a room that the
  // operation claims is not claimed twice.
  //
  // An operation whose append word is uncorrectable sends no refill request,
  // appends nothing and activates nothing, because its cache-tail can point
  // outside the store. It does not write the word either, so a following
  // operation of the queue reads the bad word again instead of a forwarded
  // copy that looks valid. The block stops in the second cycle.
  wire [APPEND_W-1:0] cur;
  wire [PTR_W-1:0]    rptr_bank;
  wire                op_bad;

  // A single bank is named directly, because a one-bit class would index
  // past the end of it.
  generate
    if (QPS > 1) begin : g_op_bank
      assign cur       = append_rd[op_class];
      assign rptr_bank = rptr_rd[op_class];
      assign op_bad    = append_uncorr[op_class];
    end else begin : g_op_one
      assign cur       = append_rd[0];
      assign rptr_bank = rptr_rd[0];
      assign op_bad    = append_uncorr[0];
    end
  endgenerate

  wire               op_first;
  wire [CHAIN_W-1:0] op_idx;
  wire [15:0]        new_tail;
  wire [PTR_W-1:0]   new_owed;
  wire [PTR_W-1:0]   owed_add;
  wire [PTR_W-1:0]   pend_add;
  wire               op_add;
  wire               op_new;
  wire               op_done;
  wire               op_filled;
  wire [CHAIN_W-1:0] op_chain;

  // Outputs that the chain table checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire               pick_hit;
  wire [PTR_W-1:0]   burst;
  wire               op_hit;
  wire               op_free_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  etm_sch_cache_op u_op (
      .phase        (phase),
      .pick_wr_valid(pick_wr_valid),
      .pick_wr_queue(pick_wr_queue),
      .pick_wr_rptr (pick_wr_rptr),
      .op_valid     (op_valid),
      .op_kind      (op_kind),
      .op_queue     (op_queue),
      .op_desc      (op_data[29:14]),
      .cur          (cur),
      .rptr_bank    (rptr_bank),
      .op_bad       (op_bad),
      .mid_busy     (mid_busy),
      .mid_queue_all(mid_queue_all),
      .mid_owed_all (mid_owed_all),
      .pend_pre_all (pend_pre_all),
      .pick_hit     (pick_hit),
      .op_first     (op_first),
      .op_hit       (op_hit),
      .op_idx       (op_idx),
      .op_free_ok   (op_free_ok),
      .new_tail     (new_tail),
      .new_owed     (new_owed),
      .burst        (burst),
      .owed_add     (owed_add),
      .pend_add     (pend_add),
      .op_add       (op_add),
      .op_new       (op_new),
      .op_done      (op_done),
      .op_filled    (op_filled),
      .op_chain     (op_chain),
      .op_append    (op_append),
      .op_len_wr    (op_len_wr),
      .op_slot      (op_slot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid  <= 1'b0;
      act_sub    <= 14'd0;
      act_class0 <= 1'b0;
      act_fill   <= 1'b0;
    end else begin
      act_valid  <= op_valid && !op_bad && op_first;
      act_sub    <= {{(14 - SUB_IDX_W) {1'b0}}, op_sub};
      act_class0 <= (op_class == 0);
      act_fill   <= (op_kind == OP_FILL);
    end
  end

  // ==========================================================================
  // Requests to the store
  // ==========================================================================
  // One chain with pending reads is sent per cycle, round robin. Reads added
  // in the cycle a chain is sent stay pending for a later request.
  reg               send_any;
  reg [CHAIN_W-1:0] send_idx;
  reg [CHAIN_W-1:0] send_probe;

  always @(*) begin
    send_any = 1'b0;
    send_idx = {CHAIN_W{1'b0}};
    for (i = CHAINS - 1; i >= 0; i = i - 1) begin
      send_probe = send_rr + i[CHAIN_W-1:0];
      if (ch_pend[send_probe] != PTR_ZERO) begin
        send_any = 1'b1;
        send_idx = send_probe;
      end
    end
  end

  always @(*) begin
    free_now = 4'd0;
    for (i = 0; i < CHAINS; i = i + 1) begin
      free_now = free_now + {3'd0, !ch_busy[i]};
    end
  end

  // Pending reads after the send and the pick, to which the operation adds
  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      pend_pre[i] = (send_any && send_idx == i[CHAIN_W-1:0]) ? PTR_ZERO : ch_pend[i];
    end
    if (pk_add) begin
      pend_pre[pk_chain] = pend_pre[pk_chain] + pk_burst;
    end
    for (i = 0; i < CHAINS; i = i + 1) begin
      pend_pre_all[PTR_W*i+:PTR_W] = pend_pre[i];
    end
  end

  // The operation's add arrives late, behind the pick of its cycle, so its
  // sums are formed for every read pointer of the pick in etm_sch_cache_op
  // and the free count is formed for both outcomes of the add.
  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      nxt_busy[i]  = mid_busy[i];
      nxt_queue[i] = mid_queue[i];
      nxt_owed[i]  = mid_owed[i];
      nxt_pend[i]  = pend_pre[i];
      nxt_start[i] = (send_any && send_idx == i[CHAIN_W-1:0]) ? 1'b0 : ch_start[i];
      nxt_desc[i]  = ch_desc[i];
      nxt_sent[i]  = ch_sent[i];
      if (sent_valid && sent_chain == i[CHAIN_W-1:0]) begin
        nxt_sent[i] = nxt_sent[i] + PTR_ONE;
      end
    end

    if (pk_new) begin
      nxt_start[pk_chain] = 1'b1;
      nxt_desc[pk_chain]  = pk_word[HCACHE_AP_TAIL_LSB+:16];
    end

    if (op_filled) begin
      nxt_sent[op_idx] = nxt_sent[op_idx] - PTR_ONE;
    end
    if (op_add) begin
      nxt_busy[op_chain]  = 1'b1;
      nxt_queue[op_chain] = op_queue;
      nxt_owed[op_chain]  = owed_add;
      nxt_pend[op_chain]  = pend_add;
      if (op_new) begin
        nxt_start[op_chain] = 1'b1;
        nxt_desc[op_chain]  = new_tail;
      end
    end else if (op_filled) begin
      nxt_owed[op_idx] = new_owed;
      if (op_done) begin
        nxt_busy[op_idx] = 1'b0;
      end
    end

    // A cycle takes at most the pick's and the operation's new chains and
    // frees at most one, so the free count is formed from the registers and
    // the late events only adjust it.
    free_mid  = free_now - {3'd0, pk_new};
    free_add  = free_mid - {3'd0, !op_hit};
    free_keep = free_mid + {3'd0, op_filled && (new_owed == PTR_ZERO)};
    full_next = op_add ? (free_add < FREE_MIN) : (free_keep < FREE_MIN);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_busy      <= {CHAINS{1'b0}};
      ch_start     <= {CHAINS{1'b0}};
      send_rr      <= {CHAIN_W{1'b0}};
      chain_full   <= 1'b0;
      refill_valid <= 1'b0;
      refill_chain <= 3'd0;
      refill_start <= 1'b0;
      refill_queue <= 16'd0;
      refill_desc  <= 16'd0;
      refill_count <= 4'd0;
      for (i = 0; i < CHAINS; i = i + 1) begin
        ch_queue[i] <= 16'd0;
        ch_owed[i]  <= PTR_ZERO;
        ch_pend[i]  <= PTR_ZERO;
        ch_sent[i]  <= PTR_ZERO;
        ch_desc[i]  <= 16'd0;
      end
    end else begin
      ch_busy    <= nxt_busy;
      ch_start   <= nxt_start;
      chain_full <= full_next;
      for (i = 0; i < CHAINS; i = i + 1) begin
        ch_queue[i] <= nxt_queue[i];
        ch_owed[i]  <= nxt_owed[i];
        ch_pend[i]  <= nxt_pend[i];
        ch_sent[i]  <= nxt_sent[i];
        ch_desc[i]  <= nxt_desc[i];
      end

      refill_valid <= send_any;
      if (send_any) begin
        send_rr      <= send_idx + 1'b1;
        refill_chain <= send_idx;
        refill_start <= ch_start[send_idx];
        refill_queue <= ch_queue[send_idx];
        refill_desc  <= ch_desc[send_idx];
        refill_count <= ch_pend[send_idx];
      end
    end
  end

  // ==========================================================================
  // Sent reads seen by the pick
  // ==========================================================================
  // A class of the picked subscriber whose chain has a read sent has issued
  // the read of its cache-tail link, so the pick may take the cache-tail
  // entry.
  reg [SUB_IDX_W-1:0] pick_sub_q;

  always @(posedge clk) begin
    if (pick_rd_en) begin
      pick_sub_q <= pick_rd_sub[SUB_IDX_W-1:0];
    end
  end

  reg [2:0] reading_class;

  always @(*) begin
    pick_reading  = 8'd0;
    reading_class = 3'd0;
    for (i = 0; i < CHAINS; i = i + 1) begin
      reading_class[CLASS_W-1:0] = class_of(ch_queue[i]);
      if (ch_busy[i] && ch_sent[i] != PTR_ZERO &&
          ch_queue[i][CLASS_IDX_W+:SUB_IDX_W] == pick_sub_q) begin
        pick_reading[reading_class] = 1'b1;
      end
    end
  end

endmodule
