// ============================================================================
// etm_sch_cache_chk.sv : head-length cache chain table checker
// ============================================================================

module etm_sch_cache_chk #(
    parameter integer CHAINS = 8,
    parameter integer DEPTH  = 8
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 halt,
    input wire                 phase,
    input wire                 pick_add,
    input wire [          2:0] pick_chain,
    input wire [          3:0] pick_owed,
    input wire                 fill_append,
    input wire [          2:0] fill_chain,
    input wire                 notice_extend,
    input wire                 end_beside_pick,
    input wire                 op_starts,
    input wire                 fill_op,
    input wire                 fill_hit,
    input wire                 pick_wants,
    input wire                 pick_chain_ok,
    input wire                 op_wants,
    input wire                 op_chain_ok,
    input wire                 fill_push,
    input wire [          2:0] fill_count,
    input wire [   CHAINS-1:0] busy,
    input wire [16*CHAINS-1:0] queue,
    input wire [ 4*CHAINS-1:0] owed,
    input wire [ 4*CHAINS-1:0] pend,
    input wire [ 4*CHAINS-1:0] sent
);

  // An uncorrectable append word or copy stops the block, and the chain
  // table may hold anything from the cycle that reads it until reset
  bit halted = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) halted <= 1'b0;
    else if (halt) halted <= 1'b1;
  end

  wire live = rst_n && !halt && !halted;

  a_fill_chain :
  assert property (@(posedge clk) disable iff (!live) fill_op |-> fill_hit)
  else $error("refill answer of a queue without a chain");

  a_pick_chain :
  assert property (@(posedge clk) disable iff (!live) pick_wants |-> pick_chain_ok)
  else $error("pick found no free refill chain");

  a_op_chain :
  assert property (@(posedge clk) disable iff (!live) op_wants |-> op_chain_ok)
  else $error("cache operation found no free refill chain");

  // A chain is started only for room that a pick makes, by the pick's
  // decision or by the operation beside the pick, so the stop on free chains
  // covers every start
  a_start_at_pick :
  assert property (@(posedge clk) disable iff (!live) !op_starts)
  else $error("refill chain started away from a pick");

  a_fill_room :
  assert property (@(posedge clk) disable iff (!live) fill_push |-> fill_count < 3'd4)
  else $error("refill answer FIFO overflow");

  // Every busy chain owes at least its pending and sent reads, and no two
  // chains serve one queue
  always @(posedge clk) begin
    if (live) begin
      for (int k = 0; k < CHAINS; k++) begin
        if (busy[k]) begin
          assert (owed[4*k+:4] != 0 && owed[4*k+:4] <= DEPTH &&
                  pend[4*k+:4] + sent[4*k+:4] <= owed[4*k+:4])
          else
            $error(
                "chain %0d owes %0d with %0d pending and %0d sent",
                k,
                owed[4*k+:4],
                pend[4*k+:4],
                sent[4*k+:4]
            );
          for (int j = k + 1; j < CHAINS; j++) begin
            assert (!busy[j] || queue[16*j+:16] != queue[16*k+:16])
            else $error("chains %0d and %0d both serve queue %0d", k, j, queue[16*k+:16]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pick-to-pickable latency
  // ==========================================================================
  // A pick that asks for reads, one cycle after the pick, gets the first of
  // them as answer number owed plus one of its chain. The length can be picked from the cycle after the
  // phase 0 read that first sees it, and a write in phase 0 is seen by the
  // read of the same cycle.
  typedef struct {
    int     chain;
    longint target;
    longint picked;
  } wait_t;

  longint cycle = 0;
  longint answers          [CHAINS];
  wait_t  waits            [     $];
  longint lat_count = 0;
  longint lat_sum = 0;
  longint lat_min = 0;
  longint lat_max = 0;
  longint live_extends = 0;
  longint ends = 0;
  bit     report;

  initial report = $test$plusargs("refill_latency");

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      waits.delete();
      for (int k = 0; k < CHAINS; k++) answers[k] = 0;
    end else begin
      live_extends += notice_extend;
      ends += end_beside_pick;
      if (pick_add) begin
        wait_t w;
        w.chain  = pick_chain;
        w.target = answers[pick_chain] + pick_owed + 1;
        w.picked = cycle - 1;
        waits.push_back(w);
      end
      if (fill_append) begin
        answers[fill_chain]++;
        for (int n = waits.size() - 1; n >= 0; n--) begin
          if (waits[n].chain == fill_chain && waits[n].target == answers[fill_chain]) begin
            longint lat;
            lat = cycle + (phase ? 2 : 1) - waits[n].picked;
            if (lat_count == 0 || lat < lat_min) lat_min = lat;
            if (lat > lat_max) lat_max = lat;
            lat_sum += lat;
            lat_count++;
            waits.delete(n);
          end
        end
      end
    end
  end

  final begin
    if (report) begin
      $display(
          "FIGURE pick_to_pickable samples=%0d min=%0d max=%0d mean=%0.2f cycles, cache depth %0d",
          lat_count, lat_min, lat_max, (lat_count != 0) ? real'(lat_sum) / lat_count : 0.0, DEPTH);
      $display(
          "FIGURE refill_cases notices_on_live_chain=%0d chain_ends_beside_pick=%0d", live_extends,
          ends);
      assert (lat_count != 0)
      else $error("no pick-to-pickable latency measured");
      assert (lat_max <= 2 * (DEPTH - 1))
      else
        $error(
            "pick-to-pickable latency of %0d cycles exceeds what %0d lengths cover", lat_max, DEPTH
        );
    end
  end

endmodule

bind etm_sch etm_sch_cache_chk #(
    .CHAINS(HCACHE_CHAINS),
    .DEPTH (HCACHE_DEPTH)
) u_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .halt(u_cache.cache_bad),
    .phase(phase),
    .pick_add(u_cache.pk_add),
    .pick_chain(u_cache.pk_chain),
    .pick_owed(u_cache.pk_owed),
    .fill_append(u_cache.op_filled),
    .fill_chain(u_cache.op_idx),
    .notice_extend(u_cache.op_valid && !u_cache.op_kind && u_cache.op_hit && u_cache.op_add),
    .end_beside_pick(u_cache.op_done && u_cache.pick_hit),
    .op_starts(u_cache.op_new && !u_cache.pick_hit),
    .fill_op(u_cache.op_valid && u_cache.op_kind),
    .fill_hit(u_cache.op_hit),
    .pick_wants(u_cache.pk_valid_q && u_cache.pk_burst != 0),
    .pick_chain_ok(u_cache.pk_hit || u_cache.pk_free_ok),
    .op_wants(u_cache.op_valid && u_cache.burst != 0),
    .op_chain_ok(u_cache.op_hit || u_cache.op_free_ok),
    .fill_push(u_cache.fill_valid && !u_cache.fill_direct),
    .fill_count(u_cache.fill_count),
    .busy(u_cache.ch_busy),
    .queue({
      u_cache.ch_queue[7],
      u_cache.ch_queue[6],
      u_cache.ch_queue[5],
      u_cache.ch_queue[4],
      u_cache.ch_queue[3],
      u_cache.ch_queue[2],
      u_cache.ch_queue[1],
      u_cache.ch_queue[0]
    }),
    .owed({
      u_cache.ch_owed[7],
      u_cache.ch_owed[6],
      u_cache.ch_owed[5],
      u_cache.ch_owed[4],
      u_cache.ch_owed[3],
      u_cache.ch_owed[2],
      u_cache.ch_owed[1],
      u_cache.ch_owed[0]
    }),
    .pend({
      u_cache.ch_pend[7],
      u_cache.ch_pend[6],
      u_cache.ch_pend[5],
      u_cache.ch_pend[4],
      u_cache.ch_pend[3],
      u_cache.ch_pend[2],
      u_cache.ch_pend[1],
      u_cache.ch_pend[0]
    }),
    .sent({
      u_cache.ch_sent[7],
      u_cache.ch_sent[6],
      u_cache.ch_sent[5],
      u_cache.ch_sent[4],
      u_cache.ch_sent[3],
      u_cache.ch_sent[2],
      u_cache.ch_sent[1],
      u_cache.ch_sent[0]
    })
);
