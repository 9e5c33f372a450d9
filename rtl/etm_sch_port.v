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
    input  wire [8:0]                edit_group,
    input  wire [1:0]                edit_list,
    input  wire [1:0]                edit_move_list,
    input  wire                      edit_clear,
    input  wire                      edit_set,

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
    input  wire [8*15-1:0]           late_class_debit,
    input  wire [2:0]                late_class,

    // Release headroom of a group, read in phase 1 and written in phase 0
    input  wire [8:0]                rel_pre_group,
    input  wire [14:0]               rel_pre_debit,
    input  wire [25:0]               rel_pre_hr_peak,
    input  wire                      rel_valid,
    input  wire [8:0]                rel_group,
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
    output reg                       sel_cflag,
    output wire                      check_alt,
    output wire [8:0]                next_group,
    output wire [8:0]                alt_group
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
  // The check's spend is registered and taken off in the next phase 0, and
  // the port select of that phase 0 sees it through these flags.
  reg                 prio_spend   [0:NUM_PORTS-1];
  reg                 norm_spend   [0:NUM_PORTS-1];
  reg [NUM_PORTS-1:0] prio_left;
  reg [NUM_PORTS-1:0] norm_left;
  // Round-robin pointers are kept as masks of the groups at or above them
  reg [NUM_GROUPS-1:0]  rr_prio    [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0]  rr_commit  [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0]  drr_ptr    [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0]  port_member[0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0]  margin_neg;
  reg [1:0]           port_rr_prio;
  reg [1:0]           port_rr_norm;
  reg [NFLIGHT_W-1:0] norm_flight  [0:NUM_PORTS-1];
  reg                 norm_open    [0:NUM_PORTS-1];

  // ==========================================================================
  // Late debit, captured in phase 1 and applied in the next phase 0
  // ==========================================================================
  // The debit of a pick is known one slot after it. Its effect on the group
  // is decided in phase 1 from the group state of that cycle, and written in
  // the phase 0 that follows. The port select of that phase 0 takes the new
  // margin sign and DRR pointer of the group from these registers.
  reg                        late_q;
  reg [GROUP_IDX_W-1:0]      late_q_group;
  reg [1:0]                  late_q_port;
  reg                        late_q_moved;
  reg                        late_q_drr;
  reg                        late_q_rotate;
  reg signed [MARGIN_W-1:0]  late_q_kept;
  reg signed [MARGIN_W-1:0]  late_q_lifted;
  reg                        late_q_same;
  reg [NUM_GROUPS-1:0]       late_q_above;
  reg [DEBIT_W-1:0]          late_q_debit;
  reg signed [DEFICIT_W-1:0] late_q_base;
  reg signed [DEFICIT_W-1:0] late_q_quantum;

  reg                        mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= 1'b0;
    end else begin
      mode_q <= cfg_mode_100g;
    end
  end

  // ==========================================================================
  // Bands
  // ==========================================================================
  // In 1x100G mode every group belongs to port 0 whatever its port field.
  // The margin signs and port members are flops, so the port select starts
  // from registers.
  reg [NUM_GROUPS-1:0] band_prio;
  reg [NUM_GROUPS-1:0] band_commit;
  reg [NUM_GROUPS-1:0] band_excess;
  reg [NUM_GROUPS-1:0] on_port     [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] alt_prio_bits;
  reg [NUM_GROUPS-1:0] alt_commit_bits;
  reg [NUM_GROUPS-1:0] alt_excess_bits;

  // Group of the last pick, left out of the alternate candidate
  reg [NUM_GROUPS-1:0] picked_mask;

  integer g;
  integer p;

  // The sign of the late group is held in one flop for the slot and laid
  // over its flop here, to keep the end of the pick off the 512 sign flops.
  reg                  late_neg_q;
  reg [NUM_GROUPS-1:0] late_mask_q;
  wire [NUM_GROUPS-1:0] margin_neg_now = (margin_neg & ~late_mask_q) |
                                         (late_mask_q & {NUM_GROUPS{late_neg_q}});

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      band_prio[g]   = !margin_neg_now[g] && list_ne_prio[g];
      band_commit[g] = !margin_neg_now[g] && !group_commit[g][HR_W-1] &&
                       (list_ne_commit[g] || list_ne_excess[g]);
      band_excess[g] = !margin_neg_now[g] && group_commit[g][HR_W-1] &&
                       (list_ne_commit[g] || list_ne_excess[g]);
      alt_prio_bits[g]   = band_prio[g] && !picked_mask[g];
      alt_commit_bits[g] = band_commit[g] && !picked_mask[g];
      alt_excess_bits[g] = band_excess[g] && !picked_mask[g];
    end
    on_port[0] = port_member[0] | {NUM_GROUPS{mode_q}};
    for (p = 1; p < NUM_PORTS; p = p + 1) begin
      on_port[p] = port_member[p] & {NUM_GROUPS{!mode_q}};
    end
  end

  // ==========================================================================
  // Round-robin helpers
  // ==========================================================================
  localparam integer BLOCK_W    = 16;
  localparam integer NUM_BLOCKS = NUM_GROUPS / BLOCK_W;

  // Lowest set bit of 512 in two levels of 16 and 32
  function automatic [GROUP_IDX_W:0] first_set(input [NUM_GROUPS-1:0] req);
    integer b;
    integer i;
    reg [NUM_BLOCKS-1:0] block_any;
    reg [3:0]            block_first[0:NUM_BLOCKS-1];
    reg [4:0]            block;
    begin
      for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
        block_any[b]   = |req[b*BLOCK_W+:BLOCK_W];
        block_first[b] = 4'd0;
        for (i = BLOCK_W - 1; i >= 0; i = i - 1) begin
          if (req[b*BLOCK_W+i]) begin
            block_first[b] = i[3:0];
          end
        end
      end
      block = 5'd0;
      for (b = NUM_BLOCKS - 1; b >= 0; b = b - 1) begin
        if (block_any[b]) begin
          block = b[4:0];
        end
      end
      first_set = {|block_any, block, block_first[block]};
    end
  endfunction

  // First request in the pointer mask, else the first request
  function automatic [GROUP_IDX_W:0] rr_pick(input [NUM_GROUPS-1:0] req,
                                             input [NUM_GROUPS-1:0] mask);
    reg [GROUP_IDX_W:0] hi;
    reg [GROUP_IDX_W:0] lo;
    begin
      hi      = first_set(req & mask);
      lo      = first_set(req);
      rr_pick = hi[GROUP_IDX_W] ? hi : lo;
    end
  endfunction

  // Pointer masks of the groups above a group, and from it on. A pointer
  // past the last group wraps to 0, whose mask is full, and an empty mask
  // picks the same group.
  function automatic [NUM_GROUPS-1:0] groups_above(input [GROUP_IDX_W-1:0] group);
    integer i;
    begin
      for (i = 0; i < NUM_GROUPS; i = i + 1) begin
        groups_above[i] = (i > group);
      end
    end
  endfunction

  function automatic [NUM_GROUPS-1:0] groups_from(input [GROUP_IDX_W-1:0] group);
    integer i;
    begin
      for (i = 0; i < NUM_GROUPS; i = i + 1) begin
        groups_from[i] = (i >= group);
      end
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
  // Every port's group picks are made beside the port select, which then
  // only chooses among them.
  reg [3:0]             port_has_prio;
  reg [3:0]             port_has_norm;
  reg [2:0]             port_prio_pick;
  reg [2:0]             port_norm_pick;
  reg [NUM_GROUPS-1:0]  drr_ptr_now    [0:NUM_PORTS-1];
  // The found bit of the priority and excess picks is implied by the port
  // select, which saw the same band bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [GROUP_IDX_W:0]   port_prio_group  [0:NUM_PORTS-1];
  reg [GROUP_IDX_W:0]   port_excess_group[0:NUM_PORTS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [GROUP_IDX_W:0]   port_commit_group[0:NUM_PORTS-1];

  reg [3:0]             alt_has_prio;
  reg [3:0]             alt_has_norm;
  reg [2:0]             alt_prio_pick;
  reg [2:0]             alt_norm_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [GROUP_IDX_W:0]   alt_prio_group  [0:NUM_PORTS-1];
  reg [GROUP_IDX_W:0]   alt_excess_group[0:NUM_PORTS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [GROUP_IDX_W:0]   alt_commit_group[0:NUM_PORTS-1];

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      prio_left[p]   = (prio_credit[p] != {{(CREDIT_W - 1) {1'b0}}, prio_spend[p]});
      norm_left[p]   = (norm_credit[p] != {{(CREDIT_W - 1) {1'b0}}, norm_spend[p]});
      drr_ptr_now[p] = (late_q && late_q_rotate && late_q_port == p[1:0]) ?
                       late_q_above : drr_ptr[p];
      port_has_prio[p]     = |(band_prio & on_port[p]) && prio_left[p];
      port_has_norm[p]     = |((band_commit | band_excess) & on_port[p]) &&
                             norm_left[p] && norm_open[p];
      port_prio_group[p]   = rr_pick(band_prio & on_port[p], rr_prio[p]);
      port_commit_group[p] = rr_pick(band_commit & on_port[p], rr_commit[p]);
      port_excess_group[p] = rr_pick(band_excess & on_port[p], drr_ptr_now[p]);
      alt_has_prio[p]      = |(alt_prio_bits & on_port[p]) && prio_left[p];
      alt_has_norm[p]      = |((alt_commit_bits | alt_excess_bits) & on_port[p]) &&
                             norm_left[p] && norm_open[p];
      alt_prio_group[p]    = rr_pick(alt_prio_bits & on_port[p], rr_prio[p]);
      alt_commit_group[p]  = rr_pick(alt_commit_bits & on_port[p], rr_commit[p]);
      alt_excess_group[p]  = rr_pick(alt_excess_bits & on_port[p], drr_ptr_now[p]);
    end
    if (mode_q) begin
      port_has_prio[3:1] = 3'b000;
      port_has_norm[3:1] = 3'b000;
      alt_has_prio[3:1]  = 3'b000;
      alt_has_norm[3:1]  = 3'b000;
    end
    port_prio_pick = rr_port(port_has_prio, port_rr_prio);
    port_norm_pick = rr_port(port_has_norm, port_rr_norm);
    alt_prio_pick  = rr_port(alt_has_prio, port_rr_prio);
    alt_norm_pick  = rr_port(alt_has_norm, port_rr_norm);
  end

  wire       pick_any  = port_prio_pick[2] || port_norm_pick[2];
  wire       pick_prio = port_prio_pick[2];
  wire [1:0] pick_port = pick_prio ? port_prio_pick[1:0] : port_norm_pick[1:0];

  wire       alt_any   = alt_prio_pick[2] || alt_norm_pick[2];
  wire       alt_prio  = alt_prio_pick[2];
  wire [1:0] alt_port  = alt_prio ? alt_prio_pick[1:0] : alt_norm_pick[1:0];

  reg                   cand_valid;
  reg [1:0]             cand_port;
  reg                   cand_prio;
  reg [1:0]             cand_band;
  reg [GROUP_IDX_W-1:0] cand_group;

  assign next_group = cand_group;

  // The alternate is the candidate of the same select with the group of the
  // last pick left out. It differs from the candidate only when the candidate
  // is that group, whose list edit may empty it during the check.
  reg                   alt_valid;
  reg [1:0]             alt_cand_port;
  reg                   alt_cand_prio;
  reg [1:0]             alt_band;
  reg [GROUP_IDX_W-1:0] alt_cand_group;

  assign alt_group = alt_cand_group;

  wire [GROUP_IDX_W-1:0] alt_next_group =
      alt_prio ? alt_prio_group[alt_port][GROUP_IDX_W-1:0] :
      alt_commit_group[alt_port][GROUP_IDX_W] ? alt_commit_group[alt_port][GROUP_IDX_W-1:0] :
                                                alt_excess_group[alt_port][GROUP_IDX_W-1:0];
  wire [GROUP_IDX_W-1:0] cand_next_group =
      pick_prio ? port_prio_group[pick_port][GROUP_IDX_W-1:0] :
      port_commit_group[pick_port][GROUP_IDX_W] ? port_commit_group[pick_port][GROUP_IDX_W-1:0] :
                                                  port_excess_group[pick_port][GROUP_IDX_W-1:0];

  // Both groups are decoded as they are registered, so the late choice of
  // the check in phase 1 only selects between registers.
  reg [NUM_GROUPS-1:0] cand_hit;
  reg [NUM_GROUPS-1:0] cand_above;
  reg [NUM_GROUPS-1:0] alt_hit;
  reg [NUM_GROUPS-1:0] alt_above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_hit   <= {{(NUM_GROUPS - 1) {1'b0}}, 1'b1};
      cand_above <= {{(NUM_GROUPS - 1) {1'b1}}, 1'b0};
      alt_hit    <= {{(NUM_GROUPS - 1) {1'b0}}, 1'b1};
      alt_above  <= {{(NUM_GROUPS - 1) {1'b1}}, 1'b0};
    end else if (!phase) begin
      cand_above <= groups_above(cand_next_group);
      alt_above  <= groups_above(alt_next_group);
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        cand_hit[g] <= (cand_next_group == g[GROUP_IDX_W-1:0]);
        alt_hit[g]  <= (alt_next_group == g[GROUP_IDX_W-1:0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alt_valid      <= 1'b0;
      alt_cand_port  <= 2'd0;
      alt_cand_prio  <= 1'b0;
      alt_band       <= BAND_NONE;
      alt_cand_group <= {GROUP_IDX_W{1'b0}};
    end else if (!phase) begin
      alt_valid     <= run && !hold && alt_any;
      alt_cand_port <= alt_port;
      alt_cand_prio <= alt_prio;
      alt_cand_group <= alt_next_group;
      if (alt_prio) begin
        alt_band <= BAND_PRIO;
      end else if (alt_commit_group[alt_port][GROUP_IDX_W]) begin
        alt_band <= BAND_COMMITTED;
      end else begin
        alt_band <= BAND_EXCESS;
      end
    end
  end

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
      cand_group <= cand_next_group;
      if (pick_prio) begin
        cand_band <= BAND_PRIO;
      end else if (port_commit_group[pick_port][GROUP_IDX_W]) begin
        cand_band <= BAND_COMMITTED;
      end else begin
        cand_band <= BAND_EXCESS;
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
  wire       cand_same   = (edit_group == cand_group);
  wire [2:0] ne_plain    = {list_ne_excess[cand_group], list_ne_commit[cand_group],
                            list_ne_prio[cand_group]};
  wire [2:0] ne_cleared  = ne_plain & ~(3'b001 << edit_list);
  wire [2:0] ne_opened   = ne_plain | (3'b001 << edit_move_list);
  wire [2:0] ne_both     = ne_cleared | (3'b001 << edit_move_list);
  wire       cand_cneg   = group_commit[cand_group][HR_W-1];

  function automatic still_for(input [2:0] ne, input [1:0] band, input cneg);
    begin
      still_for = (band == BAND_PRIO)      ? ne[0] :
                  (band == BAND_COMMITTED) ? (!cneg && (ne[1] || ne[2])) :
                                             (cneg && (ne[1] || ne[2]));
    end
  endfunction

  // The outcome of the edit arrives late, so the check is made for every
  // outcome and the edit selects one.
  wire still_plain   = still_for(ne_plain, cand_band, cand_cneg);
  wire still_cleared = still_for(ne_cleared, cand_band, cand_cneg);
  wire still_opened  = still_for(ne_opened, cand_band, cand_cneg);
  wire still_both    = still_for(ne_both, cand_band, cand_cneg);
  wire still_edited  = edit_clear ? (edit_set ? still_both : still_cleared) :
                                    (edit_set ? still_opened : still_plain);
  // The edit outcome flags are low without an edit, so the edited check
  // then equals the plain one.
  wire cand_still    = !cand_margin[MARGIN_W-1] && (cand_same ? still_edited : still_plain);

  // A fresh deficit is one quantum, which is above zero unless the unit is
  // zero, so the skip test needs no product.
  wire [QUANTUM_W-1:0] cand_unit   = cfg_port_quantum[cand_port*16 +: 16];
  wire                 cand_fresh  = group_fresh[cand_group];
  wire signed [DEFICIT_W-1:0] cand_stored = group_deficit[cand_group];
  wire                 cand_empty  = cand_fresh ? (cand_unit == 0) : (cand_stored <= 0);

  // Alternate check, on the plain list bits because it is never the edited
  // group
  wire signed [MARGIN_W-1:0] alt_margin = group_margin[alt_cand_group];
  wire [2:0] alt_ne    = {list_ne_excess[alt_cand_group], list_ne_commit[alt_cand_group],
                          list_ne_prio[alt_cand_group]};
  wire       alt_cneg  = group_commit[alt_cand_group][HR_W-1];
  wire       alt_still = !alt_margin[MARGIN_W-1] && still_for(alt_ne, alt_band, alt_cneg);

  wire [QUANTUM_W-1:0] alt_unit   = cfg_port_quantum[alt_cand_port*16 +: 16];
  wire                 alt_fresh  = group_fresh[alt_cand_group];
  wire signed [DEFICIT_W-1:0] alt_stored = group_deficit[alt_cand_group];
  wire                 alt_empty  = alt_fresh ? (alt_unit == 0) : (alt_stored <= 0);

  // The candidate that is checked: the alternate when the candidate fails
  wire cand_pass  = cand_valid && cand_still;
  wire use_alt    = !cand_pass && alt_valid && alt_still;

  assign check_alt = use_alt;

  wire [1:0]                 check_port   = use_alt ? alt_cand_port : cand_port;
  wire                       check_prio   = use_alt ? alt_cand_prio : cand_prio;
  wire [1:0]                 check_band   = use_alt ? alt_band : cand_band;
  wire [GROUP_IDX_W-1:0]     check_group  = use_alt ? alt_cand_group : cand_group;
  wire                       check_cneg   = use_alt ? alt_cneg : cand_cneg;

  // Both groups are decoded and added early, and the late choice selects
  reg [NUM_GROUPS-1:0] check_hit;

  wire [NUM_GROUPS-1:0] check_above = use_alt ? alt_above : cand_above;
  wire [NUM_GROUPS-1:0] check_from  = use_alt ? (alt_above | alt_hit) : (cand_above | cand_hit);

  always @(*) begin
    check_hit = use_alt ? alt_hit : cand_hit;
  end

  wire cand_go   = phase && (cand_pass || use_alt);
  wire cand_skip = (check_band == BAND_EXCESS) && (use_alt ? alt_empty : cand_empty);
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
      sel_port  <= check_port;
      sel_prio  <= check_prio;
      sel_group <= check_group;
      sel_band  <= check_band;
      sel_cflag <= !check_cneg && (check_band != BAND_EXCESS);
    end
  end

  // The picked group is named by the decodes of the check, which hold
  // through the next phase 0, so the end of the check drives two flops only.
  reg picked_q;
  reg picked_alt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q     <= 1'b0;
      picked_alt_q <= 1'b0;
    end else if (phase) begin
      picked_q     <= pick_now;
      picked_alt_q <= use_alt;
    end
  end

  always @(*) begin
    picked_mask = {NUM_GROUPS{picked_q}} & (picked_alt_q ? alt_hit : cand_hit);
  end

  wire [NUM_GROUPS-1:0] pick_held = picked_mask & {NUM_GROUPS{!phase}};

  // ==========================================================================
  // Quantum products
  // ==========================================================================
  // The skip of a candidate adds its quantum one cycle later, in phase 0,
  // from these registers.
  wire [WEIGHT_W-1:0]  cand_wraw    = group_weight[cand_group];
  wire [WEIGHT_W-1:0]  cand_weight  = (cand_wraw == 0) ? 8'd1 : cand_wraw;
  wire [23:0]          cand_product = cand_weight * cand_unit;
  wire [WEIGHT_W-1:0]  alt_wraw     = group_weight[alt_cand_group];
  wire [WEIGHT_W-1:0]  alt_weight   = (alt_wraw == 0) ? 8'd1 : alt_wraw;
  wire [23:0]          alt_product  = alt_weight * alt_unit;

  wire signed [DEFICIT_W-1:0] cand_raised = (cand_fresh ? 26'sd0 : cand_stored) +
                                            $signed({2'b00, cand_product});
  wire signed [DEFICIT_W-1:0] alt_raised  = (alt_fresh ? 26'sd0 : alt_stored) +
                                            $signed({2'b00, alt_product});

  // Both raised deficits are registered, and the choice of the check is
  // applied in phase 0, to keep the adders off the end of the check.
  reg                        skip_q;
  reg [GROUP_IDX_W-1:0]      skip_q_group;
  reg                        skip_q_alt;
  reg signed [DEFICIT_W-1:0] skip_q_cand_deficit;
  reg signed [DEFICIT_W-1:0] skip_q_alt_deficit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q              <= 1'b0;
      skip_q_group        <= {GROUP_IDX_W{1'b0}};
      skip_q_alt          <= 1'b0;
      skip_q_cand_deficit <= {DEFICIT_W{1'b0}};
      skip_q_alt_deficit  <= {DEFICIT_W{1'b0}};
    end else begin
      skip_q              <= skip_now;
      skip_q_group        <= check_group;
      skip_q_alt          <= use_alt;
      skip_q_cand_deficit <= cand_raised;
      skip_q_alt_deficit  <= alt_raised;
    end
  end

  wire signed [DEFICIT_W-1:0] skip_q_deficit = skip_q_alt ? skip_q_alt_deficit :
                                                            skip_q_cand_deficit;

  // ==========================================================================
  // Late debit capture (phase 1)
  // ==========================================================================
  wire [1:0]           late_port    = mode_q ? 2'd0 : group_port[late_group];
  wire [QUANTUM_W-1:0] late_unit    = cfg_port_quantum[late_port*16 +: 16];
  wire [WEIGHT_W-1:0]  late_wraw    = group_weight[late_group];
  wire [WEIGHT_W-1:0]  late_weight  = (late_wraw == 0) ? 8'd1 : late_wraw;
  wire [23:0]          late_product = late_weight * late_unit;
  wire signed [DEFICIT_W-1:0] late_quantum = $signed({2'b00, late_product});
  wire signed [DEFICIT_W-1:0] late_base    = group_fresh[late_group] ? late_quantum :
                                                                      group_deficit[late_group];
  wire late_drr  = late_valid && late_moved && late_excess;

  // Margin sign after this debit, with a pick of this cycle on the same group
  wire signed [MARGIN_W-1:0] late_margin = group_margin[late_group];
  wire signed [MARGIN_W:0]   late_kept   = $signed({late_margin[MARGIN_W-1], late_margin});
  wire signed [MARGIN_W:0]   late_lifted = late_kept + $signed({1'b0, MAX_DEBIT[MARGIN_W-1:0]});
  wire                       late_same   = pick_now && (check_group == late_group);

  // The outcomes are worked out for the debit of every class and both
  // starting margins, and the pick selects one, to keep the carry chains off
  // the class choice.
  reg [7:0]                  class_rotate;
  reg [7:0]                  class_neg_kept;
  reg [7:0]                  class_neg_lifted;
  reg [DEBIT_W-1:0]          class_debit;
  reg signed [DEFICIT_W+1:0] class_after;
  reg signed [MARGIN_W+1:0]  class_kept;
  reg signed [MARGIN_W+1:0]  class_lifted;
  reg signed [MARGIN_W-1:0]  class_margin_kept  [0:7];
  reg signed [MARGIN_W-1:0]  class_margin_lifted[0:7];
  integer                    cls;

  always @(*) begin
    for (cls = 0; cls < 8; cls = cls + 1) begin
      class_debit         = late_class_debit[cls*DEBIT_W+:DEBIT_W];
      class_after         = {late_base[DEFICIT_W-1], late_base[DEFICIT_W-1], late_base} -
                            $signed({13'd0, class_debit});
      class_kept          = $signed({late_kept[MARGIN_W], late_kept}) -
                            $signed({14'd0, class_debit});
      class_lifted        = $signed({late_lifted[MARGIN_W], late_lifted}) -
                            $signed({14'd0, class_debit});
      class_rotate[cls]     = (class_after <= 0);
      class_neg_kept[cls]   = class_kept[MARGIN_W+1];
      class_neg_lifted[cls] = class_lifted[MARGIN_W+1];
      class_margin_kept[cls]   = class_kept[MARGIN_W-1:0];
      class_margin_lifted[cls] = class_lifted[MARGIN_W-1:0];
    end
  end

  wire late_neg = late_moved ?
                  (late_same ? class_neg_kept[late_class] : class_neg_lifted[late_class]) :
                  (late_same ? late_kept[MARGIN_W] : late_lifted[MARGIN_W]);

  // Margin of the group after this debit, written in the next phase 0. Both
  // starting margins are registered and the pick of this cycle is chosen
  // there, so the end of the check does not reach the margin.
  wire signed [MARGIN_W-1:0] late_margin_kept   =
      late_moved ? class_margin_kept[late_class] : late_kept[MARGIN_W-1:0];
  wire signed [MARGIN_W-1:0] late_margin_lifted =
      late_moved ? class_margin_lifted[late_class] : late_lifted[MARGIN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q         <= 1'b0;
      late_q_group   <= {GROUP_IDX_W{1'b0}};
      late_q_port    <= 2'd0;
      late_q_moved   <= 1'b0;
      late_q_drr     <= 1'b0;
      late_q_rotate  <= 1'b0;
      late_q_kept    <= {MARGIN_W{1'b0}};
      late_q_lifted  <= {MARGIN_W{1'b0}};
      late_q_same    <= 1'b0;
      late_q_above   <= {NUM_GROUPS{1'b0}};
      late_q_debit   <= {DEBIT_W{1'b0}};
      late_q_base    <= {DEFICIT_W{1'b0}};
      late_q_quantum <= {DEFICIT_W{1'b0}};
    end else begin
      late_q         <= late_valid;
      late_q_group   <= late_group;
      late_q_port    <= late_port;
      late_q_moved   <= late_moved;
      late_q_drr     <= late_drr;
      late_q_rotate  <= late_drr && class_rotate[late_class];
      late_q_kept    <= late_margin_kept;
      late_q_lifted  <= late_margin_lifted;
      late_q_same    <= late_same;
      late_q_above   <= groups_above(late_group);
      late_q_debit   <= late_debit;
      late_q_base    <= late_base;
      late_q_quantum <= late_quantum;
    end
  end

  // ==========================================================================
  // Late debit, release and wake-up deltas (phase 0)
  // ==========================================================================
  wire signed [MARGIN_W-1:0] pick_delta = -MAX_DEBIT[MARGIN_W-1:0];
  wire signed [DEFICIT_W-1:0] late_q_after = late_q_base - $signed({11'd0, late_q_debit});
  wire signed [DEFICIT_W-1:0] late_deficit = late_q_rotate ? late_q_after + late_q_quantum :
                                                             late_q_after;
  wire late_spent = late_q && !late_q_moved;

  // The release reads its group in phase 1, a cycle before it writes. The
  // peak headroom is written only in phase 0, and a pick of the same group
  // in that phase 1 is taken into the margin read.
  wire signed [MARGIN_W-1:0] rel_pre_delta  =
      $signed({{2{rel_pre_hr_peak[HR_W-1]}}, rel_pre_hr_peak}) -
      $signed({{2{group_peak[rel_pre_group][HR_W-1]}}, group_peak[rel_pre_group]}) +
      $signed({13'd0, rel_pre_debit});
  wire signed [MARGIN_W-1:0] rel_pre_margin = group_margin[rel_pre_group];
  wire                       rel_pre_same   = pick_now && (check_group == rel_pre_group);

  reg signed [MARGIN_W-1:0]  rel_delta;
  reg signed [MARGIN_W-1:0]  rel_margin;
  reg                        rel_same;

  always @(posedge clk) begin
    if (phase) begin
      rel_delta  <= rel_pre_delta;
      rel_margin <= rel_pre_margin;
      rel_same   <= rel_pre_same;
    end
  end

  wire signed [MARGIN_W-1:0] rel_base = rel_same ? rel_margin + pick_delta : rel_margin;

  wire                       rel_now    = !phase && rel_valid;
  wire                       wake_fire  = wake_valid && wake_ready;
  // A peak wake-up is applied only to a group with nothing in flight. The
  // late debit of a spent pick has already taken that pick off the count.
  // Every group's test is formed from registers, so the wake-up node only
  // selects one bit.
  reg [NUM_GROUPS-1:0] group_idle;
  reg                  idle_spent;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      idle_spent    = late_spent && late_q_group == g[GROUP_IDX_W-1:0];
      group_idle[g] = ((group_count[g] == 0) && (pick_held[g] == idle_spent)) ||
                      ((group_count[g] == 1) && !pick_held[g] && idle_spent);
    end
  end

  wire                       wake_apply = wake_fire && ((wake_kind != WAKE_PEAK) ||
                                          (group_idle[wake_node] &&
                                           !(rel_now && (rel_group == wake_node))));

  assign wake_ready = !phase;

  // ==========================================================================
  // Group state update
  // ==========================================================================
  // Phase 1 takes the pick and the skip of the candidate. Phase 0 takes the
  // late debit, the deficit of the skip, a release and a wake-up. Each
  // targets one group, so the new margins are formed once and written.
  wire                       rel_on_late  = rel_now && (rel_group == late_q_group);
  wire                       wake_margin  = wake_apply && (wake_kind == WAKE_PEAK) &&
                                            !(rel_now && (rel_group == wake_node));
  wire                       wake_on_late = wake_margin && (wake_node == late_q_group);
  wire signed [MARGIN_W-1:0] margin_pick  = use_alt ? alt_margin + pick_delta :
                                                      cand_margin + pick_delta;

  // The margin and count of the check's pick are written in the next phase 0
  // with the other group updates, so the end of the check drives registers
  // only. The picked group is named by picked_mask in that phase 0.
  reg signed [MARGIN_W-1:0]  cand_pick_margin;
  reg signed [MARGIN_W-1:0]  alt_pick_margin;

  always @(posedge clk) begin
    if (phase) begin
      cand_pick_margin <= cand_margin + pick_delta;
      alt_pick_margin  <= alt_margin + pick_delta;
    end
  end

  wire signed [MARGIN_W-1:0] margin_held  = picked_alt_q ? alt_pick_margin : cand_pick_margin;
  wire signed [MARGIN_W-1:0] margin_rel   = rel_base + rel_delta;
  // The margin of a group is its peak headroom less the debits it holds for
  // its decisions in flight, so with none in flight a peak wake-up sets the
  // margin to the new headroom and needs no adder.
  wire signed [MARGIN_W-1:0] margin_wake  = $signed({{2{wake_hr[HR_W-1]}}, wake_hr});
  wire signed [MARGIN_W-1:0] margin_late  = wake_on_late ? margin_wake :
                                            (late_q_same ? late_q_kept : late_q_lifted) +
                                            (rel_on_late ? rel_delta : {MARGIN_W{1'b0}});

  reg [NUM_GROUPS-1:0] up_late;
  reg [NUM_GROUPS-1:0] up_rel;
  reg [NUM_GROUPS-1:0] up_wake;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      up_late[g] = late_q && late_q_group == g[GROUP_IDX_W-1:0];
      up_rel[g]  = rel_now && rel_group == g[GROUP_IDX_W-1:0];
      up_wake[g] = wake_margin && wake_node == g[GROUP_IDX_W-1:0];
    end
  end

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
          if (skip_now && check_hit[g]) begin
            group_fresh[g] <= 1'b0;
          end else if (!list_ne_commit[g] && !list_ne_excess[g]) begin
            group_fresh[g] <= 1'b1;
          end
        end else begin
          if (up_late[g]) begin
            group_margin[g] <= margin_late;
          end else if (up_rel[g]) begin
            group_margin[g] <= margin_rel;
          end else if (up_wake[g]) begin
            group_margin[g] <= margin_wake;
          end else if (pick_held[g]) begin
            group_margin[g] <= margin_held;
          end
          group_count[g] <= group_count[g] +
                            {{(GCOUNT_W - 1) {1'b0}}, pick_held[g]} -
                            {{(GCOUNT_W - 1) {1'b0}}, up_late[g] && late_spent} -
                            {{(GCOUNT_W - 1) {1'b0}}, up_rel[g]};
          if (up_late[g] && late_q_drr) begin
            group_deficit[g] <= late_deficit;
            group_fresh[g]   <= 1'b0;
          end else if (skip_q && skip_q_group == g[GROUP_IDX_W-1:0]) begin
            group_deficit[g] <= skip_q_deficit;
          end
          if (up_rel[g]) begin
            group_peak[g]   <= rel_hr_peak;
            group_commit[g] <= rel_hr_commit;
          end else if (wake_apply && wake_node == g[GROUP_IDX_W-1:0]) begin
            if (wake_kind == WAKE_PEAK) begin
              group_peak[g] <= wake_hr;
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
  // Margin signs and port members for the port select
  // ==========================================================================
  // The port select reads the margin signs after the pick and the late
  // debit of the phase 1 before it. Phase 0 writes reach them at the next
  // phase 1, before any port select can read them.
  wire margin_pick_neg = margin_pick[MARGIN_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_neg  <= {NUM_GROUPS{1'b0}};
      late_neg_q  <= 1'b0;
      late_mask_q <= {NUM_GROUPS{1'b0}};
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        port_member[p] <= (p == 0) ? {NUM_GROUPS{1'b1}} : {NUM_GROUPS{1'b0}};
      end
    end else begin
      if (phase) begin
        late_neg_q <= late_neg;
        for (g = 0; g < NUM_GROUPS; g = g + 1) begin
          late_mask_q[g] <= late_valid && late_group == g[GROUP_IDX_W-1:0];
          if (pick_now && check_hit[g]) begin
            margin_neg[g] <= margin_pick_neg;
          end else begin
            margin_neg[g] <= group_margin[g][MARGIN_W-1];
          end
        end
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        for (g = 0; g < NUM_GROUPS; g = g + 1) begin
          if (cfg_write && cfg_group == g[GROUP_IDX_W-1:0]) begin
            port_member[p][g] <= (cfg_port == p[1:0]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pointers and credits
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
          port_rr_prio        <= check_port + 2'd1;
          rr_prio[check_port] <= check_above;
        end else begin
          port_rr_norm <= check_port + 2'd1;
          if (check_band == BAND_COMMITTED) begin
            rr_commit[check_port] <= check_above;
          end else begin
            drr_ptr[check_port] <= check_from;
          end
        end
      end
      if (skip_now) begin
        drr_ptr[check_port] <= check_above;
      end
      if (!phase && late_q && late_q_rotate) begin
        drr_ptr[late_q_port] <= late_q_above;
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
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
  wire [GCOUNT_W-1:0] cfg_count = group_count[cfg_group] +
                                 {{(GCOUNT_W - 1) {1'b0}}, pick_held[cfg_group]} -
                                 {{(GCOUNT_W - 1) {1'b0}}, late_spent && late_q_group == cfg_group};

  assign cfg_rd_idle   = !list_ne_prio[cfg_group] && !list_ne_commit[cfg_group] &&
                         !list_ne_excess[cfg_group] && (cfg_count == 0) &&
                         !group_peak[cfg_group][HR_W-1];

endmodule
