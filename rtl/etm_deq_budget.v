// ============================================================================
// etm_deq_budget.v : byte budget of one egress port
// ============================================================================

module etm_deq_budget (
    clk,
    rst_n,
    rate,
    burst,
    debit_valid,
    debit,
    negative,
    ahead
);

`include "etm_params.vh"
`include "etm_defs.vh"

  // Signed bytes with 8 fraction bits, wide enough for the burst plus one
  // refill step above it.
  localparam integer BUDGET_W = 34;
  localparam integer RATE_W   = 16;
  localparam integer BURST_W  = 24;
  // The scheduler sees the budget 16 cycles ahead, about the time from a
  // port select to the descriptor reaching the arbiter.
  localparam integer LEAD_SHIFT = 4;

  input  wire               clk;
  input  wire               rst_n;
  input  wire [RATE_W-1:0]  rate;
  input  wire [BURST_W-1:0] burst;
  input  wire               debit_valid;
  input  wire [DEBIT_W-1:0] debit;
  output wire               negative;
  output reg  [HR_W-1:0]    ahead;

  reg signed [BUDGET_W-1:0] budget_q;

  // ==========================================================================
  // Operands
  // ==========================================================================
  wire signed [BUDGET_W-1:0] rate_ext;
  wire signed [BUDGET_W-1:0] cap;
  wire signed [BUDGET_W-1:0] debit_ext;

  assign rate_ext  = {{(BUDGET_W - RATE_W) {1'b0}}, rate};
  assign cap       = {{(BUDGET_W - BURST_W - TOKEN_FRAC_W) {1'b0}}, burst, {TOKEN_FRAC_W{1'b0}}};
  assign debit_ext = debit_valid ?
      {{(BUDGET_W - DEBIT_W - TOKEN_FRAC_W) {1'b0}}, debit, {TOKEN_FRAC_W{1'b0}}} :
      {BUDGET_W{1'b0}};

  // ==========================================================================
  // Refill, cap, debit
  // ==========================================================================
  // The debit is taken from both the refilled and the capped value in
  // parallel, so only the cap compare sits in front of the final select.
  wire signed [BUDGET_W-1:0] refilled;
  wire signed [BUDGET_W-1:0] refilled_debited;
  wire signed [BUDGET_W-1:0] capped_debited;
  wire                       over_cap;

  assign refilled         = budget_q + rate_ext;
  assign refilled_debited = budget_q + rate_ext - debit_ext;
  assign capped_debited   = cap - debit_ext;
  assign over_cap         = refilled > cap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_q <= {BUDGET_W{1'b0}};
    end else begin
      budget_q <= over_cap ? capped_debited : refilled_debited;
    end
  end

  assign negative = budget_q[BUDGET_W-1];

  // ==========================================================================
  // Budget ahead for the scheduler
  // ==========================================================================
  wire signed [BUDGET_W-1:0] projected  = budget_q + (rate_ext <<< LEAD_SHIFT);
  wire                       ahead_over = projected > cap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead <= {HR_W{1'b0}};
    end else begin
      ahead <= ahead_over ? cap[TOKEN_FRAC_W+:HR_W] : projected[TOKEN_FRAC_W+:HR_W];
    end
  end

endmodule
