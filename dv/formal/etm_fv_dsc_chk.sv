// ============================================================================
// etm_fv_dsc_chk.sv : free-list ownership and conservation properties
// ============================================================================

// Property terms feed either the proof or the simulation branch, so some
// are unused in each, and the counters sample the reset on the clock.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_dsc_chk #(
    parameter integer NUM_DESC = 32,
    parameter integer INDEX_W  = 5,
    parameter integer COUNT_W  = 17,
    parameter integer QUIET    = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               free_valid,
    input wire [       15:0] free_desc,
    input wire               alloc,
    input wire               rel_valid,
    input wire [       15:0] rel_desc,
    input wire [COUNT_W-1:0] queued_count,
    input wire               read_pending,
    input wire [        2:0] prefetch_count,
    input wire [COUNT_W-1:0] fresh_count
);

  // ==========================================================================
  // Shadow ownership
  // ==========================================================================
  localparam integer TOTAL_W = COUNT_W + 2;

  reg [NUM_DESC-1:0] owned_q;
  reg [ COUNT_W-1:0] owned_total;
  reg [         3:0] quiet_q;
  reg [         2:0] recent_q;
  reg                started_q;
  reg [ TOTAL_W-1:0] free_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q     <= {NUM_DESC{1'b0}};
      owned_total <= {COUNT_W{1'b0}};
      quiet_q     <= 4'd0;
      recent_q    <= 3'd0;
      started_q   <= 1'b0;
    end else begin
      owned_total <= owned_total + COUNT_W'(alloc) - COUNT_W'(rel_valid);
      recent_q    <= {recent_q[1:0], rel_valid};
      started_q   <= 1'b1;
      if (alloc) begin
        owned_q[free_desc[INDEX_W-1:0]] <= 1'b1;
      end
      if (rel_valid) begin
        owned_q[rel_desc[INDEX_W-1:0]] <= 1'b0;
        quiet_q                        <= 4'd0;
      end else if (quiet_q != 4'd15) begin
        quiet_q <= quiet_q + 4'd1;
      end
    end
  end

  always @(*) begin
    free_total = TOTAL_W'(free_valid) + TOTAL_W'(queued_count) + TOTAL_W'(read_pending) +
                 TOTAL_W'(prefetch_count) + TOTAL_W'(NUM_DESC) - TOTAL_W'(fresh_count);
  end

  wire offered_free = !free_valid || !owned_q[free_desc[INDEX_W-1:0]];
  wire all_owned = (owned_total == COUNT_W'(NUM_DESC));
  wire conserved = (TOTAL_W'(owned_total) + free_total == TOTAL_W'(NUM_DESC));
  wire exhausted_only_when_used = free_valid || (quiet_q < 4'(QUIET)) || all_owned;

  // Releases of the last three cycles are free but may not be offered yet
  wire [COUNT_W-1:0] not_offerable = owned_total + COUNT_W'(recent_q[0]) +
                                     COUNT_W'(recent_q[1]) + COUNT_W'(recent_q[2]);
  wire offered_when_free = free_valid || !started_q || (not_offerable == COUNT_W'(NUM_DESC));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      p_offered_free : assert (offered_free);
      p_conserved : assert (conserved);
      p_exhausted : assert (exhausted_only_when_used);
      p_offered_when_free : assert (offered_when_free);
    end
  end
`else
  integer checks;
  integer failures;

  initial begin
    checks   = 0;
    failures = 0;
  end

  always @(posedge clk) begin
    if (rst_n) checks <= checks + 4;
  end

  a_offered_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !owned_q[free_desc[INDEX_W-1:0]])
  else begin
    failures++;
    $error("a_offered_free: free output offers descriptor %0d, which is allocated", free_desc);
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) conserved)
  else begin
    failures++;
    $error("a_conserved: descriptors: %0d allocated and %0d free of %0d",
           owned_total, free_total, NUM_DESC);
  end

  a_exhausted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_valid && quiet_q >= 4'(QUIET) |-> all_owned)
  else begin
    failures++;
    $error("a_exhausted: no free descriptor offered with only %0d of %0d allocated",
           owned_total, NUM_DESC);
  end

  a_offered_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && !free_valid |->
      not_offerable == COUNT_W'(NUM_DESC))
  else begin
    failures++;
    $error("a_offered_when_free: none offered, %0d of %0d allocated or just released",
           not_offerable, NUM_DESC);
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind etm_dsc etm_fv_dsc_chk #(
    .NUM_DESC(NUM_DESCRIPTORS),
    .INDEX_W (DESC_IDX_W),
    .COUNT_W (COUNT_W)
) u_fv_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .free_valid    (dsc_free_valid),
    .free_desc     (dsc_free_desc),
    .alloc         (adm_alloc),
    .rel_valid     (deq_rel_valid),
    .rel_desc      (deq_rel_data[FET_DESC_LSB+:DESC_W]),
    .queued_count  (free_count_q),
    .read_pending  (free_read_q),
    .prefetch_count(prefetch_count),
    .fresh_count   (fresh_q)
);
