// ============================================================================
// etm_cfg_shadow_chk.sv : commit queue and shadow access checks
// ============================================================================

module etm_cfg_shadow_chk #(
    parameter integer DEPTH   = 8,
    parameter integer COUNT_W = 4,
    parameter integer STATE_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               commit_valid,
    input wire               commit_done,
    input wire               push,
    input wire               pop,
    input wire               shadow_bad,
    input wire [COUNT_W-1:0] count_q,
    input wire [STATE_W-1:0] state_q,
    input wire               seq_start,
    input wire               seq_busy,
    input wire               seq_done,
    input wire               dir_busy,
    input wire               dir_done
);

  localparam [STATE_W-1:0] ST_IDLE   = 3'd0;
  localparam [STATE_W-1:0] ST_DIRECT = 3'd4;

  // ==========================================================================
  // Commit queue
  // ==========================================================================
  a_count_bound : assert property (@(posedge clk) disable iff (!rst_n)
      count_q <= DEPTH[COUNT_W-1:0])
    else $error("commit queue holds more than its depth");

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (count_q < DEPTH[COUNT_W-1:0]) || pop)
    else $error("commit pushed into a full queue");

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> count_q != '0)
    else $error("commit popped from an empty queue");

  a_bad_word_ends : assert property (@(posedge clk) disable iff (!rst_n)
      shadow_bad |-> pop ##1 (state_q == ST_IDLE) && !seq_start)
    else $error("commit of an uncorrectable shadow word went on to the active entry");

  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> count_q == $past(count_q) + $past(push) - $past(pop))
    else $error("commit queue count lost a push or a pop");

  a_commit_hold : assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_done |=> commit_valid)
    else $error("commit request withdrawn before it was taken");

  a_commit_drop : assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_done |=> !commit_valid)
    else $error("commit request held after it was taken");

  // ==========================================================================
  // Sequencer ownership
  // ==========================================================================
  a_start_idle : assert property (@(posedge clk) disable iff (!rst_n)
      seq_start |-> !seq_busy)
    else $error("sequencer started while busy");

  a_direct_behind : assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_IDLE) ##1 (state_q == ST_DIRECT) |-> $past(count_q) == '0)
    else $error("direct command started ahead of a queued commit");

  a_direct_done : assert property (@(posedge clk) disable iff (!rst_n)
      dir_done |-> seq_done && (state_q == ST_DIRECT))
    else $error("direct command answered by a commit operation");

  a_direct_busy : assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_DIRECT) |-> dir_busy)
    else $error("direct command running while not busy");

endmodule

bind etm_cfg_shadow_commit etm_cfg_shadow_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W_Q),
    .STATE_W(STATE_W)
) u_shadow_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .commit_valid(commit_valid),
    .commit_done (commit_done),
    .push        (push),
    .pop         (pop),
    .shadow_bad  (shadow_bad),
    .count_q     (count_q),
    .state_q     (state_q),
    .seq_start   (seq_start),
    .seq_busy    (seq_busy),
    .seq_done    (seq_done),
    .dir_busy    (dir_busy),
    .dir_done    (dir_done)
);
