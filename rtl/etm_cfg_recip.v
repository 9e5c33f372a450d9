// ============================================================================
// etm_cfg_recip.v : reciprocal of a rate code, shift and subtract
// ============================================================================

module etm_cfg_recip (
    clk,
    rst_n,
    start,
    rate,
    busy,
    recip
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer MANT_W    = CODE_FRAC_W + 1;
  localparam integer STEP_W    = 4;
  localparam integer HIDDEN    = 1 << CODE_FRAC_W;
  localparam integer LAST_STEP = MANT_W - 1;

  // The mantissa is ceil(2^23 / (2048 + F)), which puts E' at 25 - E. A zero
  // fraction divides exactly to 2^12 and moves one binade up instead.
  localparam integer EXP_SUM   = RATE_BIAS + RECIP_BIAS - 2 * CODE_FRAC_W - 1;
  localparam integer EXP_EXACT = EXP_SUM + 1;

  localparam [RATE_CODE_W-1:0] RECIP_SMALLEST = {{(CODE_EXP_W - 1) {1'b0}}, 1'b1, {CODE_FRAC_W{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [RATE_CODE_W-1:0] rate;
  output wire busy;
  output wire [RATE_CODE_W-1:0] recip;

  wire [CODE_EXP_W-1:0]  rate_exp  = rate[CODE_FRAC_W+:CODE_EXP_W];
  wire [CODE_FRAC_W-1:0] rate_frac = rate[CODE_FRAC_W-1:0];

  // ==========================================================================
  // Special codes and start of the division
  // ==========================================================================
  reg                    running_q;
  reg  [STEP_W-1:0]      step_q;
  reg  [MANT_W-1:0]      remainder_q;
  reg  [CODE_FRAC_W-2:0] quotient_q;
  reg  [MANT_W-1:0]      divisor_q;
  reg  [CODE_EXP_W-1:0]  exp_q;
  reg  [RATE_CODE_W-1:0] recip_q;

  // The difference is taken modulo 2^12 because it is only kept when it fits
  wire [MANT_W:0]        shifted    = {remainder_q, 1'b0};
  wire                   fits       = (shifted >= {1'b0, divisor_q});
  wire [MANT_W-1:0]      difference = shifted[MANT_W-1:0] - divisor_q;
  wire [MANT_W-1:0]      remainder  = fits ? difference : shifted[MANT_W-1:0];
  wire [CODE_FRAC_W-1:0] quotient   = {quotient_q, fits};
  wire                   last_step  = (step_q == LAST_STEP[STEP_W-1:0]);

  // The leading one of the quotient shifts out on the last step. The quotient
  // stays below 4095, so rounding up never carries into it.
  wire [CODE_FRAC_W-1:0] fraction   = quotient +
                                      {{(CODE_FRAC_W - 1) {1'b0}}, (remainder != {MANT_W{1'b0}})};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      step_q      <= {STEP_W{1'b0}};
      remainder_q <= {MANT_W{1'b0}};
      quotient_q  <= {(CODE_FRAC_W - 1) {1'b0}};
      divisor_q   <= {MANT_W{1'b0}};
      exp_q       <= {CODE_EXP_W{1'b0}};
      recip_q     <= RECIP_NEVER;
    end else if (start) begin
      running_q   <= 1'b0;
      step_q      <= {STEP_W{1'b0}};
      remainder_q <= HIDDEN[MANT_W-1:0];
      quotient_q  <= {(CODE_FRAC_W - 1) {1'b0}};
      divisor_q   <= {1'b1, rate_frac};
      exp_q       <= EXP_SUM[CODE_EXP_W-1:0] - rate_exp;

      if (rate_exp == {CODE_EXP_W{1'b0}}) begin
        recip_q <= RECIP_NEVER;
      end else if (rate_exp == {CODE_EXP_W{1'b1}}) begin
        recip_q <= RECIP_ZERO;
      end else if (rate_frac == {CODE_FRAC_W{1'b0}}) begin
        // A power of two is exact and one binade higher than the division gives
        if (rate_exp >= EXP_EXACT[CODE_EXP_W-1:0]) begin
          recip_q <= RECIP_SMALLEST;
        end else begin
          recip_q <= {EXP_EXACT[CODE_EXP_W-1:0] - rate_exp, {CODE_FRAC_W{1'b0}}};
        end
      end else if (rate_exp >= EXP_SUM[CODE_EXP_W-1:0]) begin
        recip_q <= RECIP_SMALLEST;
      end else begin
        running_q <= 1'b1;
      end

    // ========================================================================
    // One quotient bit per cycle
    // ========================================================================
    end else if (running_q) begin
      step_q      <= step_q + 1'b1;
      remainder_q <= remainder;
      quotient_q  <= quotient[CODE_FRAC_W-2:0];
      if (last_step) begin
        running_q <= 1'b0;
        recip_q   <= {exp_q, fraction};
      end
    end
  end

  assign busy  = running_q;
  assign recip = recip_q;

endmodule
