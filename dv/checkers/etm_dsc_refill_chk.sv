// ============================================================================
// etm_dsc_refill_chk.sv : refill chain and answer checker
// ============================================================================

module etm_dsc_refill_chk #(
    parameter integer NUM_DESC = 65536,
    parameter integer CHAINS   = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        link_valid,
    input wire [15:0] link_desc,
    input wire [15:0] link_next,
    input wire [13:0] link_len,
    input wire        req_valid,
    input wire [ 2:0] req_chain,
    input wire        req_start,
    input wire [15:0] req_queue,
    input wire [15:0] req_desc,
    input wire [ 3:0] req_count,
    input wire        issue,
    input wire        read_cycle,
    input wire [ 2:0] rr,
    input wire [ 7:0] known,
    input wire [ 3:0] count       [CHAINS],
    input wire        choice,
    input wire [ 2:0] choice_chain,
    input wire        sent_valid,
    input wire [ 2:0] sent_chain,
    input wire        ans_valid,
    input wire [15:0] ans_queue,
    input wire [15:0] ans_desc,
    input wire [15:0] ans_next,
    input wire [13:0] ans_len,
    input wire        ans_uncorr
);

  // Link shadow and the position each chain must answer next
  logic [15:0] shadow_next[NUM_DESC];
  logic [13:0] shadow_len [NUM_DESC];
  logic        shadow_set [NUM_DESC];
  logic [15:0] chain_queue[  CHAINS];
  logic [15:0] chain_pos  [  CHAINS];
  int          chain_owed [  CHAINS];
  int          chain_sent [  CHAINS];
  logic        ans_due;
  logic [ 2:0] ans_chain;
  logic        ans_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CHAINS; k++) begin
        chain_owed[k] = 0;
        chain_sent[k] = 0;
      end
      ans_due  <= 1'b0;
      ans_lost <= 1'b0;
    end else begin
      // Every sent read is answered unless its link was uncorrectable
      assert (ans_valid == (ans_due && !ans_lost))
      else
        $error(
            "refill answer %0d, sent read %0d, uncorrectable link %0d", ans_valid, ans_due, ans_lost
        );

      // The answer of a read leaves one cycle after its sent notice
      if (ans_valid) begin
        int k;
        k = ans_chain;
        assert (ans_due)
        else $error("refill answer without a sent read");
        assert (ans_queue == chain_queue[k] && ans_desc == chain_pos[k])
        else
          $error(
              "refill answer names queue %0d descriptor %0d, chain %0d is at queue %0d descriptor %0d",
              ans_queue,
              ans_desc,
              k,
              chain_queue[k],
              chain_pos[k]
          );
        assert (shadow_set[ans_desc[$clog2(
            NUM_DESC
        )-1:0]] && ans_next == shadow_next[ans_desc[$clog2(
            NUM_DESC
        )-1:0]] && ans_len == shadow_len[ans_desc[$clog2(
            NUM_DESC
        )-1:0]])
        else $error("refill answer of descriptor %0d is not its link", ans_desc);
        chain_pos[k]  = ans_next;
        chain_sent[k] = chain_sent[k] - 1;
      end

      if (req_valid) begin
        if (req_start) begin
          assert (chain_owed[req_chain] == 0 && chain_sent[req_chain] == 0)
          else $error("refill chain %0d started with reads owed", req_chain);
          chain_queue[req_chain] = req_queue;
          chain_pos[req_chain]   = req_desc;
        end
        chain_owed[req_chain] = chain_owed[req_chain] + req_count;
      end

      if (sent_valid) begin
        chain_owed[sent_chain] = chain_owed[sent_chain] - 1;
        chain_sent[sent_chain] = chain_sent[sent_chain] + 1;
        assert (chain_owed[sent_chain] >= 0)
        else $error("refill chain %0d read more than was asked", sent_chain);
      end
      ans_due   <= sent_valid;
      ans_chain <= sent_chain;
      ans_lost  <= ans_uncorr;

      if (link_valid) begin
        shadow_set[link_desc[$clog2(NUM_DESC)-1:0]]  = 1'b1;
        shadow_next[link_desc[$clog2(NUM_DESC)-1:0]] = link_next;
        shadow_len[link_desc[$clog2(NUM_DESC)-1:0]]  = link_len;
      end
    end
  end

  a_one_read_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> !issue)
  else $error("two refill reads in one slot");

  // Round robin over the chain table of the read cycle, as the choice made
  // one cycle ahead must find it
  logic       table_ready;
  logic [2:0] table_chain;

  always_comb begin
    table_ready = 1'b0;
    table_chain = 3'd0;
    for (int k = CHAINS - 1; k >= 0; k--) begin
      if (known[3'(rr+k)] && count[3'(rr+k)] != 4'd0) begin
        table_ready = 1'b1;
        table_chain = 3'(rr + k);
      end
    end
  end

  // Only an uncorrectable link in the cycle of the choice is not foreseen
  a_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cycle && !ans_lost |-> choice == table_ready && (!table_ready || choice_chain == table_chain))
  else
    $error(
        "refill choice %0d of chain %0d, the chain table gives %0d of chain %0d",
        choice,
        choice_chain,
        table_ready,
        table_chain
    );

  a_choice_slot :
  assert property (@(posedge clk) disable iff (!rst_n) choice |-> read_cycle)
  else $error("refill choice outside the read cycle");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_count != 4'd0)
  else $error("refill request of no reads");

endmodule

bind etm_dsc_refill etm_dsc_refill_chk #(
    .NUM_DESC(NUM_DESCRIPTORS),
    .CHAINS  (HCACHE_CHAINS)
) u_refill_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_valid  (link_valid),
    .link_desc   (16'(link_desc)),
    .link_next   (link_data[DESC_W-1:0]),
    .link_len    (link_data[DESC_W+:LEN_W]),
    .req_valid   (req_valid),
    .req_chain   (req_chain),
    .req_start   (req_start),
    .req_queue   (req_queue),
    .req_desc    (req_desc),
    .req_count   (req_count),
    .issue       (issue),
    .read_cycle  (read_cycle_q),
    .rr          (rr_q),
    .known       (known_view),
    .count       (count_view),
    .choice      (choice),
    .choice_chain(choice_chain),
    .sent_valid  (sent_valid),
    .sent_chain  (sent_chain),
    .ans_valid   (ans_valid),
    .ans_queue   (ans_queue),
    .ans_desc    (ans_desc),
    .ans_next    (ans_next),
    .ans_len     (ans_len),
    .ans_uncorr  (ans_uncorr)
);
