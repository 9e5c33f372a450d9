// ============================================================================
// etm_fv_dsc_inv.sv : strengthening invariants of the free-list induction
// ============================================================================
// Bound into the store harness. Every place that can hold a free descriptor
// is one entry below: the free list RAM, the read in flight, the prefetch
// FIFO and the output. Valid entries are distinct, below the fresh counter
// and not allocated. The names refer upwards to the harness (u_dut, held_q)
// and to the free-list checker bound into the store.

// Lemma terms feed either the proof or the simulation branch.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_dsc_inv (
    input wire clk,
    input wire rst_n
);

  `include "etm_params.vh"
  `include "etm_defs.vh"
  `include "etm_ecc.vh"

  localparam integer ND = NUM_DESCRIPTORS;
  localparam integer DI = DESC_IDX_W;
  localparam integer PREFETCH_SLOTS = 4;
  localparam integer ENTRIES = ND + PREFETCH_SLOTS + 2;
  localparam integer FREE_CODE_W = DESC_W + ecc_check_bits(DESC_W) + 1;

  wire [COUNT_W-1:0] fresh = u_dut.fresh_q;
  wire [COUNT_W-1:0] queued = u_dut.free_count_q;
  wire [DI-1:0] queue_rd = u_dut.free_rd_ptr_q;
  wire [DI-1:0] queue_wr = u_dut.free_wr_ptr_q;
  wire [1:0] pre_rd = u_dut.u_prefetch_fifo.rd_ptr_q;
  wire [1:0] pre_wr = u_dut.u_prefetch_fifo.wr_ptr_q;
  wire [2:0] pre_count = u_dut.u_prefetch_fifo.count_q;
  wire [ND-1:0] owned = u_dut.u_fv_chk.owned_q;
  wire clearing = u_dut.u_free_ram.clearing;

  // ==========================================================================
  // Free list RAM: code words only, so the decoded entry is the stored one
  // ==========================================================================
  wire [ND*FREE_CODE_W-1:0] free_words;
  wire codes;

  genvar g;
  generate
    for (g = 0; g < ND; g = g + 1) begin : g_word
      assign free_words[g*FREE_CODE_W+:FREE_CODE_W] = u_dut.u_free_ram.u_ram.g_flops.mem[g];
    end
  endgenerate

  etm_fv_ecc_inv #(.DEPTH(ND), .WIDTH(DESC_W), .CODE_W(FREE_CODE_W), .ADDR_W(DI)) u_free_codes (
      .words(free_words), .clearing(clearing), .clear_addr(u_dut.u_free_ram.clear_addr),
      .fix_valid(u_dut.u_free_ram.fix_valid_q),
      .reading(u_dut.u_free_ram.read_q || u_dut.u_free_ram.scrub_q),
      .read_code(u_dut.u_free_ram.read_code), .ok(codes));

  // Nothing is queued in the free list while it clears
  wire l_clearing = !clearing || (queued == 0 && !u_dut.free_read_q && !u_dut.u_free_ram.scrub_q);

  // ==========================================================================
  // Free places
  // ==========================================================================
  reg [DESC_W-1:0]  entry[0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_valid;
  reg [COUNT_W-1:0] owned_sum;
  reg [DI-1:0]      queue_offset;
  reg [1:0]         pre_offset;
  reg               l_owned;
  reg               l_entries;
  integer k;
  integer m;

  always @(*) begin
    owned_sum = {COUNT_W{1'b0}};
    l_owned   = 1'b1;
    for (k = 0; k < ND; k = k + 1) begin
      owned_sum       = owned_sum + COUNT_W'(owned[k]);
      queue_offset    = DI'(k) - queue_rd;
      entry[k]        = free_words[k*FREE_CODE_W+:DESC_W];
      entry_valid[k]  = {1'b0, queue_offset} < queued;
      if (owned[k] && k >= fresh) l_owned = 1'b0;
    end
    for (k = 0; k < PREFETCH_SLOTS; k = k + 1) begin
      pre_offset                = 2'(k) - pre_rd;
      entry[ND+k]               = u_dut.u_prefetch_fifo.slot_q[k];
      entry_valid[ND+k]         = {1'b0, pre_offset} < pre_count;
    end
    entry[ENTRIES-2]       = u_dut.free_rd_data;
    entry_valid[ENTRIES-2] = u_dut.free_read_q;
    entry[ENTRIES-1]       = u_dut.dsc_free_desc;
    entry_valid[ENTRIES-1] = u_dut.dsc_free_valid;
  end

  always @(*) begin
    l_entries = 1'b1;
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (entry_valid[k]) begin
        if (entry[k] >= fresh || owned[entry[k][DI-1:0]]) l_entries = 1'b0;
        for (m = k + 1; m < ENTRIES; m = m + 1) begin
          if (entry_valid[m] && entry[m] == entry[k]) l_entries = 1'b0;
        end
      end
    end
  end

  wire l_shadow = (etm_fv_dsc.held_q == owned);
  wire l_count = (owned_sum == u_dut.u_fv_chk.owned_total);
  wire l_fresh = (fresh <= ND);
  wire l_queue = (queued <= ND) && (queue_wr == queue_rd + queued[DI-1:0]);
  // A read is issued only while the prefetch FIFO has room for it
  wire l_prefetch = (pre_count + 3'(u_dut.free_read_q) <= PREFETCH_SLOTS) &&
                    (pre_wr == pre_rd + pre_count[1:0]);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      inv_codes : assert (codes);
      inv_clearing : assert (l_clearing);
      inv_shadow : assert (l_shadow);
      inv_count : assert (l_count);
      inv_fresh : assert (l_fresh);
      inv_queue : assert (l_queue);
      inv_prefetch : assert (l_prefetch);
      inv_owned : assert (l_owned);
      inv_entries : assert (l_entries);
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
    if (rst_n) checks <= checks + 9;
  end

  a_inv_codes : assert property (@(posedge clk) disable iff (!rst_n) codes)
  else begin failures++; $error("a_inv_codes: a free-list word is not a code word"); end
  a_inv_clearing : assert property (@(posedge clk) disable iff (!rst_n) l_clearing)
  else begin failures++; $error("a_inv_clearing: free list in use during the clear"); end
  a_inv_shadow : assert property (@(posedge clk) disable iff (!rst_n) l_shadow)
  else begin failures++; $error("a_inv_shadow: harness and checker disagree on ownership"); end
  a_inv_count : assert property (@(posedge clk) disable iff (!rst_n) l_count)
  else begin failures++; $error("a_inv_count: allocated count differs from the owned set"); end
  a_inv_fresh : assert property (@(posedge clk) disable iff (!rst_n) l_fresh)
  else begin failures++; $error("a_inv_fresh: fresh counter beyond the pool"); end
  a_inv_queue : assert property (@(posedge clk) disable iff (!rst_n) l_queue)
  else begin failures++; $error("a_inv_queue: free-list RAM pointers and count disagree"); end
  a_inv_prefetch : assert property (@(posedge clk) disable iff (!rst_n) l_prefetch)
  else begin failures++; $error("a_inv_prefetch: prefetch FIFO pointers and count disagree"); end
  a_inv_owned : assert property (@(posedge clk) disable iff (!rst_n) l_owned)
  else begin failures++; $error("a_inv_owned: an allocated descriptor at or above fresh"); end
  a_inv_entries : assert property (@(posedge clk) disable iff (!rst_n) l_entries)
  else begin failures++; $error("a_inv_entries: a free place holds a bad descriptor"); end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind etm_fv_dsc etm_fv_dsc_inv u_inv (
    .clk  (clk),
    .rst_n(rst_n)
);
