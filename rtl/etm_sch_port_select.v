// ============================================================================
// etm_sch_port_select.v : port select and group candidates
// ============================================================================

module etm_sch_port_select (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            phase,
    input  wire                            run,
    input  wire                            hold,

    // Group state seen by the select
    input  wire [511:0]                    list_ne_prio,
    input  wire [511:0]                    list_ne_commit,
    input  wire [511:0]                    list_ne_excess,
    input  wire [511:0]                    margin_neg,
    input  wire [511:0]                    late_mask,
    input  wire [31:0]                     late_neg,
    input  wire [31:0]                     late_owes,
    input  wire [511:0]                    commit_neg,
    input  wire [511:0]                    owed,
    input  wire [511:0]                    picked_mask,
    input  wire [4*512-1:0]                port_members,
    input  wire                            check_alt,
    input  wire [3:0]                      port_picked,
    input  wire [3:0]                      excess_moved,

    // Port credits and round-robin pointers
    input  wire [3:0]                      prio_left,
    input  wire [3:0]                      norm_left,
    input  wire [3:0]                      norm_open,
    input  wire [1:0]                      port_rr_prio,
    input  wire [1:0]                      port_rr_norm,
    input  wire [4*512-1:0]                prio_pointer,
    input  wire [4*512-1:0]                commit_pointer,
    input  wire [4*512-1:0]                excess_pointer,

    // Candidate and alternate of the next check
    output reg                             cand_valid,
    output reg  [1:0]                      cand_port,
    output reg                             cand_prio,
    output reg  [1:0]                      cand_band,
    output reg  [8:0]                      cand_group,
    output reg  [511:0]                    cand_hit,
    output reg                             alt_valid,
    output reg  [1:0]                      alt_cand_port,
    output reg                             alt_cand_prio,
    output reg  [1:0]                      alt_band,
    output reg  [8:0]                      alt_cand_group,
    output reg  [511:0]                    alt_hit,
    // Ports whose excess band holds exactly one group and that owe no
    // rounds, and ports whose excess band is empty
    output reg  [3:0]                      excess_alone,
    output reg  [3:0]                      excess_idle,
    // The excess candidate and alternate were found past the pointer's wrap
    output reg                             cand_wrap,
    output reg                             alt_wrap,

    // Decodes of the group checked, held through the next phase 0
    output reg  [511:0]                    held_hit,
    output reg  [511:0]                    held_above
);

`include "etm_params.vh"
`include "etm_defs.vh"

  integer g;
  integer p;

  // ==========================================================================
  // Pointer and member masks per port
  // ==========================================================================
  reg [NUM_GROUPS-1:0] port_member[0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] rr_prio    [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] rr_commit  [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] drr_ptr_now[0:NUM_PORTS-1];

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      port_member[p] = port_members[p*NUM_GROUPS+:NUM_GROUPS];
      rr_prio[p]     = prio_pointer[p*NUM_GROUPS+:NUM_GROUPS];
      rr_commit[p]   = commit_pointer[p*NUM_GROUPS+:NUM_GROUPS];
      drr_ptr_now[p] = excess_pointer[p*NUM_GROUPS+:NUM_GROUPS];
    end
  end

  // ==========================================================================
  // Bands
  // ==========================================================================
  // The margin signs and port members are flops, and the members already
  // hold the 1x100G mode, so the port select starts from registers.
  reg [NUM_GROUPS-1:0] band_prio;
  reg [NUM_GROUPS-1:0] band_commit;
  reg [NUM_GROUPS-1:0] band_excess;

  // The sign of the late group is held in one flop per block of 16 groups
  // and laid over its flop here, to keep the end of the pick off the 512
  // sign flops.
  reg [NUM_GROUPS-1:0] margin_neg_now;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      margin_neg_now[g] = late_mask[g] ? late_neg[g/16] : margin_neg[g];
    end
  end

  // The rounds owed by the late group's update come through the same mask,
  // into the excess band alone.
  reg [NUM_GROUPS-1:0] excess_neg_now;
  reg [NUM_GROUPS-1:0] owed_now;

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      excess_neg_now[g] = late_mask[g] ? (late_neg[g/16] || late_owes[g/16]) : margin_neg[g];
      owed_now[g]       = owed[g] || (late_mask[g] && late_owes[g/16]);
    end
  end

  always @(*) begin
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      band_prio[g]   = !margin_neg_now[g] && list_ne_prio[g];
      band_commit[g] = !margin_neg_now[g] && !commit_neg[g] &&
                       (list_ne_commit[g] || list_ne_excess[g]);
      band_excess[g] = !excess_neg_now[g] && commit_neg[g] && !owed[g] &&
                       (list_ne_commit[g] || list_ne_excess[g]);
    end
  end

  // ==========================================================================
  // Round-robin helpers
  // ==========================================================================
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

  // Pointer mask of the groups above a group. A pointer past the last group
  // wraps to 0, whose mask is full, and an empty mask picks the same group.
  function automatic [NUM_GROUPS-1:0] groups_above(input [GROUP_IDX_W-1:0] group);
    integer i;
    begin
      for (i = 0; i < NUM_GROUPS; i = i + 1) begin
        groups_above[i] = (i > group);
      end
    end
  endfunction

  // ==========================================================================
  // Group of the last pick
  // ==========================================================================
  localparam integer BLOCK_W    = 16;
  localparam integer NUM_BLOCKS = NUM_GROUPS / BLOCK_W;

  // The picked mask holds at most one group, so its block and its bits in
  // that block are plain ORs, and the searches take them from here.
  reg [NUM_BLOCKS-1:0] picked_block;
  reg [NUM_BLOCKS-1:0] picked_later;
  reg [BLOCK_W-1:0]    picked_slice;
  reg [BLOCK_W-1:0]    picked_above;

  always @(*) begin
    picked_slice = {BLOCK_W{1'b0}};
    for (g = 0; g < NUM_BLOCKS; g = g + 1) begin
      picked_block[g] = |picked_mask[g*BLOCK_W+:BLOCK_W];
      picked_slice    = picked_slice | picked_mask[g*BLOCK_W+:BLOCK_W];
    end
    picked_later = picked_block << 1;
    picked_later = picked_later | (picked_later << 1);
    picked_later = picked_later | (picked_later << 2);
    picked_later = picked_later | (picked_later << 4);
    picked_later = picked_later | (picked_later << 8);
    picked_later = picked_later | (picked_later << 16);
    picked_above = picked_slice << 1;
    picked_above = picked_above | (picked_above << 1);
    picked_above = picked_above | (picked_above << 2);
    picked_above = picked_above | (picked_above << 4);
    picked_above = picked_above | (picked_above << 8);
  end

  // ==========================================================================
  // Group searches of every port and band
  // ==========================================================================
  reg [NUM_GROUPS-1:0] prio_request  [0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] commit_request[0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] excess_request[0:NUM_PORTS-1];

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      prio_request[p]   = band_prio & port_member[p];
      commit_request[p] = band_commit & port_member[p];
      excess_request[p] = band_excess & port_member[p];
    end
  end

  wire [NUM_PORTS-1:0]   prio_found;
  wire [NUM_PORTS-1:0]   commit_found;
  wire [NUM_PORTS-1:0]   excess_found;
  wire [NUM_PORTS-1:0]   alt_prio_found;
  wire [NUM_PORTS-1:0]   alt_commit_found;
  wire [NUM_PORTS-1:0]   alt_excess_found;
  wire [GROUP_IDX_W-1:0] prio_group      [0:NUM_PORTS-1];
  wire [GROUP_IDX_W-1:0] commit_group    [0:NUM_PORTS-1];
  wire [GROUP_IDX_W-1:0] excess_group    [0:NUM_PORTS-1];
  wire [GROUP_IDX_W-1:0] alt_prio_group  [0:NUM_PORTS-1];
  wire [GROUP_IDX_W-1:0] alt_commit_group[0:NUM_PORTS-1];
  wire [GROUP_IDX_W-1:0] alt_excess_group[0:NUM_PORTS-1];
  wire [NUM_PORTS-1:0]   port_excess_wrap;
  wire [NUM_PORTS-1:0]   alt_excess_wrap;
  wire [BLOCK_W-1:0]     excess_picked  [0:NUM_PORTS-1];

  // The wrap flags of the priority and committed searches are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0]   prio_wrap;
  wire [NUM_PORTS-1:0]   commit_wrap;
  wire [NUM_PORTS-1:0]   alt_prio_wrap;
  wire [NUM_PORTS-1:0]   alt_commit_wrap;
  wire [BLOCK_W-1:0]     prio_picked    [0:NUM_PORTS-1];
  wire [BLOCK_W-1:0]     commit_picked  [0:NUM_PORTS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar q;

  generate
    for (q = 0; q < NUM_PORTS; q = q + 1) begin : g_find
      etm_sch_port_find u_prio (
          .request       (prio_request[q]),
          .pointer       (rr_prio[q]),
          .picked_block  (picked_block),
          .picked_later  (picked_later),
          .picked_slice  (picked_slice),
          .picked_above  (picked_above),
          .found         (prio_found[q]),
          .group         (prio_group[q]),
          .wrap          (prio_wrap[q]),
          .alt_found     (alt_prio_found[q]),
          .alt_group     (alt_prio_group[q]),
          .alt_wrap      (alt_prio_wrap[q]),
          .picked_request(prio_picked[q])
      );

      etm_sch_port_find u_commit (
          .request       (commit_request[q]),
          .pointer       (rr_commit[q]),
          .picked_block  (picked_block),
          .picked_later  (picked_later),
          .picked_slice  (picked_slice),
          .picked_above  (picked_above),
          .found         (commit_found[q]),
          .group         (commit_group[q]),
          .wrap          (commit_wrap[q]),
          .alt_found     (alt_commit_found[q]),
          .alt_group     (alt_commit_group[q]),
          .alt_wrap      (alt_commit_wrap[q]),
          .picked_request(commit_picked[q])
      );

      etm_sch_port_find u_excess (
          .request       (excess_request[q]),
          .pointer       (drr_ptr_now[q]),
          .picked_block  (picked_block),
          .picked_later  (picked_later),
          .picked_slice  (picked_slice),
          .picked_above  (picked_above),
          .found         (excess_found[q]),
          .group         (excess_group[q]),
          .wrap          (port_excess_wrap[q]),
          .alt_found     (alt_excess_found[q]),
          .alt_group     (alt_excess_group[q]),
          .alt_wrap      (alt_excess_wrap[q]),
          .picked_request(excess_picked[q])
      );
    end
  endgenerate

  // ==========================================================================
  // Port select (phase 0)
  // ==========================================================================
  reg [3:0] port_has_prio;
  reg [3:0] port_has_norm;
  reg [3:0] alt_has_prio;
  reg [3:0] alt_has_norm;
  reg [2:0] port_prio_pick;
  reg [2:0] port_norm_pick;
  reg [2:0] alt_prio_pick;
  reg [2:0] alt_norm_pick;

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      port_has_prio[p] = prio_found[p] && prio_left[p];
      port_has_norm[p] = (commit_found[p] || excess_found[p]) && norm_left[p] && norm_open[p];
      alt_has_prio[p]  = alt_prio_found[p] && prio_left[p];
      alt_has_norm[p]  = (alt_commit_found[p] || alt_excess_found[p]) &&
                         norm_left[p] && norm_open[p];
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

  // The alternate is the candidate of the same select with the group of the
  // last pick left out. It differs from the candidate only when the candidate
  // is that group, whose list edit may empty it during the check.
  wire [GROUP_IDX_W-1:0] alt_next_group =
      alt_prio ? alt_prio_group[alt_port] :
      alt_commit_found[alt_port] ? alt_commit_group[alt_port] : alt_excess_group[alt_port];
  wire [GROUP_IDX_W-1:0] cand_next_group =
      pick_prio ? prio_group[pick_port] :
      commit_found[pick_port] ? commit_group[pick_port] : excess_group[pick_port];

  // ==========================================================================
  // Lone excess group and idle excess band of each port
  // ==========================================================================
  // An at-most-one tree over each port's excess band, beside the search,
  // registered for the pick's late update. A group that owes rounds on the
  // port keeps the others from being alone. A port with neither band in use
  // passes its owed groups in the next phase 1, unless the check before
  // picked on it, because that pick's hold of the largest debit can take its
  // group out of the bands for this one slot.
  function automatic [1:0] any_many(input [NUM_GROUPS-1:0] req);
    reg [1:0] level[0:2*NUM_GROUPS-1];
    integer   i;
    begin
      for (i = 0; i < NUM_GROUPS; i = i + 1) begin
        level[NUM_GROUPS+i] = {1'b0, req[i]};
      end
      for (i = NUM_GROUPS - 1; i >= 1; i = i - 1) begin
        level[i] = {level[2*i][1] || level[2*i+1][1] || (level[2*i][0] && level[2*i+1][0]),
                    level[2*i][0] || level[2*i+1][0]};
      end
      any_many = level[1];
    end
  endfunction

  reg [1:0]           excess_count[0:NUM_PORTS-1];
  reg [NUM_PORTS-1:0] port_owes;
  reg [NUM_PORTS-1:0] port_normal;
  reg [NUM_PORTS-1:0] picked_other;

  // An excess pick of another group in the check before keeps the lone
  // group from being alone, because that pick's update can still raise the
  // other group's owed count after this port select.
  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      excess_count[p] = any_many(excess_request[p]);
      port_owes[p]    = |(owed_now & port_member[p]);
      port_normal[p]  = commit_found[p] || (excess_count[p] != 2'b00);
      picked_other[p] = excess_moved[p] && !(|(excess_picked[p] & picked_slice));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_alone <= 4'b0000;
      excess_idle  <= 4'b0000;
    end else if (!phase) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        excess_alone[p] <= (excess_count[p] == 2'b01) && !port_owes[p] && !picked_other[p];
        excess_idle[p]  <= !port_normal[p] && !port_picked[p];
      end
    end
  end

  // ==========================================================================
  // Group decodes (phase 1)
  // ==========================================================================
  // Only the group numbers are registered at the end of the port select. The
  // check decodes them from those registers early in its own cycle, and the
  // decodes of the group it checks are held for the pointer moves and the
  // picked mask of the next phase 0. This keeps the 512-wide decode and its
  // wires out of the port select cycle.
  reg [NUM_GROUPS-1:0] cand_above;
  reg [NUM_GROUPS-1:0] alt_above;

  always @(*) begin
    cand_above = groups_above(cand_group);
    alt_above  = groups_above(alt_cand_group);
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      cand_hit[g] = (cand_group == g[GROUP_IDX_W-1:0]);
      alt_hit[g]  = (alt_cand_group == g[GROUP_IDX_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_hit   <= {{(NUM_GROUPS - 1) {1'b0}}, 1'b1};
      held_above <= {{(NUM_GROUPS - 1) {1'b1}}, 1'b0};
    end else if (phase) begin
      held_hit   <= check_alt ? alt_hit : cand_hit;
      held_above <= check_alt ? alt_above : cand_above;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alt_valid      <= 1'b0;
      alt_wrap       <= 1'b0;
      alt_cand_port  <= 2'd0;
      alt_cand_prio  <= 1'b0;
      alt_band       <= BAND_NONE;
      alt_cand_group <= {GROUP_IDX_W{1'b0}};
    end else if (!phase) begin
      alt_valid     <= run && !hold && alt_any;
      alt_wrap      <= alt_excess_wrap[alt_port];
      alt_cand_port <= alt_port;
      alt_cand_prio <= alt_prio;
      alt_cand_group <= alt_next_group;
      if (alt_prio) begin
        alt_band <= BAND_PRIO;
      end else if (alt_commit_found[alt_port]) begin
        alt_band <= BAND_COMMITTED;
      end else begin
        alt_band <= BAND_EXCESS;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_wrap  <= 1'b0;
      cand_port  <= 2'd0;
      cand_prio  <= 1'b0;
      cand_band  <= BAND_NONE;
      cand_group <= {GROUP_IDX_W{1'b0}};
    end else if (!phase) begin
      cand_valid <= run && !hold && pick_any;
      cand_wrap  <= port_excess_wrap[pick_port];
      cand_port  <= pick_port;
      cand_prio  <= pick_prio;
      cand_group <= cand_next_group;
      if (pick_prio) begin
        cand_band <= BAND_PRIO;
      end else if (commit_found[pick_port]) begin
        cand_band <= BAND_COMMITTED;
      end else begin
        cand_band <= BAND_EXCESS;
      end
    end
  end

endmodule
