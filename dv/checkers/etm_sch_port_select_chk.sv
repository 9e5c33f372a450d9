// ============================================================================
// etm_sch_port_select_chk.sv : port select input invariants
// ============================================================================

module etm_sch_port_select_chk (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 phase,
    input wire [511:0]         picked_mask,
    input wire [4*512-1:0]     prio_pointer,
    input wire [4*512-1:0]     commit_pointer,
    input wire [4*512-1:0]     excess_pointer
);

`include "etm_params.vh"

  // Every mask holds one run of groups, from its pointer up to the last group
  function automatic bit from_pointer(input [NUM_PORTS*NUM_GROUPS-1:0] masks);
    bit [NUM_GROUPS-1:0] mask;
    from_pointer = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mask = masks[p*NUM_GROUPS+:NUM_GROUPS];
      if (((mask << 1) & ~mask) != '0) begin
        from_pointer = 1'b0;
      end
    end
  endfunction

  // The searches take the alternate from the candidate's own search, which
  // holds only while at most one group is left out and every pointer mask
  // starts at its pointer
  a_picked_one : assert property (@(posedge clk) disable iff (!rst_n)
      !phase |-> $onehot0(picked_mask));

  a_pointer_runs : assert property (@(posedge clk) disable iff (!rst_n)
      !phase |-> from_pointer(prio_pointer) && from_pointer(commit_pointer) &&
                 from_pointer(excess_pointer));

endmodule

bind etm_sch_port_select etm_sch_port_select_chk u_select_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .picked_mask   (picked_mask),
    .prio_pointer  (prio_pointer),
    .commit_pointer(commit_pointer),
    .excess_pointer(excess_pointer)
);
