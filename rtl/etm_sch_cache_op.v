// ============================================================================
// etm_sch_cache_op.v : refill and append of a cache operation
// ============================================================================

module etm_sch_cache_op (
    phase,
    pick_wr_valid,
    pick_wr_queue,
    pick_wr_rptr,
    op_valid,
    op_kind,
    op_queue,
    op_desc,
    cur,
    rptr_bank,
    op_bad,
    mid_busy,
    mid_queue_all,
    mid_owed_all,
    pend_pre_all,
    pick_hit,
    op_first,
    op_hit,
    op_idx,
    op_free_ok,
    new_tail,
    new_owed,
    burst,
    owed_add,
    pend_add,
    op_add,
    op_new,
    op_done,
    op_filled,
    op_chain,
    op_append,
    op_len_wr,
    op_slot
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer APPEND_W = HCACHE_APPEND_W;
  localparam integer DEPTH    = HCACHE_DEPTH;
  localparam integer PTR_W    = HCACHE_PTR_W;
  localparam integer UNC_W    = HCACHE_UNC_W;
  localparam integer CHAINS   = HCACHE_CHAINS;
  localparam integer CHAIN_W  = HCACHE_CHAIN_W;

  localparam [PTR_W-1:0] DEPTH_P  = DEPTH[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE  = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ZERO = {PTR_W{1'b0}};

  localparam OP_NOTICE = 1'b0;
  localparam OP_FILL   = 1'b1;

  input  wire                        phase;

  // Pick written beside the operation
  input  wire                        pick_wr_valid;
  input  wire [15:0]                 pick_wr_queue;
  input  wire [PTR_W-1:0]            pick_wr_rptr;

  // Operation and its bank reads
  input  wire                        op_valid;
  input  wire                        op_kind;
  input  wire [15:0]                 op_queue;
  input  wire [15:0]                 op_desc;
  input  wire [APPEND_W-1:0]         cur;
  input  wire [PTR_W-1:0]            rptr_bank;
  input  wire                        op_bad;

  // Chain table after the pick
  input  wire [CHAINS-1:0]           mid_busy;
  input  wire [16*CHAINS-1:0]        mid_queue_all;
  input  wire [PTR_W*CHAINS-1:0]     mid_owed_all;

  // Pending reads of every chain after the pick and the send
  input  wire [PTR_W*CHAINS-1:0]     pend_pre_all;

  // Outcome
  output wire                        pick_hit;
  output reg                         op_first;
  output reg                         op_hit;
  output reg  [CHAIN_W-1:0]          op_idx;
  output reg                         op_free_ok;
  output reg  [15:0]                 new_tail;
  output reg  [PTR_W-1:0]            new_owed;
  output reg  [PTR_W-1:0]            burst;
  output reg  [PTR_W-1:0]            owed_add;
  output reg  [PTR_W-1:0]            pend_add;
  output reg                         op_add;
  output reg                         op_new;
  output reg                         op_done;
  output reg                         op_filled;
  output reg  [CHAIN_W-1:0]          op_chain;
  output reg  [APPEND_W-1:0]         op_append;
  output reg                         op_len_wr;
  output reg  [HCACHE_IDX_W-1:0]     op_slot;

  // ==========================================================================
  // Candidates with and without the pick
  // ==========================================================================
  // The pick's outcome arrives late, so the operation is worked out for its
  // own read pointer and for every read pointer that the pick can write, and
  // the pick only selects. Candidate r is the pick's read pointer r, and
  // candidate CANDS-1 is the read pointer of the bank.
  localparam integer CANDS  = (1 << PTR_W) + 1;
  localparam integer BANK   = CANDS - 1;

  wire [PTR_W-1:0]  wptr     = cur[HCACHE_AP_WPTR_LSB+:PTR_W];
  wire [UNC_W-1:0]  uncached = cur[HCACHE_AP_UNC_LSB+:UNC_W];
  wire [15:0]       tail     = cur[HCACHE_AP_TAIL_LSB+:16];

  assign pick_hit = phase && pick_wr_valid && (pick_wr_queue == op_queue);

  // ==========================================================================
  // Chain
  // ==========================================================================
  reg [15:0]        mid_queue[0:CHAINS-1];
  reg [PTR_W-1:0]   mid_owed [0:CHAINS-1];
  reg [PTR_W-1:0]   pend_pre [0:CHAINS-1];
  reg [CHAIN_W-1:0] op_free;
  reg [PTR_W-1:0]   base_owed;
  reg [PTR_W-1:0]   pend_base;
  integer           i;

  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      mid_queue[i] = mid_queue_all[16*i+:16];
      mid_owed[i]  = mid_owed_all[PTR_W*i+:PTR_W];
      pend_pre[i]  = pend_pre_all[PTR_W*i+:PTR_W];
    end
  end

  always @(*) begin
    op_hit     = 1'b0;
    op_idx     = {CHAIN_W{1'b0}};
    op_free_ok = 1'b0;
    op_free    = {CHAIN_W{1'b0}};
    for (i = CHAINS - 1; i >= 0; i = i - 1) begin
      if (mid_busy[i] && mid_queue[i] == op_queue) begin
        op_hit = 1'b1;
        op_idx = i[CHAIN_W-1:0];
      end
      if (!mid_busy[i]) begin
        op_free_ok = 1'b1;
        op_free    = i[CHAIN_W-1:0];
      end
    end

    base_owed = op_hit ? mid_owed[op_idx] : PTR_ZERO;
    new_owed  = (op_kind == OP_NOTICE) ? base_owed : base_owed - PTR_ONE;
    op_filled = op_valid && (op_kind == OP_FILL) && op_hit;
    op_chain  = op_hit ? op_idx : op_free;
    pend_base = pend_pre[op_chain];
  end

  // ==========================================================================
  // Refill and append of each candidate
  // ==========================================================================
  // A burst never exceeds the depth, so the uncached count only takes part
  // capped at the depth, and the compares and sums stay as narrow as the
  // read pointers. The burst is the smaller of the room and what is
  // uncached and not yet asked for, both less the owed reads, so the smaller
  // of the two is chosen before the owed reads are taken off.
  wire             can_add  = op_valid && !op_bad && (op_hit || op_free_ok);
  wire [UNC_W-1:0] unc_keep = (op_kind == OP_NOTICE) ? uncached : uncached - 1'b1;
  wire [UNC_W-1:0] unc_more = (op_kind == OP_NOTICE) ? uncached + 1'b1 : uncached - 1'b1;

  // Uncached count saturated at the pointer range
  wire             unc_zero = (uncached == {UNC_W{1'b0}});
  wire             unc_ones = &uncached;
  wire [PTR_W-1:0] unc_sat  = (|uncached[UNC_W-1:PTR_W]) ? {PTR_W{1'b1}} : uncached[PTR_W-1:0];
  wire [PTR_W:0]   unc_up   = {1'b0, unc_sat} + {{PTR_W{1'b0}}, 1'b1};
  wire [PTR_W:0]   unc_down = {1'b0, unc_sat} - {{PTR_W{1'b0}}, 1'b1};

  // Wanted reads capped at the depth. An appending notice has nothing
  // uncached, and one that cannot append finds no room, so a notice with
  // nothing uncached wants nothing.
  reg [PTR_W-1:0] want;

  always @(*) begin
    if (op_kind == OP_NOTICE) begin
      if (unc_zero || unc_ones) begin
        want = PTR_ZERO;
      end else if (unc_up > {1'b0, DEPTH_P}) begin
        want = DEPTH_P;
      end else begin
        want = unc_up[PTR_W-1:0];
      end
    end else begin
      if (unc_zero || unc_down > {1'b0, DEPTH_P}) begin
        want = DEPTH_P;
      end else begin
        want = unc_down[PTR_W-1:0];
      end
    end
  end

  // Burst and sums when the wanted reads are the smaller
  wire             want_left  = (want > new_owed);
  wire [PTR_W-1:0] want_burst = want_left ? (want - new_owed) : PTR_ZERO;
  wire [PTR_W-1:0] want_owed  = want_left ? want : new_owed;
  wire [PTR_W-1:0] want_pend  = pend_base + want_burst;

  // Per candidate: first length of an empty cache, add, append, burst, owed
  // after the add, pending after the add. The room of a notice is counted
  // before its append, because a notice appends only with nothing uncached
  // and then wants no reads.
  localparam integer C_W = 3 + 3 * PTR_W;

  wire [C_W-1:0] cand[0:CANDS-1];
  wire [C_W-1:0] cand_pick[0:BANK-1];

  genvar r;
  generate
    for (r = 0; r < CANDS; r = r + 1) begin : g_cand
      localparam integer RI = r;
      wire [PTR_W-1:0] c_rptr     = (RI == BANK) ? rptr_bank : RI[PTR_W-1:0];
      wire [PTR_W-1:0] c_occ      = wptr - c_rptr;
      wire             c_append   = (op_kind == OP_NOTICE) ?
                                    (unc_zero && (c_occ < DEPTH_P)) : 1'b1;
      wire [PTR_W-1:0] c_room_occ = c_occ + {{(PTR_W - 1) {1'b0}}, op_kind};
      wire             c_has_room = ({1'b0, c_room_occ} + {1'b0, new_owed} < {1'b0, DEPTH_P});
      wire [PTR_W-1:0] c_space    = DEPTH_P - c_room_occ;
      wire [PTR_W-1:0] c_spare    = c_has_room ? (c_space - new_owed) : PTR_ZERO;
      wire             c_want     = ({1'b0, want} + {1'b0, c_room_occ} < {1'b0, DEPTH_P});
      wire [PTR_W-1:0] c_burst    = c_want ? want_burst : c_spare;
      wire [PTR_W-1:0] c_owed     = c_want ? want_owed : (c_has_room ? c_space : new_owed);
      wire [PTR_W-1:0] c_pend     = c_want ? want_pend : (pend_base + c_spare);
      wire             c_add      = can_add && (c_want ? want_left : c_has_room);

      assign cand[r] = {c_append && (c_occ == PTR_ZERO), c_add, c_append, c_burst, c_owed, c_pend};
      if (r < BANK) begin : g_pick
        assign cand_pick[r] = cand[r];
      end
    end
  endgenerate

  wire [C_W-1:0] chosen = pick_hit ? cand_pick[pick_wr_rptr] : cand[BANK];

  // ==========================================================================
  // Outcome
  // ==========================================================================
  reg do_append;

  always @(*) begin
    {op_first, op_add, do_append, burst, owed_add, pend_add} = chosen;
    new_tail  = do_append ? op_desc : tail;
    op_new    = op_add && !op_hit;
    op_done   = op_filled && (new_owed == PTR_ZERO) && !op_add;

    op_append = {APPEND_W{1'b0}};
    op_append[HCACHE_AP_WPTR_LSB+:PTR_W] = wptr + {{(PTR_W - 1) {1'b0}}, do_append};
    op_append[HCACHE_AP_UNC_LSB+:UNC_W]  = do_append ? unc_keep : unc_more;
    op_append[HCACHE_AP_TAIL_LSB+:16]    = new_tail;
    op_len_wr = op_valid && !op_bad && do_append;
    op_slot   = wptr[HCACHE_IDX_W-1:0];
  end

endmodule
