// ============================================================================
// etm_tok_wait.v : wake-up time from a negative bucket
// ============================================================================

module etm_tok_wait (
    clk,
    token,
    recip_code,
    start_time,
    wake_time,
    wake_exact,
    exact_next
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer MANT_W    = CODE_FRAC_W + 1;
  localparam integer MAG_W     = TOKEN_W - 1;
  localparam integer PROD_W    = MAG_W + MANT_W;
  localparam integer WIDE_W    = PROD_W + 4;
  localparam integer SPAN_LOG2 = 28;

  input wire clk;
  input wire signed [TOKEN_W-1:0] token;
  input wire [RATE_CODE_W-1:0] recip_code;
  input wire [TIME_W-1:0] start_time;
  output reg [TIME_W-1:0] wake_time;
  output reg wake_exact;
  output wire exact_next;

  // ==========================================================================
  // Deficit magnitude
  // ==========================================================================
  // The floor keeps the magnitude within 2^32, so one bit less than the token.
  wire [MAG_W-1:0] negated = -token[MAG_W-1:0];

  wire [CODE_EXP_W-1:0] exponent = recip_code[CODE_FRAC_W+:CODE_EXP_W];

  reg [MAG_W-1:0]  magnitude_a;
  reg              no_wait_a;
  reg              never_a;
  reg [4:0]        shift_a;
  reg [MANT_W-1:0] mant_a;
  reg [TIME_W-1:0] start_a;

  always @(posedge clk) begin
    magnitude_a <= token[TOKEN_W-1] ? negated : {MAG_W{1'b0}};
    no_wait_a   <= (exponent == {CODE_EXP_W{1'b0}}) || !token[TOKEN_W-1];
    never_a     <= (exponent == {CODE_EXP_W{1'b1}}) && token[TOKEN_W-1];
    shift_a     <= 5'd30 - exponent;
    mant_a      <= {1'b1, recip_code[0+:CODE_FRAC_W]};
    start_a     <= start_time;
  end

  // ==========================================================================
  // Multiply
  // ==========================================================================
  reg [PROD_W-1:0] product_b;
  reg              no_wait_b;
  reg              never_b;
  reg [4:0]        shift_b;
  reg [WIDE_W-1:0] round_bias_b;
  reg [TIME_W-1:0] start_b;

  always @(posedge clk) begin
    product_b    <= magnitude_a * mant_a;
    no_wait_b    <= no_wait_a;
    never_b      <= never_a;
    shift_b      <= shift_a;
    round_bias_b <= ({{(WIDE_W - 1) {1'b0}}, 1'b1} << shift_a) - 1'b1;
    start_b      <= start_a;
  end

  // ==========================================================================
  // Scale, rounding up
  // ==========================================================================
  // The wait is product x 2^(E-27): a left shift by 3, then a right shift by
  // 30-E after adding 2^(30-E)-1 so that the result is the ceiling.
  wire [WIDE_W-1:0] shifted_up = {1'b0, product_b, 3'd0};
  wire [WIDE_W-1:0] rounded    = (shifted_up + round_bias_b) >> shift_b;

  reg [WIDE_W-1:0] wait_c;
  reg              never_c;
  reg [TIME_W-1:0] start_c;

  always @(posedge clk) begin
    wait_c  <= no_wait_b ? {WIDE_W{1'b0}} : rounded;
    never_c <= never_b;
    start_c <= start_b;
  end

  // ==========================================================================
  // Cut at the coarse span
  // ==========================================================================
  wire beyond_span = never_c || (|wait_c[WIDE_W-1:SPAN_LOG2+1]) ||
                     (wait_c[SPAN_LOG2] && (|wait_c[SPAN_LOG2-1:0]));
  wire [TIME_W-1:0] span_wait = {{(TIME_W - SPAN_LOG2 - 1) {1'b0}}, 1'b1, {SPAN_LOG2{1'b0}}};

  assign exact_next = !beyond_span;

  always @(posedge clk) begin
    wake_time  <= start_c + (beyond_span ? span_wait : wait_c[TIME_W-1:0]);
    wake_exact <= exact_next;
  end

endmodule
