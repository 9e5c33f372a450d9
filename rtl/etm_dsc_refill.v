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
  // Request register
  // ==========================================================================
  // The request is registered at the port before any decode, because it
  // arrives late from the scheduler through the top's gate and the store's
  // inputs carry hold buffers for the length of its clock tree. It joins the
  // chain table one cycle later, so every reader of the table in that cycle
  // takes the table view below, which has the request applied.
  reg                req_valid_q;
  reg  [CHAIN_W-1:0] req_chain_q;
  reg                req_start_q;
  reg  [QUEUE_W-1:0] req_queue_q;
  reg  [ DESC_W-1:0] req_desc_q;
  reg  [READS_W-1:0] req_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_chain_q <= {CHAIN_W{1'b0}};
      req_start_q <= 1'b0;
      req_count_q <= READS_ZERO;
    end else begin
      req_valid_q <= req_valid;
      if (req_valid) begin
        req_chain_q <= req_chain;
        req_start_q <= req_start;
        req_count_q <= req_count;
      end
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      req_queue_q <= req_queue;
      req_desc_q  <= req_desc;
    end
  end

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

  // Table view with the registered request
  reg [CHAINS-1:0] started;
  reg [CHAINS-1:0] known_view;
  reg [QUEUE_W-1:0] queue_view[0:CHAINS-1];
  reg [DESC_W-1:0] pos_view[0:CHAINS-1];
  reg [READS_W-1:0] count_view[0:CHAINS-1];

  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      started[i]    = req_valid_q && req_start_q && req_chain_q == i[CHAIN_W-1:0];
      known_view[i] = known_q[i] || started[i];
      queue_view[i] = started[i] ? req_queue_q : queue_q[i];
      pos_view[i]   = started[i] ? req_desc_q : pos_q[i];
      if (started[i]) begin
        count_view[i] = req_count_q;
      end else if (req_valid_q && req_chain_q == i[CHAIN_W-1:0]) begin
        count_view[i] = count_q[i] + req_count_q;
      end else begin
        count_view[i] = count_q[i];
      end
    end
  end

  // A start in the cycle after a read of the same chain wins, and the link
  // of that read is not taken as the new position.
  wire link_keep = rd_keep_q && !started[rd_chain_q];

  // ==========================================================================
  // Chain choice
  // ==========================================================================
  // The chain is chosen one cycle ahead of its read, from the table as the
  // read cycle will see it, so the round robin is off the RAM address and the
  // chain counts. The request of the choice cycle is still in its port
  // register, so the choice keeps for every chain whether that chain's
  // request would come ahead of the round robin, and the request picks its
  // entry in the read cycle. An uncorrectable link comes too late to be
  // foreseen, so the read is dropped when the chosen chain is still unknown.
  reg [CHAINS-1:0] known_next;
  reg [CHAINS-1:0] table_ready;
  reg table_pick;
  reg [CHAIN_W-1:0] table_chain;
  reg [CHAIN_W-1:0] table_distance;
  reg [CHAIN_W-1:0] request_distance;
  reg [CHAINS-1:0] request_first;
  reg [CHAIN_W-1:0] probe;

  // Round robin without the request of this cycle
  always @(*) begin
    for (i = 0; i < CHAINS; i = i + 1) begin
      known_next[i]  = known_view[i] || (link_keep && rd_chain_q == i[CHAIN_W-1:0]);
      table_ready[i] = known_next[i] && count_view[i] != READS_ZERO;
    end

    table_pick  = 1'b0;
    table_chain = {CHAIN_W{1'b0}};
    for (i = CHAINS - 1; i >= 0; i = i - 1) begin
      probe = rr_q + i[CHAIN_W-1:0];
      if (table_ready[probe]) begin
        table_pick  = 1'b1;
        table_chain = probe;
      end
    end

    table_distance = table_chain - rr_q;
    for (i = 0; i < CHAINS; i = i + 1) begin
      request_distance = i[CHAIN_W-1:0] - rr_q;
      request_first[i] = !table_pick || (request_distance < table_distance);
    end
  end

  reg               table_any;
  reg [CHAIN_W-1:0] table_chain_q;
  reg [ CHAINS-1:0] request_first_q;
  reg [ CHAINS-1:0] known_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_any       <= 1'b0;
      table_chain_q   <= {CHAIN_W{1'b0}};
      request_first_q <= {CHAINS{1'b0}};
      known_next_q    <= {CHAINS{1'b0}};
    end else begin
      table_any       <= table_pick && !read_cycle_q;
      table_chain_q   <= table_chain;
      request_first_q <= request_first;
      known_next_q    <= known_next;
    end
  end

  // The request of the choice cycle, now registered, takes its place
  wire req_ready = read_cycle_q && req_valid_q && (req_count_q != READS_ZERO) &&
                   (req_start_q || known_next_q[req_chain_q]);
  wire req_first = req_ready && request_first_q[req_chain_q];
  wire choice = table_any || req_ready;
  wire [CHAIN_W-1:0] choice_chain = req_first ? req_chain_q : table_chain_q;

  wire               issue = choice && !hold && known_view[choice_chain];
  wire [CHAIN_W-1:0] issue_chain = choice_chain;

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
      .rd_addr     (pos_view[issue_chain][DESC_IDX_W-1:0]),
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
      rd_keep_q    <= issue;
      if (issue) begin
        rr_q       <= issue_chain + 1'b1;
        rd_chain_q <= issue_chain;
      end

      for (i = 0; i < CHAINS; i = i + 1) begin
        queue_q[i] <= queue_view[i];
        count_q[i] <= count_view[i] - ((issue && issue_chain == i[CHAIN_W-1:0]) ? READS_ONE : READS_ZERO);
        if (issue && issue_chain == i[CHAIN_W-1:0]) begin
          known_q[i] <= 1'b0;
        end else if (link_keep && !rd_uncorr && rd_chain_q == i[CHAIN_W-1:0]) begin
          known_q[i] <= 1'b1;
        end else begin
          known_q[i] <= known_view[i];
        end

        // A chain that was read last cycle cannot be read again in this
        // one, so the position load leaves out the issue and the late
        // error flag. A bad position is never used while known is low.
        if (link_keep && rd_chain_q == i[CHAIN_W-1:0]) begin
          pos_q[i] <= rd_next;
        end else begin
          pos_q[i] <= pos_view[i];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      rd_queue_q <= queue_view[issue_chain];
      rd_desc_q  <= pos_view[issue_chain];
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
