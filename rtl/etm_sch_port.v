// ============================================================================
// etm_sch_port.v : port select and group state in flops
// ============================================================================

module etm_sch_port (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      phase,
    input  wire                      run,
    input  wire                      hold,
    input  wire                      cfg_mode_100g,
    input  wire [4*16-1:0]           cfg_port_quantum,

    // List state of every group
    input  wire [511:0]              list_ne_prio,
    input  wire [511:0]              list_ne_commit,
    input  wire [511:0]              list_ne_excess,
    input  wire                      edit_valid,
    input  wire [8:0]                edit_group,
    input  wire [2:0]                edit_ne_next,

    // Credit return at release and refund of spent decisions
    input  wire                      ret_valid,
    input  wire [1:0]                ret_port,
    input  wire                      ret_prio,
    input  wire                      refund_valid,
    input  wire [1:0]                refund_port,
    input  wire                      refund_prio,
    input  wire [14:0]               ret_debit,
    input  wire [4*26-1:0]           budget_ahead,

    // Debit of the previous pick, one slot late
    input  wire                      late_valid,
    input  wire [8:0]                late_group,
    input  wire                      late_moved,
    input  wire                      late_excess,
    input  wire [14:0]               late_debit,

    // Release headroom of a group
    input  wire                      rel_valid,
    input  wire [8:0]                rel_group,
    input  wire [14:0]               rel_debit,
    input  wire [25:0]               rel_hr_peak,
    input  wire [25:0]               rel_hr_commit,

    // Group wake-up
    input  wire                      wake_valid,
    output wire                      wake_ready,
    input  wire [8:0]                wake_node,
    input  wire                      wake_kind,
    input  wire [25:0]               wake_hr,

    // Group table
    input  wire                      cfg_write,
    input  wire [8:0]                cfg_group,
    input  wire [1:0]                cfg_port,
    input  wire [7:0]                cfg_weight,
    output wire [1:0]                cfg_rd_port,
    output wire [7:0]                cfg_rd_weight,
    output wire                      cfg_rd_idle,

    // Selection for the group level
    output reg                       sel_valid,
    output reg                       sel_skip,
    output reg  [1:0]                sel_port,
    output reg                       sel_prio,
    output reg  [8:0]                sel_group,
    output reg  [1:0]                sel_band,
    output reg                       sel_cflag
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer MARGIN_W  = HR_W + 2;
  localparam integer MAX_DEBIT = MAX_LEN_LIMIT + 127 + 255;
  localparam integer GCOUNT_W  = 8;
  localparam integer NFLIGHT_W = 20;

  // ==========================================================================
  // Group state
  // ==========================================================================
  reg        [1:0]           group_port      [0:NUM_GROUPS-1];
  reg        [WEIGHT_W-1:0]  group_weight    [0:NUM_GROUPS-1];
  reg signed [HR_W-1:0]      group_peak      [0:NUM_GROUPS-1];
  reg signed [HR_W-1:0]      group_commit    [0:NUM_GROUPS-1];
  reg signed [MARGIN_W-1:0]  group_margin    [0:NUM_GROUPS-1];
  reg        [GCOUNT_W-1:0]  group_count     [0:NUM_GROUPS-1];
  reg signed [DEFICIT_W-1:0] group_deficit   [0:NUM_GROUPS-1];
  reg                        group_fresh     [0:NUM_GROUPS-1];

  reg [CREDIT_W-1:0]  prio_credit  [0:NUM_PORTS-1];
  reg [CREDIT_W-1:0]  norm_credit  [0:NUM_PORTS-1];
  reg [GROUP_IDX_W-1:0] rr_prio    [0:NUM_PORTS-1];
  reg [GROUP_IDX_W-1:0] rr_commit  [0:NUM_PORTS-1];
  reg [GROUP_IDX_W-1:0] drr_ptr    [0:NUM_PORTS-1];
  reg [1:0]           port_rr_prio;
  reg [1:0]           port_rr_norm;
  reg [NFLIGHT_W-1:0] norm_flight  [0:NUM_PORTS-1];
  reg                 norm_open    [0:NUM_PORTS-1];

  // ==========================================================================
  // Bands
  // ==========================================================================
  // In 1x100G mode every group belongs to port 0 whatever its port field.
  reg [NUM_GROUPS-1:0] band_prio;
  reg [NUM_GROUPS-1:0] band_commit;
  reg [NUM_GROUPS-1:0] band_excess;
  reg [NUM_GROUPS-1:0] on_port     [0:NUM_PORTS-1];

  integer g;
  integer p;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      band_prio[g]   = !group_margin[g][MARGIN_W-1] && list_ne_prio[g];
      band_commit[g] = !group_margin[g][MARGIN_W-1] && !group_commit[g][HR_W-1] &&
                       (list_ne_commit[g] || list_ne_excess[g]);
      band_excess[g] = !group_margin[g][MARGIN_W-1] && group_commit[g][HR_W-1] &&
                       (list_ne_commit[g] || list_ne_excess[g]);
    end
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        on_port[p][g] = cfg_mode_100g ? (p == 0) : (group_port[g] == p[1:0]);
      end
    end
  end

  // ==========================================================================
  // Round-robin helpers
  // ==========================================================================
  function automatic [GROUP_IDX_W:0] rr_pick(input [NUM_GROUPS-1:0] req,
                                             input [GROUP_IDX_W-1:0] ptr);
    integer i;
    reg found_hi;
    reg found_lo;
    reg [GROUP_IDX_W-1:0] hi;
    reg [GROUP_IDX_W-1:0] lo;
    begin
      found_hi = 1'b0;
      found_lo = 1'b0;
      hi = {GROUP_IDX_W{1'b0}};
      lo = {GROUP_IDX_W{1'b0}};
      for (i = NUM_GROUPS - 1; i >= 0; i = i - 1) begin
        if (req[i]) begin
          found_lo = 1'b1;
          lo = i[GROUP_IDX_W-1:0];
          if (i >= ptr) begin
            found_hi = 1'b1;
            hi = i[GROUP_IDX_W-1:0];
          end
        end
      end
      rr_pick = found_hi ? {1'b1, hi} : {found_lo, lo};
    end
  endfunction

  function automatic [2:0] rr_port(input [3:0] req, input [1:0] ptr);
    integer i;
    reg [1:0] k;
    reg found;
    begin
      found = 1'b0;
      rr_port = 3'd0;
      for (i = 0; i < 4; i = i + 1) begin
        k = ptr + i[1:0];
        if (!found && req[k]) begin
          found = 1'b1;
          rr_port = {1'b1, k};
        end
      end
    end
  endfunction

  // ==========================================================================
  // Port select (phase 0)
  // ==========================================================================
  reg [3:0] port_has_prio;
  reg [3:0] port_has_norm;
  reg [2:0] port_prio_pick;
  reg [2:0] port_norm_pick;

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      port_has_prio[p] = |(band_prio & on_port[p]) && (prio_credit[p] != 0);
      port_has_norm[p] = |((band_commit | band_excess) & on_port[p]) && (norm_credit[p] != 0) &&
                         norm_open[p];
    end
    if (cfg_mode_100g) begin
      port_has_prio[3:1] = 3'b000;
      port_has_norm[3:1] = 3'b000;
    end
    port_prio_pick = rr_port(port_has_prio, port_rr_prio);
    port_norm_pick = rr_port(port_has_norm, port_rr_norm);
  end

  wire       pick_any  = port_prio_pick[2] || port_norm_pick[2];
  wire       pick_prio = port_prio_pick[2];
  wire [1:0] pick_port = pick_prio ? port_prio_pick[1:0] : port_norm_pick[1:0];

  wire [NUM_GROUPS-1:0] mask_prio   = band_prio & on_port[pick_port];
  wire [NUM_GROUPS-1:0] mask_commit = band_commit & on_port[pick_port];
  wire [NUM_GROUPS-1:0] mask_excess = band_excess & on_port[pick_port];

  // The found bit of the priority and excess picks is implied by the port
  // select, which saw the same band bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUP_IDX_W:0] pick_prio_group   = rr_pick(mask_prio, rr_prio[pick_port]);
  wire [GROUP_IDX_W:0] pick_excess_group = rr_pick(mask_excess, drr_ptr[pick_port]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP_IDX_W:0] pick_commit_group = rr_pick(mask_commit, rr_commit[pick_port]);

  reg                   cand_valid;
  reg [1:0]             cand_port;
  reg                   cand_prio;
  reg [1:0]             cand_band;
  reg [GROUP_IDX_W-1:0] cand_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_port  <= 2'd0;
      cand_prio  <= 1'b0;
      cand_band  <= BAND_NONE;
      cand_group <= {GROUP_IDX_W{1'b0}};
    end else if (!phase) begin
      cand_valid <= run && !hold && pick_any;
      cand_port  <= pick_port;
      cand_prio  <= pick_prio;
      if (pick_prio) begin
        cand_band  <= BAND_PRIO;
        cand_group <= pick_prio_group[GROUP_IDX_W-1:0];
      end else if (pick_commit_group[GROUP_IDX_W]) begin
        cand_band  <= BAND_COMMITTED;
        cand_group <= pick_commit_group[GROUP_IDX_W-1:0];
      end else begin
        cand_band  <= BAND_EXCESS;
        cand_group <= pick_excess_group[GROUP_IDX_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Group pick and DRR check (phase 1)
  // ==========================================================================
  // A release lands between the two phases, so the candidate is checked again.
  wire signed [MARGIN_W-1:0] cand_margin = group_margin[cand_group];
  // The pick edit of the slot before lands in this cycle, so its result is
  // taken for the candidate instead of the list bits.
  wire       cand_edited = edit_valid && (edit_group == cand_group);
  wire [2:0] cand_ne     = cand_edited ? edit_ne_next :
                           {list_ne_excess[cand_group], list_ne_commit[cand_group],
                            list_ne_prio[cand_group]};
  wire       cand_norm   = cand_ne[1] || cand_ne[2];
  wire       cand_cneg   = group_commit[cand_group][HR_W-1];
  wire       cand_still  = !cand_margin[MARGIN_W-1] &&
                           ((cand_band == BAND_PRIO)      ? cand_ne[0] :
                            (cand_band == BAND_COMMITTED) ? (!cand_cneg && cand_norm) :
                                                            (cand_cneg && cand_norm));

  wire [QUANTUM_W-1:0] cand_unit   = cfg_port_quantum[cand_port*16 +: 16];
  wire [WEIGHT_W-1:0]  cand_wraw   = group_weight[cand_group];
  wire [WEIGHT_W-1:0]  cand_weight = (cand_wraw == 0) ? 8'd1 : cand_wraw;
  wire [23:0]          cand_product = cand_weight * cand_unit;
  wire signed [DEFICIT_W-1:0] cand_quantum = $signed({2'b00, cand_product});
  wire signed [DEFICIT_W-1:0] cand_deficit = group_fresh[cand_group] ? cand_quantum :
                                                                      group_deficit[cand_group];

  wire cand_go   = phase && cand_valid && cand_still;
  wire cand_skip = (cand_band == BAND_EXCESS) && (cand_deficit <= 0);
  wire pick_now  = cand_go && !cand_skip;
  wire skip_now  = cand_go && cand_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_skip  <= 1'b0;
      sel_port  <= 2'd0;
      sel_prio  <= 1'b0;
      sel_group <= 9'd0;
      sel_band  <= BAND_NONE;
      sel_cflag <= 1'b0;
    end else if (phase) begin
      sel_valid <= cand_go;
      sel_skip  <= cand_skip;
      sel_port  <= cand_port;
      sel_prio  <= cand_prio;
      sel_group <= cand_group;
      sel_band  <= cand_band;
      sel_cflag <= !group_commit[cand_group][HR_W-1] && (cand_band != BAND_EXCESS);
    end
  end

  // ==========================================================================
  // Late debit quantum
  // ==========================================================================
  wire [1:0]           late_port    = cfg_mode_100g ? 2'd0 : group_port[late_group];
  wire [QUANTUM_W-1:0] late_unit    = cfg_port_quantum[late_port*16 +: 16];
  wire [WEIGHT_W-1:0]  late_wraw    = group_weight[late_group];
  wire [WEIGHT_W-1:0]  late_weight  = (late_wraw == 0) ? 8'd1 : late_wraw;
  wire [23:0]          late_product = late_weight * late_unit;
  wire signed [DEFICIT_W-1:0] late_quantum = $signed({2'b00, late_product});
  wire signed [DEFICIT_W-1:0] late_base    = group_fresh[late_group] ? late_quantum :
                                                                      group_deficit[late_group];
  wire signed [DEFICIT_W-1:0] late_after   = late_base - $signed({11'd0, late_debit});
  wire late_drr    = phase && late_valid && late_moved && late_excess;
  wire late_rotate = late_drr && (late_after <= 0);

  wire signed [MARGIN_W-1:0] pick_delta = -MAX_DEBIT[MARGIN_W-1:0];
  wire signed [MARGIN_W-1:0] late_delta = late_moved ?
      $signed(MAX_DEBIT[MARGIN_W-1:0] - {13'd0, late_debit}) : $signed(MAX_DEBIT[MARGIN_W-1:0]);

  // ==========================================================================
  // Release and wake-up deltas (phase 0)
  // ==========================================================================
  wire signed [MARGIN_W-1:0] rel_delta = $signed({{2{rel_hr_peak[HR_W-1]}}, rel_hr_peak}) -
                                         $signed({{2{group_peak[rel_group][HR_W-1]}},
                                                  group_peak[rel_group]}) +
                                         $signed({13'd0, rel_debit});
  wire                       rel_now    = !phase && rel_valid;
  wire                       wake_fire  = wake_valid && wake_ready;
  // A peak wake-up is applied only to a group with nothing in flight
  wire                       wake_apply = wake_fire && ((wake_kind != WAKE_PEAK) ||
                                          ((group_count[wake_node] == 0) &&
                                           !(rel_now && (rel_group == wake_node))));
  wire signed [MARGIN_W-1:0] wake_delta = $signed({{2{wake_hr[HR_W-1]}}, wake_hr}) -
                                          $signed({{2{group_peak[wake_node][HR_W-1]}},
                                                   group_peak[wake_node]});

  assign wake_ready = !phase;

  // ==========================================================================
  // Group state update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        group_port[g]    <= 2'd0;
        group_weight[g]  <= 8'd1;
        group_peak[g]    <= {HR_W{1'b0}};
        group_commit[g]  <= {HR_W{1'b1}};
        group_margin[g]  <= {MARGIN_W{1'b0}};
        group_count[g]   <= {GCOUNT_W{1'b0}};
        group_deficit[g] <= {DEFICIT_W{1'b0}};
        group_fresh[g]   <= 1'b1;
      end
    end else begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        if (phase) begin
          group_margin[g] <= group_margin[g] +
                             ((pick_now && cand_group == g[GROUP_IDX_W-1:0]) ? pick_delta : 0) +
                             ((late_valid && late_group == g[GROUP_IDX_W-1:0]) ? late_delta : 0);
          group_count[g]  <= group_count[g] +
                             {{(GCOUNT_W - 1) {1'b0}}, pick_now && cand_group == g[GROUP_IDX_W-1:0]} -
                             {{(GCOUNT_W - 1) {1'b0}}, late_valid && !late_moved &&
                                                       late_group == g[GROUP_IDX_W-1:0]};
          if (late_drr && late_group == g[GROUP_IDX_W-1:0]) begin
            group_deficit[g] <= late_rotate ? late_after + late_quantum : late_after;
            group_fresh[g]   <= 1'b0;
          end else if (skip_now && cand_group == g[GROUP_IDX_W-1:0]) begin
            group_deficit[g] <= cand_deficit + cand_quantum;
            group_fresh[g]   <= 1'b0;
          end else if (!list_ne_commit[g] && !list_ne_excess[g]) begin
            group_fresh[g] <= 1'b1;
          end
        end else begin
          if (rel_now && rel_group == g[GROUP_IDX_W-1:0]) begin
            group_margin[g] <= group_margin[g] + rel_delta;
            group_peak[g]   <= rel_hr_peak;
            group_commit[g] <= rel_hr_commit;
            group_count[g]  <= group_count[g] - 1'b1;
          end else if (wake_apply && wake_node == g[GROUP_IDX_W-1:0]) begin
            if (wake_kind == WAKE_PEAK) begin
              group_margin[g] <= group_margin[g] + wake_delta;
              group_peak[g]   <= wake_hr;
            end else begin
              group_commit[g] <= wake_hr;
            end
          end
        end
        if (cfg_write && cfg_group == g[GROUP_IDX_W-1:0]) begin
          group_port[g]   <= cfg_port;
          group_weight[g] <= cfg_weight;
        end
      end
    end
  end

  // ==========================================================================
  // Pointers and credits
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rr_prio <= 2'd0;
      port_rr_norm <= 2'd0;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        prio_credit[p] <= PRIO_CREDIT[CREDIT_W-1:0];
        norm_credit[p] <= NORMAL_CREDIT[CREDIT_W-1:0];
        rr_prio[p]     <= {GROUP_IDX_W{1'b0}};
        rr_commit[p]   <= {GROUP_IDX_W{1'b0}};
        drr_ptr[p]     <= {GROUP_IDX_W{1'b0}};
      end
    end else begin
      if (pick_now) begin
        if (cand_prio) begin
          port_rr_prio         <= cand_port + 2'd1;
          rr_prio[cand_port]   <= cand_group + 1'b1;
        end else begin
          port_rr_norm <= cand_port + 2'd1;
          if (cand_band == BAND_COMMITTED) begin
            rr_commit[cand_port] <= cand_group + 1'b1;
          end else begin
            drr_ptr[cand_port] <= cand_group;
          end
        end
      end
      if (skip_now) begin
        drr_ptr[cand_port] <= cand_group + 1'b1;
      end
      if (late_rotate) begin
        drr_ptr[late_port] <= late_group + 1'b1;
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        prio_credit[p] <= prio_credit[p] -
                          {{(CREDIT_W - 1) {1'b0}}, pick_now && cand_prio && cand_port == p[1:0]} +
                          {{(CREDIT_W - 1) {1'b0}}, ret_valid && ret_prio && ret_port == p[1:0]} +
                          {{(CREDIT_W - 1) {1'b0}}, refund_valid && refund_prio &&
                                                    refund_port == p[1:0]};
        norm_credit[p] <= norm_credit[p] -
                          {{(CREDIT_W - 1) {1'b0}}, pick_now && !cand_prio && cand_port == p[1:0]} +
                          {{(CREDIT_W - 1) {1'b0}}, ret_valid && !ret_prio && ret_port == p[1:0]} +
                          {{(CREDIT_W - 1) {1'b0}}, refund_valid && !refund_prio &&
                                                    refund_port == p[1:0]};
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
      norm_take       <= phase && late_valid && late_moved && !sel_prio;
      norm_take_port  <= sel_port;
      norm_take_debit <= late_debit;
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

  // ==========================================================================
  // Group table read
  // ==========================================================================
  assign cfg_rd_port   = group_port[cfg_group];
  assign cfg_rd_weight = group_weight[cfg_group];
  assign cfg_rd_idle   = !list_ne_prio[cfg_group] && !list_ne_commit[cfg_group] &&
                         !list_ne_excess[cfg_group] && (group_count[cfg_group] == 0) &&
                         !group_peak[cfg_group][HR_W-1];

endmodule
