// ============================================================================
// etm_tok_lane_track.v : token lane writer track and timestamps
// ============================================================================

module etm_tok_lane_track (
    clk,
    rst_n,
    s1_valid,
    s1_op,
    s1_node,
    s1_time,
    s1_stored_stamp,
    s4_node,
    s1_stamp,
    s1_refill_time,
    s5_forward,
    s6_writes
);

`include "etm_params.vh"
`include "etm_defs.vh"
`include "etm_tok_defs.vh"

  parameter integer NUM_NODES = 1024;

  localparam integer ADDR_W     = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam integer LAST_STAGE = 11;

  input wire clk;
  input wire rst_n;

  input wire s1_valid;
  input wire [TOK_OP_W-1:0] s1_op;
  input wire [ADDR_W-1:0] s1_node;
  input wire [TIME_W-1:0] s1_time;
  input wire [TIME_W-1:0] s1_stored_stamp;
  input wire [ADDR_W-1:0] s4_node;

  output reg [TIME_W-1:0] s1_stamp;
  output wire [TIME_W-1:0] s1_refill_time;
  output reg [5:0] s5_forward;
  output wire s6_writes;

  integer i;

  // ==========================================================================
  // Writer track
  // ==========================================================================
  // Node and time of every operation that writes the state, by stage, for
  // forwarding until the write is visible to a read.
  reg              trk_write[2:LAST_STAGE];
  reg [ADDR_W-1:0] trk_node[2:LAST_STAGE];
  reg [TIME_W-1:0] trk_time[2:LAST_STAGE];

  // ==========================================================================
  // Stage 1: timestamp forwarding and elapsed time
  // ==========================================================================
  always @* begin
    s1_stamp = s1_stored_stamp;
    for (i = 7; i >= 2; i = i - 1) begin
      if (trk_write[i] && (trk_node[i] == s1_node)) begin
        s1_stamp = trk_time[i];
      end
    end
  end

  wire [TIME_W-1:0] s1_elapsed = s1_time - s1_stamp;
  wire s1_writes = s1_valid && ((s1_op == OP_RELEASE) || (s1_op == OP_WRITE) ||
                                ((s1_op == OP_REFRESH) && (|s1_elapsed[TIME_W-1:TIME_W-2])));

  // The sweep keeps every timestamp younger than 2^31 cycles, so a longer
  // elapsed time can only be a time before the last update. It refills nothing.
  assign s1_refill_time = s1_elapsed[TIME_W-1] ? {TIME_W{1'b0}} : s1_elapsed;

  // ==========================================================================
  // Forwarding select for stage 5
  // ==========================================================================
  // Youngest writer first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_forward <= 6'd0;
    end else begin
      for (i = 0; i < 6; i = i + 1) begin
        s5_forward[i] <= trk_write[5+i] && (trk_node[5+i] == s4_node);
      end
    end
  end

  assign s6_writes = trk_write[6];

  // ==========================================================================
  // Writer track shift
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 2; i <= LAST_STAGE; i = i + 1) begin
        trk_write[i] <= 1'b0;
      end
    end else begin
      trk_write[2] <= s1_writes;
      for (i = 3; i <= LAST_STAGE; i = i + 1) begin
        trk_write[i] <= trk_write[i-1];
      end
    end
  end

  always @(posedge clk) begin
    trk_node[2] <= s1_node;
    trk_time[2] <= s1_time;
    for (i = 3; i <= LAST_STAGE; i = i + 1) begin
      trk_node[i] <= trk_node[i-1];
      trk_time[i] <= trk_time[i-1];
    end
  end

endmodule
