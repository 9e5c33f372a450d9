// ============================================================================
// etm_sch_port.v : port select and group state
// ============================================================================

module etm_sch_port (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      phase,
    input  wire                      run,
    input  wire                      hold,
    input  wire                      cfg_mode_100g,
    input  wire [4*16-1:0]           cfg_port_quantum,
    output wire                      clearing,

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
    // Pending group write
    input  wire                      wake_pend,
    input  wire [8:0]                wake_pend_group,
    input  wire                      wake_pend_limit,
    input  wire                      wake_pend_czero,
    input  wire [25:0]               wake_pend_bound,

    // Configuration return of a group, taken in phase 0
    input  wire                      ret_cfg,
    input  wire [8:0]                ret_cfg_group,
    input  wire [25:0]               ret_cfg_peak,
    input  wire [25:0]               ret_cfg_commit,

    // Clamp return of a pending group write
    input  wire [8:0]                clamp_group,
    input  wire                      clamp_slot,
    input  wire                      clamp_take,
    input  wire                      clamp_limit,
    input  wire [25:0]               clamp_bound,
    input  wire                      clamp_czero,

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
  localparam integer FLIGHT_W  = 22;

  // ==========================================================================
  // Group flops
  // ==========================================================================
  reg [1:0]          group_port  [0:NUM_GROUPS-1];
  reg [WEIGHT_W-1:0] group_weight[0:NUM_GROUPS-1];
  reg [GCOUNT_W-1:0] group_count [0:NUM_GROUPS-1];
  reg                group_fresh [0:NUM_GROUPS-1];

  reg [NUM_PORTS*NUM_GROUPS-1:0] port_member;
  reg [NUM_GROUPS-1:0]           margin_neg;
  reg [NUM_GROUPS-1:0]           room;
  reg [NUM_GROUPS-1:0]           commit_neg;
  reg [NUM_GROUPS-1:0]           peak_neg;
  wire [NUM_GROUPS-1:0]          owed;

  // ==========================================================================
  // Late debit, captured in phase 1 and applied in the next phase 0
  // ==========================================================================
  // The debit of a pick is known one slot after it. Its effect on the group
  // is decided in phase 1 from the late read, and written in the phase 0
  // that follows. The port select of that phase 0 takes the new margin sign
  // and DRR pointer of the group from these registers.
  reg                        late_q;
  reg [GROUP_IDX_W-1:0]      late_q_group;
  reg [1:0]                  late_q_port;
  reg                        late_q_moved;
  reg                        late_q_drr;
  reg                        late_q_rotate;
  reg                        repeat_rotated;
  reg                        late_q_alone;
  reg                        late_q_raise;
  reg                        late_q_repeat;
  reg signed [DEFICIT_W-1:0] late_q_after;
  reg signed [MARGIN_W-1:0]  late_q_kept;
  reg signed [MARGIN_W-1:0]  late_q_lifted;
  reg                        late_q_same;
  reg [NUM_GROUPS-1:0]       late_q_above;
  reg [DEBIT_W-1:0]          late_q_debit;
  reg signed [DEFICIT_W-1:0] late_q_quantum;
  reg signed [HR_W-1:0]      late_q_peak;
  reg [FLIGHT_W-1:0]         late_q_flight;

  reg                        mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= 1'b0;
    end else begin
      mode_q <= cfg_mode_100g;
    end
  end

  // Group of the last pick, left out of the alternate candidate
  reg [NUM_GROUPS-1:0] picked_mask;

  integer g;
  integer p;

  // The sign of the late group, and whether its update leaves it owing
  // rounds, are held for the slot in one flop per block of 16 groups, set
  // only in the block of that group, and laid over its flop by the port
  // select. One flop for all 512 groups needed a buffer tree across the
  // select, which made it the latest start of the slot.
  localparam integer LATE_BLOCKS = NUM_GROUPS / 16;

  reg [LATE_BLOCKS-1:0] late_neg_q;
  reg [LATE_BLOCKS-1:0] late_owes_q;
  reg [NUM_GROUPS-1:0]  late_mask_q;

  // ==========================================================================
  // Port select (phase 0)
  // ==========================================================================
  wire [NUM_PORTS-1:0]            prio_left;
  wire [NUM_PORTS-1:0]            norm_left;
  wire [NUM_PORTS-1:0]            norm_open;
  wire [1:0]                      port_rr_prio;
  wire [1:0]                      port_rr_norm;
  wire [NUM_PORTS*NUM_GROUPS-1:0] prio_pointer;
  wire [NUM_PORTS*NUM_GROUPS-1:0] commit_pointer;
  wire [NUM_PORTS*NUM_GROUPS-1:0] excess_pointer;

  wire                   cand_valid;
  wire [1:0]             cand_port;
  wire                   cand_prio;
  wire [1:0]             cand_band;
  wire [GROUP_IDX_W-1:0] cand_group;
  wire [NUM_GROUPS-1:0]  cand_hit;
  wire                   alt_valid;
  wire [1:0]             alt_cand_port;
  wire                   alt_cand_prio;
  wire [1:0]             alt_band;
  wire [GROUP_IDX_W-1:0] alt_cand_group;
  wire [NUM_GROUPS-1:0]  alt_hit;
  wire [NUM_PORTS-1:0]   excess_alone;
  wire [NUM_PORTS-1:0]   excess_idle;
  wire [NUM_PORTS-1:0]   excess_moved;
  wire [NUM_PORTS-1:0]   port_picked;
  wire                   cand_wrap;
  wire                   alt_wrap;
  wire [NUM_GROUPS-1:0]  held_hit;
  wire [NUM_GROUPS-1:0]  held_above;

  assign next_group = cand_group;
  assign alt_group  = alt_cand_group;

  etm_sch_port_select u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .run           (run),
      .hold          (hold),
      .list_ne_prio  (list_ne_prio),
      .list_ne_commit(list_ne_commit),
      .list_ne_excess(list_ne_excess),
      .margin_neg    (margin_neg),
      .late_mask     (late_mask_q),
      .late_neg      (late_neg_q),
      .late_owes     (late_owes_q),
      .commit_neg    (commit_neg),
      .owed          (owed),
      .picked_mask   (picked_mask),
      .port_members  (port_member),
      .check_alt     (check_alt),
      .port_picked   (port_picked),
      .excess_moved  (excess_moved),
      .prio_left     (prio_left),
      .norm_left     (norm_left),
      .norm_open     (norm_open),
      .port_rr_prio  (port_rr_prio),
      .port_rr_norm  (port_rr_norm),
      .prio_pointer  (prio_pointer),
      .commit_pointer(commit_pointer),
      .excess_pointer(excess_pointer),
      .cand_valid    (cand_valid),
      .cand_port     (cand_port),
      .cand_prio     (cand_prio),
      .cand_band     (cand_band),
      .cand_group    (cand_group),
      .cand_hit      (cand_hit),
      .alt_valid     (alt_valid),
      .alt_cand_port (alt_cand_port),
      .alt_cand_prio (alt_cand_prio),
      .alt_band      (alt_band),
      .alt_cand_group(alt_cand_group),
      .alt_hit       (alt_hit),
      .excess_alone  (excess_alone),
      .excess_idle   (excess_idle),
      .cand_wrap     (cand_wrap),
      .alt_wrap      (alt_wrap),
      .held_hit      (held_hit),
      .held_above    (held_above)
  );

  wire signed [HR_W-1:0]      peak_rd;
  wire [FLIGHT_W-1:0]         flight_rd;
  wire [FLIGHT_W-1:0]         flight_copy_rd;
  wire [FLIGHT_W-1:0]         late_flight;
  wire signed [DEFICIT_W-1:0] deficit_rd;

  // ==========================================================================
  // Group wake-up, taken in phase 0 and applied in the phase 1 after
  // ==========================================================================
  // The inputs end at these flops. Whatever the wake-up is tested against is
  // registered with them, so W + 1 sees the state of W.
  reg                   wake_q;
  reg [GROUP_IDX_W-1:0] wake_q_node;
  reg                   wake_q_kind;
  reg [HR_W-1:0]        wake_q_hr;
  reg                   wake_q_pend;
  reg [GROUP_IDX_W-1:0] wake_q_pend_group;
  reg                   wake_q_limit;
  reg                   wake_q_czero;
  reg [HR_W-1:0]        wake_q_bound;
  reg                   met_rel_q;
  reg [GROUP_IDX_W-1:0] met_rel_group;
  reg                   met_cfg_q;
  reg [GROUP_IDX_W-1:0] met_cfg_group;

  // The counts of W + 1 hold the picks, spent decisions and releases of W
  reg [NUM_GROUPS-1:0] count_zero;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      count_zero[g] = (group_count[g] == 0);
    end
  end

  wire wake_met    = (met_rel_q && (met_rel_group == wake_q_node)) ||
                     (met_cfg_q && (met_cfg_group == wake_q_node));
  wire wake_take   = wake_q && !wake_met;
  wire wake_peak   = wake_take && (wake_q_kind == WAKE_PEAK) && count_zero[wake_q_node];
  wire wake_commit = wake_take && (wake_q_kind != WAKE_PEAK);
  wire wake_clamp  = wake_q_pend && (wake_q_pend_group == wake_q_node);

  // A peak wake-up meets no decision in flight, so its margin is the new
  // headroom.
  wire wake_neg    = wake_q_hr[HR_W-1];
  wire wake_cneg   = wake_q_hr[HR_W-1] || (wake_clamp && wake_q_czero);

  // A wake-up of a pending group write reads as the lower of its headroom
  // and the new burst. The burst is above zero, so only room changes, and
  // the RAM takes the lower value in its write cycle.
  wire wake_room   = ($signed(wake_q_hr) >= $signed(MAX_DEBIT[HR_W-1:0])) &&
                     (!(wake_clamp && wake_q_limit) ||
                      ($signed(wake_q_bound) >= $signed(MAX_DEBIT[HR_W-1:0])));

  // ==========================================================================
  // Group check and pick (phase 1)
  // ==========================================================================
  // Wake-up of the phase 0 before, not yet in the flops
  wire       cand_wake_peak   = wake_peak && (cand_group == wake_q_node);
  wire       cand_wake_commit = wake_commit && (cand_group == wake_q_node);

  // A release lands between the two phases, so the candidate is checked again.
  wire       cand_neg    = cand_wake_peak ? wake_neg : margin_neg[cand_group];
  // The pick edit of the slot before lands in this cycle, so its result is
  // taken for the candidate instead of the list bits.
  wire       cand_same   = (edit_group == cand_group);
  wire [2:0] ne_plain    = {list_ne_excess[cand_group], list_ne_commit[cand_group],
                            list_ne_prio[cand_group]};
  // A clear of a normal list means that both normal lists end empty, so it
  // takes the other one as well.
  wire [2:0] ne_cleared  = ne_plain & ~(3'b001 << edit_list) &
                           ~((edit_list != 2'd0) ? (3'b001 << edit_move_list) : 3'b000);
  wire [2:0] ne_opened   = ne_plain | (3'b001 << edit_move_list);
  wire [2:0] ne_both     = ne_cleared | (3'b001 << edit_move_list);
  wire       cand_cneg   = cand_wake_commit ? wake_cneg : commit_neg[cand_group];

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
  wire cand_still    = !cand_neg && (cand_same ? still_edited : still_plain);

  // Alternate check, on the plain list bits because it is never the edited
  // group
  wire       alt_wake_peak   = wake_peak && (alt_cand_group == wake_q_node);
  wire       alt_wake_commit = wake_commit && (alt_cand_group == wake_q_node);
  wire       alt_neg   = alt_wake_peak ? wake_neg : margin_neg[alt_cand_group];
  wire [2:0] alt_ne    = {list_ne_excess[alt_cand_group], list_ne_commit[alt_cand_group],
                          list_ne_prio[alt_cand_group]};
  wire       alt_cneg  = alt_wake_commit ? wake_cneg : commit_neg[alt_cand_group];
  wire       alt_still = !alt_neg && still_for(alt_ne, alt_band, alt_cneg);

  // The candidate that is checked: the alternate when the candidate fails,
  // or when the pick one slot ahead ends the turn of the candidate's group.
  // The alternate is then the next excess group of the port. The turn's end
  // comes from registers and the late debit, and settles ahead of the
  // edited check.
  wire late_rotate;
  wire cand_pass = cand_valid && cand_still;
  wire alt_pass  = alt_valid && alt_still;
  wire hand_turn = late_valid && (cand_group == late_group) && (cand_band == BAND_EXCESS) &&
                   late_rotate;
  wire hand_over = alt_pass && hand_turn;
  wire use_alt   = alt_pass && (!cand_pass || hand_turn);

  assign check_alt = use_alt;

  wire [1:0]                 check_port   = use_alt ? alt_cand_port : cand_port;
  wire                       check_prio   = use_alt ? alt_cand_prio : cand_prio;
  wire [1:0]                 check_band   = use_alt ? alt_band : cand_band;
  wire [GROUP_IDX_W-1:0]     check_group  = use_alt ? alt_cand_group : cand_group;
  wire                       check_cneg   = use_alt ? alt_cneg : cand_cneg;

  // Both groups are decoded early, and the late choice selects
  reg [NUM_GROUPS-1:0] check_hit;

  always @(*) begin
    check_hit = use_alt ? alt_hit : cand_hit;
  end

  // A pick is made when either passes, so the turn end stays off its valid
  wire pick_now = phase && (cand_pass || alt_pass);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_port  <= 2'd0;
      sel_prio  <= 1'b0;
      sel_group <= 9'd0;
      sel_band  <= BAND_NONE;
      sel_cflag <= 1'b0;
    end else if (phase) begin
      sel_valid <= pick_now;
      sel_port  <= check_port;
      sel_prio  <= check_prio;
      sel_group <= check_group;
      sel_band  <= check_band;
      sel_cflag <= !check_cneg && (check_band != BAND_EXCESS);
    end
  end

  // A pick of a group alone in the excess band of its port, held until its
  // late debit two cycles on
  reg pick_alone_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_alone_q <= 1'b0;
    end else if (phase) begin
      pick_alone_q <= pick_now && (check_band == BAND_EXCESS) && excess_alone[check_port];
    end
  end

  // Each group's bit takes the term that enables its margin sign write, so
  // the port select starts from these flops rather than from one flop of
  // the pick spread over 512 gates.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_mask <= {NUM_GROUPS{1'b0}};
    end else if (phase) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        picked_mask[g] <= pick_now && check_hit[g];
      end
    end
  end

  wire [NUM_GROUPS-1:0] pick_held = picked_mask & {NUM_GROUPS{!phase}};

  // ==========================================================================
  // Late debit capture (phase 1)
  // ==========================================================================
  // The weight, port and fresh flag of the late group are taken at the end
  // of its head read, with a write of that cycle, so that the quantum and
  // the turn's end settle early enough for the hand-over in the check.
  reg [WEIGHT_W-1:0] late_weight_q;
  reg [1:0]          late_port_q;
  reg                late_fresh_q;

  wire late_written = cfg_write && (cfg_group == late_group);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_weight_q <= 8'd1;
      late_port_q   <= 2'd0;
      late_fresh_q  <= 1'b1;
    end else if (!phase) begin
      late_weight_q <= late_written ? cfg_weight : group_weight[late_group];
      late_port_q   <= mode_q ? 2'd0 : (late_written ? cfg_port : group_port[late_group]);
      late_fresh_q  <= (late_q && late_q_drr && (late_q_group == late_group)) ? late_q_alone :
                                                                                 group_fresh[late_group];
    end
  end

  wire [1:0]           late_port    = late_port_q;
  wire [QUANTUM_W-1:0] late_unit    = cfg_port_quantum[late_port*16 +: 16];
  wire [WEIGHT_W-1:0]  late_weight  = (late_weight_q == 0) ? 8'd1 : late_weight_q;
  wire [23:0]          late_product = late_weight * late_unit;
  wire signed [DEFICIT_W-1:0] late_quantum = $signed({2'b00, late_product});
  wire signed [DEFICIT_W-1:0] late_base    = late_fresh_q ? late_quantum :
                                                                      deficit_rd;
  wire signed [DEFICIT_W:0]   late_lift    = {late_base[DEFICIT_W-1], late_base} +
                                             {late_quantum[DEFICIT_W-1], late_quantum};
  wire late_drr  = late_valid && late_moved && late_excess;

  // Margin of the late group with its own pick still counted (kept) and
  // without it (lifted)
  wire signed [MARGIN_W:0] late_lifted = $signed({{3{peak_rd[HR_W-1]}}, peak_rd}) -
                                         $signed({{(MARGIN_W + 1 - FLIGHT_W) {1'b0}}, late_flight});
  wire signed [MARGIN_W:0] late_kept   = late_lifted - $signed({1'b0, MAX_DEBIT[MARGIN_W-1:0]});

  // Whether the check of this cycle picks the late group, formed for every
  // edit outcome from early terms, so the edit only selects at the end
  wire cand_open       = cand_valid && !cand_neg;
  wire same_if_cand    = (cand_group == late_group);
  wire same_if_alt     = alt_valid && alt_still && (alt_cand_group == late_group);
  wire same_plain      = (cand_open && still_plain) ? same_if_cand : same_if_alt;
  wire same_cleared    = (cand_open && still_cleared) ? same_if_cand : same_if_alt;
  wire same_opened     = (cand_open && still_opened) ? same_if_cand : same_if_alt;
  wire same_both       = (cand_open && still_both) ? same_if_cand : same_if_alt;
  wire same_edited     = edit_clear ? (edit_set ? same_both : same_cleared) :
                                      (edit_set ? same_opened : same_plain);
  wire late_same       = phase && !hand_over && (cand_same ? same_edited : same_plain);

  // A margin goes below a debit of DEBIT_W bits only from under 2^DEBIT_W,
  // so the sign takes a short compare instead of the full subtract.
  function automatic below_debit(input signed [MARGIN_W:0] margin,
                                 input [DEBIT_W-1:0] debit);
    begin
      below_debit = margin[MARGIN_W] ||
                    ((margin[MARGIN_W-1:DEBIT_W] == 0) && (margin[DEBIT_W-1:0] < debit));
    end
  endfunction

  // The outcomes are worked out for the debit of every class and both
  // starting margins, and the pick selects one, to keep the carry chains off
  // the class choice. A turn owes rounds when the debit takes the deficit to
  // one quantum below zero or lower.
  reg [7:0]                  class_rotate;
  reg [7:0]                  class_owes;
  reg signed [DEFICIT_W-1:0] class_left[0:7];
  reg [7:0]                  class_neg_kept;
  reg [7:0]                  class_neg_lifted;
  reg [DEBIT_W-1:0]          class_debit;
  reg [DEBIT_W-1:0]          class_charge;
  reg signed [DEFICIT_W+1:0] class_after;
  integer                    cls;

  always @(*) begin
    for (cls = 0; cls < 8; cls = cls + 1) begin
      // A debit of zero is charged as one byte, so that every turn ends
      class_debit         = late_class_debit[cls*DEBIT_W+:DEBIT_W];
      class_charge        = (class_debit == 0) ? {{(DEBIT_W - 1) {1'b0}}, 1'b1} : class_debit;
      class_after         = {late_base[DEFICIT_W-1], late_base[DEFICIT_W-1], late_base} -
                            $signed({13'd0, class_charge});
      class_rotate[cls]     = (class_after <= 0);
      class_left[cls]       = class_after[DEFICIT_W-1:0];
      class_owes[cls]       = ($signed(late_lift) <= $signed({12'd0, class_charge}));
      class_neg_kept[cls]   = below_debit(late_kept, class_debit);
      class_neg_lifted[cls] = below_debit(late_lifted, class_debit);
    end
  end

  wire neg_kept   = late_moved ? class_neg_kept[late_class] : late_kept[MARGIN_W];
  wire neg_lifted = late_moved ? class_neg_lifted[late_class] : late_lifted[MARGIN_W];
  wire late_neg   = late_same ? neg_kept : neg_lifted;

  // A repeat pick that takes the deficit to zero or below owes the turn it
  // began as well, and any other pick owes once its rotation leaves a debt.
  wire late_debt  = late_drr && !pick_alone_q;
  assign late_rotate = late_drr && (pick_alone_q || (class_rotate[late_class] && !repeat_rotated));
  wire late_owes  = late_debt && (repeat_rotated ? class_rotate[late_class] : class_owes[late_class]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q         <= 1'b0;
      late_q_group   <= {GROUP_IDX_W{1'b0}};
      late_q_port    <= 2'd0;
      late_q_moved   <= 1'b0;
      late_q_drr     <= 1'b0;
      late_q_rotate  <= 1'b0;
      late_q_alone   <= 1'b0;
      late_q_raise   <= 1'b0;
      late_q_repeat  <= 1'b0;
      late_q_after   <= {DEFICIT_W{1'b0}};
      late_q_kept    <= {MARGIN_W{1'b0}};
      late_q_lifted  <= {MARGIN_W{1'b0}};
      late_q_same    <= 1'b0;
      late_q_above   <= {NUM_GROUPS{1'b0}};
      late_q_debit   <= {DEBIT_W{1'b0}};
      late_q_quantum <= {DEFICIT_W{1'b0}};
      late_q_peak    <= {HR_W{1'b0}};
      late_q_flight  <= {FLIGHT_W{1'b0}};
    end else begin
      late_q         <= late_valid;
      late_q_group   <= late_group;
      late_q_port    <= late_port;
      late_q_moved   <= late_moved;
      late_q_drr     <= late_drr;
      late_q_rotate  <= late_rotate;
      late_q_alone   <= late_drr && pick_alone_q;
      late_q_raise   <= late_debt && class_rotate[late_class];
      late_q_repeat  <= repeat_rotated;
      late_q_after   <= class_left[late_class];
      late_q_kept    <= late_kept[MARGIN_W-1:0];
      late_q_lifted  <= late_lifted[MARGIN_W-1:0];
      late_q_same    <= late_same;
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        late_q_above[g] <= (g > late_group);
      end
      late_q_debit   <= late_debit;
      late_q_quantum <= late_quantum;
      late_q_peak    <= peak_rd;
      late_q_flight  <= late_flight;
    end
  end

  // A pick made by the check one slot after a rotating excess pick of its
  // group saw the deficit and DRR pointer from before that rotation. Its own
  // late debit then lowers the deficit without a second raise.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repeat_rotated <= 1'b0;
    end else if (!phase) begin
      repeat_rotated <= late_q && late_q_rotate && late_q_same;
    end
  end

  // ==========================================================================
  // Margin sign after a pick
  // ==========================================================================
  // Room is out of date for a group until the debit of its pick is applied.
  // The only check in that time that can pick it again is this one, with
  // the group as candidate, so its sign then comes from the late read.
  wire cand_repeat     = late_valid && (cand_group == late_group);
  wire repeat_neg      = below_debit(late_kept, MAX_DEBIT[DEBIT_W-1:0]);
  wire alt_room        = alt_wake_peak ? wake_room : room[alt_cand_group];
  wire cand_room       = cand_wake_peak ? wake_room : room[cand_group];
  wire margin_pick_neg = use_alt     ? !alt_room :
                         cand_repeat ? repeat_neg : !cand_room;

  // ==========================================================================
  // Release read (phase 1)
  // ==========================================================================
  reg                 rel_q_same;
  reg [DEBIT_W-1:0]   rel_q_debit;

  always @(posedge clk) begin
    if (phase) begin
      rel_q_same  <= pick_now && (check_group == rel_pre_group);
      rel_q_debit <= rel_pre_debit;
    end
  end

  // ==========================================================================
  // Configuration return
  // ==========================================================================
  // Taken in T, it writes P_h in T + 1 on the peak wake-up's port, reads the
  // flight copy in T + 1 and sets the flags in T + 2 as a release without a
  // debit.
  //
  // A clamp return takes the same path. Its P_h is read in the phase 1
  // before, and a release of the group written in its own cycle stands in
  // for that read.
  wire                    clamp_on_rel = rel_valid && (rel_group == clamp_group);
  wire signed [HR_W-1:0]  clamp_source = clamp_on_rel ? rel_hr_peak : peak_rd;
  wire                    clamp_lower  = clamp_limit && (clamp_source > $signed(clamp_bound));
  wire [HR_W-1:0]         clamp_peak   = clamp_lower ? clamp_bound : clamp_source;
  wire                    clamp_cneg   = clamp_czero ||
                                         (clamp_on_rel ? rel_hr_commit[HR_W-1] :
                                                         commit_neg[clamp_group]);

  wire                    ret_any        = ret_cfg || clamp_take;
  wire [GROUP_IDX_W-1:0]  ret_any_group  = clamp_take ? clamp_group[GROUP_IDX_W-1:0] :
                                                        ret_cfg_group[GROUP_IDX_W-1:0];
  wire [HR_W-1:0]         ret_any_peak   = clamp_take ? clamp_peak : ret_cfg_peak;
  wire [HR_W-1:0]         ret_any_commit = clamp_take ? {HR_W{clamp_cneg}} : ret_cfg_commit;

  reg                   cfg1_q;
  reg                   cfg2_q;
  reg [GROUP_IDX_W-1:0] cfg_q_group;
  reg [HR_W-1:0]        cfg_q_peak;
  reg [HR_W-1:0]        cfg_q_commit;
  reg                   cfg_q_same;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg1_q <= 1'b0;
      cfg2_q <= 1'b0;
    end else begin
      cfg1_q <= !phase && ret_any;
      cfg2_q <= phase && cfg1_q;
    end
  end

  always @(posedge clk) begin
    if (!phase && ret_any) begin
      cfg_q_group  <= ret_any_group;
      cfg_q_peak   <= ret_any_peak;
      cfg_q_commit <= ret_any_commit;
    end
    if (phase) begin
      cfg_q_same <= pick_now && (check_group == cfg_q_group);
    end
  end

  // ==========================================================================
  // Late debit, release and wake-up (phase 0)
  // ==========================================================================
  // Rounds owed by a turn that ends at or below zero. The debt is below
  // 16,765 bytes and the quantum at least 256, so a restoring division of
  // seven quotient bits on 15 bits counts the whole quanta in the debt. A
  // quantum of 2^15 or more leaves none.
  wire [14:0] debt          = ~late_q_after[14:0] + 15'd1;
  wire        quantum_small = (late_q_quantum[DEFICIT_W-1:15] == 0);
  reg  [14:0] debt_left;
  reg  [15:0] debt_try;
  reg  [6:0]  owed_quanta;
  integer     bit_index;

  always @(*) begin
    debt_left   = debt;
    owed_quanta = 7'd0;
    for (bit_index = 6; bit_index >= 0; bit_index = bit_index - 1) begin
      debt_try = {1'b0, debt_left} - ({1'b0, late_q_quantum[14:0]} << bit_index);
      if (quantum_small && (late_q_quantum[14:0] >> (15 - bit_index)) == 0 && !debt_try[15]) begin
        debt_left              = debt_try[14:0];
        owed_quanta[bit_index] = 1'b1;
      end
    end
  end

  // The deficit ends between 1 and Q: one quantum more than the debt takes
  wire signed [DEFICIT_W-1:0] late_deficit = late_q_raise ?
                                             late_q_quantum - $signed({11'd0, debt_left}) : late_q_after;
  wire [7:0]                  late_add     = !late_q_raise ? 8'd0 :
                                             late_q_repeat ? {1'b0, owed_quanta} + 8'd1 : {1'b0, owed_quanta};
  wire late_spent = late_q && !late_q_moved;

  wire                       rel_now    = !phase && rel_valid;

  // The release taken beside a configuration return of its group is newer
  wire                       cfg_now    = !phase && cfg2_q &&
                                          !(rel_now && (rel_group == cfg_q_group));
  // A refused write keeps the wake-up out of its slot as well, because the
  // refusal is known too late for this output
  assign wake_ready = !phase && !ret_cfg && !clamp_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q    <= 1'b0;
      met_rel_q <= 1'b0;
      met_cfg_q <= 1'b0;
    end else begin
      wake_q    <= wake_valid && wake_ready;
      met_rel_q <= rel_now;
      met_cfg_q <= cfg_now;
    end
  end

  always @(posedge clk) begin
    wake_q_node       <= wake_node;
    wake_q_kind       <= wake_kind;
    wake_q_hr         <= wake_hr;
    wake_q_pend       <= wake_pend;
    wake_q_pend_group <= wake_pend_group;
    wake_q_limit      <= wake_pend_limit;
    wake_q_czero      <= wake_pend_czero;
    wake_q_bound      <= wake_pend_bound;
    met_rel_group     <= rel_group;
    met_cfg_group     <= cfg_q_group;
  end

  wire                       rel_on_late  = rel_now && (rel_group == late_q_group);
  wire                       cfg_on_late  = cfg_now && (cfg_q_group == late_q_group);

  // Flight sums. The late write holds the debit alone. A release of the
  // same group in this cycle starts from it and writes its own result in
  // the phase 1 after.
  wire [FLIGHT_W-1:0] late_flight_new = late_q_flight +
                                        (late_q_moved ? {{(FLIGHT_W - DEBIT_W) {1'b0}}, late_q_debit} :
                                                        {FLIGHT_W{1'b0}});
  wire [FLIGHT_W-1:0] rel_flight_base = rel_on_late ? late_flight_new : flight_rd;
  wire [FLIGHT_W-1:0] rel_flight_new  = rel_flight_base -
                                        {{(FLIGHT_W - DEBIT_W) {1'b0}}, rel_q_debit};

  // Late margin: start, less the debit, plus the peak change and debit of a
  // release of the group, in one carry-save row. The debit is taken as its
  // complement with the missing one in the free low bit of the carry row.
  wire signed [MARGIN_W-1:0] rel_delta  = $signed({{2{rel_hr_peak[HR_W-1]}}, rel_hr_peak}) -
                                          $signed({{2{late_q_peak[HR_W-1]}}, late_q_peak}) +
                                          $signed({13'd0, rel_q_debit});
  wire [MARGIN_W-1:0] late_start = late_q_same ? late_q_kept : late_q_lifted;
  wire [MARGIN_W-1:0] late_less  = late_q_moved ? ~{{(MARGIN_W - DEBIT_W) {1'b0}}, late_q_debit} :
                                                  {MARGIN_W{1'b1}};
  wire signed [MARGIN_W-1:0] cfg_delta = $signed({{2{cfg_q_peak[HR_W-1]}}, cfg_q_peak}) -
                                         $signed({{2{late_q_peak[HR_W-1]}}, late_q_peak});
  wire [MARGIN_W-1:0] late_rel   = rel_on_late ? rel_delta :
                                   cfg_on_late ? cfg_delta : {MARGIN_W{1'b0}};
  wire [MARGIN_W-1:0] late_row   = late_start ^ late_less ^ late_rel;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MARGIN_W-1:0] late_major = (late_start & late_less) | (late_start & late_rel) |
                                   (late_less & late_rel);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [MARGIN_W-1:0] margin_late = late_row + {late_major[MARGIN_W-2:0], 1'b1};

  // Release margin, for a group without a late debit in this cycle
  wire signed [MARGIN_W-1:0] margin_rel = $signed({{2{rel_hr_peak[HR_W-1]}}, rel_hr_peak}) -
                                          $signed({{(MARGIN_W - FLIGHT_W) {1'b0}}, rel_flight_new}) -
                                          (rel_q_same ? $signed(MAX_DEBIT[MARGIN_W-1:0]) :
                                                        $signed({MARGIN_W{1'b0}}));

  // Configuration margin, for a group without a late debit in this cycle
  wire signed [MARGIN_W-1:0] margin_cfg = $signed({{2{cfg_q_peak[HR_W-1]}}, cfg_q_peak}) -
                                          $signed({{(MARGIN_W - FLIGHT_W) {1'b0}}, flight_copy_rd}) -
                                          (cfg_q_same ? $signed(MAX_DEBIT[MARGIN_W-1:0]) :
                                                        $signed({MARGIN_W{1'b0}}));

  function automatic room_of(input signed [MARGIN_W-1:0] margin);
    begin
      room_of = (margin >= $signed(MAX_DEBIT[MARGIN_W-1:0]));
    end
  endfunction

  reg [NUM_GROUPS-1:0] up_late;
  reg [NUM_GROUPS-1:0] up_rel;
  reg [NUM_GROUPS-1:0] up_wake;
  reg [NUM_GROUPS-1:0] up_cfg;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      up_late[g] = late_q && late_q_group == g[GROUP_IDX_W-1:0];
      up_rel[g]  = rel_now && rel_group == g[GROUP_IDX_W-1:0];
      up_cfg[g]  = cfg_now && cfg_q_group == g[GROUP_IDX_W-1:0];
      up_wake[g] = wake_q_node == g[GROUP_IDX_W-1:0];
    end
  end

  // ==========================================================================
  // Group RAMs
  // ==========================================================================
  etm_sch_port_ram u_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .phase             (phase),
      .clearing          (clearing),
      .late_group        (late_group),
      .rel_pre_group     (rel_pre_group),
      .late_write        (late_q),
      .late_write_group  (late_q_group),
      .late_write_flight (late_flight_new),
      .late_write_drr    (late_q_drr),
      .late_write_deficit(late_deficit),
      .rel_write         (rel_now),
      .rel_write_group   (rel_group),
      .rel_write_peak    (rel_hr_peak),
      .rel_write_flight  (rel_flight_new),
      .wake_write        (cfg1_q || wake_peak),
      .wake_write_group  (cfg1_q ? cfg_q_group : wake_q_node),
      .wake_write_peak   (cfg1_q ? cfg_q_peak : wake_q_hr),
      .wake_write_clamp  (!cfg1_q && wake_clamp && wake_q_limit),
      .wake_write_bound  (wake_q_bound),
      .cfg_read_group    (cfg_q_group),
      .clamp_group       (clamp_group),
      .peak_rd           (peak_rd),
      .flight_rd         (flight_rd),
      .flight_copy_rd    (flight_copy_rd),
      .late_flight       (late_flight),
      .deficit_rd        (deficit_rd)
  );

  // ==========================================================================
  // Owed rounds
  // ==========================================================================
  reg [NUM_GROUPS-1:0] late_hit;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      late_hit[g] = (late_group == g[GROUP_IDX_W-1:0]);
    end
  end

  wire [NUM_PORTS*NUM_GROUPS-1:0] excess_held;

  etm_sch_port_owed u_owed (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (phase),
      .port_members    (port_member),
      .check_wrap      (use_alt ? alt_wrap : cand_wrap),
      .pass_port       (excess_moved),
      .pass_pointer    (excess_held),
      .held_hit        (held_hit),
      .held_above      (held_above),
      .idle_port       (excess_idle),
      .raise_read_group(late_group),
      .raise_read_hit  (late_hit),
      .raise_hit       (up_late & {NUM_GROUPS{late_q_drr}}),
      .raise_add       (late_add),
      .owed            (owed)
  );

  // ==========================================================================
  // Group flops
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        group_port[g]   <= 2'd0;
        group_weight[g] <= 8'd1;
        group_count[g]  <= {GCOUNT_W{1'b0}};
        group_fresh[g]  <= 1'b1;
      end
    end else begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        if (phase) begin
          if (!list_ne_commit[g] && !list_ne_excess[g]) begin
            group_fresh[g] <= 1'b1;
          end
        end else begin
          group_count[g] <= group_count[g] +
                            {{(GCOUNT_W - 1) {1'b0}}, pick_held[g]} -
                            {{(GCOUNT_W - 1) {1'b0}}, up_late[g] && late_spent} -
                            {{(GCOUNT_W - 1) {1'b0}}, up_rel[g]};
          if (up_late[g] && late_q_drr) begin
            group_fresh[g] <= late_q_alone;
          end
        end
        if (cfg_write && cfg_group == g[GROUP_IDX_W-1:0]) begin
          group_port[g]   <= cfg_port;
          group_weight[g] <= cfg_weight;
        end
      end
    end
  end

  // The late sign and owed flags are read only through their mask, which is
  // reset, so they take flops without reset and their faster outputs.
  always @(posedge clk) begin
    if (phase) begin
      for (g = 0; g < LATE_BLOCKS; g = g + 1) begin
        late_neg_q[g]  <= late_neg && late_group[GROUP_IDX_W-1:4] == g[GROUP_IDX_W-5:0];
        late_owes_q[g] <= late_owes && late_group[GROUP_IDX_W-1:4] == g[GROUP_IDX_W-5:0];
      end
    end
  end

  // Signs and room. Phase 1 takes the pick and a wake-up, phase 0 the late
  // debit and a release.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_neg  <= {NUM_GROUPS{1'b0}};
      room        <= {NUM_GROUPS{1'b0}};
      commit_neg  <= {NUM_GROUPS{1'b1}};
      peak_neg    <= {NUM_GROUPS{1'b0}};
      late_mask_q <= {NUM_GROUPS{1'b0}};
    end else if (phase) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        late_mask_q[g] <= late_valid && late_hit[g];
        if (pick_now && check_hit[g]) begin
          margin_neg[g] <= margin_pick_neg;
        end else if (wake_peak && up_wake[g]) begin
          margin_neg[g] <= wake_neg;
        end
        if (wake_peak && up_wake[g]) begin
          room[g]     <= wake_room;
          peak_neg[g] <= wake_neg;
        end
        if (wake_commit && up_wake[g]) begin
          commit_neg[g] <= wake_cneg;
        end
      end
    end else begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        if (up_late[g]) begin
          margin_neg[g] <= margin_late[MARGIN_W-1];
          room[g]       <= room_of(margin_late);
        end else if (up_rel[g]) begin
          margin_neg[g] <= margin_rel[MARGIN_W-1];
          room[g]       <= room_of(margin_rel);
        end else if (up_cfg[g]) begin
          margin_neg[g] <= margin_cfg[MARGIN_W-1];
          room[g]       <= room_of(margin_cfg);
        end
        if (up_rel[g]) begin
          peak_neg[g]   <= rel_hr_peak[HR_W-1];
          commit_neg[g] <= rel_hr_commit[HR_W-1];
        end else if (up_cfg[g]) begin
          peak_neg[g]   <= cfg_q_peak[HR_W-1];
          commit_neg[g] <= cfg_q_commit[HR_W-1];
        end
      end
    end
  end

  // ==========================================================================
  // Port members for the port select
  // ==========================================================================
  // The members follow the port field and the mode one cycle late, from
  // their registers alone. The port field is written only in phase 0 and
  // read by the port select of the next phase 0, and the mode changes only
  // while scheduling is stopped and drained, so no port select sees the
  // difference.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_member <= {{((NUM_PORTS - 1) * NUM_GROUPS) {1'b0}}, {NUM_GROUPS{1'b1}}};
    end else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        for (g = 0; g < NUM_GROUPS; g = g + 1) begin
          port_member[p*NUM_GROUPS+g] <= mode_q ? (p == 0) : (group_port[g] == p[1:0]);
        end
      end
    end
  end

  // ==========================================================================
  // Pointers and credits
  // ==========================================================================
  etm_sch_port_pointer u_pointer (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .pick_now      (pick_now),
      .check_prio    (check_prio),
      .check_port    (check_port),
      .check_band    (check_band),
      .held_hit      (held_hit),
      .held_above    (held_above),
      .late_q        (late_q),
      .late_q_rotate (late_q_rotate),
      .late_q_same   (late_q_same),
      .late_q_port   (late_q_port),
      .late_q_above  (late_q_above),
      .ret_valid     (ret_valid),
      .ret_port      (ret_port),
      .ret_prio      (ret_prio),
      .ret_debit     (ret_debit),
      .refund_valid  (refund_valid),
      .refund_port   (refund_port),
      .refund_prio   (refund_prio),
      .budget_ahead  (budget_ahead),
      .take_valid    (phase && late_valid && late_moved && !sel_prio),
      .take_port     (sel_port),
      .take_debit    (late_debit),
      .prio_left     (prio_left),
      .norm_left     (norm_left),
      .norm_open     (norm_open),
      .port_rr_prio  (port_rr_prio),
      .port_rr_norm  (port_rr_norm),
      .prio_pointer  (prio_pointer),
      .commit_pointer(commit_pointer),
      .excess_pointer(excess_pointer),
      .excess_moved  (excess_moved),
      .port_picked   (port_picked),
      .excess_held   (excess_held)
  );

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
                         !peak_neg[cfg_group];

endmodule
