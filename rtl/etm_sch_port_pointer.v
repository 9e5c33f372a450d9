// ============================================================================
// etm_sch_port_pointer.v : port credits and round-robin pointers
// ============================================================================

module etm_sch_port_pointer (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            phase,

    // Outcome of the check
    input  wire                            pick_now,
    input  wire                            check_prio,
    input  wire [1:0]                      check_port,
    input  wire [1:0]                      check_band,

    // Decodes of the group checked, held through the next phase 0
    input  wire [511:0]                    held_hit,
    input  wire [511:0]                    held_above,

    // Rotation of the late debit, applied in phase 0
    input  wire                            late_q,
    input  wire                            late_q_rotate,
    input  wire                            late_q_same,
    input  wire [1:0]                      late_q_port,
    input  wire [511:0]                    late_q_above,

    // Credit return at release and refund of spent decisions
    input  wire                            ret_valid,
    input  wire [1:0]                      ret_port,
    input  wire                            ret_prio,
    input  wire [14:0]                     ret_debit,
    input  wire                            refund_valid,
    input  wire [1:0]                      refund_port,
    input  wire                            refund_prio,
    input  wire [4*26-1:0]                 budget_ahead,

    // Normal debit of the previous pick
    input  wire                            take_valid,
    input  wire [1:0]                      take_port,
    input  wire [14:0]                     take_debit,

    // State seen by the port select
    output reg  [3:0]                      prio_left,
    output reg  [3:0]                      norm_left,
    output reg  [3:0]                      norm_open,
    output reg  [1:0]                      port_rr_prio,
    output reg  [1:0]                      port_rr_norm,
    output reg  [4*512-1:0]                prio_pointer,
    output reg  [4*512-1:0]                commit_pointer,
    output reg  [4*512-1:0]                excess_pointer,

    // Excess pick of the last check, and the pointers it was chosen from
    output wire [3:0]                      excess_moved,
    output wire [3:0]                      port_picked,
    output wire [4*512-1:0]                excess_held
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer NFLIGHT_W = 20;

  integer p;

  reg [CREDIT_W-1:0]   prio_credit[0:NUM_PORTS-1];
  reg [CREDIT_W-1:0]   norm_credit[0:NUM_PORTS-1];
  // The check's spend is registered and taken off in the next phase 0, and
  // the port select of that phase 0 sees it through these flags.
  reg                  prio_spend [0:NUM_PORTS-1];
  reg                  norm_spend [0:NUM_PORTS-1];
  // Round-robin pointers are kept as masks of the groups at or above them
  reg [NUM_GROUPS-1:0] rr_prio    [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] rr_commit  [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] drr_ptr    [0:NUM_PORTS-1];
  reg [NFLIGHT_W-1:0]  norm_flight[0:NUM_PORTS-1];

  // ==========================================================================
  // Pointer moves of the check, applied in phase 0
  // ==========================================================================
  // The check names its port and group late in phase 1, so it only sets
  // these flags. The move is laid over the pointer in the next phase 0 from
  // the held decodes of the group checked, and written there with it. This
  // keeps the end of the check off the pointer flops. The priority pointer
  // moves with the spend flag of its port.
  reg [NUM_PORTS-1:0] move_commit_q;
  reg [NUM_PORTS-1:0] move_excess_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_commit_q <= {NUM_PORTS{1'b0}};
      move_excess_q <= {NUM_PORTS{1'b0}};
    end else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        move_commit_q[p] <= pick_now && !check_prio && (check_band == BAND_COMMITTED) &&
                            check_port == p[1:0];
        move_excess_q[p] <= pick_now && !check_prio && (check_band != BAND_COMMITTED) &&
                            check_port == p[1:0];
      end
    end
  end

  wire [NUM_GROUPS-1:0] move_above = held_above;
  wire [NUM_GROUPS-1:0] move_from  = held_above | held_hit;

  // ==========================================================================
  // Credits and pointers seen by the port select
  // ==========================================================================
  // A late rotation of phase 0 comes after the check, so it is laid last,
  // except over an excess pick of another group on its port, which already
  // starts the next turn.
  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      prio_left[p] = (prio_credit[p] != {{(CREDIT_W - 1) {1'b0}}, prio_spend[p]});
      norm_left[p] = (norm_credit[p] != {{(CREDIT_W - 1) {1'b0}}, norm_spend[p]});
      prio_pointer[p*NUM_GROUPS+:NUM_GROUPS]   = prio_spend[p] ? move_above : rr_prio[p];
      commit_pointer[p*NUM_GROUPS+:NUM_GROUPS] = move_commit_q[p] ? move_above : rr_commit[p];
      excess_pointer[p*NUM_GROUPS+:NUM_GROUPS] =
          (late_q && late_q_rotate && late_q_port == p[1:0] && !(move_excess_q[p] && !late_q_same)) ?
              late_q_above :
          move_excess_q[p] ? move_from : drr_ptr[p];
    end
  end

  assign excess_moved = move_excess_q;

  genvar q;

  generate
    for (q = 0; q < NUM_PORTS; q = q + 1) begin : g_held
      assign excess_held[q*NUM_GROUPS+:NUM_GROUPS] = drr_ptr[q];
      assign port_picked[q]                         = prio_spend[q] || norm_spend[q];
    end
  endgenerate

  // ==========================================================================
  // Pointer and credit update
  // ==========================================================================
  reg [CREDIT_W-1:0] prio_back[0:NUM_PORTS-1];
  reg [CREDIT_W-1:0] norm_back[0:NUM_PORTS-1];

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      prio_back[p] = prio_credit[p] +
                     {{(CREDIT_W - 1) {1'b0}}, ret_valid && ret_prio && ret_port == p[1:0]} +
                     {{(CREDIT_W - 1) {1'b0}}, refund_valid && refund_prio && refund_port == p[1:0]};
      norm_back[p] = norm_credit[p] +
                     {{(CREDIT_W - 1) {1'b0}}, ret_valid && !ret_prio && ret_port == p[1:0]} +
                     {{(CREDIT_W - 1) {1'b0}}, refund_valid && !refund_prio && refund_port == p[1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rr_prio <= 2'd0;
      port_rr_norm <= 2'd0;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        prio_credit[p] <= PRIO_CREDIT[CREDIT_W-1:0];
        norm_credit[p] <= NORMAL_CREDIT[CREDIT_W-1:0];
        prio_spend[p]  <= 1'b0;
        norm_spend[p]  <= 1'b0;
        rr_prio[p]     <= {NUM_GROUPS{1'b1}};
        rr_commit[p]   <= {NUM_GROUPS{1'b1}};
        drr_ptr[p]     <= {NUM_GROUPS{1'b1}};
      end
    end else begin
      if (pick_now) begin
        if (check_prio) begin
          port_rr_prio <= check_port + 2'd1;
        end else begin
          port_rr_norm <= check_port + 2'd1;
        end
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (!phase) begin
          rr_prio[p]   <= prio_pointer[p*NUM_GROUPS+:NUM_GROUPS];
          rr_commit[p] <= commit_pointer[p*NUM_GROUPS+:NUM_GROUPS];
          drr_ptr[p]   <= excess_pointer[p*NUM_GROUPS+:NUM_GROUPS];
        end
        prio_spend[p]  <= pick_now && check_prio && check_port == p[1:0];
        norm_spend[p]  <= pick_now && !check_prio && check_port == p[1:0];
        prio_credit[p] <= prio_back[p] - {{(CREDIT_W - 1) {1'b0}}, prio_spend[p]};
        norm_credit[p] <= norm_back[p] - {{(CREDIT_W - 1) {1'b0}}, norm_spend[p]};
      end
    end
  end

  // ==========================================================================
  // Normal debits in flight against the port budget
  // ==========================================================================
  // The debit of a normal pick is counted one cycle after the pick, and
  // the port select of a slot sees the sum of the cycle before, so a slot
  // sees the normal picks made up to three slots earlier.
  reg                  norm_take;
  reg [1:0]            norm_take_port;
  reg [DEBIT_W-1:0]    norm_take_debit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_take       <= 1'b0;
      norm_take_port  <= 2'd0;
      norm_take_debit <= {DEBIT_W{1'b0}};
    end else begin
      norm_take       <= take_valid;
      norm_take_port  <= take_port;
      norm_take_debit <= take_debit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        norm_flight[p] <= {NFLIGHT_W{1'b0}};
        norm_open[p]   <= 1'b1;
      end
    end else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        norm_flight[p] <= norm_flight[p] +
                          ((norm_take && norm_take_port == p[1:0]) ?
                           {{(NFLIGHT_W - DEBIT_W) {1'b0}}, norm_take_debit} : {NFLIGHT_W{1'b0}}) -
                          ((ret_valid && !ret_prio && ret_port == p[1:0]) ?
                           {{(NFLIGHT_W - DEBIT_W) {1'b0}}, ret_debit} : {NFLIGHT_W{1'b0}});
        norm_open[p]   <= $signed({budget_ahead[p*HR_W+HR_W-1], budget_ahead[p*HR_W+:HR_W]}) >=
                          $signed({1'b0, {(HR_W - NFLIGHT_W) {1'b0}}, norm_flight[p]});
      end
    end
  end

endmodule
