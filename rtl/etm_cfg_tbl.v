// ============================================================================
// etm_cfg_tbl.v : table command sequencer
// ============================================================================

module etm_cfg_tbl (
    clk,
    rst_n,
    start,
    cmd_write,
    cmd_commit,
    cmd_id,
    cmd_index,
    cmd_peak_rate,
    cmd_commit_rate,
    busy,
    done,
    result,
    rdata,
    init_done,
    cfg_tbl_adm_valid,
    cfg_tbl_sch_valid,
    cfg_tbl_tok_valid,
    cfg_tbl_recip_peak,
    cfg_tbl_recip_commit,
    adm_tbl_done,
    adm_tbl_rdata,
    sch_tbl_done,
    sch_tbl_busy,
    sch_tbl_rdata,
    tok_tbl_done,
    tok_tbl_rdata,
    cfg_tbl_sts_valid,
    sts_tbl_done,
    sts_tbl_rdata,
    cfg_tbl_shd_valid,
    shd_tbl_done,
    shd_tbl_uncorr,
    shd_tbl_rdata
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer TBL_INDEX_W = 16;
  localparam integer STATE_W     = 2;

  localparam [STATE_W-1:0] ST_IDLE  = 2'd0;
  localparam [STATE_W-1:0] ST_INIT  = 2'd1;
  localparam [STATE_W-1:0] ST_SCH   = 2'd2;
  localparam [STATE_W-1:0] ST_UNITS = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire cmd_write;
  input wire cmd_commit;
  input wire [TBL_ID_W-1:0] cmd_id;
  input wire [TBL_INDEX_W-1:0] cmd_index;
  input wire [RATE_CODE_W-1:0] cmd_peak_rate;
  input wire [RATE_CODE_W-1:0] cmd_commit_rate;
  output wire busy;
  output reg done;
  output reg [TBL_RESULT_W-1:0] result;
  output reg [TBL_DATA_W-1:0] rdata;
  input wire init_done;
  output wire cfg_tbl_adm_valid;
  output wire cfg_tbl_sch_valid;
  output wire cfg_tbl_tok_valid;
  output wire [RATE_CODE_W-1:0] cfg_tbl_recip_peak;
  output wire [RATE_CODE_W-1:0] cfg_tbl_recip_commit;
  input wire adm_tbl_done;
  input wire [TBL_DATA_W-1:0] adm_tbl_rdata;
  input wire sch_tbl_done;
  input wire sch_tbl_busy;
  input wire [TBL_DATA_W-1:0] sch_tbl_rdata;
  input wire tok_tbl_done;
  input wire [TBL_DATA_W-1:0] tok_tbl_rdata;
  output wire cfg_tbl_sts_valid;
  input wire sts_tbl_done;
  input wire [TBL_DATA_W-1:0] sts_tbl_rdata;
  output wire cfg_tbl_shd_valid;
  input wire shd_tbl_done;
  input wire shd_tbl_uncorr;
  input wire [TBL_DATA_W-1:0] shd_tbl_rdata;

  // ==========================================================================
  // Command decode
  // ==========================================================================
  wire cfg_table    = (cmd_id == TBL_QUEUE_CFG) || (cmd_id == TBL_SUB_CFG) ||
                      (cmd_id == TBL_GROUP_CFG);
  wire bucket_table = (cmd_id == TBL_QUEUE_BUCKET) || (cmd_id == TBL_SUB_BUCKET) ||
                      (cmd_id == TBL_GROUP_BUCKET);
  wire stats_table  = (cmd_id == TBL_QUEUE_STATS) || (cmd_id == TBL_SUB_STATS) ||
                      (cmd_id == TBL_QUEUE_DROPS) || (cmd_id == TBL_SUB_DROPS);
  wire shd_table    = (cmd_id == TBL_QUEUE_SHADOW) || (cmd_id == TBL_SUB_SHADOW) ||
                      (cmd_id == TBL_GROUP_SHADOW);
  wire queue_table  = (cmd_id == TBL_QUEUE_CFG) || (cmd_id == TBL_QUEUE_BUCKET) ||
                      (cmd_id == TBL_QUEUE_STATS) || (cmd_id == TBL_QUEUE_DROPS) ||
                      (cmd_id == TBL_QUEUE_SHADOW);
  wire sub_table    = (cmd_id == TBL_SUB_CFG) || (cmd_id == TBL_SUB_BUCKET) ||
                      (cmd_id == TBL_SUB_STATS) || (cmd_id == TBL_SUB_DROPS) ||
                      (cmd_id == TBL_SUB_SHADOW);

  wire [TBL_INDEX_W:0] index_limit = queue_table ? NUM_QUEUES[TBL_INDEX_W:0] :
                                     sub_table ? NUM_SUBSCRIBERS[TBL_INDEX_W:0] :
                                     NUM_GROUPS[TBL_INDEX_W:0];

  wire bad_table = !(cfg_table || shd_table || ((bucket_table || stats_table) && !cmd_write));
  wire bad_index = ({1'b0, cmd_index} >= index_limit);

  // Units that own fields of the table
  wire use_adm   = (cmd_id == TBL_QUEUE_CFG) || (cmd_id == TBL_SUB_CFG);
  // A commit reads only the fields it writes back unchanged, so its read
  // skips the token engine, and the scheduler for a queue
  wire commit_read = cmd_commit && !cmd_write;
  wire use_sch     = cfg_table && !(commit_read && (cmd_id == TBL_QUEUE_CFG));
  wire use_tok     = !stats_table && !shd_table && !commit_read;

  // A direct write of a configuration table is copied into its shadow
  wire use_shd   = shd_table || (cfg_table && cmd_write && !cmd_commit);
  wire sch_first = cmd_write && ((cmd_id == TBL_SUB_CFG) || (cmd_id == TBL_GROUP_CFG));

  // ==========================================================================
  // Reciprocals of the two rate codes
  // ==========================================================================
  wire recip_start = start && cmd_write;
  wire peak_busy;
  wire commit_busy;

  etm_cfg_recip u_recip_peak (
      .clk  (clk),
      .rst_n(rst_n),
      .start(recip_start),
      .rate (cmd_peak_rate),
      .busy (peak_busy),
      .recip(cfg_tbl_recip_peak)
  );

  etm_cfg_recip u_recip_commit (
      .clk  (clk),
      .rst_n(rst_n),
      .start(recip_start),
      .rate (cmd_commit_rate),
      .busy (commit_busy),
      .recip(cfg_tbl_recip_commit)
  );

  wire recip_ready = !peak_busy && !commit_busy;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  reg [STATE_W-1:0]    state_q;
  reg                  adm_pend_q;
  reg                  sch_pend_q;
  reg                  tok_pend_q;
  reg                  sts_pend_q;
  reg                  shd_pend_q;
  reg [TBL_DATA_W-1:0] gather_q;
  reg                  uncorr_q;

  wire adm_hit = adm_pend_q && adm_tbl_done;
  wire sch_hit = sch_pend_q && sch_tbl_done;
  wire tok_hit = cfg_tbl_tok_valid && tok_tbl_done;
  wire sts_hit = sts_pend_q && sts_tbl_done;
  wire shd_hit = shd_pend_q && shd_tbl_done;
  wire shd_use = shd_hit && shd_table;

  wire [TBL_DATA_W-1:0] gathered = gather_q |
                                   (adm_hit ? adm_tbl_rdata : {TBL_DATA_W{1'b0}}) |
                                   (sch_hit ? sch_tbl_rdata : {TBL_DATA_W{1'b0}}) |
                                   (tok_hit ? tok_tbl_rdata : {TBL_DATA_W{1'b0}}) |
                                   (sts_hit ? sts_tbl_rdata : {TBL_DATA_W{1'b0}}) |
                                   (shd_use ? shd_tbl_rdata : {TBL_DATA_W{1'b0}});

  wire uncorr = uncorr_q || (shd_use && shd_tbl_uncorr);

  wire units_left = (adm_pend_q && !adm_hit) || (sch_pend_q && !sch_hit) ||
                    (tok_pend_q && !tok_hit) || (sts_pend_q && !sts_hit) ||
                    (shd_pend_q && !shd_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      adm_pend_q <= 1'b0;
      sch_pend_q <= 1'b0;
      tok_pend_q <= 1'b0;
      sts_pend_q <= 1'b0;
      shd_pend_q <= 1'b0;
      gather_q   <= {TBL_DATA_W{1'b0}};
      uncorr_q   <= 1'b0;
      done       <= 1'b0;
      result     <= TBL_OK;
      rdata      <= {TBL_DATA_W{1'b0}};
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q  <= ST_INIT;
            gather_q <= {TBL_DATA_W{1'b0}};
            uncorr_q <= 1'b0;
          end
        end

        // Commands, refused ones included, wait for initialization
        ST_INIT: begin
          if (init_done) begin
            if (bad_table || bad_index) begin
              state_q <= ST_IDLE;
              done    <= 1'b1;
              result  <= bad_table ? TBL_BAD_TABLE : TBL_BAD_INDEX;
            end else if (sch_first) begin
              state_q    <= ST_SCH;
              sch_pend_q <= 1'b1;
            end else begin
              state_q    <= ST_UNITS;
              adm_pend_q <= use_adm;
              sch_pend_q <= use_sch;
              tok_pend_q <= use_tok;
              sts_pend_q <= stats_table;
              shd_pend_q <= use_shd;
            end
          end
        end

        // The scheduler answers a guarded write alone and may refuse it
        ST_SCH: begin
          if (sch_hit) begin
            sch_pend_q <= 1'b0;
            if (sch_tbl_busy) begin
              state_q <= ST_IDLE;
              done    <= 1'b1;
              result  <= TBL_NODE_BUSY;
            end else begin
              state_q    <= ST_UNITS;
              adm_pend_q <= use_adm;
              tok_pend_q <= 1'b1;
              shd_pend_q <= use_shd;
            end
          end
        end

        default: begin
          gather_q <= gathered;
          uncorr_q <= uncorr;
          if (adm_hit) begin
            adm_pend_q <= 1'b0;
          end
          if (sch_hit) begin
            sch_pend_q <= 1'b0;
          end
          if (tok_hit) begin
            tok_pend_q <= 1'b0;
          end
          if (sts_hit) begin
            sts_pend_q <= 1'b0;
          end
          if (shd_hit) begin
            shd_pend_q <= 1'b0;
          end
          if (!units_left) begin
            state_q <= ST_IDLE;
            done    <= 1'b1;
            result  <= uncorr ? TBL_ECC_ERROR : TBL_OK;
            rdata   <= gathered;
          end
        end
      endcase
    end
  end

  assign busy              = (state_q != ST_IDLE);
  assign cfg_tbl_adm_valid = adm_pend_q;
  assign cfg_tbl_sch_valid = sch_pend_q;
  assign cfg_tbl_tok_valid = tok_pend_q && (recip_ready || !cmd_write);
  assign cfg_tbl_sts_valid = sts_pend_q;
  assign cfg_tbl_shd_valid = shd_pend_q;

endmodule
