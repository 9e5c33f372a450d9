// ============================================================================
// etm_sch_pick.v : subscriber and queue choice of one decision
// ============================================================================

module etm_sch_pick (
    phase,
    cfg_port_overhead,
    cfg_port_quantum,
    unit_multiples,
    pick_valid,
    pick_ne,
    pick_sub,
    pick_list,
    pick_alone,
    pick_port,
    pick_prio,
    pick_group,
    pick_gband,
    pick_gcflag,
    pick_tag,
    pick_append,
    pick_len,
    pick_reading,
    pick_memb,
    scfg_rd,
    sflight_rd,
    sph_rd,
    sch_rd,
    sdef_rd,
    sptr_rd,
    sdep_rd,
    cpick_rd,
    qflight_rd,
    qph_rd,
    qch_rd,
    qwt_rd,
    clamp_s_peak,
    clamp_s_czero,
    clamp_q_peak,
    clamp_q_czero,
    clamp_bound,
    pick_moved,
    pick_debit,
    pick_class_debit,
    pick_class,
    pick_dec,
    edit_valid,
    edit_remove,
    move_valid,
    move_list,
    unlink_valid,
    rptr_valid,
    rptr_queue,
    rptr_value,
    s_wr,
    sflight_new,
    sdef_wr,
    sdef_new,
    sptr_new,
    sdep_new,
    q_wr,
    q_cls,
    qflight_new,
    cpick_wr,
    cpick_cls,
    cpick_new,
    cpick_wrap,
    cpick_quantum
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer QPS       = QUEUES_PER_SUBSCRIBER;
  localparam integer FLIGHT_W  = 30;
  localparam integer SUM_W     = 22;
  localparam integer DEF_W     = DEFICIT_W + 1;
  localparam integer CPICK_W   = DEFICIT_W + 1 + HCACHE_PTR_W;
  localparam integer MARGIN_W  = HR_W + 2;
  localparam integer SCFG_W    = 26;
  localparam integer SPTR_W    = 6;
  localparam integer SDEP_W    = 34;
  localparam integer MULTIPLE_W = QUANTUM_W + 4;
  localparam [1:0]   LIST_PRIO   = 2'd0;
  localparam [1:0]   LIST_COMMIT = 2'd1;
  localparam [1:0]   LIST_EXCESS = 2'd2;
  localparam [2:0]   CLASS_MASK  = QPS[2:0] - 3'd1;
  localparam integer QUANT_W     = WEIGHT_W + QUANTUM_W;

  input  wire                              phase;
  input  wire [NUM_PORTS*OVERHEAD_W-1:0]   cfg_port_overhead;
  input  wire [NUM_PORTS*QUANTUM_W-1:0]    cfg_port_quantum;
  input  wire [16*MULTIPLE_W-1:0]          unit_multiples;

  // Decision context from the port and group levels
  input  wire                              pick_valid;
  input  wire                              pick_ne;
  input  wire [SUB_IDX_W-1:0]              pick_sub;
  input  wire [1:0]                        pick_list;
  input  wire                              pick_alone;
  input  wire [PORT_W-1:0]                 pick_port;
  input  wire                              pick_prio;
  input  wire [GROUP_W-1:0]                pick_group;
  input  wire [BAND_W-1:0]                 pick_gband;
  input  wire                              pick_gcflag;
  input  wire [TAG_W-1:0]                  pick_tag;
  input  wire [8*HCACHE_APPEND_W-1:0]      pick_append;
  input  wire [8*HCACHE_DEPTH*LEN_W-1:0]   pick_len;
  input  wire [7:0]                        pick_reading;
  input  wire [2:0]                        pick_memb;

  // Subscriber and queue state read in phase 0
  // The group field of the configuration word is used by activations only
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SCFG_W-1:0]                 scfg_rd;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [FLIGHT_W-1:0]               sflight_rd;
  input  wire [HR_W-1:0]                   sph_rd;
  input  wire [HR_W-1:0]                   sch_rd;
  input  wire [DEF_W-1:0]                  sdef_rd;
  input  wire [SPTR_W-1:0]                 sptr_rd;
  input  wire [SDEP_W-1:0]                 sdep_rd;
  input  wire [QPS*CPICK_W-1:0]            cpick_rd;
  input  wire [QPS*FLIGHT_W-1:0]           qflight_rd;
  input  wire [QPS*HR_W-1:0]               qph_rd;
  input  wire [QPS*HR_W-1:0]               qch_rd;
  input  wire [QPS*WEIGHT_W-1:0]           qwt_rd;

  // Pending rate write of the head subscriber or one of its queues
  input  wire                              clamp_s_peak;
  input  wire                              clamp_s_czero;
  input  wire [7:0]                        clamp_q_peak;
  input  wire [7:0]                        clamp_q_czero;
  input  wire [HR_W-1:0]                   clamp_bound;

  // Outcome
  output reg                               pick_moved;
  output reg  [DEBIT_W-1:0]                pick_debit;
  output reg  [8*DEBIT_W-1:0]              pick_class_debit;
  output reg  [2:0]                        pick_class;
  output reg  [DEC_W-1:0]                  pick_dec;
  output reg                               edit_valid;
  output reg                               edit_remove;
  output reg                               move_valid;
  output reg  [1:0]                        move_list;
  output reg                               unlink_valid;
  output reg                               rptr_valid;
  output reg  [QUEUE_W-1:0]                rptr_queue;
  output reg  [HCACHE_PTR_W-1:0]           rptr_value;

  // State written in phase 1
  output reg                               s_wr;
  output reg  [FLIGHT_W-1:0]               sflight_new;
  output reg                               sdef_wr;
  output reg  [DEF_W-1:0]                  sdef_new;
  output reg  [SPTR_W-1:0]                 sptr_new;
  output reg  [SDEP_W-1:0]                 sdep_new;
  output reg                               q_wr;
  output reg  [CLASS_W-1:0]                q_cls;
  output reg  [FLIGHT_W-1:0]               qflight_new;
  output reg                               cpick_wr;
  output reg  [CLASS_W-1:0]                cpick_cls;
  output reg  [CPICK_W-1:0]                cpick_new;
  output reg                               cpick_wrap;
  output reg  [QUANT_W-1:0]                cpick_quantum;

  // ==========================================================================
  // Class round robin
  // ==========================================================================
  // First request at or after the pointer, else the first request
  function automatic [3:0] rr_class(input [7:0] req, input [2:0] ptr);
    integer i;
    reg [3:0] hi;
    reg [3:0] lo;
    begin
      hi = 4'd0;
      lo = 4'd0;
      for (i = 7; i >= 0; i = i - 1) begin
        if (req[i] && (i[2:0] >= ptr)) begin
          hi = {1'b1, i[2:0]};
        end
        if (req[i]) begin
          lo = {1'b1, i[2:0]};
        end
      end
      rr_class = hi[3] ? hi : lo;
    end
  endfunction

  // The same choice as one bit per class, class 0 when nothing is requested
  function automatic [7:0] rr_class_hot(input [7:0] req, input [2:0] ptr);
    reg [7:0] upper;
    begin
      upper = req & (8'hff << ptr);
      if (upper != 0) begin
        rr_class_hot = upper & (~upper + 8'd1);
      end else if (req != 0) begin
        rr_class_hot = req & (~req + 8'd1);
      end else begin
        rr_class_hot = 8'd1;
      end
    end
  endfunction

  // ==========================================================================
  // Fast sums
  // ==========================================================================
  // The sums of the pick are formed as carry-save rows and a parallel-prefix
  // carry, because a rippled carry across a margin does not fit beside the
  // RAM read and the list edit in one cycle. Every operand is extended to
  // FAST_W bits and results are taken at their own width.
  localparam integer FAST_W = 32;

  function automatic [FAST_W-1:0] prefix_add(input [FAST_W-1:0] x, input [FAST_W-1:0] y);
    integer            span;
    integer            i;
    reg [FAST_W-1:0]   gen;
    reg [FAST_W-1:0]   prop;
    reg [FAST_W-1:0]   gen_next;
    reg [FAST_W-1:0]   prop_next;
    begin
      gen  = x & y;
      prop = x ^ y;
      for (span = 1; span < FAST_W; span = span * 2) begin
        gen_next  = gen;
        prop_next = prop;
        for (i = span; i < FAST_W; i = i + 1) begin
          gen_next[i]  = gen[i] | (prop[i] & gen[i-span]);
          prop_next[i] = prop[i] & prop[i-span];
        end
        gen  = gen_next;
        prop = prop_next;
      end
      prefix_add = x ^ y ^ {gen[FAST_W-2:0], 1'b0};
    end
  endfunction

  // Carries of a carry-save row, moved up one bit
  function automatic [FAST_W-1:0] row_carry(input [FAST_W-1:0] a, input [FAST_W-1:0] b,
                                            input [FAST_W-1:0] c);
    // The top carry leaves the width
    /* verilator lint_off UNUSEDSIGNAL */
    reg [FAST_W-1:0] majority;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      majority  = (a & b) | (a & c) | (b & c);
      row_carry = {majority[FAST_W-2:0], 1'b0};
    end
  endfunction

  // Sum of up to eight operands: four carry-save levels and one prefix add
  function automatic [FAST_W-1:0] sum8(input [FAST_W-1:0] a, input [FAST_W-1:0] b,
                                       input [FAST_W-1:0] c, input [FAST_W-1:0] d,
                                       input [FAST_W-1:0] e, input [FAST_W-1:0] f,
                                       input [FAST_W-1:0] g, input [FAST_W-1:0] h);
    reg [FAST_W-1:0] s1, c1, s2, c2, s3, c3, s4, c4, s5, c5, s6, c6;
    begin
      s1   = a ^ b ^ c;
      c1   = row_carry(a, b, c);
      s2   = d ^ e ^ f;
      c2   = row_carry(d, e, f);
      s3   = s1 ^ c1 ^ s2;
      c3   = row_carry(s1, c1, s2);
      s4   = c2 ^ g ^ h;
      c4   = row_carry(c2, g, h);
      s5   = s3 ^ c3 ^ s4;
      c5   = row_carry(s3, c3, s4);
      s6   = s5 ^ c5 ^ c4;
      c6   = row_carry(s5, c5, c4);
      sum8 = prefix_add(s6, c6);
    end
  endfunction

  // Up to seven early operands reduced to two carry-save rows, {carry, sum}
  function automatic [2*FAST_W-1:0] rows7(input [FAST_W-1:0] a, input [FAST_W-1:0] b,
                                          input [FAST_W-1:0] c, input [FAST_W-1:0] d,
                                          input [FAST_W-1:0] e, input [FAST_W-1:0] f,
                                          input [FAST_W-1:0] g);
    reg [FAST_W-1:0] s1, c1, s2, c2, s3, c3, s4, c4, s5, c5;
    begin
      s1    = a ^ b ^ c;
      c1    = row_carry(a, b, c);
      s2    = d ^ e ^ f;
      c2    = row_carry(d, e, f);
      s3    = s1 ^ c1 ^ s2;
      c3    = row_carry(s1, c1, s2);
      s4    = s3 ^ c3 ^ c2;
      c4    = row_carry(s3, c3, c2);
      s5    = s4 ^ c4 ^ g;
      c5    = row_carry(s4, c4, g);
      rows7 = {c5, s5};
    end
  endfunction

  // Two early rows and the late length: one carry-save level and the prefix
  // add, so the cache read passes no more than that
  function automatic [FAST_W-1:0] add_late(input [2*FAST_W-1:0] rows, input [FAST_W-1:0] late);
    reg [FAST_W-1:0] early_sum;
    reg [FAST_W-1:0] early_carry;
    begin
      early_sum   = rows[FAST_W-1:0];
      early_carry = rows[2*FAST_W-1:FAST_W];
      add_late    = prefix_add(early_sum ^ early_carry ^ late,
                               row_carry(early_sum, early_carry, late));
    end
  endfunction

  localparam [FAST_W-1:0] ZERO  = {FAST_W{1'b0}};
  localparam [FAST_W-1:0] ONE   = 1;
  localparam [FAST_W-1:0] TWO   = 2;
  localparam [FAST_W-1:0] THREE = 3;
  localparam [FAST_W-1:0] FOUR  = 4;

  // ==========================================================================
  // Subscriber operands
  // ==========================================================================
  wire [QUANTUM_W-1:0]        unit     = cfg_port_quantum[pick_port*QUANTUM_W+:QUANTUM_W];
  wire [OVERHEAD_W-1:0]       overhead = cfg_port_overhead[pick_port*OVERHEAD_W+:OVERHEAD_W];
  wire                        unit_zero = (unit == 0);
  wire [ADJ_W-1:0]            s_adj    = scfg_rd[7:0];
  wire                        prio_en  = scfg_rd[8];
  wire [WEIGHT_W-1:0]         s_wraw   = scfg_rd[25:18];
  wire [WEIGHT_W-1:0]         s_weight = (s_wraw == 0) ? 8'd1 : s_wraw;
  wire                        s_fresh  = sdef_rd[DEFICIT_W];
  wire signed [DEFICIT_W-1:0] s_stored = sdef_rd[DEFICIT_W-1:0];
  // A quantum is above zero unless the unit is zero
  wire                        s_empty  = s_fresh ? unit_zero : (s_stored <= 0);
  wire signed [MARGIN_W-1:0]  s_hr     = $signed({{2{sph_rd[HR_W-1]}}, sph_rd});
  wire signed [MARGIN_W-1:0]  s_sum    = $signed({6'd0, sflight_rd[SUM_W-1:0]});
  wire signed [MARGIN_W-1:0]  s_bound  = $signed({2'b00, clamp_bound});
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MARGIN_W-1:0]  s_margin = ((clamp_s_peak && s_bound < s_hr) ? s_bound : s_hr) - s_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        s_commit = !sch_rd[HR_W-1] && !clamp_s_czero;

  // Operands at the fast width
  wire [FAST_W-1:0] adj_x  = {{(FAST_W - ADJ_W) {s_adj[ADJ_W-1]}}, s_adj};
  wire [FAST_W-1:0] oh_x   = {{(FAST_W - OVERHEAD_W) {1'b0}}, overhead};
  wire [FAST_W-1:0] sph_x  = {{(FAST_W - HR_W) {sph_rd[HR_W-1]}}, sph_rd};
  wire [FAST_W-1:0] ssum_x = {{(FAST_W - SUM_W) {1'b0}}, sflight_rd[SUM_W-1:0]};
  wire [FAST_W-1:0] bound_x = {{(FAST_W - HR_W) {1'b0}}, clamp_bound};
  wire [FAST_W-1:0] s_margin_x = sum8(sph_x, ~ssum_x, ONE, ZERO, ZERO, ZERO, ZERO, ZERO);
  wire [FAST_W-1:0] s_cmargin_x = sum8(bound_x, ~ssum_x, ONE, ZERO, ZERO, ZERO, ZERO, ZERO);
  // A pending write reads P_h as the lower of P_h and the new burst, so the
  // margin is negative when either difference is
  wire              s_neg      = s_margin_x[FAST_W-1] || (clamp_s_peak && s_cmargin_x[FAST_W-1]);

  // The quantum is a weight times the port's unit. The unit's multiples by
  // a nibble come from registers, so a quantum is two table reads.
  function automatic [FAST_W-1:0] multiple(input [16*MULTIPLE_W-1:0] table_in,
                                           input [3:0] nibble, input integer shift);
    reg [MULTIPLE_W-1:0] entry;
    begin
      entry    = table_in[nibble*MULTIPLE_W+:MULTIPLE_W];
      multiple = {{(FAST_W - MULTIPLE_W) {1'b0}}, entry} << shift;
    end
  endfunction

  wire [FAST_W-1:0] s_quant_hi = multiple(unit_multiples, s_weight[7:4], 4);
  wire [FAST_W-1:0] s_quant_lo = multiple(unit_multiples, s_weight[3:0], 0);
  wire [FAST_W-1:0] s_stored_x = {{(FAST_W - DEFICIT_W) {s_stored[DEFICIT_W-1]}}, s_stored};
  wire [FAST_W-1:0] s_def_a    = s_fresh ? s_quant_hi : s_stored_x;
  wire [FAST_W-1:0] s_def_b    = s_fresh ? s_quant_lo : ZERO;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAST_W-1:0] s_def_x    = sum8(s_def_a, s_def_b, ZERO, ZERO, ZERO, ZERO, ZERO, ZERO);
  wire [FAST_W-1:0] s_raise_x  = sum8(s_def_a, s_def_b, s_quant_hi, s_quant_lo,
                                      ZERO, ZERO, ZERO, ZERO);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DEFICIT_W-1:0] s_def       = s_def_x[DEFICIT_W-1:0];
  wire signed [DEFICIT_W-1:0] s_def_raise = s_raise_x[DEFICIT_W-1:0];

  // ==========================================================================
  // Class state and the outcome of serving each class (phase 1)
  // ==========================================================================
  // Every class is worked out as if it were chosen, beside the class round
  // robin, and the choice then selects one set of results.
  reg [7:0]                  q_serv;
  reg [7:0]                  q_more;
  reg [7:0]                  q_elig;
  reg [7:0]                  q_com;
  reg [7:0]                  q_norm;
  reg [7:0]                  q_wait;
  reg [7:0]                  q_backlog;
  reg [7:0]                  q_empty;
  reg [7:0]                  q_none;
  reg [7:0]                  q_one;
  reg [HCACHE_PTR_W-1:0]     q_rptr  [0:7];
  reg [HCACHE_PTR_W-1:0]     q_rptr_next[0:7];
  reg signed [MARGIN_W-1:0]  q_margin[0:7];
  reg signed [DEFICIT_W-1:0] q_def   [0:7];
  reg [LEN_W-1:0]            q_len   [0:7];
  reg [DEBIT_W-1:0]          q_debit [0:7];
  reg [FLIGHT_W-1:0]         q_flight_new[0:7];
  reg [FLIGHT_W-1:0]         s_flight_new[0:7];
  reg signed [DEFICIT_W-1:0] q_def_next[0:7];
  reg signed [DEFICIT_W-1:0] q_def_skip[0:7];
  reg signed [DEFICIT_W-1:0] q_def_less[0:7];
  reg [FAST_W-1:0]           q_quantum_hi[0:7];
  reg [FAST_W-1:0]           q_quantum_lo[0:7];
  reg [FAST_W-1:0]           chosen_hi;
  reg [FAST_W-1:0]           chosen_lo;
  reg signed [DEFICIT_W-1:0] s_def_next[0:7];
  reg [7:0]                  q_rotate;
  reg [7:0]                  q_sat;
  reg [7:0]                  q_zero;
  reg [7:0]                  s_rotate;
  reg [7:0]                  s_still;
  reg [7:0]                  q_nb;
  reg [7:0]                  q_keep;
  reg [7:0]                  q_after_neg;
  reg [7:0]                  s_after_neg;
  reg [DEF_W-1:0]            q_cpick;
  reg [HR_W-1:0]             q_ph;
  reg [FLIGHT_W-1:0]         q_flight;
  reg [WEIGHT_W-1:0]         q_wt;
  reg                        q_fresh;
  reg signed [DEFICIT_W-1:0] q_stored;
  // The cache-tail field of the append word is not needed by the pick
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HCACHE_APPEND_W-1:0]  q_app;
  reg [FAST_W-1:0]           debit_x;
  reg [FAST_W-1:0]           q_margin_x;
  reg [FAST_W-1:0]           q_cmargin_x;
  reg [FAST_W-1:0]           q_after_x;
  reg [FAST_W-1:0]           q_cafter_x;
  reg [FAST_W-1:0]           s_after_x;
  reg [FAST_W-1:0]           s_cafter_x;
  reg [FAST_W-1:0]           q_def_x;
  reg [FAST_W-1:0]           q_skip_x;
  reg [FAST_W-1:0]           q_less_x;
  reg [FAST_W-1:0]           q_rot_x;
  reg [FAST_W-1:0]           s_less_x;
  reg [FAST_W-1:0]           q_below_x;
  reg [FAST_W-1:0]           s_below_x;
  reg [FAST_W-1:0]           s_rot_x;
  reg [FAST_W-1:0]           s_still_x;
  reg [FAST_W-1:0]           zero_x;
  reg [FAST_W-1:0]           q_one_x;
  reg [FAST_W-1:0]           q_one_rot_x;
  reg [FAST_W-1:0]           s_one_x;
  reg [FAST_W-1:0]           s_one_rot_x;
  reg [FAST_W-1:0]           q_sum_x;
  reg [FAST_W-1:0]           s_sum_x;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HCACHE_UNC_W-1:0]     q_unc;
  reg [FAST_W-1:0]           len_x;
  reg [FAST_W-1:0]           qph_x;
  reg [FAST_W-1:0]           qsum_x;
  reg [FAST_W-1:0]           q_quant_hi;
  reg [FAST_W-1:0]           q_quant_lo;
  reg [FAST_W-1:0]           q_def_a;
  reg [FAST_W-1:0]           q_def_b;
  reg signed [DEFICIT_W-1:0] q_def_after;
  reg signed [DEFICIT_W-1:0] q_def_rot;
  reg signed [DEFICIT_W-1:0] s_def_after;
  reg signed [DEFICIT_W-1:0] s_def_rot;
  reg [SUM_W-1:0]            q_sum_new;
  reg [SUM_W-1:0]            s_sum_new;
  reg [7:0]                  serv_after;
  reg [7:0]                  elig_after;
  reg                        remain;

  integer k;
  integer j;

  always @(*) begin
    // Class state
    for (k = 0; k < 8; k = k + 1) begin
      q_serv[k]      = 1'b0;
      q_more[k]      = 1'b0;
      q_elig[k]      = 1'b0;
      q_com[k]       = 1'b0;
      q_norm[k]      = 1'b0;
      q_wait[k]      = 1'b0;
      q_backlog[k]   = 1'b0;
      q_empty[k]     = 1'b0;
      q_none[k]      = 1'b0;
      q_one[k]       = 1'b0;
      q_rptr[k]      = {HCACHE_PTR_W{1'b0}};
      q_rptr_next[k] = {HCACHE_PTR_W{1'b0}};
      q_margin[k]    = {MARGIN_W{1'b0}};
      q_def[k]       = {DEFICIT_W{1'b0}};
      q_len[k]       = {LEN_W{1'b0}};
      q_debit[k]     = {DEBIT_W{1'b0}};
      q_sat[k]       = 1'b0;
      q_zero[k]      = 1'b0;
      q_rotate[k]    = 1'b0;
      s_rotate[k]    = 1'b0;
      s_still[k]     = 1'b0;
      q_nb[k]        = 1'b0;
      q_after_neg[k] = 1'b0;
      s_after_neg[k] = 1'b0;
      q_def_next[k]  = {DEFICIT_W{1'b0}};
      q_def_skip[k]  = {DEFICIT_W{1'b0}};
      q_def_less[k]  = {DEFICIT_W{1'b0}};
      q_quantum_hi[k] = ZERO;
      q_quantum_lo[k] = ZERO;
      s_def_next[k]  = {DEFICIT_W{1'b0}};
      q_flight_new[k] = {FLIGHT_W{1'b0}};
      s_flight_new[k] = {FLIGHT_W{1'b0}};
      q_keep[k]      = 1'b0;
    end
    for (k = 0; k < QUEUES_PER_SUBSCRIBER; k = k + 1) begin
      q_app          = pick_append[k*HCACHE_APPEND_W+:HCACHE_APPEND_W];
      q_unc          = q_app[HCACHE_AP_UNC_LSB+:HCACHE_UNC_W];
      q_cpick        = cpick_rd[k*CPICK_W+:DEF_W];
      q_rptr[k]      = cpick_rd[k*CPICK_W+DEF_W+:HCACHE_PTR_W];
      q_rptr_next[k] = q_rptr[k] + 1'b1;
      // Occupancy of none or one is found by equality with the read pointer
      // and its successor, to keep a subtract off the decoded append word
      q_none[k]      = (q_app[HCACHE_AP_WPTR_LSB+:HCACHE_PTR_W] == q_rptr[k]);
      q_one[k]       = (q_app[HCACHE_AP_WPTR_LSB+:HCACHE_PTR_W] == q_rptr_next[k]);
      // While descriptors stay uncached, the cache-tail entry waits until
      // the read of its link has been sent, so that no descriptor is freed
      // before that read.
      q_serv[k]   = (!q_none[k] && !q_one[k]) || (q_one[k] && ((q_unc == 0) || pick_reading[k]));
      q_more[k]   = (!q_none[k] && !q_one[k]) || (q_unc != 0);
      q_wait[k]   = !q_serv[k] && ((q_unc != 0) || !q_none[k]);
      // Servable or waiting, formed without the servable test
      q_backlog[k] = !q_none[k] || (q_unc != 0);
      q_ph        = qph_rd[k*HR_W+:HR_W];
      q_flight    = qflight_rd[k*FLIGHT_W+:FLIGHT_W];
      q_margin[k] = ((clamp_q_peak[k] && s_bound < $signed({{2{q_ph[HR_W-1]}}, q_ph})) ?
                     s_bound : $signed({{2{q_ph[HR_W-1]}}, q_ph})) -
                    $signed({6'd0, q_flight[SUM_W-1:0]});
      qph_x       = {{(FAST_W - HR_W) {q_ph[HR_W-1]}}, q_ph};
      qsum_x      = {{(FAST_W - SUM_W) {1'b0}}, q_flight[SUM_W-1:0]};
      q_margin_x  = sum8(qph_x, ~qsum_x, ONE, ZERO, ZERO, ZERO, ZERO, ZERO);
      q_cmargin_x = sum8(bound_x, ~qsum_x, ONE, ZERO, ZERO, ZERO, ZERO, ZERO);
      q_elig[k]   = !q_margin_x[FAST_W-1] && !(clamp_q_peak[k] && q_cmargin_x[FAST_W-1]);
      q_com[k]    = !qch_rd[k*HR_W+HR_W-1] && !clamp_q_czero[k];
      q_norm[k]   = !(k == 0 && prio_en);
      q_wt        = (qwt_rd[k*WEIGHT_W+:WEIGHT_W] == 0) ? 8'd1 : qwt_rd[k*WEIGHT_W+:WEIGHT_W];
      q_quant_hi  = multiple(unit_multiples, q_wt[7:4], 4);
      q_quant_lo  = multiple(unit_multiples, q_wt[3:0], 0);
      q_fresh     = q_cpick[DEFICIT_W];
      q_stored    = q_cpick[DEFICIT_W-1:0];
      q_def_a     = q_fresh ? q_quant_hi : {{(FAST_W - DEFICIT_W) {q_stored[DEFICIT_W-1]}}, q_stored};
      q_def_b     = q_fresh ? q_quant_lo : ZERO;
      q_def_x     = sum8(q_def_a, q_def_b, ZERO, ZERO, ZERO, ZERO, ZERO, ZERO);
      q_skip_x    = sum8(q_def_a, q_def_b, q_quant_hi, q_quant_lo, ZERO, ZERO, ZERO, ZERO);
      q_def[k]    = q_def_x[DEFICIT_W-1:0];
      q_empty[k]  = q_fresh ? unit_zero : (q_stored <= 0);

      // Length and debit of this class
      // Each entry is named by a constant offset, so the read pointer only
      // drives the select lines.
      for (j = 0; j < HCACHE_DEPTH; j = j + 1) begin
        if (q_rptr[k][HCACHE_IDX_W-1:0] == j[HCACHE_IDX_W-1:0]) begin
          q_len[k] = pick_len[(k*HCACHE_DEPTH+j)*LEN_W+:LEN_W];
        end
      end
      len_x       = {{(FAST_W - LEN_W) {1'b0}}, q_len[k]};
      debit_x     = add_late(rows7(adj_x, oh_x, ZERO, ZERO, ZERO, ZERO, ZERO), len_x);
      q_sat[k]    = debit_x[FAST_W-1];
      // A debit of zero lowers a deficit by one, so that a turn still ends
      zero_x      = add_late(rows7(adj_x, oh_x, ~ZERO, ZERO, ZERO, ZERO, ZERO), len_x);
      q_zero[k]   = zero_x[FAST_W-1];
      q_debit[k]  = q_sat[k] ? {DEBIT_W{1'b0}} : debit_x[DEBIT_W-1:0];

      // State after serving this class. Every sum takes the length and the
      // adjustment off in its own rows, and the floor of the debit at zero
      // then selects the result.
      q_less_x    = add_late(rows7(q_def_a, q_def_b, ~adj_x, ~oh_x, THREE, ZERO, ZERO), ~len_x);
      q_rot_x     = add_late(rows7(q_def_a, q_def_b, q_quant_hi, q_quant_lo, ~adj_x, ~oh_x, THREE),
                             ~len_x);
      s_less_x    = add_late(rows7(s_def_a, s_def_b, ~adj_x, ~oh_x, THREE, ZERO, ZERO), ~len_x);
      s_rot_x     = add_late(rows7(s_def_a, s_def_b, s_quant_hi, s_quant_lo, ~adj_x, ~oh_x, THREE),
                             ~len_x);
      s_still_x   = add_late(rows7(s_def_a, s_def_b, s_quant_hi, s_quant_lo, ~adj_x, ~oh_x, TWO),
                             ~len_x);

      // A deficit at or below zero is one whose value less one is negative.
      // The sign of a second sum gives it without a zero test behind the
      // carry. A lowered deficit starts above zero and loses at most one
      // debit, so the sum never wraps.
      q_below_x   = add_late(rows7(q_def_a, q_def_b, ~adj_x, ~oh_x, TWO, ZERO, ZERO), ~len_x);
      s_below_x   = add_late(rows7(s_def_a, s_def_b, ~adj_x, ~oh_x, TWO, ZERO, ZERO), ~len_x);
      q_one_x     = sum8(q_def_a, q_def_b, ~ZERO, ZERO, ZERO, ZERO, ZERO, ZERO);
      q_one_rot_x = sum8(q_def_a, q_def_b, q_quant_hi, q_quant_lo, ~ZERO, ZERO, ZERO, ZERO);
      s_one_x     = sum8(s_def_a, s_def_b, ~ZERO, ZERO, ZERO, ZERO, ZERO, ZERO);
      s_one_rot_x = sum8(s_def_a, s_def_b, s_quant_hi, s_quant_lo, ~ZERO, ZERO, ZERO, ZERO);
      q_def_skip[k] = q_skip_x[DEFICIT_W-1:0];
      q_def_after = q_zero[k] ? q_one_x[DEFICIT_W-1:0] : q_less_x[DEFICIT_W-1:0];
      q_def_rot   = q_zero[k] ? q_one_rot_x[DEFICIT_W-1:0] : q_rot_x[DEFICIT_W-1:0];
      s_def_after = q_zero[k] ? s_one_x[DEFICIT_W-1:0] : s_less_x[DEFICIT_W-1:0];
      s_def_rot   = q_zero[k] ? s_one_rot_x[DEFICIT_W-1:0] : s_rot_x[DEFICIT_W-1:0];
      q_rotate[k] = q_zero[k] ? (q_def[k] <= 1) : q_below_x[DEFICIT_W-1];
      s_rotate[k] = q_zero[k] ? (s_def <= 1) : s_below_x[DEFICIT_W-1];
      // Still in debt after the raise of a turn's end
      s_still[k]  = s_rotate[k] && (q_zero[k] ? s_one_rot_x[DEFICIT_W-1] || (s_one_rot_x == ZERO) :
                                                s_still_x[DEFICIT_W-1]);
      q_def_next[k] = q_rotate[k] ? q_def_rot : q_def_after;
      q_def_less[k] = q_def_after;
      q_quantum_hi[k] = q_quant_hi;
      q_quantum_lo[k] = q_quant_lo;
      s_def_next[k] = s_rotate[k] ? s_def_rot : s_def_after;

      // Flight sums
      q_sum_x     = add_late(rows7(qsum_x, adj_x, oh_x, ZERO, ZERO, ZERO, ZERO), len_x);
      s_sum_x     = add_late(rows7(ssum_x, adj_x, oh_x, ZERO, ZERO, ZERO, ZERO), len_x);
      q_sum_new   = q_sat[k] ? q_flight[SUM_W-1:0] : q_sum_x[SUM_W-1:0];
      s_sum_new   = q_sat[k] ? sflight_rd[SUM_W-1:0] : s_sum_x[SUM_W-1:0];
      q_flight_new[k] = {q_flight[FLIGHT_W-1-:8] + 8'd1, q_sum_new};
      s_flight_new[k] = {sflight_rd[FLIGHT_W-1-:8] + 8'd1, s_sum_new};

      // Margins after the debit
      q_after_x      = add_late(rows7(qph_x, ~qsum_x, ~adj_x, ~oh_x, FOUR, ZERO, ZERO), ~len_x);
      s_after_x      = add_late(rows7(sph_x, ~ssum_x, ~adj_x, ~oh_x, FOUR, ZERO, ZERO), ~len_x);
      q_cafter_x     = add_late(rows7(bound_x, ~qsum_x, ~adj_x, ~oh_x, FOUR, ZERO, ZERO), ~len_x);
      s_cafter_x     = add_late(rows7(bound_x, ~ssum_x, ~adj_x, ~oh_x, FOUR, ZERO, ZERO), ~len_x);
      q_after_neg[k] = q_sat[k] ? !q_elig[k] :
                       (q_after_x[FAST_W-1] || (clamp_q_peak[k] && q_cafter_x[FAST_W-1]));
      s_after_neg[k] = q_sat[k] ? s_neg :
                       (s_after_x[FAST_W-1] || (clamp_s_peak && s_cafter_x[FAST_W-1]));
    end

    // Whether the subscriber stays in its list after serving each class
    for (k = 0; k < QPS; k = k + 1) begin
      serv_after  = q_backlog;
      elig_after  = q_elig;
      for (j = 0; j < 8; j = j + 1) begin
        if (j == k) begin
          serv_after[j] = q_more[j];
          elig_after[j] = !q_after_neg[k];
        end
      end
      remain = (pick_list == LIST_PRIO) ? (prio_en && serv_after[0] && elig_after[0]) :
                                          |(q_norm & serv_after & elig_after);
      q_keep[k] = !s_after_neg[k] && remain;
      q_nb[k]   = |(q_norm & serv_after);
    end
  end

  // ==========================================================================
  // Queue choice and outcome (phase 1)
  // ==========================================================================
  reg [3:0]                  com_pick;
  reg [7:0]                  com_hot;
  reg [7:0]                  exc_hot;
  reg [7:0]                  chosen_hot;
  reg [3:0]                  exc_pick;
  reg [7:0]                  exc_open;
  reg [7:0]                  exc_owing;
  reg [7:0]                  exc_cand;
  reg                        q_alone;
  reg                        s_backlog;
  reg                        nb_after;
  reg                        still;
  reg                        s_alone;
  reg                        found;
  reg [2:0]                  chosen;
  reg [1:0]                  qband;
  reg                        q_skip;
  reg                        s_skip;
  reg                        waiting;
  reg                        keep;
  reg                        rotate;
  reg [QUEUE_W-1:0]          queue_num;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [MARGIN_W-1:0]  q_margin_chosen;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    com_pick = rr_class(q_norm & q_serv & q_elig & q_com, sptr_rd[2:0]);
    com_hot  = rr_class_hot(q_norm & q_serv & q_elig & q_com, sptr_rd[2:0]);
    // A queue whose next length is being refilled keeps its DRR turn
    exc_open = q_norm & q_backlog & q_elig & ~q_com;
    // A parked queue in debt keeps its turns while an open sibling takes
    // them, so the rounds taken while it is parked repay it
    exc_owing = q_norm & q_serv & ~q_elig & ~q_com & q_empty;
    exc_cand  = exc_open | (exc_owing & {8{|exc_open}});
    exc_pick = rr_class(exc_cand, sptr_rd[5:3]);
    exc_hot  = rr_class_hot(exc_cand, sptr_rd[5:3]);
    // A node without a sibling at its level is not held by its deficit
    q_alone  = ((exc_cand & (exc_cand - 8'd1)) == 8'd0);
    s_alone  = (pick_list == LIST_EXCESS) && pick_alone;
    s_backlog = |(q_norm & q_backlog);
    // The cache takes the new read pointer late in its own cycle, so the
    // pointer is selected by the one-hot choice rather than the class number
    chosen_hot = (!pick_prio && com_pick[3]) ? com_hot :
                 (!pick_prio && exc_pick[3]) ? exc_hot : 8'd1;
    found    = 1'b0;
    chosen   = 3'd0;
    qband    = BAND_NONE;
    q_skip   = 1'b0;
    if (pick_prio) begin
      found = prio_en && q_serv[0] && q_elig[0];
      qband = BAND_PRIO;
    end else if (com_pick[3]) begin
      found  = 1'b1;
      chosen = com_pick[2:0];
      qband  = BAND_COMMITTED;
    end else if (exc_pick[3]) begin
      found  = |(exc_hot & q_serv);
      chosen = exc_pick[2:0];
      qband  = BAND_EXCESS;
      q_skip = |(exc_hot & q_empty) && !q_alone;
    end
    s_skip  = !pick_prio && (pick_list == LIST_EXCESS) && s_empty && !s_alone && s_backlog;
    waiting = pick_prio ? (prio_en && q_wait[0] && q_elig[0]) : |(q_norm & q_wait & q_elig);

    // The list edit takes the chosen class's flags by the one-hot choice,
    // which settles ahead of the class number
    keep    = |(chosen_hot & q_keep);
    rotate  = |(chosen_hot & s_rotate);
    still   = |(chosen_hot & s_still);
    nb_after = |(chosen_hot & q_nb);
    q_margin_chosen = q_margin[chosen];

    // Outcome and list edit
    pick_moved  = 1'b0;
    edit_valid  = 1'b0;
    edit_remove = 1'b0;
    move_valid  = 1'b0;
    move_list   = (pick_list == LIST_COMMIT) ? LIST_EXCESS : LIST_COMMIT;
    unlink_valid = 1'b0;
    s_wr        = 1'b0;
    sdef_wr     = 1'b0;
    sdef_new    = {1'b0, s_def};
    cpick_wr    = 1'b0;
    cpick_cls   = chosen[CLASS_W-1:0];
    cpick_new   = {q_rptr[chosen], 1'b0, q_def[chosen]};
    cpick_wrap  = 1'b0;
    // The halves of the chosen quantum are added once, after the choice
    chosen_hi = ZERO;
    chosen_lo = ZERO;
    for (k = 0; k < 8; k = k + 1) begin
      chosen_hi = chosen_hi | (q_quantum_hi[k] & {FAST_W{chosen_hot[k]}});
      chosen_lo = chosen_lo | (q_quantum_lo[k] & {FAST_W{chosen_hot[k]}});
    end
    cpick_quantum = chosen_hi[QUANT_W-1:0] + chosen_lo[QUANT_W-1:0];
    sptr_new    = sptr_rd;
    if (!pick_valid || !phase || !pick_ne) begin
      edit_valid = 1'b0;
    end else if (pick_list == LIST_COMMIT && !s_commit) begin
      // An excess subscriber at the head of the committed list is not served
      // while committed siblings may wait. It moves to the excess list and
      // the decision is spent. A subscriber in debt with backlog stays in
      // the excess list to repay it there.
      edit_valid   = 1'b1;
      edit_remove  = 1'b1;
      move_valid   = !s_neg && (found || waiting) && !pick_memb[LIST_EXCESS];
      unlink_valid = (s_neg || !(found || waiting)) && pick_memb[LIST_EXCESS] &&
                     !(s_empty && s_backlog);
      sdef_wr      = unlink_valid && !s_backlog;
      sdef_new     = {1'b1, s_def};
    end else if (!s_neg && !found && waiting) begin
      // The next length of the head is still being refilled. A priority or
      // excess head waits in place so that it keeps its turn and its deficit,
      // and a committed head passes its turn on.
      edit_valid = (pick_list == LIST_COMMIT);
    end else if (s_skip) begin
      // Parked or not, a subscriber in debt takes its turn
      edit_valid  = 1'b1;
      sdef_wr     = 1'b1;
      sdef_new    = {1'b0, s_def_raise};
    end else if (s_neg || !found) begin
      edit_valid   = 1'b1;
      edit_remove  = 1'b1;
      unlink_valid = (pick_list != LIST_PRIO) && pick_memb[move_list] &&
                     !(pick_list == LIST_COMMIT && s_empty && s_backlog);
      sdef_wr      = (pick_list == LIST_EXCESS) ? (s_alone || !s_backlog) : (unlink_valid && !s_backlog);
      sdef_new     = {1'b1, s_def};
    end else if (q_skip) begin
      cpick_wr  = 1'b1;
      cpick_new = {q_rptr[chosen], 1'b0, q_def_skip[chosen]};
      s_wr      = 1'b1;
      sptr_new[5:3] = (chosen + 3'd1) & CLASS_MASK;
    end else begin
      pick_moved = 1'b1;
      s_wr       = 1'b1;
      cpick_wr   = 1'b1;
      cpick_new  = {q_rptr_next[chosen], !q_more[chosen], q_def[chosen]};
      if (qband == BAND_COMMITTED) begin
        sptr_new[2:0] = (chosen + 3'd1) & CLASS_MASK;
      end else if (qband == BAND_EXCESS && q_alone) begin
        // Whole quanta are added one cycle later
        cpick_new[DEFICIT_W-1:0] = q_def_less[chosen];
        cpick_wrap    = 1'b1;
        sptr_new[5:3] = (chosen + 3'd1) & CLASS_MASK;
      end else if (qband == BAND_EXCESS) begin
        cpick_new[DEFICIT_W-1:0] = q_def_next[chosen];
        sptr_new[5:3] = q_rotate[chosen] ? ((chosen + 3'd1) & CLASS_MASK) : chosen;
      end
      if (pick_list == LIST_PRIO) begin
        edit_valid  = 1'b1;
        edit_remove = !keep;
      end else if (pick_list == LIST_COMMIT) begin
        edit_valid   = 1'b1;
        edit_remove  = !keep;
        unlink_valid = !keep && pick_memb[LIST_EXCESS] && !(s_empty && nb_after);
        sdef_wr      = unlink_valid && !nb_after;
        sdef_new     = {1'b1, s_def};
      end else if (!keep && (s_alone || !nb_after)) begin
        edit_valid   = 1'b1;
        edit_remove  = 1'b1;
        unlink_valid = pick_memb[LIST_COMMIT];
        sdef_wr      = 1'b1;
        sdef_new     = {1'b1, s_def};
      end else if (!keep) begin
        // A subscriber left in debt rotates and repays it by its skips,
        // parked or not
        edit_valid   = 1'b1;
        edit_remove  = !still;
        unlink_valid = !still && pick_memb[LIST_COMMIT];
        sdef_wr      = 1'b1;
        sdef_new     = {1'b0, s_def_next[chosen]};
      end else if (s_commit) begin
        // The head stays in place with its deficit, so the subscriber keeps
        // its excess turn when its committed append lands after this read.
        move_valid = !pick_memb[LIST_COMMIT];
      end else if (s_alone) begin
        sdef_wr  = 1'b1;
        sdef_new = {1'b1, s_def};
      end else begin
        edit_valid = rotate;
        sdef_wr    = 1'b1;
        sdef_new   = {1'b0, s_def_next[chosen]};
      end
    end

    // Flight sums and departures
    pick_debit  = q_debit[chosen];
    pick_class  = chosen;
    for (k = 0; k < 8; k = k + 1) begin
      pick_class_debit[k*DEBIT_W+:DEBIT_W] = q_debit[k];
    end
    q_wr        = pick_moved;
    q_cls       = chosen[CLASS_W-1:0];
    qflight_new = q_flight_new[chosen];
    sflight_new = s_flight_new[chosen];
    sdep_new    = sdep_rd;
    if (chosen == 0) begin
      sdep_new[16:0] = sdep_rd[16:0] + 1'b1;
    end else begin
      sdep_new[33:17] = sdep_rd[33:17] + 1'b1;
    end

    // Cache side
    queue_num   = ({{(16 - SUB_IDX_W) {1'b0}}, pick_sub} << CLASS_IDX_W) | {13'd0, chosen};
    rptr_valid  = pick_moved;
    rptr_queue  = queue_num;
    rptr_value  = {HCACHE_PTR_W{1'b0}};
    for (k = 0; k < 8; k = k + 1) begin
      rptr_value = rptr_value | (q_rptr_next[k] & {HCACHE_PTR_W{chosen_hot[k]}});
    end

    // Decision record
    pick_dec                                = {DEC_W{1'b0}};
    pick_dec[DEC_TAG_LSB+:TAG_W]            = pick_tag;
    pick_dec[DEC_PORT_LSB+:PORT_W]          = pick_port;
    pick_dec[DEC_PRIO_BIT]                  = pick_prio;
    pick_dec[DEC_GROUP_LSB+:GROUP_W]        = pick_group;
    pick_dec[DEC_GBAND_LSB+:BAND_W]         = pick_gband;
    pick_dec[DEC_CFLAG_LSB+2]               = pick_gcflag;
    if (pick_ne) begin
      pick_dec[DEC_SUB_LSB+:SUB_W]          = {{(SUB_W - SUB_IDX_W) {1'b0}}, pick_sub};
      pick_dec[DEC_SBAND_LSB+:BAND_W]       = pick_prio ? BAND_PRIO :
                                              s_commit ? BAND_COMMITTED : BAND_EXCESS;
      pick_dec[DEC_CFLAG_LSB+1]             = s_commit;
      if (found) begin
        pick_dec[DEC_QUEUE_LSB+:QUEUE_W]    = queue_num;
        pick_dec[DEC_LEN_LSB+:LEN_W]        = q_len[chosen];
        pick_dec[DEC_DEBIT_LSB+:DEBIT_W]    = pick_debit;
        pick_dec[DEC_QBAND_LSB+:BAND_W]     = qband;
        pick_dec[DEC_CFLAG_LSB+0]           = q_com[chosen];
      end
    end
  end

endmodule
