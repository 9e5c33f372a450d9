// ============================================================================
// etm_tok_defs.vh : token lane operations and word layouts
// ============================================================================
// Included by the token lane modules after etm_defs.vh. Each uses a subset.
/* verilator lint_off UNUSEDPARAM */

// ----------------------------------------------------------------------------
// Lane operations
// ----------------------------------------------------------------------------
localparam integer TOK_OP_W = 3;

localparam [2:0] OP_RELEASE     = 3'd0;
localparam [2:0] OP_EVAL        = 3'd1;
localparam [2:0] OP_WRITE       = 3'd2;
localparam [2:0] OP_READ_CFG    = 3'd3;
localparam [2:0] OP_READ_BUCKET = 3'd4;
localparam [2:0] OP_REFRESH     = 3'd5;

// ----------------------------------------------------------------------------
// Configuration word
// ----------------------------------------------------------------------------
localparam integer CF_PRATE  = 0;
localparam integer CF_CRATE  = 16;
localparam integer CF_PRECIP = 32;
localparam integer CF_CRECIP = 48;
localparam integer CF_PBURST = 64;
localparam integer CF_CBURST = 76;

// ----------------------------------------------------------------------------
// State word
// ----------------------------------------------------------------------------
localparam integer ST_PEAK   = 0;
localparam integer ST_COMMIT = TOKEN_W;
localparam integer ST_TIME   = 2 * TOKEN_W;
/* verilator lint_on UNUSEDPARAM */
