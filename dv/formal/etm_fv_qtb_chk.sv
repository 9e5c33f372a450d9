// ============================================================================
// etm_fv_qtb_chk.sv : per-queue order, ownership and depth properties
// ============================================================================

// Property terms feed either the proof or the simulation branch, so some
// are unused in each, and the counters sample the reset on the clock.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_qtb_chk #(
    parameter integer NUM_Q    = 4,
    parameter integer NUM_DESC = 16,
    parameter integer QINDEX_W = 2,
    parameter integer DINDEX_W = 4,
    parameter integer COUNT_W  = 17
) (
    input wire               clk,
    input wire               rst_n,
    input wire               enq_valid,
    input wire [       15:0] enq_queue,
    input wire [       15:0] enq_desc,
    input wire               out_valid,
    input wire [       15:0] out_queue,
    input wire [       15:0] out_desc,
    input wire               enq_step,
    input wire [QINDEX_W-1:0] enq_index,
    input wire               deq_step,
    input wire [QINDEX_W-1:0] deq_index,
    input wire [COUNT_W-1:0] depth_written
);

  // ==========================================================================
  // Tracked enqueue
  // ==========================================================================
  // One enqueue, chosen freely, is followed to its dequeue, and then another
  // may be chosen. Proving order for an arbitrary one proves it for all.
`ifdef FORMAL
  (* anyseq *) wire track_go;
`else
  reg track_go;

  always @(posedge clk) begin
    track_go <= ($urandom % 8) == 0;
  end
`endif

  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_WAIT = 2'd1;

  wire [QINDEX_W-1:0] enq_q = enq_queue[QINDEX_W-1:0];
  wire [QINDEX_W-1:0] out_q = out_queue[QINDEX_W-1:0];
  wire [DINDEX_W-1:0] enq_d = enq_desc[DINDEX_W-1:0];
  wire [DINDEX_W-1:0] out_d = out_desc[DINDEX_W-1:0];

  reg [NUM_DESC-1:0] queued_q;
  reg [QINDEX_W-1:0] queue_of_q[0:NUM_DESC-1];
  reg [COUNT_W-1:0] waiting_q[0:NUM_Q-1];
  reg [COUNT_W-1:0] chain_q[0:NUM_Q-1];
  reg [1:0] track_state_q;
  reg [QINDEX_W-1:0] track_queue_q;
  reg [DINDEX_W-1:0] track_desc_q;
  reg [COUNT_W-1:0] track_ahead_q;
  // Descriptors of the same queue ahead of each queued descriptor, for the
  // strengthening invariants of the induction (etm_fv_qtb_inv.sv)
  reg [COUNT_W-1:0] rank_q[0:NUM_DESC-1];
  integer i;

  wire start = enq_valid && track_go && (track_state_q == TRACK_IDLE);
  wire same_out = out_valid && (out_q == enq_q);
  wire track_out = out_valid && (track_state_q == TRACK_WAIT) && (out_q == track_queue_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q      <= {NUM_DESC{1'b0}};
      track_state_q <= TRACK_IDLE;
      track_queue_q <= {QINDEX_W{1'b0}};
      track_desc_q  <= {DINDEX_W{1'b0}};
      track_ahead_q <= {COUNT_W{1'b0}};
      for (i = 0; i < NUM_DESC; i = i + 1) begin
        rank_q[i] <= {COUNT_W{1'b0}};
      end
      for (i = 0; i < NUM_Q; i = i + 1) begin
        waiting_q[i] <= {COUNT_W{1'b0}};
        chain_q[i]   <= {COUNT_W{1'b0}};
      end
    end else begin
      if (out_valid) begin
        for (i = 0; i < NUM_DESC; i = i + 1) begin
          if (queued_q[i] && queue_of_q[i] == out_q && out_d != DINDEX_W'(i)) begin
            rank_q[i] <= rank_q[i] - 1'b1;
          end
        end
      end
      if (enq_valid) begin
        rank_q[enq_d] <= waiting_q[enq_q] - COUNT_W'(same_out);
      end
      if (out_valid) begin
        queued_q[out_d] <= 1'b0;
      end
      if (enq_valid) begin
        queued_q[enq_d]   <= 1'b1;
        queue_of_q[enq_d] <= enq_q;
      end
      for (i = 0; i < NUM_Q; i = i + 1) begin
        waiting_q[i] <= waiting_q[i] + COUNT_W'(enq_valid && enq_q == QINDEX_W'(i))
                        - COUNT_W'(out_valid && out_q == QINDEX_W'(i));
        chain_q[i] <= chain_q[i] + COUNT_W'(enq_step && enq_index == QINDEX_W'(i))
                      - COUNT_W'(deq_step && deq_index == QINDEX_W'(i));
      end

      if (start) begin
        track_state_q <= TRACK_WAIT;
        track_queue_q <= enq_q;
        track_desc_q  <= enq_d;
        track_ahead_q <= waiting_q[enq_q] - COUNT_W'(same_out);
      end else if (track_out) begin
        if (track_ahead_q == {COUNT_W{1'b0}}) begin
          track_state_q <= TRACK_IDLE;
        end else begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire out_owned = !out_valid || (queued_q[out_d] && (queue_of_q[out_d] == out_q));
  wire in_order = !track_out || ((out_d == track_desc_q) == (track_ahead_q == {COUNT_W{1'b0}}));
  wire enq_depth = !enq_step || (depth_written == chain_q[enq_index] + 1'b1);
  wire deq_depth = !deq_step || (chain_q[deq_index] != {COUNT_W{1'b0}} &&
                                 depth_written == chain_q[deq_index] - 1'b1);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      p_out_owned : assert (out_owned);
      p_in_order : assert (in_order);
      p_enq_depth : assert (enq_depth);
      p_deq_depth : assert (deq_depth);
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
    if (rst_n) checks <= checks + out_valid + track_out + enq_step + deq_step;
  end

  a_out_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> queued_q[out_d] && queue_of_q[out_d] == out_q)
  else begin
    failures++;
    $error("a_out_owned: descriptor %0d left queue %0d without being queued there", out_d, out_q);
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_out |-> (out_d == track_desc_q) == (track_ahead_q == 0))
  else begin
    failures++;
    $error("a_in_order: queue %0d: descriptor %0d out of order, %0d ahead of it", track_queue_q,
              track_desc_q, track_ahead_q);
  end

  a_enq_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_step |-> depth_written == chain_q[enq_index] + 1)
  else begin
    failures++;
    $error("a_enq_depth: queue %0d: depth %0d after enqueue, chain holds %0d",
           enq_index, depth_written,
              chain_q[enq_index] + 1);
  end

  a_deq_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_step |-> chain_q[deq_index] != 0 && depth_written == chain_q[deq_index] - 1)
  else begin
    failures++;
    $error("a_deq_depth: queue %0d: depth %0d after dequeue, chain held %0d",
           deq_index, depth_written,
              chain_q[deq_index]);
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind etm_qtb etm_fv_qtb_chk #(
    .NUM_Q   (NUM_QUEUES),
    .NUM_DESC(NUM_DESCRIPTORS),
    .QINDEX_W(QUEUE_IDX_W),
    .DINDEX_W(DESC_IDX_W),
    .COUNT_W (COUNT_W)
) u_fv_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .enq_valid    (adm_qtb_valid),
    .enq_queue    (adm_qtb_queue),
    .enq_desc     (adm_qtb_desc),
    .out_valid    (qtb_deq_valid),
    .out_queue    (qtb_deq_data[DEC_QUEUE_LSB+:QUEUE_W]),
    .out_desc     (qtb_deq_data[FET_DESC_LSB+:DESC_W]),
    .enq_step     (e_valid_q),
    .enq_index    (e_index),
    .deq_step     (x_valid_q),
    .deq_index    (x_index),
    .depth_written(depth_wr_data)
);
