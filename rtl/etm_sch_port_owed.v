// ============================================================================
// etm_sch_port_owed.v : owed DRR rounds of every group
// ============================================================================

module etm_sch_port_owed (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               phase,
    input  wire [4*512-1:0]   port_members,

    // Pick pass of the last check, applied in phase 0
    input  wire               check_wrap,
    input  wire [3:0]         pass_port,
    input  wire [4*512-1:0]   pass_pointer,
    input  wire [511:0]       held_hit,
    input  wire [511:0]       held_above,

    // Idle pass of the last port select, applied in phase 1
    input  wire [3:0]         idle_port,

    // Raise of a late update: count read in phase 1, written in phase 0
    input  wire [8:0]         raise_read_group,
    input  wire [511:0]       raise_read_hit,
    input  wire [511:0]       raise_hit,
    input  wire [7:0]         raise_add,

    output reg  [511:0]       owed
);

`include "etm_params.vh"

  localparam integer OWED_W = 8;

  integer g;
  integer p;

  reg [OWED_W-1:0] owed_count[0:NUM_GROUPS-1];

  reg [NUM_GROUPS-1:0] port_member[0:NUM_PORTS-1];
  reg [NUM_GROUPS-1:0] pointer    [0:NUM_PORTS-1];

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      port_member[p] = port_members[p*NUM_GROUPS+:NUM_GROUPS];
      pointer[p]     = pass_pointer[p*NUM_GROUPS+:NUM_GROUPS];
    end
  end

  // ==========================================================================
  // Passes
  // ==========================================================================
  // The pointer flops still hold the pointer that the port select of the
  // check read, because they take the check's move only at the end of this
  // phase 0. The groups passed lie from it up to the group picked, which the
  // held decodes give.
  reg wrap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_q <= 1'b0;
    end else if (phase) begin
      wrap_q <= check_wrap;
    end
  end

  reg [NUM_GROUPS-1:0] pass_member;
  reg [NUM_GROUPS-1:0] pass_from;
  reg [NUM_GROUPS-1:0] pick_pass;
  reg [NUM_GROUPS-1:0] idle_pass;

  always @(*) begin
    pass_member = {NUM_GROUPS{1'b0}};
    pass_from   = {NUM_GROUPS{1'b0}};
    idle_pass   = {NUM_GROUPS{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      pass_member = pass_member | (port_member[p] & {NUM_GROUPS{pass_port[p]}});
      pass_from   = pass_from | (pointer[p] & {NUM_GROUPS{pass_port[p]}});
      idle_pass   = idle_pass | (port_member[p] & {NUM_GROUPS{idle_port[p]}});
    end
    pick_pass = pass_member & (wrap_q ? (pass_from | ~(held_above | held_hit)) :
                                        (pass_from & ~(held_above | held_hit)));
  end

  // ==========================================================================
  // Count of the raised group
  // ==========================================================================
  // Read in phase 1 with that cycle's idle pass, and written in phase 0
  // after the pick pass of that cycle, which comes first.
  reg [OWED_W-1:0] raise_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_count_q <= {OWED_W{1'b0}};
    end else if (phase) begin
      raise_count_q <= owed_count[raise_read_group] -
                       {{(OWED_W - 1) {1'b0}}, owed[raise_read_group] && |(idle_pass & raise_read_hit)};
    end
  end

  wire             raise_passed = |(pick_pass & raise_hit) && (raise_count_q != 0);
  wire [OWED_W-1:0] raise_count = raise_count_q - {{(OWED_W - 1) {1'b0}}, raise_passed} + raise_add;

  // ==========================================================================
  // Counts and flags
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        owed_count[g] <= {OWED_W{1'b0}};
      end
      owed <= {NUM_GROUPS{1'b0}};
    end else begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        if (phase) begin
          if (idle_pass[g] && owed[g]) begin
            owed_count[g] <= owed_count[g] - 1'b1;
            owed[g]       <= (owed_count[g] != 1);
          end
        end else if (raise_hit[g]) begin
          owed_count[g] <= raise_count;
          owed[g]       <= (raise_count != 0);
        end else if (pick_pass[g] && owed[g]) begin
          owed_count[g] <= owed_count[g] - 1'b1;
          owed[g]       <= (owed_count[g] != 1);
        end
      end
    end
  end

endmodule
