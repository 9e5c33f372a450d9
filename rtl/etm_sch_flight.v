// ============================================================================
// etm_sch_flight.v : in-flight table, tags and release stages
// ============================================================================

module etm_sch_flight (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              phase,

    // Headroom and configuration returns
    input  wire              tok_sch_valid,
    input  wire              tok_sch_cfg,
    input  wire [1:0]        tok_sch_level,
    input  wire [15:0]       tok_sch_node,
    input  wire [6:0]        tok_sch_tag,
    input  wire [6*26-1:0]   tok_sch_hr,

    // Pending group write
    input  wire              clamp_valid,
    input  wire [8:0]        clamp_group,
    input  wire              clamp_limit,
    input  wire [25:0]       clamp_bound,
    input  wire              clamp_czero,

    // Configuration return taken (phase 0), in all and by level
    output reg               cfg_take,
    output reg               cfg_take_queue,
    output reg               cfg_take_sub,
    output reg               cfg_take_group,
    output reg  [15:0]       cfg_node,
    output reg  [25:0]       cfg_peak,
    output reg  [25:0]       cfg_commit,

    // Entry of a pick (phase 1)
    input  wire              take,
    input  wire [8:0]        take_group,
    input  wire [15:0]       take_queue,
    input  wire [14:0]       take_debit,
    output reg  [6:0]        next_tag,
    output reg  [7:0]        tag_count,

    // Release, first stage (phase 1): queue and subscriber reads
    output reg               rel1_valid,
    output wire [15:0]       rel1_queue,
    output wire [14:0]       rel1_debit,
    output wire [4*26-1:0]   rel1_hr,
    output wire [8:0]        rel1_group,

    // Release, second stage (phase 0): writes and group update
    output reg               rel2_valid,
    output reg  [8:0]        rel2_group,
    output reg  [2*26-1:0]   rel2_hr
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer ENTRY_W  = GROUP_W + QUEUE_W + DEBIT_W;
  localparam integer TOK_W    = TAG_W + 6 * HR_W;
  localparam integer EN_DEBIT_LSB = 0;
  localparam integer EN_QUEUE_LSB = DEBIT_W;
  localparam integer EN_GROUP_LSB = DEBIT_W + QUEUE_W;

  reg  [NUM_TAGS-1:0] tag_free;
  reg  [6*HR_W-1:0]   hr_q;
  reg  [TAG_W-1:0]    tag_q;
  reg  [TAG_W-1:0]    rel2_tag;
  wire [ENTRY_W-1:0]  entry;
  wire                tok_empty;
  wire [3:0]          tok_count;
  wire [TOK_W-1:0]    tok_data;
  wire                rel_in     = tok_sch_valid && !tok_sch_cfg;
  wire                cfg_in     = tok_sch_valid && tok_sch_cfg;
  wire                tok_pop    = !phase && !tok_empty;
  wire                tok_direct = !phase && tok_empty && rel_in;
  wire                tok_take   = tok_pop || tok_direct;
  wire [TOK_W-1:0]    tok_head   = tok_pop ? tok_data : {tok_sch_tag, tok_sch_hr};
  integer t;

  // ==========================================================================
  // Tag allocation
  // ==========================================================================
  always @(*) begin
    next_tag = {TAG_W{1'b0}};
    for (t = NUM_TAGS - 1; t >= 0; t = t - 1) begin
      if (tag_free[t]) begin
        next_tag = t[TAG_W-1:0];
      end
    end
  end

  wire give = !phase && rel2_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free  <= {NUM_TAGS{1'b1}};
      tag_count <= NUM_TAGS[7:0];
    end else begin
      if (take) begin
        tag_free[next_tag] <= 1'b0;
      end
      if (give) begin
        tag_free[rel2_tag] <= 1'b1;
      end
      tag_count <= tag_count - {7'd0, take} + {7'd0, give};
    end
  end

  // ==========================================================================
  // Entries and returns
  // ==========================================================================
  etm_ram #(
      .DEPTH(NUM_TAGS),
      .WIDTH(ENTRY_W)
  ) u_entry (
      .clk    (clk),
      .rd_en  (tok_take),
      .rd_addr(tok_head[TOK_W-1-:TAG_W]),
      .rd_data(entry),
      .wr_en  (take),
      .wr_addr(next_tag),
      .wr_data({take_group, take_queue, take_debit})
  );

  // Returns come at most once per slot and leave at one per slot. A return
  // that meets an empty FIFO in phase 0 bypasses it.
  /* verilator lint_off PINCONNECTEMPTY */
  etm_fifo #(
      .DEPTH(8),
      .WIDTH(TOK_W)
  ) u_tok_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rel_in && !tok_direct),
      .push_data({tok_sch_tag, tok_sch_hr}),
      .pop      (tok_pop),
      .pop_data (tok_data),
      .empty    (tok_empty),
      .full     (),
      .count    (tok_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Configuration return
  // ==========================================================================
  // A configuration return waits for the release returns that arrived before
  // it, counted in cfg_ahead, and is then taken beside the next release
  // return, which is newer. Writes are eleven cycles apart and a return is
  // taken within two, so one register holds it.
  reg  [1:0] cfg_level;
  reg        cfg_held;
  reg  [3:0] cfg_ahead;
  wire [3:0] cfg_older = tok_count - {3'd0, tok_pop};

  // The take is registered in phase 1 from the state that phase 0 will see,
  // because it holds the wake-up ready of its level at the port low. Nothing
  // changes cfg_held or cfg_ahead in phase 1 except a new return.
  wire       cfg_take_next  = phase && (cfg_in ? (tok_count == 4'd0) :
                                                  (cfg_held && (cfg_ahead == 4'd0)));
  wire [1:0] cfg_level_next = cfg_in ? tok_sch_level : cfg_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_take       <= 1'b0;
      cfg_take_queue <= 1'b0;
      cfg_take_sub   <= 1'b0;
      cfg_take_group <= 1'b0;
    end else begin
      cfg_take       <= cfg_take_next;
      cfg_take_queue <= cfg_take_next && (cfg_level_next == LEVEL_QUEUE);
      cfg_take_sub   <= cfg_take_next && (cfg_level_next == LEVEL_SUB);
      cfg_take_group <= cfg_take_next && (cfg_level_next == LEVEL_GROUP);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_held  <= 1'b0;
      cfg_ahead <= 4'd0;
    end else if (cfg_in) begin
      cfg_held  <= 1'b1;
      cfg_ahead <= cfg_older;
    end else if (cfg_take) begin
      cfg_held <= 1'b0;
    end else if (cfg_held && tok_pop) begin
      cfg_ahead <= cfg_ahead - 4'd1;
    end
  end

  always @(posedge clk) begin
    if (cfg_in) begin
      cfg_level  <= tok_sch_level;
      cfg_node   <= tok_sch_node;
      case (tok_sch_level)
        LEVEL_QUEUE: {cfg_commit, cfg_peak} <= tok_sch_hr[0+:2*HR_W];
        LEVEL_SUB:   {cfg_commit, cfg_peak} <= tok_sch_hr[2*HR_W+:2*HR_W];
        default:     {cfg_commit, cfg_peak} <= tok_sch_hr[4*HR_W+:2*HR_W];
      endcase
    end
  end

  // ==========================================================================
  // Release stages
  // ==========================================================================
  // A release taken while a group write is pending, before its configuration
  // return, has its group headroom lowered to the new burst in the first
  // stage. The bound is formed at the take and the group compared after the
  // entry read.
  reg            clamp_q;
  reg [HR_W-1:0] clamp_peak_q;
  reg            clamp_czero_q;

  wire [HR_W-1:0] take_peak = tok_head[4*HR_W+:HR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_q <= 1'b0;
    end else if (tok_take) begin
      clamp_q <= clamp_valid && !cfg_take;
    end
  end

  always @(posedge clk) begin
    if (tok_take) begin
      clamp_peak_q  <= (clamp_limit && ($signed(take_peak) > $signed(clamp_bound))) ? clamp_bound :
                                                                                     take_peak;
      clamp_czero_q <= clamp_czero;
    end
  end

  wire rel1_clamp = clamp_q && (entry[EN_GROUP_LSB+:GROUP_W] == clamp_group);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel1_valid <= 1'b0;
      rel2_valid <= 1'b0;
    end else if (!phase) begin
      rel1_valid <= tok_take;
      rel2_valid <= 1'b0;
    end else begin
      rel1_valid <= 1'b0;
      rel2_valid <= rel1_valid;
    end
  end

  always @(posedge clk) begin
    if (tok_take) begin
      hr_q  <= tok_head[6*HR_W-1:0];
      tag_q <= tok_head[TOK_W-1-:TAG_W];
    end
    if (phase) begin
      rel2_hr    <= rel1_clamp ? {clamp_czero_q ? {HR_W{1'b1}} : hr_q[5*HR_W+:HR_W], clamp_peak_q} :
                                 hr_q[4*HR_W+:2*HR_W];
      rel2_tag   <= tag_q;
      rel2_group <= entry[EN_GROUP_LSB+:GROUP_W];
    end
  end

  assign rel1_queue = entry[EN_QUEUE_LSB+:QUEUE_W];
  assign rel1_debit = entry[EN_DEBIT_LSB+:DEBIT_W];
  assign rel1_hr    = hr_q[4*HR_W-1:0];
  assign rel1_group = entry[EN_GROUP_LSB+:GROUP_W];

endmodule
