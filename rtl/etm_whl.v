// ============================================================================
// etm_whl.v : timing wheel of one level
// ============================================================================

module etm_whl (
    clk,
    rst_n,
    now,
    ins_valid,
    ins_node,
    ins_ptime,
    ins_pexact,
    ins_ctime,
    ins_cexact,
    touch_valid,
    touch_node,
    eval_valid,
    eval_ready,
    eval_node,
    eval_kind,
    evres_valid,
    evres_node,
    evres_kind,
    evres_hr,
    evres_time,
    evres_exact,
    evres_stale,
    notice_valid,
    notice_node,
    wake_valid,
    wake_ready,
    wake_node,
    wake_kind,
    wake_hr,
    init_done
);

  parameter integer NUM_NODES = 256;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer NODE_W      = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam integer NODE_PORT_W = 16;
  localparam integer CYCLE_BITS  = $clog2(FINE_SLOT_CYCLES);

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] now;

  input wire [1:0] ins_valid;
  input wire [NODE_PORT_W-1:0] ins_node;
  input wire [TIME_W-1:0] ins_ptime;
  input wire ins_pexact;
  input wire [TIME_W-1:0] ins_ctime;
  input wire ins_cexact;

  input wire touch_valid;
  input wire [NODE_PORT_W-1:0] touch_node;

  output wire eval_valid;
  input wire eval_ready;
  output wire [NODE_PORT_W-1:0] eval_node;
  output wire eval_kind;

  input wire evres_valid;
  input wire [NODE_PORT_W-1:0] evres_node;
  input wire evres_kind;
  input wire [HR_W-1:0] evres_hr;
  input wire [TIME_W-1:0] evres_time;
  input wire evres_exact;
  input wire evres_stale;

  input wire notice_valid;
  input wire [NODE_PORT_W-1:0] notice_node;

  output wire wake_valid;
  input wire wake_ready;
  output wire [NODE_PORT_W-1:0] wake_node;
  output wire wake_kind;
  output wire [HR_W-1:0] wake_hr;

  output wire init_done;

  // Node number padded to the port width
  function [NODE_PORT_W-1:0] widen;
    input [NODE_W-1:0] node;
    begin
      widen = {NODE_PORT_W{1'b0}};
      widen[NODE_W-1:0] = node;
    end
  endfunction

  // ==========================================================================
  // Peak and committed lanes
  // ==========================================================================
  wire [1:0]        lane_wake_present;
  wire [1:0]        lane_wake_valid;
  wire [1:0]        lane_wake_ready;
  wire [NODE_W-1:0] lane_wake_node[0:1];
  wire [HR_W-1:0]   lane_wake_hr[0:1];
  wire [1:0]        lane_eval_ready;
  wire [1:0]        lane_eval_next_valid;
  wire [NODE_W-1:0] lane_eval_next_node[0:1];
  wire [1:0]        lane_init_done;

  wire [TIME_W-1:0] lane_time[0:1];
  wire [1:0]        lane_exact;

  assign lane_time[WAKE_PEAK]       = ins_ptime;
  assign lane_time[WAKE_COMMITTED]  = ins_ctime;
  assign lane_exact[WAKE_PEAK]      = ins_pexact;
  assign lane_exact[WAKE_COMMITTED] = ins_cexact;

  // A release or a rate write sends one request per kind. Without
  // ins_valid, the kind's exact bit asks for its pending entry to be
  // cancelled. With touch_valid, the request comes from a rate write and
  // moves the node's pending entry to the new time.
  genvar kind;
  generate
    for (kind = 0; kind < 2; kind = kind + 1) begin : g_lane
      etm_whl_lane #(
          .NUM_NODES(NUM_NODES)
      ) u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .now_slot       (now[TIME_W-1:CYCLE_BITS]),
          .ins_valid      (ins_valid[kind]),
          .ins_node       (ins_node[NODE_W-1:0]),
          .ins_time       (lane_time[kind]),
          .ins_exact      (lane_exact[kind] && ins_valid[kind]),
          .ins_cancel     (lane_exact[kind] && !ins_valid[kind]),
          .ins_retime     (touch_valid),
          .evres_valid    (evres_valid && (evres_kind == kind)),
          .evres_node     (evres_node[NODE_W-1:0]),
          .evres_hr       (evres_hr),
          .evres_time     (evres_time),
          .evres_exact    (evres_exact),
          .evres_stale    (evres_stale),
          .notice_valid   (notice_valid),
          .notice_node    (notice_node[NODE_W-1:0]),
          .wake_present   (lane_wake_present[kind]),
          .wake_valid     (lane_wake_valid[kind]),
          .wake_ready     (lane_wake_ready[kind]),
          .wake_node      (lane_wake_node[kind]),
          .wake_hr        (lane_wake_hr[kind]),
          .eval_ready     (lane_eval_ready[kind]),
          .eval_next_valid(lane_eval_next_valid[kind]),
          .eval_next_node (lane_eval_next_node[kind]),
          .init_done      (lane_init_done[kind])
      );
    end
  endgenerate

  assign init_done = &lane_init_done;

  // Node bits above the built range are zero
  wire [4*NODE_PORT_W+CYCLE_BITS-1:0] unused_bits = {
    ins_node, touch_node, evres_node, notice_node, now[CYCLE_BITS-1:0]
  };

  // ==========================================================================
  // Wake-up merge
  // ==========================================================================
  // Round robin between the lanes. A presented wake-up is held until taken,
  // unless a release withdraws it, and then the other lane may go.
  //
  // The lead lane is picked from registers alone. The notice comes late,
  // from the dequeue unit's release register through the token engine, so
  // it is compared only with the lead head, and a match hands the outputs
  // to the other lane. The pick is the same as with both heads compared.
  reg  wake_turn_q;
  reg  wake_hold_q;
  reg  wake_held_q;

  wire wake_lead = (wake_hold_q && lane_wake_present[wake_held_q]) ? wake_held_q :
                   (&lane_wake_present) ? wake_turn_q : lane_wake_present[1];

  wire [NODE_W-1:0] lead_node  = lane_wake_node[wake_lead];
  wire [NODE_W-1:0] other_node = lane_wake_node[!wake_lead];
  wire [HR_W-1:0]   lead_hr    = lane_wake_hr[wake_lead];
  wire [HR_W-1:0]   other_hr   = lane_wake_hr[!wake_lead];

  wire lead_noticed = notice_valid && (notice_node[NODE_W-1:0] == lead_node);
  wire wake_pick    = wake_lead ^ lead_noticed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_turn_q <= 1'b0;
      wake_hold_q <= 1'b0;
      wake_held_q <= 1'b0;
    end else begin
      wake_hold_q <= wake_valid && !wake_ready;
      wake_held_q <= wake_pick;
      if (wake_valid && wake_ready) begin
        wake_turn_q <= !wake_pick;
      end
    end
  end

  assign wake_valid      = |lane_wake_valid;
  assign wake_kind       = wake_pick;
  assign wake_node       = widen(lead_noticed ? other_node : lead_node);
  assign wake_hr         = lead_noticed ? other_hr : lead_hr;
  assign lane_wake_ready = {wake_ready && wake_pick, wake_ready && !wake_pick};

  // ==========================================================================
  // Evaluation merge
  // ==========================================================================
  // The request leaves from registers, because the wheel's clock tree takes
  // most of the output budget. They are loaded with the lanes' heads and the
  // pick of the next cycle, so the request keeps the timing of the lanes.
  reg              eval_turn_q;
  reg              eval_valid_q;
  reg              eval_pick_q;
  reg [NODE_W-1:0] eval_node_q;

  wire eval_fire = eval_valid && eval_ready;
  wire eval_hold = eval_valid && !eval_ready;

  // A presented request is held until taken
  wire eval_turn_next = eval_fire ? !eval_pick_q : eval_turn_q;
  wire eval_pick_next = eval_hold ? eval_pick_q :
                        (&lane_eval_next_valid) ? eval_turn_next : lane_eval_next_valid[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_turn_q  <= 1'b0;
      eval_valid_q <= 1'b0;
      eval_pick_q  <= 1'b0;
    end else begin
      eval_turn_q  <= eval_turn_next;
      eval_valid_q <= |lane_eval_next_valid;
      eval_pick_q  <= eval_pick_next;
    end
  end

  always @(posedge clk) begin
    eval_node_q <= lane_eval_next_node[eval_pick_next];
  end

  assign eval_valid      = eval_valid_q;
  assign eval_kind       = eval_pick_q;
  assign eval_node       = widen(eval_node_q);
  assign lane_eval_ready = {eval_ready && eval_pick_q, eval_ready && !eval_pick_q};

endmodule
