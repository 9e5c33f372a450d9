// ============================================================================
// etm_dsc_refill.v : refill chains over the refill link copy
// ============================================================================

module etm_dsc_refill (
    clk,
    rst_n,
    link_valid,
    link_desc,
    link_data,
    req_valid,
    req_chain,
    req_start,
    req_queue,
    req_desc,
    req_count,
    hold,
    sent_valid,
    sent_chain,
    ans_valid,
    ans_queue,
    ans_desc,
    ans_next,
    ans_len,
    ans_uncorr,
    err_clear,
    err_status,
    init_done
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer LINK_W = DESC_W + LEN_W;
  localparam integer CHAINS = HCACHE_CHAINS;
  localparam integer CHAIN_W = HCACHE_CHAIN_W;
  localparam integer READS_W = HCACHE_PTR_W;

  localparam [READS_W-1:0] READS_ZERO = {READS_W{1'b0}};
  localparam [READS_W-1:0] READS_ONE = {{(READS_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  input wire link_valid;
  input wire [DESC_IDX_W-1:0] link_desc;
  input wire [LINK_W-1:0] link_data;

  input wire req_valid;
  input wire [CHAIN_W-1:0] req_chain;
  input wire req_start;
  input wire [QUEUE_W-1:0] req_queue;
  input wire [DESC_W-1:0] req_desc;
  input wire [READS_W-1:0] req_count;
  input wire hold;

  output reg sent_valid;
  output reg [CHAIN_W-1:0] sent_chain;
  output reg ans_valid;
  output reg [QUEUE_W-1:0] ans_queue;
  output reg [DESC_W-1:0] ans_desc;
  output reg [DESC_W-1:0] ans_next;
  output reg [LEN_W-1:0] ans_len;
  output wire ans_uncorr;

  input wire err_clear;
  output wire [ECC_ST_W-1:0] err_status;
  output wire init_done;

  // ==========================================================================
  // Chain table
  // ==========================================================================
  // A chain's position is the descriptor whose link it reads next. After a
  // read the position is unknown until the link leaves the RAM one cycle
  // later, and the chain is ready again in the next slot.
  reg [CHAINS-1:0] known_q;
  reg [QUEUE_W-1:0] queue_q[0:CHAINS-1];
  reg [DESC_W-1:0] pos_q[0:CHAINS-1];
  reg [READS_W-1:0] count_q[0:CHAINS-1];

  // The second read of every slot is left to the scrubber
  reg read_cycle_q;

  reg [CHAIN_W-1:0] rr_q;
  integer i;

  // Chain of the read in flight, whose link is its next position
  reg rd_keep_q;
  reg [CHAIN_W-1:0] rd_chain_q;

  // ==========================================================================
  // Chain choice
  // ==========================================================================
  // The chain is chosen one cycle ahead of its read, from the table as the
  // read cycle will see it, so the round robin is off the RAM address and the
  // chain counts. An uncorrectable link comes too late to be foreseen, so the
  // read is dropped when the chosen chain is still unknown.
  reg [CHAINS-1:0] known_next;
  reg [CHAINS-1:0] table_ready;
  reg table_any;
  reg [CHAIN_W-1:0] table_chain;
  reg [CHAIN_W-1:0] table_distance;
  reg [CHAIN_W-1:0] request_distance;
  reg [CHAINS-1:0] request_first;
  reg [CHAIN_W-1:0] probe;
  reg choice_q;
  reg [CHAIN_W-1:0] choice_chain_q;

  // Round robin without the request of this cycle
  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      known_next[i]  = known_q[i] || (rd_keep_q && rd_chain_q == i[CHAIN_W-1:0]);
      table_ready[i] = known_next[i] && count_q[i] != READS_ZERO;
    end

    table_any   = 1'b0;
    table_chain = {CHAIN_W{1'b0}};
    for (i = CHAINS - 1; i >= 0; i = i - 1) begin
      probe = rr_q + i[CHAIN_W-1:0];
      if (table_ready[probe]) begin
        table_any   = 1'b1;
        table_chain = probe;
      end
    end

    table_distance = table_chain - rr_q;
    for (i = 0; i < CHAINS; i = i + 1) begin
      request_distance = i[CHAIN_W-1:0] - rr_q;
      request_first[i] = !table_any || (request_distance < table_distance);
    end
  end

  // The request only selects among outcomes formed from registers, because
  // it arrives late from the scheduler.
  wire req_ready = req_valid && (req_count != READS_ZERO) && (req_start || known_next[req_chain]);
  wire req_first = req_ready && request_first[req_chain];
  wire choice = table_any || req_ready;
  wire [CHAIN_W-1:0] choice_chain = req_first ? req_chain : table_chain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_q       <= 1'b0;
      choice_chain_q <= {CHAIN_W{1'b0}};
    end else begin
      choice_q       <= choice && !read_cycle_q;
      choice_chain_q <= choice_chain;
    end
  end

  wire               issue = choice_q && !hold && known_q[choice_chain_q];
  wire [CHAIN_W-1:0] issue_chain = choice_chain_q;

  // ==========================================================================
  // Refill copy of the link RAM
  // ==========================================================================
  wire [ LINK_W-1:0] rd_data;
  reg                rd_valid_q;
  reg  [QUEUE_W-1:0] rd_queue_q;
  reg  [ DESC_W-1:0] rd_desc_q;

  wire               rd_corr;
  wire               rd_uncorr;

  // Owner reads come only in the read cycle of a slot, so the scrubber takes
  // the other cycle. The answer is valid only in the cycle after the read,
  // and both the chain position and the answer are copied then.
  /* verilator lint_off PINCONNECTEMPTY */
  etm_ecc_ram #(
      .DEPTH   (NUM_DESCRIPTORS),
      .WIDTH   (LINK_W),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_refill_link_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (issue),
      .rd_addr     (pos_q[issue_chain][DESC_IDX_W-1:0]),
      .rd_data     (rd_data),
      .wr_en       (link_valid),
      .wr_addr     (link_desc),
      .wr_data     (link_data),
      .rd_corr     (rd_corr),
      .rd_uncorr   (rd_uncorr),
      .repair_data ({LINK_W{1'b0}}),
      .scrub_spare (!read_cycle_q),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (err_clear),
      .err_status  (err_status),
      .init_done   (init_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // An uncorrectable link is a lost successor. The chain stops there and the
  // answer is dropped, and the store reports a pointer error.
  wire rd_good = rd_valid_q && !rd_uncorr;

  assign ans_uncorr = rd_valid_q && rd_uncorr;

  wire [DESC_W-1:0] rd_next = rd_data[DESC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cycle_q <= 1'b0;
      rr_q         <= {CHAIN_W{1'b0}};
      known_q      <= {CHAINS{1'b0}};
      rd_valid_q   <= 1'b0;
      rd_keep_q    <= 1'b0;
      rd_chain_q   <= {CHAIN_W{1'b0}};
      for (i = 0; i < CHAINS; i = i + 1) begin
        queue_q[i] <= {QUEUE_W{1'b0}};
        pos_q[i]   <= {DESC_W{1'b0}};
        count_q[i] <= READS_ZERO;
      end
    end else begin
      read_cycle_q <= !read_cycle_q;
      rd_valid_q   <= issue;
      rd_keep_q    <= issue && !(req_valid && req_start && req_chain == issue_chain);
      if (issue) begin
        rr_q       <= issue_chain + 1'b1;
        rd_chain_q <= issue_chain;
      end

      for (i = 0; i < CHAINS; i = i + 1) begin
        // A start in the cycle of a read of the same chain wins, and the
        // link of that read is not taken as the new position.
        if (req_valid && req_chain == i[CHAIN_W-1:0] && req_start) begin
          queue_q[i] <= req_queue;
          pos_q[i]   <= req_desc;
          known_q[i] <= 1'b1;
          count_q[i] <= req_count;
        end else begin
          count_q[i] <= count_q[i] - ((issue && issue_chain == i[CHAIN_W-1:0]) ? READS_ONE : READS_ZERO) +
                        ((req_valid && req_chain == i[CHAIN_W-1:0]) ? req_count : READS_ZERO);
          if (issue && issue_chain == i[CHAIN_W-1:0]) begin
            known_q[i] <= 1'b0;
          end else if (rd_keep_q && !rd_uncorr && rd_chain_q == i[CHAIN_W-1:0]) begin
            known_q[i] <= 1'b1;
          end

          // A chain that was read last cycle cannot be read again in this
          // one, so the position load leaves out the issue and the late
          // error flag. A bad position is never used while known is low.
          if (rd_keep_q && rd_chain_q == i[CHAIN_W-1:0]) begin
            pos_q[i] <= rd_next;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      rd_queue_q <= queue_q[issue_chain];
      rd_desc_q  <= pos_q[issue_chain];
    end
  end

  // ==========================================================================
  // Sent notice and answer
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= 1'b0;
      ans_valid  <= 1'b0;
    end else begin
      sent_valid <= issue;
      ans_valid  <= rd_good;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      sent_chain <= issue_chain;
    end
    if (rd_good) begin
      ans_queue <= rd_queue_q;
      ans_desc  <= rd_desc_q;
      ans_next  <= rd_next;
      ans_len   <= rd_data[DESC_W+:LEN_W];
    end
  end

  // Corrected reads are counted by the wrapper
  wire unused_refill = &{1'b0, rd_corr};

endmodule
