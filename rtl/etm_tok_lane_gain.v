// ============================================================================
// etm_tok_lane_gain.v : token lane refill, burst caps and debits
// ============================================================================

module etm_tok_lane_gain (
    clk,
    s0_new_pburst,
    s0_new_cburst,
    s1_debit,
    s1_commit,
    s1_refill_time,
    s1_prate,
    s1_crate,
    s1_pburst,
    s1_cburst,
    s2_op,
    s4_op,
    s5_gain_peak,
    s5_gain_commit,
    s5_cap_peak,
    s5_cap_commit
);

`include "etm_params.vh"
`include "etm_defs.vh"
`include "etm_tok_defs.vh"

  localparam integer SUM_W    = TOKEN_W + 3;
  localparam integer REFILL_W = TOKEN_W + 2;

  localparam signed [SUM_W-1:0] NO_CAP = 37'sd1 <<< 35;

  input wire clk;

  input wire [BURST_CODE_W-1:0] s0_new_pburst;
  input wire [BURST_CODE_W-1:0] s0_new_cburst;

  input wire [DEBIT_W-1:0] s1_debit;
  input wire s1_commit;
  input wire [TIME_W-1:0] s1_refill_time;
  input wire [RATE_CODE_W-1:0] s1_prate;
  input wire [RATE_CODE_W-1:0] s1_crate;
  input wire [BURST_CODE_W-1:0] s1_pburst;
  input wire [BURST_CODE_W-1:0] s1_cburst;

  input wire [TOK_OP_W-1:0] s2_op;
  input wire [TOK_OP_W-1:0] s4_op;

  output reg signed [SUM_W-1:0] s5_gain_peak;
  output reg signed [SUM_W-1:0] s5_gain_commit;
  output reg signed [SUM_W-1:0] s5_cap_peak;
  output reg signed [SUM_W-1:0] s5_cap_commit;

  integer i;

  function [TOKEN_W-1:0] burst_tokens;
    input [BURST_CODE_W-1:0] code;
    begin
      burst_tokens = {{(TOKEN_W - BURST_FRAC_W - 1) {1'b0}}, 1'b1, code[0+:BURST_FRAC_W]}
                     << (code[BURST_FRAC_W+:BURST_EXP_W] + 5'd8);
    end
  endfunction

  // ==========================================================================
  // Refill
  // ==========================================================================
  wire [REFILL_W-1:0] refill_peak;
  wire [REFILL_W-1:0] refill_commit;

  etm_tok_refill u_refill_peak (
      .clk      (clk),
      .rate_code(s1_prate),
      .elapsed  (s1_refill_time),
      .refill   (refill_peak)
  );

  etm_tok_refill u_refill_commit (
      .clk      (clk),
      .rate_code(s1_crate),
      .elapsed  (s1_refill_time),
      .refill   (refill_commit)
  );

  // ==========================================================================
  // Debits carried to stage 4
  // ==========================================================================
  reg [BURST_CODE_W-1:0] s1_new_pburst;
  reg [BURST_CODE_W-1:0] s1_new_cburst;
  reg [DEBIT_W-1:0]      sv_debit[2:4];
  reg                    sv_commit[2:4];

  always @(posedge clk) begin
    s1_new_pburst <= s0_new_pburst;
    s1_new_cburst <= s0_new_cburst;
    sv_debit[2]   <= s1_debit;
    sv_commit[2]  <= s1_commit;
    for (i = 3; i <= 4; i = i + 1) begin
      sv_debit[i]  <= sv_debit[i-1];
      sv_commit[i] <= sv_commit[i-1];
    end
  end

  // ==========================================================================
  // Burst caps
  // ==========================================================================
  // Decoded in stage 2. A configuration write caps at the lower of the old
  // and new burst, because the old refill is capped by the old one. An old
  // unlimited rate caps at the new burst alone, so that the scheduler can
  // clamp a written node to its new burst before the write is applied.
  reg [BURST_CODE_W-1:0] s2_pburst_code;
  reg [BURST_CODE_W-1:0] s2_cburst_code;
  reg [BURST_CODE_W-1:0] s2_new_pburst;
  reg [BURST_CODE_W-1:0] s2_new_cburst;
  reg                    s2_punlim;
  reg                    s2_cunlim;

  always @(posedge clk) begin
    s2_pburst_code <= s1_pburst;
    s2_cburst_code <= s1_cburst;
    s2_new_pburst  <= s1_new_pburst;
    s2_new_cburst  <= s1_new_cburst;
    s2_punlim      <= (s1_prate[CODE_FRAC_W+:CODE_EXP_W] == {CODE_EXP_W{1'b1}});
    s2_cunlim      <= (s1_crate[CODE_FRAC_W+:CODE_EXP_W] == {CODE_EXP_W{1'b1}});
  end

  wire [TOKEN_W-1:0] s2_pburst     = burst_tokens(s2_pburst_code);
  wire [TOKEN_W-1:0] s2_cburst     = burst_tokens(s2_cburst_code);
  wire [TOKEN_W-1:0] s2_new_ptoken = burst_tokens(s2_new_pburst);
  wire [TOKEN_W-1:0] s2_new_ctoken = burst_tokens(s2_new_cburst);

  reg [TOKEN_W-1:0] s3_pburst;
  reg [TOKEN_W-1:0] s3_cburst;
  reg [TOKEN_W-1:0] s4_pburst;
  reg [TOKEN_W-1:0] s4_cburst;

  always @(posedge clk) begin
    s3_pburst <= s2_pburst;
    s3_cburst <= s2_cburst;
    if (s2_op == OP_WRITE) begin
      if (s2_new_ptoken < s2_pburst || s2_punlim) begin
        s3_pburst <= s2_new_ptoken;
      end
      if (s2_new_ctoken < s2_cburst || s2_cunlim) begin
        s3_cburst <= s2_new_ctoken;
      end
    end
    s4_pburst <= s3_pburst;
    s4_cburst <= s3_cburst;
  end

  // ==========================================================================
  // Stage 4: refill less debit, cap less debit
  // ==========================================================================
  wire s4_read = (s4_op == OP_READ_BUCKET) || (s4_op == OP_READ_CFG);

  wire [SUM_W-1:0] s4_debit_peak =
      (s4_op == OP_RELEASE) ? {{(SUM_W - DEBIT_W - 8) {1'b0}}, sv_debit[4], 8'd0} :
                              {SUM_W{1'b0}};
  wire [SUM_W-1:0] s4_debit_commit =
      (sv_commit[4] && (s4_op == OP_RELEASE)) ? s4_debit_peak : {SUM_W{1'b0}};

  always @(posedge clk) begin
    if (s4_read) begin
      s5_gain_peak   <= {SUM_W{1'b0}};
      s5_gain_commit <= {SUM_W{1'b0}};
      s5_cap_peak    <= NO_CAP;
      s5_cap_commit  <= NO_CAP;
    end else begin
      s5_gain_peak   <= {1'b0, refill_peak} - s4_debit_peak;
      s5_gain_commit <= {1'b0, refill_commit} - s4_debit_commit;
      s5_cap_peak    <= {3'b000, s4_pburst} - s4_debit_peak;
      s5_cap_commit  <= {3'b000, s4_cburst} - s4_debit_commit;
    end
  end

endmodule
