// ============================================================================
// etm_sch_cache_chk.sv : head-length cache chain table checker
// ============================================================================

module etm_sch_cache_chk #(
    parameter integer CHAINS = 8,
    parameter integer DEPTH  = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              fill_op,
    input wire              fill_hit,
    input wire              pick_wants,
    input wire              pick_chain_ok,
    input wire              op_wants,
    input wire              op_chain_ok,
    input wire              fill_push,
    input wire [2:0]        fill_count,
    input wire [CHAINS-1:0] busy,
    input wire [16*CHAINS-1:0] queue,
    input wire [4*CHAINS-1:0]  owed,
    input wire [4*CHAINS-1:0]  pend,
    input wire [4*CHAINS-1:0]  sent
);

  a_fill_chain :
  assert property (@(posedge clk) disable iff (!rst_n) fill_op |-> fill_hit)
  else $error("refill answer of a queue without a chain");

  a_pick_chain :
  assert property (@(posedge clk) disable iff (!rst_n) pick_wants |-> pick_chain_ok)
  else $error("pick found no free refill chain");

  a_op_chain :
  assert property (@(posedge clk) disable iff (!rst_n) op_wants |-> op_chain_ok)
  else $error("cache operation found no free refill chain");

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> fill_count < 3'd4)
  else $error("refill answer FIFO overflow");

  // Every busy chain owes at least its pending and sent reads, and no two
  // chains serve one queue
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < CHAINS; k++) begin
        if (busy[k]) begin
          assert (owed[4*k+:4] != 0 && owed[4*k+:4] <= DEPTH &&
                  pend[4*k+:4] + sent[4*k+:4] <= owed[4*k+:4])
          else $error("chain %0d owes %0d with %0d pending and %0d sent", k, owed[4*k+:4],
                      pend[4*k+:4], sent[4*k+:4]);
          for (int j = k + 1; j < CHAINS; j++) begin
            assert (!busy[j] || queue[16*j+:16] != queue[16*k+:16])
            else $error("chains %0d and %0d both serve queue %0d", k, j, queue[16*k+:16]);
          end
        end
      end
    end
  end

endmodule

bind etm_sch_cache etm_sch_cache_chk #(
    .CHAINS(HCACHE_CHAINS),
    .DEPTH (HCACHE_DEPTH)
) u_cache_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fill_op      (op_valid && op_kind == OP_FILL),
    .fill_hit     (op_hit),
    .pick_wants   (pick_wr_valid && pk_burst != 0),
    .pick_chain_ok(pk_hit || pk_free_ok),
    .op_wants     (op_valid && burst != 0),
    .op_chain_ok  (op_hit || op_free_ok),
    .fill_push    (fill_valid && !fill_direct),
    .fill_count   (fill_count),
    .busy         (ch_busy),
    .queue        ({ch_queue[7], ch_queue[6], ch_queue[5], ch_queue[4],
                    ch_queue[3], ch_queue[2], ch_queue[1], ch_queue[0]}),
    .owed         ({ch_owed[7], ch_owed[6], ch_owed[5], ch_owed[4],
                    ch_owed[3], ch_owed[2], ch_owed[1], ch_owed[0]}),
    .pend         ({ch_pend[7], ch_pend[6], ch_pend[5], ch_pend[4],
                    ch_pend[3], ch_pend[2], ch_pend[1], ch_pend[0]}),
    .sent         ({ch_sent[7], ch_sent[6], ch_sent[5], ch_sent[4],
                    ch_sent[3], ch_sent[2], ch_sent[1], ch_sent[0]})
);
