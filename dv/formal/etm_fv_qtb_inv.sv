// ============================================================================
// etm_fv_qtb_inv.sv : strengthening invariants of the queue-order induction
// ============================================================================
// Bound into the queue-order harness. The invariants relate the queue
// table, the store and the harness to the shadow of the order checker
// (etm_fv_qtb_chk): every descriptor of a queue has a rank, the number of
// its queue's descriptors ahead of it, and the rank says where it is. From
// the oldest: fetched and not yet out (stages f and g), the chain from the
// head (n = depth descriptors, the head of stage x included), the enqueue in
// stage e, the enqueue waiting in the input FIFO. The names below refer
// upwards to the harness (u_dut, u_dsc) and to the order checker.

// Lemma terms feed either the proof or the simulation branch.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_qtb_inv (
    input wire clk,
    input wire rst_n
);

  `include "etm_params.vh"
  `include "etm_defs.vh"
  `include "etm_ecc.vh"

  localparam integer NQ = NUM_QUEUES;
  localparam integer ND = NUM_DESCRIPTORS;
  localparam integer QI = QUEUE_IDX_W;
  localparam integer DI = DESC_IDX_W;
  localparam integer DEPTH_CODE_W = COUNT_W + ecc_check_bits(COUNT_W) + 1;
  localparam integer DESC_CODE_W = DESC_W + ecc_check_bits(DESC_W) + 1;
  localparam integer PREFETCH_SLOTS = 4;
  localparam integer RELEASE_DELAY = 7;
  localparam integer FREE_PLACES = ND + PREFETCH_SLOTS + 2;
  localparam integer REC_DESC_LSB = LEN_W;
  localparam integer REC_QUEUE_LSB = DESC_W + LEN_W;
  localparam [1:0] TRACK_WAIT = 2'd1;

  // ==========================================================================
  // Cycles since reset, for the clear of the protected RAMs
  // ==========================================================================
  reg [5:0] age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= 6'd0;
    end else if (age_q != 6'd63) begin
      age_q <= age_q + 6'd1;
    end
  end

  // ==========================================================================
  // Protected RAMs: code words only
  // ==========================================================================
  wire [NQ*DEPTH_CODE_W-1:0] depth_words;
  wire [NQ*DESC_CODE_W-1:0]  head_words;
  wire [NQ*DESC_CODE_W-1:0]  tail_words;
  wire [ND*DESC_CODE_W-1:0]  link_words;
  wire [ND*DESC_CODE_W-1:0]  free_words;

  genvar g;
  generate
    for (g = 0; g < NQ; g = g + 1) begin : g_qw
      assign depth_words[g*DEPTH_CODE_W+:DEPTH_CODE_W] = u_dut.u_depth_ram.u_ram.g_flops.mem[g];
      assign head_words[g*DESC_CODE_W+:DESC_CODE_W]    = u_dut.u_head_ram.u_ram.g_flops.mem[g];
      assign tail_words[g*DESC_CODE_W+:DESC_CODE_W]    = u_dut.u_tail_ram.u_ram.g_flops.mem[g];
    end
    for (g = 0; g < ND; g = g + 1) begin : g_dw
      assign link_words[g*DESC_CODE_W+:DESC_CODE_W] = u_dsc.u_fetch_link_ram.u_ram.g_flops.mem[g];
      assign free_words[g*DESC_CODE_W+:DESC_CODE_W] = u_dsc.u_free_ram.u_ram.g_flops.mem[g];
    end
  endgenerate

  wire depth_codes;
  wire head_codes;
  wire tail_codes;
  wire link_codes;
  wire free_codes;

  etm_fv_ecc_inv #(.DEPTH(NQ), .WIDTH(COUNT_W), .CODE_W(DEPTH_CODE_W), .ADDR_W(QI)) u_depth_codes (
      .words(depth_words), .clearing(u_dut.u_depth_ram.clearing),
      .clear_addr(u_dut.u_depth_ram.clear_addr), .fix_valid(u_dut.u_depth_ram.fix_valid_q),
      .reading(u_dut.u_depth_ram.read_q || u_dut.u_depth_ram.scrub_q),
      .read_code(u_dut.u_depth_ram.read_code), .ok(depth_codes));
  etm_fv_ecc_inv #(.DEPTH(NQ), .WIDTH(DESC_W), .CODE_W(DESC_CODE_W), .ADDR_W(QI)) u_head_codes (
      .words(head_words), .clearing(u_dut.u_head_ram.clearing),
      .clear_addr(u_dut.u_head_ram.clear_addr), .fix_valid(u_dut.u_head_ram.fix_valid_q),
      .reading(u_dut.u_head_ram.read_q || u_dut.u_head_ram.scrub_q),
      .read_code(u_dut.u_head_ram.read_code), .ok(head_codes));
  etm_fv_ecc_inv #(.DEPTH(NQ), .WIDTH(DESC_W), .CODE_W(DESC_CODE_W), .ADDR_W(QI)) u_tail_codes (
      .words(tail_words), .clearing(u_dut.u_tail_ram.clearing),
      .clear_addr(u_dut.u_tail_ram.clear_addr), .fix_valid(u_dut.u_tail_ram.fix_valid_q),
      .reading(u_dut.u_tail_ram.read_q || u_dut.u_tail_ram.scrub_q),
      .read_code(u_dut.u_tail_ram.read_code), .ok(tail_codes));
  etm_fv_ecc_inv #(.DEPTH(ND), .WIDTH(DESC_W), .CODE_W(DESC_CODE_W), .ADDR_W(DI)) u_link_codes (
      .words(link_words), .clearing(u_dsc.u_fetch_link_ram.clearing),
      .clear_addr(u_dsc.u_fetch_link_ram.clear_addr),
      .fix_valid(u_dsc.u_fetch_link_ram.fix_valid_q),
      .reading(u_dsc.u_fetch_link_ram.read_q || u_dsc.u_fetch_link_ram.scrub_q),
      .read_code(u_dsc.u_fetch_link_ram.read_code), .ok(link_codes));
  etm_fv_ecc_inv #(.DEPTH(ND), .WIDTH(DESC_W), .CODE_W(DESC_CODE_W), .ADDR_W(DI)) u_free_codes (
      .words(free_words), .clearing(u_dsc.u_free_ram.clearing),
      .clear_addr(u_dsc.u_free_ram.clear_addr), .fix_valid(u_dsc.u_free_ram.fix_valid_q),
      .reading(u_dsc.u_free_ram.read_q || u_dsc.u_free_ram.scrub_q),
      .read_code(u_dsc.u_free_ram.read_code), .ok(free_codes));

  // Every RAM is cleared in the first cycles after reset, one word a cycle,
  // and nothing is asked of the table and store before both are done.
  wire qtb_clear = (age_q < 6'(NQ));
  wire dsc_clear = (age_q < 6'(ND));
  wire clear_steps =
      (u_dut.u_depth_ram.clearing == qtb_clear) && (u_dut.u_head_ram.clearing == qtb_clear) &&
      (u_dut.u_tail_ram.clearing == qtb_clear) &&
      (!qtb_clear || u_dut.u_depth_ram.clear_addr == QI'(age_q)) &&
      (!qtb_clear || u_dut.u_head_ram.clear_addr == QI'(age_q)) &&
      (!qtb_clear || u_dut.u_tail_ram.clear_addr == QI'(age_q)) &&
      (u_dsc.u_fetch_link_ram.clearing == dsc_clear) && (u_dsc.u_free_ram.clearing == dsc_clear) &&
      (u_dsc.u_data_ram.clearing == dsc_clear) &&
      (u_dsc.u_refill.u_refill_link_ram.clearing == dsc_clear) &&
      (!dsc_clear || u_dsc.u_fetch_link_ram.clear_addr == DI'(age_q)) &&
      (!dsc_clear || u_dsc.u_free_ram.clear_addr == DI'(age_q)) &&
      (!dsc_clear || u_dsc.u_data_ram.clear_addr == DI'(age_q)) &&
      (!dsc_clear || u_dsc.u_refill.u_refill_link_ram.clear_addr == DI'(age_q));

  // ==========================================================================
  // Views of the table, the store and the checker's shadow
  // ==========================================================================
  wire [NUM_DESCRIPTORS-1:0] queued = u_dut.u_fv_chk.queued_q;

  function automatic [QI-1:0] queue_of(input [DI-1:0] d);
    queue_of = u_dut.u_fv_chk.queue_of_q[d];
  endfunction

  function automatic [COUNT_W-1:0] rank(input [DI-1:0] d);
    rank = u_dut.u_fv_chk.rank_q[d];
  endfunction

  // A link request is written to the RAM one cycle later, from the store's
  // link stage
  function automatic [DESC_W-1:0] link_of(input [DI-1:0] d);
    if (u_dsc.link_valid_q && u_dsc.link_desc_q[DI-1:0] == d) begin
      link_of = u_dsc.link_data_q[DESC_W-1:0];
    end else begin
      link_of = link_words[d*DESC_CODE_W+:DESC_W];
    end
  endfunction

  // A descriptor number names an index: its upper bits are zero
  function automatic is_desc(input [DESC_W-1:0] d);
    is_desc = (d >> DI) == 0;
  endfunction

  // Descriptor d is queued on q with the given rank
  function automatic at(input [DESC_W-1:0] d, input [QI-1:0] q, input [COUNT_W-1:0] r);
    at = is_desc(d) && queued[d[DI-1:0]] && queue_of(d[DI-1:0]) == q && rank(d[DI-1:0]) == r;
  endfunction

  wire             phase = u_dut.phase_q;
  wire [RELEASE_DELAY-1:0] rel_valid = etm_fv_qtb.release_valid_q;
  wire             e_valid = u_dut.e_valid_q;
  wire [QI-1:0]    e_index = u_dut.e_index;
  wire [DESC_W-1:0] e_desc = u_dut.e_desc_q;
  wire             x_valid = u_dut.x_valid_q;
  wire [QI-1:0]    x_index = u_dut.x_index;
  wire             f_valid = u_dut.f_valid_q;
  wire [QI-1:0]    f_index = u_dut.f_index_q;
  wire [DESC_W-1:0] f_desc = u_dut.qtb_dsc_fetch_desc;
  wire             g_valid = u_dut.g_valid_q;
  wire [QI-1:0]    g_index = u_dut.g_index_q;
  wire [DESC_W-1:0] g_desc = u_dut.g_desc_q;

  wire             ef_full = (u_dut.u_enq_fifo.count_q != 0);
  wire [QUEUE_W+DESC_W+LEN_W-1:0] ef_rec = u_dut.u_enq_fifo.slot_q[u_dut.u_enq_fifo.rd_ptr_q];
  wire [QI-1:0]    ef_index = ef_rec[REC_QUEUE_LSB+:QI];
  wire [DESC_W-1:0] ef_desc = ef_rec[REC_DESC_LSB+:DESC_W];
  wire             df_full = (u_dut.u_deq_fifo.count_q != 0);
  wire [DEC_W-1:0] df_rec = u_dut.u_deq_fifo.slot_q[u_dut.u_deq_fifo.rd_ptr_q];
  wire [QI-1:0]    df_index = df_rec[DEC_QUEUE_LSB+:QI];

  reg [COUNT_W-1:0] chain[0:NQ-1];
  reg [COUNT_W-1:0] ahead[0:NQ-1];
  reg [DESC_W-1:0]  head_eff[0:NQ-1];
  reg [DESC_W-1:0]  tail[0:NQ-1];
  integer q;
  integer d;
  integer m;

  always @(*) begin
    for (q = 0; q < NQ; q = q + 1) begin
      chain[q] = u_dut.u_fv_chk.chain_q[q];
      tail[q]  = tail_words[q*DESC_CODE_W+:DESC_W];
      // Fetched and not out: at most one, in stage f or g
      ahead[q] = COUNT_W'(g_valid && g_index == QI'(q)) + COUNT_W'(f_valid && f_index == QI'(q));
      // The head RAM is rewritten from the fetched successor in stage g
      if (g_valid && g_index == QI'(q) && u_dut.g_more_q) begin
        head_eff[q] = link_of(g_desc[DI-1:0]);
      end else if (f_valid && f_index == QI'(q) && u_dut.f_more_q) begin
        head_eff[q] = link_of(f_desc[DI-1:0]);
      end else begin
        head_eff[q] = head_words[q*DESC_CODE_W+:DESC_W];
      end
    end
  end

  // ==========================================================================
  // Lemmas of the queue table
  // ==========================================================================
  // Slot phases: enqueues read in phase 0 and dequeues in phase 1, and the
  // harness makes a request of each kind at most every other cycle.
  wire l_phase =
      (!e_valid || phase == 1'b1) && (!x_valid || phase == 1'b0) &&
      (!f_valid || phase == 1'b1) && (!g_valid || phase == 1'b0) &&
      (!u_dut.qtb_sch_len_valid || phase == 1'b0) &&
      (u_dut.qtb_dsc_fetch_valid == f_valid) && (u_dsc.dsc_qtb_fetch_valid == g_valid) &&
      (u_dut.u_enq_fifo.count_q <= 1) && (!ef_full || phase == 1'b0) &&
      (u_dut.u_enq_fifo.wr_ptr_q == u_dut.u_enq_fifo.rd_ptr_q + u_dut.u_enq_fifo.count_q[0]) &&
      (u_dut.u_deq_fifo.wr_ptr_q == u_dut.u_deq_fifo.rd_ptr_q + u_dut.u_deq_fifo.count_q[0]) &&
      (u_dut.u_deq_fifo.count_q <= 1) && (!df_full || phase == 1'b1) &&
      (phase == 1'b0 ? (etm_fv_qtb.enq_q == ef_full) : (!etm_fv_qtb.enq_q || e_valid)) &&
      (phase == 1'b1 ? (etm_fv_qtb.dec_q == df_full) : (!etm_fv_qtb.dec_q || x_valid)) &&
      !u_dut.stop_q && !u_dut.qtb_fatal &&
      (!f_valid || u_dut.f_dec_q[DEC_QUEUE_LSB+:QI] == f_index) &&
      (!g_valid || u_dut.g_dec_q[DEC_QUEUE_LSB+:QI] == g_index);

  // Nothing moves while the RAMs clear
  wire l_clear = !(qtb_clear || dsc_clear) ||
      (queued == 0 && !e_valid && !x_valid && !f_valid && !g_valid && !ef_full && !df_full &&
       !u_dut.qtb_sch_len_valid && !etm_fv_qtb.enq_q && !etm_fv_qtb.dec_q && rel_valid == 0 &&
       u_dsc.free_count_q == 0 && !u_dsc.free_read_q && u_dsc.u_prefetch_fifo.count_q == 0 &&
       !u_dsc.u_free_ram.scrub_q && !u_dut.depth_fwd_valid_q);

  reg l_depth;     // depth RAM = chain count of the checker
  reg l_count;     // descriptors of a queue by place, and notices by place
  reg l_rank;      // ranks are distinct and below the queue's count
  reg l_chain;     // head, tail and links hold the ranks in order
  reg l_stage;     // descriptors in stages e, f, g and the input FIFO
  reg l_read;      // words read by the stages are the current ones
  reg l_track;     // the tracked enqueue's count ahead is its rank

  always @(*) begin
    l_depth = 1'b1;
    l_count = 1'b1;
    l_chain = 1'b1;
    for (q = 0; q < NQ; q = q + 1) begin
      if (qtb_clear) begin
        if (chain[q] != 0) l_depth = 1'b0;
      end else if (depth_words[q*DEPTH_CODE_W+:COUNT_W] != chain[q] || chain[q] > ND) begin
        l_depth = 1'b0;
      end
      if (etm_fv_qtb.notice_count_q[q] > ND || u_dut.u_fv_chk.waiting_q[q] > ND) l_count = 1'b0;
      if (u_dut.u_fv_chk.waiting_q[q] != ahead[q] + chain[q] +
          COUNT_W'(e_valid && e_index == QI'(q)) + COUNT_W'(ef_full && ef_index == QI'(q))) begin
        l_count = 1'b0;
      end
      if (chain[q] != etm_fv_qtb.notice_count_q[q] + COUNT_W'(df_full && df_index == QI'(q)) +
          COUNT_W'(x_valid && x_index == QI'(q)) +
          COUNT_W'(u_dut.qtb_sch_len_valid && u_dut.qtb_sch_len_queue[QI-1:0] == QI'(q))) begin
        l_count = 1'b0;
      end
      if (chain[q] != 0) begin
        if (!at(head_eff[q], QI'(q), ahead[q])) l_chain = 1'b0;
        if (!at(tail[q], QI'(q), ahead[q] + chain[q] - 1'b1)) l_chain = 1'b0;
      end
      if (!qtb_clear && (!is_desc(head_words[q*DESC_CODE_W+:DESC_W]) || !is_desc(tail[q])))
        l_chain = 1'b0;
    end
    for (d = 0; d < ND; d = d + 1) begin
      if (!dsc_clear && !is_desc(link_of(DI'(d)))) l_chain = 1'b0;
      if (queued[d] && rank(DI'(d)) >= ahead[queue_of(DI'(d))] &&
          rank(DI'(d)) + 1'b1 < ahead[queue_of(DI'(d))] + chain[queue_of(DI'(d))] &&
          !at(link_of(DI'(d)), queue_of(DI'(d)), rank(DI'(d)) + 1'b1)) begin
        l_chain = 1'b0;
      end
    end
  end

  always @(*) begin
    l_rank = 1'b1;
    for (d = 0; d < ND; d = d + 1) begin
      if (queued[d]) begin
        if (rank(DI'(d)) >= u_dut.u_fv_chk.waiting_q[queue_of(DI'(d))]) l_rank = 1'b0;
        for (m = d + 1; m < ND; m = m + 1) begin
          if (queued[m] && queue_of(DI'(m)) == queue_of(DI'(d)) && rank(DI'(m)) == rank(DI'(d)))
            l_rank = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    l_stage = (!g_valid || at(g_desc, g_index, 0)) &&
              (!f_valid || at(f_desc, f_index, 0)) &&
              (!e_valid || at(e_desc, e_index, ahead[e_index] + chain[e_index])) &&
              (!ef_full || at(ef_desc, ef_index, ahead[ef_index] + chain[ef_index])) &&
              (!f_valid || u_dut.f_more_q == (chain[f_index] != 0));
    l_read = (!e_valid || u_dut.e_depth == chain[e_index]) &&
             (!e_valid || chain[e_index] == 0 || u_dut.tail_rd_data == tail[e_index]) &&
             (!x_valid || (u_dut.x_depth == chain[x_index] && u_dut.x_head == head_eff[x_index])) &&
             (!g_valid || !u_dut.g_more_q ||
              (u_dsc.dsc_qtb_fetch_next == link_of(g_desc[DI-1:0]) && chain[g_index] != 0)) &&
             (!u_dut.depth_fwd_valid_q ||
              u_dut.depth_fwd_data_q == depth_words[u_dut.depth_fwd_addr_q*DEPTH_CODE_W+:COUNT_W]);
    l_track = (u_dut.u_fv_chk.track_state_q != TRACK_WAIT) ||
              at({{(DESC_W - DI) {1'b0}}, u_dut.u_fv_chk.track_desc_q},
                 u_dut.u_fv_chk.track_queue_q, u_dut.u_fv_chk.track_ahead_q);
  end

  // ==========================================================================
  // Lemmas of the free list
  // ==========================================================================
  // A descriptor is owned from its allocation to its release, so while it is
  // queued and in the harness's release line. Free places hold distinct
  // descriptors below the fresh counter that are not owned, and owned and
  // free descriptors add up to the fresh counter.
  reg [DESC_W-1:0]  place[0:FREE_PLACES-1];
  reg [DESC_W-1:0]  rel_desc[0:RELEASE_DELAY-1];
  reg [FREE_PLACES-1:0] place_valid;
  reg [ND-1:0]      owned;
  reg [COUNT_W-1:0] owned_sum;
  reg [DI-1:0]      queue_offset;
  reg [1:0]         pre_offset;
  reg               l_free;

  wire [COUNT_W-1:0] fresh = u_dsc.fresh_q;
  wire [COUNT_W-1:0] free_queued = u_dsc.free_count_q;
  wire [2:0] pre_count = u_dsc.u_prefetch_fifo.count_q;

  always @(*) begin
    owned = queued;
    for (d = 0; d < RELEASE_DELAY; d = d + 1) begin
      rel_desc[d] = etm_fv_qtb.release_desc_q[d];
      if (rel_valid[d]) owned[rel_desc[d][DI-1:0]] = 1'b1;
    end
    owned_sum = {COUNT_W{1'b0}};
    for (d = 0; d < ND; d = d + 1) begin
      owned_sum         = owned_sum + COUNT_W'(owned[d]);
      queue_offset      = DI'(d) - u_dsc.free_rd_ptr_q;
      place[d]          = free_words[d*DESC_CODE_W+:DESC_W];
      place_valid[d]    = {1'b0, queue_offset} < free_queued;
    end
    for (d = 0; d < PREFETCH_SLOTS; d = d + 1) begin
      pre_offset                = 2'(d) - u_dsc.u_prefetch_fifo.rd_ptr_q;
      place[ND+d]               = u_dsc.u_prefetch_fifo.slot_q[d];
      place_valid[ND+d]         = {1'b0, pre_offset} < pre_count;
    end
    place[FREE_PLACES-2]       = u_dsc.free_rd_data;
    place_valid[FREE_PLACES-2] = u_dsc.free_read_q;
    place[FREE_PLACES-1]       = u_dsc.dsc_free_desc;
    place_valid[FREE_PLACES-1] = u_dsc.dsc_free_valid;

    l_free = (fresh <= ND) && (free_queued <= ND) &&
             (u_dsc.free_wr_ptr_q == u_dsc.free_rd_ptr_q + free_queued[DI-1:0]) &&
             (pre_count + 3'(u_dsc.free_read_q) <= PREFETCH_SLOTS) &&
             (u_dsc.u_prefetch_fifo.wr_ptr_q == u_dsc.u_prefetch_fifo.rd_ptr_q + pre_count[1:0]) &&
             (owned_sum + free_queued + COUNT_W'(u_dsc.free_read_q) + COUNT_W'(pre_count) +
              COUNT_W'(u_dsc.dsc_free_valid) == fresh);
    for (d = 0; d < ND; d = d + 1) begin
      if (owned[d] && d >= fresh) l_free = 1'b0;
    end
    for (d = 0; d < RELEASE_DELAY; d = d + 1) begin
      if (rel_valid[d]) begin
        if (!is_desc(rel_desc[d]) || queued[rel_desc[d][DI-1:0]]) l_free = 1'b0;
        for (m = d + 1; m < RELEASE_DELAY; m = m + 1) begin
          if (rel_valid[m] && rel_desc[m] == rel_desc[d]) l_free = 1'b0;
        end
      end
    end
    for (d = 0; d < FREE_PLACES; d = d + 1) begin
      if (place_valid[d]) begin
        if (place[d] >= fresh || owned[place[d][DI-1:0]]) l_free = 1'b0;
        for (m = d + 1; m < FREE_PLACES; m = m + 1) begin
          if (place_valid[m] && place[m] == place[d]) l_free = 1'b0;
        end
      end
    end
  end

  // The descriptor and queue numbers of the stages name indices
  wire l_names = (!e_valid || is_desc(e_desc)) && (!ef_full || is_desc(ef_desc)) &&
                 (!f_valid || is_desc(f_desc)) && (!g_valid || is_desc(g_desc));

  wire codes = depth_codes && head_codes && tail_codes && link_codes && free_codes;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      inv_codes : assert (codes);
      inv_clear_steps : assert (clear_steps);
      inv_clear : assert (l_clear);
      inv_phase : assert (l_phase);
      inv_depth : assert (l_depth);
      inv_count : assert (l_count);
      inv_rank : assert (l_rank);
      inv_chain : assert (l_chain);
      inv_stage : assert (l_stage);
      inv_read : assert (l_read);
      inv_track : assert (l_track);
      inv_free : assert (l_free);
      inv_names : assert (l_names);
    end
  end
`else
  integer checks;
  integer failures;

  initial begin
    checks   = 0;
    failures = 0;
  end

  always @(posedge clk) begin
    if (rst_n) checks <= checks + 13;
  end

  // One concurrent assertion per lemma, with the lemma named in the message
  a_inv_codes : assert property (@(posedge clk) disable iff (!rst_n) codes)
  else begin failures++; $error("a_inv_codes: a protected word is not a code word"); end
  a_inv_clear_steps : assert property (@(posedge clk) disable iff (!rst_n) clear_steps)
  else begin failures++; $error("a_inv_clear_steps: clear sweep off its cycle"); end
  a_inv_clear : assert property (@(posedge clk) disable iff (!rst_n) l_clear)
  else begin failures++; $error("a_inv_clear: traffic during the clear"); end
  a_inv_phase : assert property (@(posedge clk) disable iff (!rst_n) l_phase)
  else begin failures++; $error("a_inv_phase: stage or FIFO out of its phase"); end
  a_inv_depth : assert property (@(posedge clk) disable iff (!rst_n) l_depth)
  else begin failures++; $error("a_inv_depth: depth RAM differs from the chain count"); end
  a_inv_count : assert property (@(posedge clk) disable iff (!rst_n) l_count)
  else begin failures++; $error("a_inv_count: descriptors or notices of a queue miscounted"); end
  a_inv_rank : assert property (@(posedge clk) disable iff (!rst_n) l_rank)
  else begin failures++; $error("a_inv_rank: ranks of a queue not distinct or too high"); end
  a_inv_chain : assert property (@(posedge clk) disable iff (!rst_n) l_chain)
  else begin failures++; $error("a_inv_chain: head, tail or link off its rank"); end
  a_inv_stage : assert property (@(posedge clk) disable iff (!rst_n) l_stage)
  else begin failures++; $error("a_inv_stage: a stage holds a descriptor off its rank"); end
  a_inv_read : assert property (@(posedge clk) disable iff (!rst_n) l_read)
  else begin failures++; $error("a_inv_read: a stage read an old word"); end
  a_inv_track : assert property (@(posedge clk) disable iff (!rst_n) l_track)
  else begin failures++; $error("a_inv_track: tracked enqueue off its rank"); end
  a_inv_free : assert property (@(posedge clk) disable iff (!rst_n) l_free)
  else begin failures++; $error("a_inv_free: free list holds an owned or repeated descriptor"); end
  a_inv_names : assert property (@(posedge clk) disable iff (!rst_n) l_names)
  else begin failures++; $error("a_inv_names: a descriptor number beyond the pool"); end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind etm_fv_qtb etm_fv_qtb_inv u_inv (
    .clk  (clk),
    .rst_n(rst_n)
);
