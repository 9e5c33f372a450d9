// ============================================================================
// etm_sch_cache_pick.v : refill decision of a pick
// ============================================================================

module etm_sch_cache_pick (
    clk,
    rst_n,
    pick_wr_valid,
    pick_wr_queue,
    pick_wr_rptr,
    pick_view,
    pick_bad,
    op_valid,
    op_queue,
    op_append,
    ch_busy,
    ch_queue_all,
    ch_owed_all,
    pk_valid_q,
    pk_queue_q,
    pk_word,
    pk_hit,
    pk_free_ok,
    pk_owed,
    pk_burst,
    pk_add,
    pk_new,
    pk_chain,
    mid_busy,
    mid_queue_all,
    mid_owed_all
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
  localparam [PTR_W-1:0] PTR_ZERO = {PTR_W{1'b0}};

  input  wire                      clk;
  input  wire                      rst_n;

  // Pick write and its view of the append word
  input  wire                      pick_wr_valid;
  input  wire [15:0]               pick_wr_queue;
  input  wire [PTR_W-1:0]          pick_wr_rptr;
  input  wire [APPEND_W-1:0]       pick_view;
  input  wire                      pick_bad;

  // Operation written beside the pick
  input  wire                      op_valid;
  input  wire [15:0]               op_queue;
  input  wire [APPEND_W-1:0]       op_append;

  // Chain table registers
  input  wire [CHAINS-1:0]         ch_busy;
  input  wire [16*CHAINS-1:0]      ch_queue_all;
  input  wire [PTR_W*CHAINS-1:0]   ch_owed_all;

  // Decision
  output reg                       pk_valid_q;
  output reg  [15:0]               pk_queue_q;
  output reg  [APPEND_W-1:0]       pk_word;
  output reg                       pk_hit;
  output reg                       pk_free_ok;
  output reg  [PTR_W-1:0]          pk_owed;
  output reg  [PTR_W-1:0]          pk_burst;
  output reg                       pk_add;
  output reg                       pk_new;
  output reg  [CHAIN_W-1:0]        pk_chain;

  // State after the pick
  output reg  [CHAINS-1:0]         mid_busy;
  output reg  [16*CHAINS-1:0]      mid_queue_all;
  output reg  [PTR_W*CHAINS-1:0]   mid_owed_all;

  // ==========================================================================
  // Decision registers
  // ==========================================================================
  // The pick's refill decision is taken from registers one cycle after the
  // pick, to keep it off the end of the pick compute. It is ordered after the
  // operation written beside the pick, whose result it takes by forwarding,
  // and ahead of the operation written with it. The pick's copy of the append
  // word already holds the operation written before the pick, because the
  // RAM forwards a write to a read of the same cycle.
  reg  [PTR_W-1:0]    pk_rptr_q;
  reg  [APPEND_W-1:0] pk_view_q;
  reg                 fwd_valid_q;
  reg  [15:0]         fwd_queue_q;
  reg  [APPEND_W-1:0] fwd_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_q  <= 1'b0;
      fwd_valid_q <= 1'b0;
    end else begin
      pk_valid_q  <= pick_wr_valid && !pick_bad;
      fwd_valid_q <= op_valid;
    end
  end

  always @(posedge clk) begin
    pk_queue_q  <= pick_wr_queue;
    pk_rptr_q   <= pick_wr_rptr;
    pk_view_q   <= pick_view;
    fwd_queue_q <= op_queue;
    fwd_word_q  <= op_append;
  end

  // ==========================================================================
  // Chain and burst
  // ==========================================================================
  reg  [15:0]         ch_queue[0:CHAINS-1];
  reg  [PTR_W-1:0]    ch_owed [0:CHAINS-1];
  reg  [CHAIN_W-1:0]  pk_idx;
  reg  [CHAIN_W-1:0]  pk_free;
  reg  [PTR_W-1:0]    pk_occ;
  reg  [PTR_W-1:0]    pk_room;
  reg  [PTR_W-1:0]    pk_want;
  reg  [PTR_W-1:0]    pk_unasked;
  integer             i;

  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      ch_queue[i] = ch_queue_all[16*i+:16];
      ch_owed[i]  = ch_owed_all[PTR_W*i+:PTR_W];
    end
  end

  always @(*) begin
    pk_word    = (fwd_valid_q && fwd_queue_q == pk_queue_q) ? fwd_word_q : pk_view_q;
    pk_hit     = 1'b0;
    pk_idx     = {CHAIN_W{1'b0}};
    pk_free_ok = 1'b0;
    pk_free    = {CHAIN_W{1'b0}};
    for (i = CHAINS - 1; i >= 0; i = i - 1) begin
      if (ch_busy[i] && ch_queue[i] == pk_queue_q) begin
        pk_hit = 1'b1;
        pk_idx = i[CHAIN_W-1:0];
      end
      if (!ch_busy[i]) begin
        pk_free_ok = 1'b1;
        pk_free    = i[CHAIN_W-1:0];
      end
    end

    pk_owed    = pk_hit ? ch_owed[pk_idx] : PTR_ZERO;

    // A burst never exceeds the depth, so the uncached count is capped there
    pk_want    = (pk_word[HCACHE_AP_UNC_LSB+:UNC_W] > {{(UNC_W - PTR_W) {1'b0}}, DEPTH_P}) ?
                 DEPTH_P : pk_word[HCACHE_AP_UNC_LSB+:PTR_W];
    pk_occ     = pk_word[HCACHE_AP_WPTR_LSB+:PTR_W] - pk_rptr_q;
    pk_room    = ({1'b0, pk_occ} + {1'b0, pk_owed} < {1'b0, DEPTH_P}) ?
                 (DEPTH_P - pk_occ - pk_owed) : PTR_ZERO;
    pk_unasked = (pk_want > pk_owed) ? (pk_want - pk_owed) : PTR_ZERO;
    pk_burst   = (pk_unasked < pk_room) ? pk_unasked : pk_room;
    pk_add     = pk_valid_q && (pk_burst != PTR_ZERO) && (pk_hit || pk_free_ok);
    pk_new     = pk_add && !pk_hit;
    pk_chain   = pk_hit ? pk_idx : pk_free;

    mid_busy      = ch_busy;
    mid_queue_all = ch_queue_all;
    mid_owed_all  = ch_owed_all;
    if (pk_add) begin
      mid_busy[pk_chain]                   = 1'b1;
      mid_queue_all[16*pk_chain+:16]       = pk_queue_q;
      mid_owed_all[PTR_W*pk_chain+:PTR_W]  = pk_owed + pk_burst;
    end
  end

endmodule
