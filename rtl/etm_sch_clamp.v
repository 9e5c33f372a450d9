// ============================================================================
// etm_sch_clamp.v : pending rate write and its headroom clamp
// ============================================================================

module etm_sch_clamp (
    input  wire         clk,
    input  wire         rst_n,

    // Table request and answer
    input  wire         cfg_tbl_valid,
    input  wire         cfg_tbl_write,
    input  wire [3:0]   cfg_tbl_id,
    input  wire [15:0]  cfg_tbl_index,
    // Only the rate and burst codes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] cfg_tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Subscriber or group write accepted by the scheduler's own access
    input  wire         guard_accept,

    // Configuration return taken
    input  wire         cfg_take,

    // Clamp of the request (group clamp return), and a group write's
    // registered, for the wake-up ready output
    output reg          req_group_q,
    output wire         req_limit,
    output wire [25:0]  req_bound,
    output wire         req_czero,

    // Pending write, registered from the cycle after its start
    output reg          pend_valid,
    output reg  [1:0]   pend_level,
    output reg  [15:0]  pend_node,
    output reg          pend_limit,
    output reg  [25:0]  pend_bound,
    output reg          pend_czero,

    // Pending write, from its first cycle
    output wire         clamp_valid,
    output wire [1:0]   clamp_level,
    output wire [15:0]  clamp_node,
    output wire         clamp_limit,
    output wire [25:0]  clamp_bound,
    output wire         clamp_czero
);

`include "etm_params.vh"
`include "etm_defs.vh"

  // ==========================================================================
  // New codes of the request
  // ==========================================================================
  wire [CODE_EXP_W-1:0]   new_pexp   = cfg_tbl_wdata[TE_PRATE_LSB+CODE_FRAC_W+:CODE_EXP_W];
  wire [CODE_EXP_W-1:0]   new_cexp   = cfg_tbl_wdata[TE_CRATE_LSB+CODE_FRAC_W+:CODE_EXP_W];
  wire [BURST_CODE_W-1:0] new_pburst = cfg_tbl_wdata[TE_PBURST_LSB+:BURST_CODE_W];

  wire new_limit = (new_pexp != {CODE_EXP_W{1'b1}});
  wire new_czero = (new_cexp == {CODE_EXP_W{1'b0}});

  // (256 + F) x 2^E bytes, at most 511 x 2^15
  wire [HR_W-1:0] new_bound = {{(HR_W - BURST_FRAC_W - 1) {1'b0}}, 1'b1,
                               new_pburst[0+:BURST_FRAC_W]} << new_pburst[BURST_FRAC_W+:BURST_EXP_W];

  wire [1:0] level = (cfg_tbl_id == TBL_QUEUE_CFG) ? LEVEL_QUEUE :
                     (cfg_tbl_id == TBL_SUB_CFG)   ? LEVEL_SUB : LEVEL_GROUP;

  wire req_clamp = cfg_tbl_write && (new_limit || new_czero);

  // The request is held from its first cycle to its done, and the access
  // comes at least one cycle after the first, so a register of it is
  // current at the access.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_group_q <= 1'b0;
    end else begin
      req_group_q <= req_clamp && (cfg_tbl_id == TBL_GROUP_CFG);
    end
  end
  assign req_limit = new_limit;
  assign req_bound = new_bound;
  assign req_czero = new_czero;

  // ==========================================================================
  // Pending register
  // ==========================================================================
  // A queue write starts in the first cycle of its request, which can stay
  // valid until after the configuration return. A subscriber or group write
  // starts at the scheduler's own access, once it is known not to be refused.
  reg        request_seen;

  wire start_queue = cfg_tbl_valid && !request_seen && (cfg_tbl_id == TBL_QUEUE_CFG);
  wire start       = req_clamp && (start_queue || guard_accept);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen <= 1'b0;
      pend_valid   <= 1'b0;
    end else begin
      request_seen <= cfg_tbl_valid;
      if (start) begin
        pend_valid <= 1'b1;
      end else if (cfg_take) begin
        pend_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      pend_level <= level;
      pend_node  <= cfg_tbl_index;
      pend_limit <= new_limit;
      pend_bound <= new_bound;
      pend_czero <= new_czero;
    end
  end

  assign clamp_valid = pend_valid || start;
  assign clamp_level = pend_valid ? pend_level : level;
  assign clamp_node  = pend_valid ? pend_node : cfg_tbl_index;
  assign clamp_limit = pend_valid ? pend_limit : new_limit;
  assign clamp_bound = pend_valid ? pend_bound : new_bound;
  assign clamp_czero = pend_valid ? pend_czero : new_czero;

endmodule
