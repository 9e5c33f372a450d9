// ============================================================================
// etm_defs.vh : stream, record, table and register layouts
// ============================================================================
// Every module includes all of these and uses a subset, so unused
// parameters are not reported here.
/* verilator lint_off UNUSEDPARAM */
// Included inside module bodies after etm_params.vh. Fields are given as
// least significant bit and width; a field F of record R is
// R[F_LSB +: F_W].

// ----------------------------------------------------------------------------
// Enqueue and dequeue TDATA, free-return TDATA
// ----------------------------------------------------------------------------
localparam integer ENQ_HANDLE_LSB = 0;
localparam integer ENQ_QUEUE_LSB  = 32;
localparam integer ENQ_LEN_LSB    = 48;
localparam integer ENQ_COLOR_LSB  = 62;
localparam integer ENQ_W          = 64;
localparam integer FREE_W         = 32;

// ----------------------------------------------------------------------------
// Colors and drop reasons
// ----------------------------------------------------------------------------
localparam [1:0] COLOR_GREEN  = 2'd0;
localparam [1:0] COLOR_YELLOW = 2'd1;
localparam [1:0] COLOR_RED    = 2'd2;
localparam [1:0] COLOR_BAD    = 2'd3;

localparam integer REASON_W = 4;
localparam [3:0] DROP_NONE           = 4'd0;
localparam [3:0] DROP_INVALID_QUEUE  = 4'd1;
localparam [3:0] DROP_ZERO_LENGTH    = 4'd2;
localparam [3:0] DROP_OVERSIZE       = 4'd3;
localparam [3:0] DROP_COLOR          = 4'd4;
localparam [3:0] DROP_QUEUE_DISABLED = 4'd5;
localparam [3:0] DROP_QUEUE_STATIC   = 4'd6;
localparam [3:0] DROP_QUEUE_DYNAMIC  = 4'd7;
localparam [3:0] DROP_SUB_STATIC     = 4'd8;
localparam [3:0] DROP_POOL           = 4'd9;
localparam [3:0] DROP_NO_DESCRIPTOR  = 4'd10;
localparam [3:0] DROP_CLOSED         = 4'd11;

// Drop event word, as read from the EVENT register
localparam integer EVT_QUEUE_LSB  = 0;
localparam integer EVT_REASON_LSB = 16;
localparam integer EVT_COLOR_LSB  = 20;
localparam integer EVT_VALID_BIT  = 31;
localparam integer EVT_W          = 22;

// ----------------------------------------------------------------------------
// Bands and wake-up kinds
// ----------------------------------------------------------------------------
localparam [1:0] BAND_NONE      = 2'd0;
localparam [1:0] BAND_PRIO      = 2'd1;
localparam [1:0] BAND_COMMITTED = 2'd2;
localparam [1:0] BAND_EXCESS    = 2'd3;

localparam WAKE_PEAK      = 1'b0;
localparam WAKE_COMMITTED = 1'b1;

// Levels of the token engine lanes and wheels
localparam [1:0] LEVEL_QUEUE = 2'd0;
localparam [1:0] LEVEL_SUB   = 2'd1;
localparam [1:0] LEVEL_GROUP = 2'd2;

// ----------------------------------------------------------------------------
// Head-length cache of the scheduler
// ----------------------------------------------------------------------------
// Pointers carry one bit above the entry index, so full and empty differ.
// The append word is shared by the cache and the subscriber level. Refill
// reads owed by a queue are counted in its chain, not in the append word.
localparam integer HCACHE_DEPTH       = 8;
localparam integer HCACHE_IDX_W       = 3;
localparam integer HCACHE_PTR_W       = HCACHE_IDX_W + 1;
localparam integer HCACHE_UNC_W       = 17;
localparam integer HCACHE_AP_WPTR_LSB = 0;
localparam integer HCACHE_AP_UNC_LSB  = HCACHE_AP_WPTR_LSB + HCACHE_PTR_W;
localparam integer HCACHE_AP_TAIL_LSB = HCACHE_AP_UNC_LSB + HCACHE_UNC_W;
localparam integer HCACHE_APPEND_W    = HCACHE_AP_TAIL_LSB + 16;

// Refill chains, shared by the cache and the descriptor store
localparam integer HCACHE_CHAINS      = 8;
localparam integer HCACHE_CHAIN_W     = 3;

// ----------------------------------------------------------------------------
// Decision record (scheduler to queue table, and the decision monitor)
// ----------------------------------------------------------------------------
localparam integer DEC_TAG_LSB    = 0;
localparam integer DEC_PORT_LSB   = 7;
localparam integer DEC_PRIO_BIT   = 9;    // credit class: priority staging
localparam integer DEC_GROUP_LSB  = 10;
localparam integer DEC_SUB_LSB    = 19;
localparam integer DEC_QUEUE_LSB  = 33;
localparam integer DEC_LEN_LSB    = 49;
localparam integer DEC_DEBIT_LSB  = 63;
localparam integer DEC_CFLAG_LSB  = 78;   // committed service: queue, sub, group
localparam integer DEC_GBAND_LSB  = 81;   // band of the group at its port
localparam integer DEC_SBAND_LSB  = 83;   // band of the subscriber in its group
localparam integer DEC_QBAND_LSB  = 85;   // band of the queue in its subscriber
localparam integer DEC_W          = 87;

// ----------------------------------------------------------------------------
// Fetched record (queue table to dequeue arbiter) and release record
// ----------------------------------------------------------------------------
// The decision record sits in the low DEC_W bits.
localparam integer FET_DESC_LSB   = 87;
localparam integer FET_HANDLE_LSB = 103;
localparam integer FET_COLOR_LSB  = 135;
localparam integer FET_ERR_BIT    = 137;
localparam integer FET_W          = 138;

// ----------------------------------------------------------------------------
// Configuration tables
// ----------------------------------------------------------------------------
localparam integer TBL_ID_W = 4;
localparam [3:0] TBL_QUEUE_CFG    = 4'd0;
localparam [3:0] TBL_SUB_CFG      = 4'd1;
localparam [3:0] TBL_GROUP_CFG    = 4'd2;
localparam [3:0] TBL_QUEUE_BUCKET = 4'd3;
localparam [3:0] TBL_SUB_BUCKET   = 4'd4;
localparam [3:0] TBL_GROUP_BUCKET = 4'd5;
localparam [3:0] TBL_QUEUE_STATS  = 4'd6;
localparam [3:0] TBL_SUB_STATS    = 4'd7;
localparam [3:0] TBL_QUEUE_DROPS  = 4'd8;
localparam [3:0] TBL_SUB_DROPS    = 4'd9;
localparam [3:0] TBL_QUEUE_SHADOW = 4'd10;
localparam [3:0] TBL_SUB_SHADOW   = 4'd11;
localparam [3:0] TBL_GROUP_SHADOW = 4'd12;

localparam integer TBL_DATA_W = 128;

// Entry bit positions (bit n is bit n%32 of TBL_DATA[n/32])
localparam integer TE_QSTATIC_LSB   = 0;     // queue static maximum, 17 bits
localparam integer TE_QENABLE_BIT   = 31;
localparam integer TE_GROUP_LSB     = 0;     // subscriber's group, 9 bits
localparam integer TE_PRIO_EN_BIT   = 16;    // subscriber's priority enable
localparam integer TE_ADJ_LSB       = 24;    // encapsulation adjustment, signed
localparam integer TE_PORT_LSB      = 0;     // group's port, 2 bits
localparam integer TE_PRATE_LSB     = 32;    // peak rate code
localparam integer TE_CRATE_LSB     = 48;    // committed rate code
localparam integer TE_PBURST_LSB    = 64;    // peak burst code
localparam integer TE_CBURST_LSB    = 80;    // committed burst code
localparam integer TE_WEIGHT_LSB    = 96;
localparam integer TE_SSTATIC_LSB   = 104;   // subscriber static maximum, 17 bits

// Bucket entries (read only)
localparam integer TE_BC_LSB        = 0;     // committed whole bytes, signed 32
localparam integer TE_BP_LSB        = 32;    // peak whole bytes, signed 32
localparam integer TE_BTS_LSB       = 64;    // timestamp
localparam integer TE_BCFRAC_LSB    = 96;
localparam integer TE_BPFRAC_LSB    = 104;

// Counter entries (read only)
localparam integer TE_PACKETS_LSB   = 0;     // packets, 64 bits
localparam integer TE_BYTES_LSB     = 64;    // bytes, 64 bits

// Shadow word: the rate, burst and weight fields of an entry, stored XOR
// SHD_RESET so that the cleared RAM reads as the reset configuration
localparam integer SHD_W            = 64;
localparam integer SHD_PRATE_LSB    = 0;
localparam integer SHD_CRATE_LSB    = 16;
localparam integer SHD_PBURST_LSB   = 32;
localparam integer SHD_CBURST_LSB   = 44;
localparam integer SHD_WEIGHT_LSB   = 56;
localparam [63:0] SHD_RESET         = 64'h01FF_FFFF_0000_FFFF;

// Table command results
localparam integer TBL_RESULT_W  = 3;
localparam [2:0] TBL_OK        = 3'd0;
localparam [2:0] TBL_BAD_INDEX = 3'd1;
localparam [2:0] TBL_NODE_BUSY = 3'd2;
localparam [2:0] TBL_BAD_TABLE = 3'd3;
localparam [2:0] TBL_ECC_ERROR = 3'd4;   // shadow word uncorrectable

// ----------------------------------------------------------------------------
// Rate, reciprocal and burst codes
// ----------------------------------------------------------------------------
// rate      = (2048 + F) * 2^(E - 29) bytes per cycle, E in 1..30
// reciprocal = (2048 + F) * 2^(E - 19) cycles per byte
// burst     = (256 + F) * 2^E bytes
localparam integer CODE_EXP_W     = 5;
localparam integer CODE_FRAC_W    = 11;
localparam integer RATE_BIAS      = 29;
localparam integer RECIP_BIAS     = 19;
localparam integer BURST_EXP_W    = 4;
localparam integer BURST_FRAC_W   = 8;
localparam [15:0] RATE_ZERO       = 16'h0000;
localparam [15:0] RATE_UNLIMITED  = 16'hFFFF;
localparam [15:0] RECIP_ZERO      = 16'h0000;   // unlimited rate: no wait
localparam [15:0] RECIP_NEVER     = 16'hFFFF;   // zero rate: parked until changed
localparam [HR_W-1:0] HR_UNLIMITED = {1'b0, {(HR_W - 1) {1'b1}}};   // peak headroom, unlimited rate
localparam [11:0] BURST_MAX       = 12'hFFF;
localparam signed [TOKEN_W-1:0] TOKEN_FLOOR = -(34'sd1 <<< 32);   // -2^24 bytes
// Lowest bucket in operation: every decision in flight through a node at the
// largest debit, 20 x 16,765 bytes. An uncorrectable bucket word takes it.
localparam integer DEBT_MAX_BYTES = (PRIO_CREDIT + NORMAL_CREDIT) * (MAX_LEN_LIMIT + 127 + 255);
localparam signed [TOKEN_W-1:0] TOKEN_LOWEST = -($signed(DEBT_MAX_BYTES[TOKEN_W-9:0]) <<< 8);

// Wheel geometry
localparam integer FINE_SLOTS        = 4096;
localparam integer FINE_SLOT_CYCLES  = 16;
localparam integer COARSE_SLOTS      = 4096;
localparam integer COARSE_SLOT_CYCLES = 65536;

// ----------------------------------------------------------------------------
// AXI4-Lite register map (byte addresses)
// ----------------------------------------------------------------------------
localparam integer AXI_ADDR_W = 16;
localparam [15:0] REG_ID           = 16'h0000;
localparam [15:0] REG_BUILD        = 16'h0004;
localparam [15:0] REG_CTRL         = 16'h0008;
localparam [15:0] REG_STATUS       = 16'h000C;
localparam [15:0] REG_MAX_LEN      = 16'h0010;
localparam [15:0] REG_POOL_SIZE    = 16'h0014;
localparam [15:0] REG_PRIO_RESERVE = 16'h0018;
localparam [15:0] REG_DYN_SHIFT    = 16'h001C;
localparam [15:0] REG_INT_STATUS   = 16'h0020;
localparam [15:0] REG_INT_ENABLE   = 16'h0024;
localparam [15:0] REG_EVENT        = 16'h0028;
localparam [15:0] REG_EVENT_LOST   = 16'h002C;
localparam [15:0] REG_DROP_INVALID = 16'h0030;
localparam [15:0] REG_TIME         = 16'h0034;
localparam [15:0] REG_TBL_CMD      = 16'h0080;
localparam [15:0] REG_TBL_INDEX    = 16'h0084;
localparam [15:0] REG_TBL_STATUS   = 16'h0088;
localparam [15:0] REG_TBL_DATA0    = 16'h0090;
localparam [15:0] REG_TBL_DATA1    = 16'h0094;
localparam [15:0] REG_TBL_DATA2    = 16'h0098;
localparam [15:0] REG_TBL_DATA3    = 16'h009C;
localparam [15:0] REG_SHD_COMMIT   = 16'h00A0;
localparam [15:0] REG_SHD_STATUS   = 16'h00A4;
localparam [15:0] REG_SHD_ERROR    = 16'h00A8;
localparam [15:0] REG_PORT_BASE    = 16'h0100;   // + 16 x port
localparam [15:0] REG_PORT_RATE    = 16'h0000;
localparam [15:0] REG_PORT_BURST   = 16'h0004;
localparam [15:0] REG_PORT_OVERHEAD = 16'h0008;
localparam [15:0] REG_PORT_QUANTUM = 16'h000C;
localparam [15:0] REG_ECC_BASE     = 16'h0200;   // + 8 x table
localparam [15:0] REG_ECC_COUNT    = 16'h0000;
localparam [15:0] REG_ECC_ADDR     = 16'h0004;
localparam [15:0] REG_CLOSED_COUNT = 16'h0300;
localparam [15:0] REG_CLOSED_NODE  = 16'h0340;   // + 4 x (8 x level + slot)

// Closed-node lists and the CLOSED_COUNT fields
localparam integer CLOSED_SLOTS      = 8;
localparam integer CLOSED_LEVELS     = 3;
localparam integer CLOSED_COUNT_W    = 4;
localparam integer CLOSED_LOST_W     = 8;
localparam integer CLOSED_LOST_LSB   = 24;

localparam [31:0] ETM_ID_VALUE     = 32'h45544D10;

// SHD_COMMIT, SHD_STATUS and SHD_ERROR fields
localparam integer SHD_INDEX_LSB    = 0;
localparam integer SHD_LEVEL_LSB    = 16;
localparam integer SHD_QUEUED_LSB   = 0;
localparam integer SHD_QUEUED_W     = 4;
localparam integer SHD_FULL_BIT     = 8;
localparam integer SHD_REPEAT_BIT   = 9;
localparam integer SHD_ERROR_BIT    = 10;
localparam integer SHD_APPLIED_LSB  = 16;
localparam integer SHD_APPLIED_W    = 16;
localparam integer SHD_QUEUE_DEPTH  = 8;

// Interrupt causes (INT_STATUS and INT_ENABLE bits)
localparam integer INT_EVENT       = 0;
localparam integer INT_EVENT_LOST  = 1;
localparam integer INT_FATAL       = 2;
localparam integer INT_ECC_CORR    = 3;
localparam integer INT_ECC_UNCORR  = 4;
localparam integer INT_INIT_DONE   = 5;
localparam integer INT_W           = 6;

// ----------------------------------------------------------------------------
// Memory protection
// ----------------------------------------------------------------------------
// Status bus of one protected table, from its RAM wrapper to the registers
localparam integer ECC_COUNT_W        = 16;
localparam integer ECC_ADDR_W         = 16;
localparam integer ECC_ST_CORR_LSB    = 0;
localparam integer ECC_ST_UNCORR_LSB  = 16;
localparam integer ECC_ST_ADDR_LSB    = 32;
localparam integer ECC_ST_VALID_BIT   = 48;
localparam integer ECC_ST_KIND_BIT    = 49;   // captured error is uncorrectable
localparam integer ECC_ST_CORR_EVT    = 50;
localparam integer ECC_ST_UNCORR_EVT  = 51;
localparam integer ECC_ST_W           = 52;

// Table numbers of the ECC register block
localparam integer ECC_TABLES         = 16;
localparam integer ECC_TBL_DSC_DATA   = 0;
localparam integer ECC_TBL_DSC_FREE   = 1;
localparam integer ECC_TBL_DSC_FLINK  = 2;
localparam integer ECC_TBL_DSC_RLINK  = 3;
localparam integer ECC_TBL_QTB_DEPTH  = 4;
localparam integer ECC_TBL_QTB_HEAD   = 5;
localparam integer ECC_TBL_QTB_TAIL   = 6;
localparam integer ECC_TBL_TOK_QSTATE = 7;
localparam integer ECC_TBL_TOK_QCFG   = 8;
localparam integer ECC_TBL_TOK_SSTATE = 9;
localparam integer ECC_TBL_TOK_SCFG   = 10;
localparam integer ECC_TBL_TOK_GSTATE = 11;
localparam integer ECC_TBL_TOK_GCFG   = 12;
localparam integer ECC_TBL_SCH_APPEND = 13;
localparam integer ECC_TBL_SCH_APPCPY = 14;
localparam integer ECC_DSC_TABLES     = 4;    // data, free list, both link copies
localparam integer ECC_QTB_TABLES     = 3;
localparam integer ECC_TOK_TABLES     = 6;    // state and configuration by level
localparam integer ECC_SCH_TABLES     = 2;    // append word and its copy
localparam integer ECC_TBL_CFG_SHADOW = 15;   // queue, subscriber and group shadows
/* verilator lint_on UNUSEDPARAM */
