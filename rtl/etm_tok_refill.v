// ============================================================================
// etm_tok_refill.v : rate code times elapsed cycles
// ============================================================================

module etm_tok_refill (
    clk,
    rate_code,
    elapsed,
    refill
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer MANT_W   = CODE_FRAC_W + 1;
  localparam integer PROD_W   = MANT_W + TIME_W;
  localparam integer WIDE_W   = PROD_W + 9;
  localparam integer REFILL_W = TOKEN_W + 2;

  // Saturated refill, above any burst plus the floor
  localparam [REFILL_W-1:0] REFILL_SAT = {2'b10, {TOKEN_W{1'b0}}};

  input wire clk;
  input wire [RATE_CODE_W-1:0] rate_code;
  input wire [TIME_W-1:0] elapsed;
  output reg [REFILL_W-1:0] refill;

  // ==========================================================================
  // Operand register
  // ==========================================================================
  wire [CODE_EXP_W-1:0] exponent = rate_code[CODE_FRAC_W+:CODE_EXP_W];

  reg              zero_a;
  reg              unlimited_a;
  reg [4:0]        shift_a;
  reg [MANT_W-1:0] mant_a;
  reg [TIME_W-1:0] elapsed_a;

  always @(posedge clk) begin
    zero_a      <= (exponent == {CODE_EXP_W{1'b0}});
    unlimited_a <= (exponent == {CODE_EXP_W{1'b1}});
    shift_a     <= 5'd30 - exponent;
    mant_a      <= {1'b1, rate_code[0+:CODE_FRAC_W]};
    elapsed_a   <= elapsed;
  end

  // ==========================================================================
  // Multiply
  // ==========================================================================
  reg              zero_b;
  reg              unlimited_b;
  reg [4:0]        shift_b;
  reg [PROD_W-1:0] product_b;

  always @(posedge clk) begin
    zero_b      <= zero_a;
    unlimited_b <= unlimited_a;
    shift_b     <= shift_a;
    product_b   <= mant_a * elapsed_a;
  end

  // ==========================================================================
  // Scale and saturate
  // ==========================================================================
  // The refill in 1/256 bytes is product x 2^(E-21), done as a left shift by
  // 9 and a right shift by 30-E, which truncates.
  wire [WIDE_W-1:0] scaled   = {product_b, 9'd0} >> shift_b;
  wire              overflow = |scaled[WIDE_W-1:REFILL_W-1];

  always @(posedge clk) begin
    if (zero_b) begin
      refill <= {REFILL_W{1'b0}};
    end else if (unlimited_b || overflow) begin
      refill <= REFILL_SAT;
    end else begin
      refill <= scaled[REFILL_W-1:0];
    end
  end

endmodule
