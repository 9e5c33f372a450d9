// ============================================================================
// etm_cfg_shadow_commit.v : commit queue and table command arbiter
// ============================================================================

module etm_cfg_shadow_commit (
    clk,
    rst_n,
    commit_valid,
    commit_level,
    commit_index,
    commit_done,
    commit_error,
    status_clear,
    status,
    error_node,
    dir_start,
    dir_write,
    dir_id,
    dir_index,
    dir_wdata,
    dir_busy,
    dir_done,
    dir_result,
    seq_start,
    seq_write,
    seq_commit,
    seq_id,
    seq_index,
    seq_wdata,
    seq_busy,
    seq_done,
    seq_result,
    seq_rdata
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer DATA_W      = 32;
  localparam integer TBL_INDEX_W = 16;
  localparam integer DEPTH       = SHD_QUEUE_DEPTH;
  localparam integer PTR_W       = $clog2(DEPTH);
  localparam integer COUNT_W_Q   = PTR_W + 1;
  localparam integer STATE_W     = 3;

  localparam [STATE_W-1:0] ST_IDLE   = 3'd0;
  localparam [STATE_W-1:0] ST_SHADOW = 3'd1;
  localparam [STATE_W-1:0] ST_ACTIVE = 3'd2;
  localparam [STATE_W-1:0] ST_WRITE  = 3'd3;
  localparam [STATE_W-1:0] ST_DIRECT = 3'd4;

  // Fields of an entry that a commit takes from the shadow
  localparam [TBL_DATA_W-1:0] FIELD_MASK =
      ({{(TBL_DATA_W - RATE_CODE_W) {1'b0}}, {RATE_CODE_W{1'b1}}} << TE_PRATE_LSB) |
      ({{(TBL_DATA_W - RATE_CODE_W) {1'b0}}, {RATE_CODE_W{1'b1}}} << TE_CRATE_LSB) |
      ({{(TBL_DATA_W - BURST_CODE_W) {1'b0}}, {BURST_CODE_W{1'b1}}} << TE_PBURST_LSB) |
      ({{(TBL_DATA_W - BURST_CODE_W) {1'b0}}, {BURST_CODE_W{1'b1}}} << TE_CBURST_LSB) |
      ({{(TBL_DATA_W - WEIGHT_W) {1'b0}}, {WEIGHT_W{1'b1}}} << TE_WEIGHT_LSB);

  input wire clk;
  input wire rst_n;
  input wire commit_valid;
  input wire [1:0] commit_level;
  input wire [TBL_INDEX_W-1:0] commit_index;
  output reg commit_done;
  output reg commit_error;
  input wire status_clear;
  output wire [DATA_W-1:0] status;
  output wire [SHD_LEVEL_LSB+1:0] error_node;
  input wire dir_start;
  input wire dir_write;
  input wire [TBL_ID_W-1:0] dir_id;
  input wire [TBL_INDEX_W-1:0] dir_index;
  input wire [TBL_DATA_W-1:0] dir_wdata;
  output wire dir_busy;
  output wire dir_done;
  output wire [TBL_RESULT_W-1:0] dir_result;
  output reg seq_start;
  output wire seq_write;
  output wire seq_commit;
  output wire [TBL_ID_W-1:0] seq_id;
  output wire [TBL_INDEX_W-1:0] seq_index;
  output wire [TBL_DATA_W-1:0] seq_wdata;
  input wire seq_busy;
  input wire seq_done;
  input wire [TBL_RESULT_W-1:0] seq_result;
  input wire [TBL_DATA_W-1:0] seq_rdata;

  // ==========================================================================
  // Commit queue
  // ==========================================================================
  reg [1:0]             queue_level_q [0:DEPTH-1];
  reg [TBL_INDEX_W-1:0] queue_index_q [0:DEPTH-1];
  reg [DEPTH-1:0]       queue_used_q;
  reg [PTR_W-1:0]       head_q;
  reg [PTR_W-1:0]       tail_q;
  reg [COUNT_W_Q-1:0]   count_q;
  reg                   repeat_q;
  reg [SHD_APPLIED_W-1:0] applied_q;
  reg                   error_q;
  reg [1:0]             error_level_q;
  reg [TBL_INDEX_W-1:0] error_index_q;

  wire [TBL_INDEX_W:0] index_limit = (commit_level == LEVEL_QUEUE) ? NUM_QUEUES[TBL_INDEX_W:0] :
                                     (commit_level == LEVEL_SUB) ? NUM_SUBSCRIBERS[TBL_INDEX_W:0] :
                                     NUM_GROUPS[TBL_INDEX_W:0];

  wire bad_commit = (commit_level == 2'd3) || ({1'b0, commit_index} >= index_limit);
  wire full       = (count_q == DEPTH[COUNT_W_Q-1:0]);
  wire push       = commit_valid && !commit_done && !bad_commit && !full;
  wire refuse     = commit_valid && !commit_done && bad_commit;

  reg [STATE_W-1:0] state_q;

  // A shadow word that cannot be corrected is not committed, and the commit
  // leaves the queue as if applied, so later commits are not held behind it.
  wire shadow_bad = (state_q == ST_SHADOW) && seq_done && (seq_result == TBL_ECC_ERROR);
  wire pop = ((state_q == ST_WRITE) && seq_done) || shadow_bad;

  // Same node already waiting or in progress
  reg     same_node;
  integer e;

  always @(*) begin
    same_node = 1'b0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (queue_used_q[e] && (queue_level_q[e] == commit_level) &&
          (queue_index_q[e] == commit_index)) begin
        same_node = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q <= {DEPTH{1'b0}};
      head_q       <= {PTR_W{1'b0}};
      tail_q       <= {PTR_W{1'b0}};
      count_q      <= {COUNT_W_Q{1'b0}};
      commit_done  <= 1'b0;
      commit_error <= 1'b0;
      repeat_q     <= 1'b0;
      applied_q    <= {SHD_APPLIED_W{1'b0}};
    end else begin
      commit_done  <= push || refuse;
      commit_error <= refuse;

      if (push) begin
        queue_used_q[tail_q] <= 1'b1;
        tail_q               <= tail_q + 1'b1;
      end
      if (pop) begin
        queue_used_q[head_q] <= 1'b0;
        head_q               <= head_q + 1'b1;
        applied_q            <= applied_q + 1'b1;
      end
      count_q <= count_q + {{(COUNT_W_Q - 1) {1'b0}}, push} - {{(COUNT_W_Q - 1) {1'b0}}, pop};

      if (status_clear) begin
        repeat_q <= 1'b0;
      end else if (push && same_node) begin
        repeat_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_level_q[tail_q] <= commit_level;
      queue_index_q[tail_q] <= commit_index;
    end
  end

  // First commit refused for its shadow word since the last clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q       <= 1'b0;
      error_level_q <= LEVEL_QUEUE;
      error_index_q <= {TBL_INDEX_W{1'b0}};
    end else if (shadow_bad && (status_clear || !error_q)) begin
      error_q       <= 1'b1;
      error_level_q <= queue_level_q[head_q];
      error_index_q <= queue_index_q[head_q];
    end else if (status_clear) begin
      error_q       <= 1'b0;
      error_level_q <= LEVEL_QUEUE;
      error_index_q <= {TBL_INDEX_W{1'b0}};
    end
  end

  assign error_node = {error_level_q, error_index_q};

  assign status = {
    applied_q,
    {(SHD_APPLIED_LSB - SHD_ERROR_BIT - 1) {1'b0}},
    error_q,
    repeat_q,
    full,
    {(SHD_FULL_BIT - SHD_QUEUED_W) {1'b0}},
    count_q
  };

  // ==========================================================================
  // Commit engine and arbitration
  // ==========================================================================
  // A commit reads its shadow entry and the active entry, then writes the
  // active entry back with the shadow fields, all through the sequencer. A
  // direct command waits until every commit accepted before it is applied.
  reg                    dir_pend_q;
  reg [TBL_ID_W-1:0]     cmd_id_q;
  reg                    cmd_write_q;
  reg [TBL_DATA_W-1:0]   shadow_q;
  reg [TBL_DATA_W-1:0]   merged_q;
  reg [TBL_RESULT_W-1:0] dir_result_q;

  wire [1:0]            head_level = queue_level_q[head_q];
  wire [TBL_INDEX_W-1:0] head_index = queue_index_q[head_q];
  wire                  seq_free   = !seq_busy && !seq_start;
  wire                  queue_any  = (count_q != {COUNT_W_Q{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      dir_pend_q  <= 1'b0;
      seq_start   <= 1'b0;
      cmd_id_q    <= TBL_QUEUE_CFG;
      cmd_write_q <= 1'b0;
    end else begin
      seq_start <= 1'b0;
      if (dir_start) begin
        dir_pend_q <= 1'b1;
      end
      case (state_q)
        ST_IDLE: begin
          if (queue_any && seq_free) begin
            state_q     <= ST_SHADOW;
            seq_start   <= 1'b1;
            cmd_id_q    <= TBL_QUEUE_SHADOW + {2'b00, head_level};
            cmd_write_q <= 1'b0;
          end else if (dir_pend_q && seq_free) begin
            state_q    <= ST_DIRECT;
            dir_pend_q <= 1'b0;
            seq_start  <= 1'b1;
          end
        end
        ST_SHADOW: begin
          if (shadow_bad) begin
            state_q <= ST_IDLE;
          end else if (seq_done) begin
            state_q     <= ST_ACTIVE;
            seq_start   <= 1'b1;
            cmd_id_q    <= TBL_QUEUE_CFG + {2'b00, head_level};
            cmd_write_q <= 1'b0;
          end
        end
        ST_ACTIVE: begin
          if (seq_done) begin
            state_q     <= ST_WRITE;
            seq_start   <= 1'b1;
            cmd_write_q <= 1'b1;
          end
        end
        ST_WRITE: begin
          if (seq_done) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (seq_done) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q     <= {TBL_DATA_W{1'b0}};
      merged_q     <= {TBL_DATA_W{1'b0}};
      dir_result_q <= TBL_OK;
    end else begin
      if ((state_q == ST_DIRECT) && seq_done) begin
        dir_result_q <= seq_result;
      end
      if ((state_q == ST_SHADOW) && seq_done) begin
        shadow_q <= seq_rdata & FIELD_MASK;
      end
      if ((state_q == ST_ACTIVE) && seq_done) begin
        merged_q <= (seq_rdata & ~FIELD_MASK) | shadow_q;
      end
    end
  end

  wire direct = (state_q == ST_DIRECT);

  assign seq_write  = direct ? dir_write : cmd_write_q;
  assign seq_commit = !direct;
  assign seq_id     = direct ? dir_id : cmd_id_q;
  assign seq_index  = direct ? dir_index : head_index;
  assign seq_wdata  = direct ? dir_wdata : merged_q;
  assign dir_busy   = dir_pend_q || direct;
  assign dir_done   = direct && seq_done;
  assign dir_result = direct ? seq_result : dir_result_q;

endmodule
