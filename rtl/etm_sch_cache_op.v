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
    pick_hit,
    occ,
    op_hit,
    op_idx,
    op_free_ok,
    do_append,
    new_tail,
    new_owed,
    burst,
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

  // Outcome
  output wire                        pick_hit;
  output wire [PTR_W-1:0]            occ;
  output reg                         op_hit;
  output reg  [CHAIN_W-1:0]          op_idx;
  output reg                         op_free_ok;
  output reg                         do_append;
  output reg  [15:0]                 new_tail;
  output reg  [PTR_W-1:0]            new_owed;
  output reg  [PTR_W-1:0]            burst;
  output reg                         op_add;
  output reg                         op_new;
  output reg                         op_done;
  output reg                         op_filled;
  output reg  [CHAIN_W-1:0]          op_chain;
  output reg  [APPEND_W-1:0]         op_append;
  output reg                         op_len_wr;
  output reg  [HCACHE_IDX_W-1:0]     op_slot;

  function automatic [PTR_W-1:0] smaller(input [PTR_W-1:0] space, input [UNC_W-1:0] wanted);
    begin
      if (wanted < {{(UNC_W - PTR_W) {1'b0}}, space}) begin
        smaller = wanted[PTR_W-1:0];
      end else begin
        smaller = space;
      end
    end
  endfunction

  // ==========================================================================
  // Occupancy with and without the pick
  // ==========================================================================
  // The pick's outcome arrives late, so the operation is worked out both
  // with and without the pick's read pointer, and the pick selects.
  wire [PTR_W-1:0]  wptr     = cur[HCACHE_AP_WPTR_LSB+:PTR_W];
  wire [UNC_W-1:0]  uncached = cur[HCACHE_AP_UNC_LSB+:UNC_W];
  wire [15:0]       tail     = cur[HCACHE_AP_TAIL_LSB+:16];
  wire [PTR_W-1:0]  occ_bank = wptr - rptr_bank;
  wire [PTR_W-1:0]  occ_pick = wptr - pick_wr_rptr;

  assign pick_hit = phase && pick_wr_valid && (pick_wr_queue == op_queue);
  assign occ      = pick_hit ? occ_pick : occ_bank;

  // ==========================================================================
  // Chain, burst and append word
  // ==========================================================================
  reg [15:0]        mid_queue[0:CHAINS-1];
  reg [PTR_W-1:0]   mid_owed [0:CHAINS-1];
  reg [CHAIN_W-1:0] op_free;
  reg [UNC_W-1:0]   new_unc;
  reg [PTR_W-1:0]   base_owed;

  reg [PTR_W-1:0]   try_occ   [0:1];
  reg               try_append[0:1];
  reg [UNC_W-1:0]   try_unc   [0:1];
  reg [PTR_W-1:0]   try_new_occ;
  reg [PTR_W-1:0]   try_room;
  reg [UNC_W-1:0]   try_unasked;
  reg [PTR_W-1:0]   try_burst [0:1];
  reg               try_add   [0:1];
  integer           i;
  integer           v;

  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      mid_queue[i] = mid_queue_all[16*i+:16];
      mid_owed[i]  = mid_owed_all[PTR_W*i+:PTR_W];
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

    // Request what is uncached and not yet asked for, as far as it fits
    try_occ[0] = occ_bank;
    try_occ[1] = occ_pick;
    for (v = 0; v < 2; v = v + 1) begin
      if (op_kind == OP_NOTICE) begin
        try_append[v] = (uncached == {UNC_W{1'b0}}) && (try_occ[v] < DEPTH_P);
        try_unc[v]    = try_append[v] ? uncached : uncached + 1'b1;
      end else begin
        try_append[v] = 1'b1;
        try_unc[v]    = uncached - 1'b1;
      end
      try_new_occ  = try_occ[v] + {{(PTR_W - 1) {1'b0}}, try_append[v]};
      try_room     = ({1'b0, try_new_occ} + {1'b0, new_owed} < {1'b0, DEPTH_P}) ?
                     (DEPTH_P - try_new_occ - new_owed) : PTR_ZERO;
      try_unasked  = (try_unc[v] > {{(UNC_W - PTR_W) {1'b0}}, new_owed}) ?
                     (try_unc[v] - {{(UNC_W - PTR_W) {1'b0}}, new_owed}) : {UNC_W{1'b0}};
      try_burst[v] = smaller(try_room, try_unasked);
      try_add[v]   = op_valid && !op_bad && (try_burst[v] != PTR_ZERO) && (op_hit || op_free_ok);
    end

    do_append = pick_hit ? try_append[1] : try_append[0];
    new_unc   = pick_hit ? try_unc[1] : try_unc[0];
    burst     = pick_hit ? try_burst[1] : try_burst[0];
    op_add    = pick_hit ? try_add[1] : try_add[0];
    new_tail  = do_append ? op_desc : tail;
    op_new    = op_add && !op_hit;
    op_done   = op_filled && (new_owed == PTR_ZERO) && !op_add;

    op_append = {APPEND_W{1'b0}};
    op_append[HCACHE_AP_WPTR_LSB+:PTR_W] = wptr + {{(PTR_W - 1) {1'b0}}, do_append};
    op_append[HCACHE_AP_UNC_LSB+:UNC_W]  = new_unc;
    op_append[HCACHE_AP_TAIL_LSB+:16]    = new_tail;
    op_len_wr = op_valid && !op_bad && do_append;
    op_slot   = wptr[HCACHE_IDX_W-1:0];
  end

endmodule
