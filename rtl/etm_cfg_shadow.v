// ============================================================================
// etm_cfg_shadow.v : shadow rate, burst and weight tables
// ============================================================================

module etm_cfg_shadow (
    clk,
    rst_n,
    tbl_valid,
    tbl_write,
    tbl_id,
    tbl_index,
    tbl_wdata,
    shd_tbl_done,
    shd_tbl_rdata,
    err_clear,
    err_status,
    init_done
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer TBL_INDEX_W = 16;
  localparam integer STATE_W     = 2;
  localparam integer SAT_W       = ECC_COUNT_W + 2;

  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_READ = 2'd1;
  localparam [STATE_W-1:0] ST_DONE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire tbl_valid;
  input wire tbl_write;
  input wire [TBL_ID_W-1:0] tbl_id;
  // Only the rate, burst and weight fields are stored, and small builds use
  // the low index bits alone
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TBL_INDEX_W-1:0] tbl_index;
  input wire [TBL_DATA_W-1:0] tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg shd_tbl_done;
  output reg [TBL_DATA_W-1:0] shd_tbl_rdata;
  input wire err_clear;
  output wire [ECC_ST_W-1:0] err_status;
  output wire init_done;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  // A shadow table holds the word itself. A write of a configuration table
  // is copied into the shadow of its level.
  wire to_queue = (tbl_id == TBL_QUEUE_SHADOW) || (tbl_id == TBL_QUEUE_CFG);
  wire to_sub   = (tbl_id == TBL_SUB_SHADOW) || (tbl_id == TBL_SUB_CFG);

  reg  [STATE_W-1:0] state_q;
  reg  [1:0]         level_q;

  wire start = tbl_valid && (state_q == ST_IDLE);
  wire do_wr = start && tbl_write;
  wire do_rd = start && !tbl_write;

  wire [SHD_W-1:0] entry_word = {
    tbl_wdata[TE_WEIGHT_LSB+:WEIGHT_W],
    tbl_wdata[TE_CBURST_LSB+:BURST_CODE_W],
    tbl_wdata[TE_PBURST_LSB+:BURST_CODE_W],
    tbl_wdata[TE_CRATE_LSB+:RATE_CODE_W],
    tbl_wdata[TE_PRATE_LSB+:RATE_CODE_W]
  };
  wire [SHD_W-1:0] stored_word = entry_word ^ SHD_RESET;

  // ==========================================================================
  // Shadow RAMs
  // ==========================================================================
  wire [SHD_W-1:0]    queue_rd_data;
  wire [SHD_W-1:0]    sub_rd_data;
  wire [SHD_W-1:0]    group_rd_data;
  wire [ECC_ST_W-1:0] queue_status;
  wire [ECC_ST_W-1:0] sub_status;
  wire [ECC_ST_W-1:0] group_status;
  wire                queue_init_done;
  wire                sub_init_done;
  wire                group_init_done;

  // Read flags are not used: an error is counted, and the word is returned
  // as corrected or as stored.
  /* verilator lint_off PINCONNECTEMPTY */
  etm_ram_ecc #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(SHD_W)
  ) u_queue_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (do_rd && to_queue),
      .rd_addr    (tbl_index[QUEUE_IDX_W-1:0]),
      .rd_data    (queue_rd_data),
      .wr_en      (do_wr && to_queue),
      .wr_addr    (tbl_index[QUEUE_IDX_W-1:0]),
      .wr_data    (stored_word),
      .rd_corr    (),
      .rd_uncorr  (),
      .scrub_spare(1'b1),
      .err_clear  (err_clear),
      .err_status (queue_status),
      .init_done  (queue_init_done)
  );

  etm_ram_ecc #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(SHD_W)
  ) u_sub_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (do_rd && to_sub),
      .rd_addr    (tbl_index[SUB_IDX_W-1:0]),
      .rd_data    (sub_rd_data),
      .wr_en      (do_wr && to_sub),
      .wr_addr    (tbl_index[SUB_IDX_W-1:0]),
      .wr_data    (stored_word),
      .rd_corr    (),
      .rd_uncorr  (),
      .scrub_spare(1'b1),
      .err_clear  (err_clear),
      .err_status (sub_status),
      .init_done  (sub_init_done)
  );

  etm_ram_ecc #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(SHD_W)
  ) u_group_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (do_rd && !to_queue && !to_sub),
      .rd_addr    (tbl_index[GROUP_IDX_W-1:0]),
      .rd_data    (group_rd_data),
      .wr_en      (do_wr && !to_queue && !to_sub),
      .wr_addr    (tbl_index[GROUP_IDX_W-1:0]),
      .wr_data    (stored_word),
      .rd_corr    (),
      .rd_uncorr  (),
      .scrub_spare(1'b1),
      .err_clear  (err_clear),
      .err_status (group_status),
      .init_done  (group_init_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign init_done = queue_init_done && sub_init_done && group_init_done;

  // ==========================================================================
  // Access sequence
  // ==========================================================================
  // The request is held until the cycle after done, which is skipped so that
  // it is not taken twice.
  wire [SHD_W-1:0] read_word = (level_q == LEVEL_QUEUE) ? queue_rd_data :
                               (level_q == LEVEL_SUB) ? sub_rd_data : group_rd_data;
  wire [SHD_W-1:0] read_entry = read_word ^ SHD_RESET;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      level_q      <= LEVEL_QUEUE;
      shd_tbl_done <= 1'b0;
    end else begin
      shd_tbl_done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q      <= tbl_write ? ST_DONE : ST_READ;
            level_q      <= to_queue ? LEVEL_QUEUE : to_sub ? LEVEL_SUB : LEVEL_GROUP;
            shd_tbl_done <= tbl_write;
          end
        end
        ST_READ: begin
          state_q      <= ST_DONE;
          shd_tbl_done <= 1'b1;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_tbl_rdata <= {TBL_DATA_W{1'b0}};
    end else if (start) begin
      shd_tbl_rdata <= {TBL_DATA_W{1'b0}};
    end else if (state_q == ST_READ) begin
      shd_tbl_rdata[TE_PRATE_LSB+:RATE_CODE_W]   <= read_entry[SHD_PRATE_LSB+:RATE_CODE_W];
      shd_tbl_rdata[TE_CRATE_LSB+:RATE_CODE_W]   <= read_entry[SHD_CRATE_LSB+:RATE_CODE_W];
      shd_tbl_rdata[TE_PBURST_LSB+:BURST_CODE_W] <= read_entry[SHD_PBURST_LSB+:BURST_CODE_W];
      shd_tbl_rdata[TE_CBURST_LSB+:BURST_CODE_W] <= read_entry[SHD_CBURST_LSB+:BURST_CODE_W];
      shd_tbl_rdata[TE_WEIGHT_LSB+:WEIGHT_W]     <= read_entry[SHD_WEIGHT_LSB+:WEIGHT_W];
    end
  end

  // ==========================================================================
  // Error status of the three RAMs as one table
  // ==========================================================================
  // Counts add and saturate. The captured address is the queue shadow's if it
  // holds one, else the subscriber shadow's, else the group shadow's.
  wire [SAT_W-1:0] corr_sum = {2'b00, queue_status[ECC_ST_CORR_LSB+:ECC_COUNT_W]} +
                              {2'b00, sub_status[ECC_ST_CORR_LSB+:ECC_COUNT_W]} +
                              {2'b00, group_status[ECC_ST_CORR_LSB+:ECC_COUNT_W]};
  wire [SAT_W-1:0] uncorr_sum = {2'b00, queue_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W]} +
                                {2'b00, sub_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W]} +
                                {2'b00, group_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W]};

  wire [ECC_ST_W-1:0] captured = queue_status[ECC_ST_VALID_BIT] ? queue_status :
                                 sub_status[ECC_ST_VALID_BIT] ? sub_status : group_status;

  assign err_status[ECC_ST_CORR_LSB+:ECC_COUNT_W] = (corr_sum[SAT_W-1-:2] != 2'b00) ?
                                                    {ECC_COUNT_W{1'b1}} : corr_sum[ECC_COUNT_W-1:0];
  assign err_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W] = (uncorr_sum[SAT_W-1-:2] != 2'b00) ?
                                                      {ECC_COUNT_W{1'b1}} :
                                                      uncorr_sum[ECC_COUNT_W-1:0];
  assign err_status[ECC_ST_ADDR_LSB+:ECC_ADDR_W] = captured[ECC_ST_ADDR_LSB+:ECC_ADDR_W];
  assign err_status[ECC_ST_VALID_BIT] = captured[ECC_ST_VALID_BIT];
  assign err_status[ECC_ST_KIND_BIT] = captured[ECC_ST_KIND_BIT];
  assign err_status[ECC_ST_CORR_EVT] = queue_status[ECC_ST_CORR_EVT] ||
                                       sub_status[ECC_ST_CORR_EVT] || group_status[ECC_ST_CORR_EVT];
  assign err_status[ECC_ST_UNCORR_EVT] = queue_status[ECC_ST_UNCORR_EVT] ||
                                         sub_status[ECC_ST_UNCORR_EVT] ||
                                         group_status[ECC_ST_UNCORR_EVT];

endmodule
