// ============================================================================
// etm_params.vh : build parameters and derived widths
// ============================================================================
// Every module includes all of these and uses a subset, so unused
// parameters are not reported here.
/* verilator lint_off UNUSEDPARAM */
// Included inside every module body. A build point overrides the defaults
// with +define+ in its file list.

`ifndef ETM_NUM_SUBSCRIBERS
`define ETM_NUM_SUBSCRIBERS 16384
`endif
`ifndef ETM_QUEUES_PER_SUBSCRIBER
`define ETM_QUEUES_PER_SUBSCRIBER 4
`endif
`ifndef ETM_NUM_DESCRIPTORS
`define ETM_NUM_DESCRIPTORS 65536
`endif

// ----------------------------------------------------------------------------
// Build point
// ----------------------------------------------------------------------------
localparam integer NUM_SUBSCRIBERS       = `ETM_NUM_SUBSCRIBERS;
localparam integer QUEUES_PER_SUBSCRIBER = `ETM_QUEUES_PER_SUBSCRIBER;
localparam integer NUM_DESCRIPTORS       = `ETM_NUM_DESCRIPTORS;
localparam integer NUM_GROUPS            = 512;
localparam integer NUM_PORTS             = 4;
localparam integer NUM_QUEUES            = NUM_SUBSCRIBERS * QUEUES_PER_SUBSCRIBER;

// ----------------------------------------------------------------------------
// Index widths of the built tables
// ----------------------------------------------------------------------------
localparam integer SUB_IDX_W   = $clog2(NUM_SUBSCRIBERS);
localparam integer CLASS_IDX_W = $clog2(QUEUES_PER_SUBSCRIBER);  // 0 for one queue
localparam integer CLASS_W     = (CLASS_IDX_W > 0) ? CLASS_IDX_W : 1;
localparam integer QUEUE_IDX_W = $clog2(NUM_QUEUES);
localparam integer DESC_IDX_W  = $clog2(NUM_DESCRIPTORS);
localparam integer GROUP_IDX_W = 9;
localparam integer PORT_IDX_W  = 2;

// ----------------------------------------------------------------------------
// Field widths on buses (fixed over every build point)
// ----------------------------------------------------------------------------
localparam integer HANDLE_W     = 32;
localparam integer QUEUE_W      = 16;
localparam integer SUB_W        = 14;
localparam integer GROUP_W      = 9;
localparam integer PORT_W       = 2;
localparam integer DESC_W       = 16;
localparam integer LEN_W        = 14;
localparam integer COLOR_W      = 2;
localparam integer COUNT_W      = 17;   // up to 65,536 descriptors
localparam integer DEBIT_W      = 15;
localparam integer TAG_W        = 7;
localparam integer TIME_W       = 32;
localparam integer TOKEN_W      = 34;   // signed bytes, 8 fraction bits
localparam integer TOKEN_FRAC_W = 8;
localparam integer HR_W         = 26;   // signed whole bytes
localparam integer RATE_CODE_W  = 16;
localparam integer BURST_CODE_W = 12;
localparam integer WEIGHT_W     = 8;
localparam integer ADJ_W        = 8;    // signed encapsulation adjustment
localparam integer OVERHEAD_W   = 8;
localparam integer QUANTUM_W    = 16;
localparam integer DEFICIT_W    = 26;   // signed, weight x quantum unit + packet
localparam integer BAND_W       = 2;

// ----------------------------------------------------------------------------
// Decision pipeline sizing
// ----------------------------------------------------------------------------
localparam integer NUM_TAGS        = 128;
localparam integer PRIO_CREDIT     = 4;    // priority staging entries per port
localparam integer NORMAL_CREDIT   = 16;   // normal staging entries per port
localparam integer CREDIT_W        = 5;
localparam integer MAX_LEN_LIMIT   = 16383;
localparam integer DEFAULT_MAX_LEN = 9216;
/* verilator lint_on UNUSEDPARAM */
