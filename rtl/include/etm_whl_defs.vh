// ============================================================================
// etm_whl_defs.vh : wheel lane geometry, words and operations
// ============================================================================
// Included by the wheel lane modules after etm_defs.vh. NUM_NODES must be
// declared ahead of it, because the node and link widths follow from it.
/* verilator lint_off UNUSEDPARAM */

// ----------------------------------------------------------------------------
// Geometry
// ----------------------------------------------------------------------------
localparam integer NODE_W      = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
localparam integer CYCLE_BITS  = $clog2(FINE_SLOT_CYCLES);
localparam integer FINE_W      = $clog2(FINE_SLOTS);
localparam integer COARSE_W    = $clog2(COARSE_SLOTS);
localparam integer SLOT_W      = TIME_W - CYCLE_BITS;
localparam integer LISTS       = FINE_SLOTS + COARSE_SLOTS;
localparam integer LIST_W      = $clog2(LISTS);
localparam integer INIT_COUNT  = (LISTS > NUM_NODES) ? LISTS : NUM_NODES;
localparam integer INIT_W      = $clog2(INIT_COUNT);
localparam integer INIT_LAST_I = INIT_COUNT - 1;
localparam [INIT_W:0] INIT_LAST  = INIT_LAST_I[INIT_W:0];
localparam [INIT_W:0] INIT_NODES = NUM_NODES[INIT_W:0];

// ----------------------------------------------------------------------------
// Table words
// ----------------------------------------------------------------------------
// Entry word: pending, stale, exact, cancelled, retimed, listed, the
// epoch of its list when appended, and that list
localparam integer ENTRY_W     = LIST_W + 7;
localparam integer PENDING_BIT = LIST_W + 6;
localparam integer STALE_BIT   = LIST_W + 5;
localparam integer EXACT_BIT   = LIST_W + 4;
localparam integer CANCEL_BIT  = LIST_W + 3;
localparam integer RETIME_BIT  = LIST_W + 2;
localparam integer LISTED_BIT  = LIST_W + 1;
localparam integer EPOCH_BIT   = LIST_W;

// Link word in the head and next tables: due slot, node
localparam integer LINK_W      = SLOT_W + NODE_W;

// Previous word: valid, node. Tail word: list epoch, valid, node.
localparam integer PREV_W      = NODE_W + 1;
localparam integer TAIL_W      = NODE_W + 2;

// ----------------------------------------------------------------------------
// Queues and credits
// ----------------------------------------------------------------------------
localparam integer QUEUE_DEPTH  = 4;
localparam integer EVAL_CREDITS = 4;
localparam integer OUT_W        = $clog2(EVAL_CREDITS + 1);
localparam integer FILL_W       = $clog2(QUEUE_DEPTH + 1) + 1;
localparam [FILL_W-1:0] QUEUE_LIMIT  = QUEUE_DEPTH[FILL_W-1:0];
localparam [OUT_W:0]    CREDIT_LIMIT = EVAL_CREDITS[OUT_W:0];

localparam integer INS_W    = NODE_W + SLOT_W + 3;
localparam integer RESULT_W = HR_W + SLOT_W + 1;

// ----------------------------------------------------------------------------
// Operations
// ----------------------------------------------------------------------------
localparam [3:0] OP_NONE     = 4'd0;
localparam [3:0] OP_INSERT   = 4'd1;
localparam [3:0] OP_UNLINK   = 4'd2;
localparam [3:0] OP_RESULT   = 4'd3;
localparam [3:0] OP_MOVE     = 4'd4;
localparam [3:0] OP_DRAIN    = 4'd5;

// Detach, issued beside any operation that leaves the slot tables free
localparam [1:0] DETACH_NONE   = 2'd0;
localparam [1:0] DETACH_FINE   = 2'd1;
localparam [1:0] DETACH_COARSE = 2'd2;
/* verilator lint_on UNUSEDPARAM */
