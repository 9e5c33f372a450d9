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
    shd_tbl_uncorr,
    shd_tbl_rdata,
    err_clear,
    err_status,
    err_level,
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
  output reg shd_tbl_uncorr;
  output reg [TBL_DATA_W-1:0] shd_tbl_rdata;
  input wire err_clear;
  output wire [ECC_ST_W-1:0] err_status;
  output wire [1:0] err_level;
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
  wire                queue_uncorr;
  wire                sub_uncorr;
  wire                group_uncorr;
  wire                queue_init_done;
  wire                sub_init_done;
  wire                group_init_done;

  // A corrected read needs no flag, since the word is returned corrected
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
      .rd_uncorr  (queue_uncorr),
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
      .rd_uncorr  (sub_uncorr),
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
      .rd_uncorr  (group_uncorr),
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
  wire             read_uncorr = (level_q == LEVEL_QUEUE) ? queue_uncorr :
                                 (level_q == LEVEL_SUB) ? sub_uncorr : group_uncorr;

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
      shd_tbl_rdata  <= {TBL_DATA_W{1'b0}};
      shd_tbl_uncorr <= 1'b0;
    end else if (start) begin
      shd_tbl_rdata  <= {TBL_DATA_W{1'b0}};
      shd_tbl_uncorr <= 1'b0;
    end else if (state_q == ST_READ) begin
      shd_tbl_uncorr                             <= read_uncorr;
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
  // Counts add and saturate
  wire [SAT_W-1:0] corr_sum = {2'b00, queue_status[ECC_ST_CORR_LSB+:ECC_COUNT_W]} +
                              {2'b00, sub_status[ECC_ST_CORR_LSB+:ECC_COUNT_W]} +
                              {2'b00, group_status[ECC_ST_CORR_LSB+:ECC_COUNT_W]};
  wire [SAT_W-1:0] uncorr_sum = {2'b00, queue_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W]} +
                                {2'b00, sub_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W]} +
                                {2'b00, group_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W]};

  // Captures of the three RAMs
  wire [2:0] ram_valid = {
    group_status[ECC_ST_VALID_BIT], sub_status[ECC_ST_VALID_BIT], queue_status[ECC_ST_VALID_BIT]
  };
  wire [2:0] ram_kind = {
    group_status[ECC_ST_KIND_BIT], sub_status[ECC_ST_KIND_BIT], queue_status[ECC_ST_KIND_BIT]
  };

  // A RAM's capture is new when it appears or turns uncorrectable. After a
  // clear every capture is new, because a clear can replace an uncorrectable
  // capture with the corrected error of its own cycle.
  reg  [2:0] ram_valid_q;
  reg  [2:0] ram_kind_q;
  reg        clear_q;

  wire [2:0] fresh = ram_valid & ({3{clear_q}} | ~ram_valid_q | (ram_kind & ~ram_kind_q));
  wire [2:0] fresh_uncorr = fresh & ram_kind;

  // Captures new in one cycle are ranked uncorrectable first, then by level
  // from the queue RAM. Bit 2 is the default of the selects and is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] pick_set = (fresh_uncorr != 3'b000) ? fresh_uncorr : fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] pick_level = pick_set[0] ? LEVEL_QUEUE : pick_set[1] ? LEVEL_SUB : LEVEL_GROUP;
  wire       pick_uncorr = (fresh_uncorr != 3'b000);
  wire [ECC_ADDR_W-1:0] pick_addr = pick_set[0] ? queue_status[ECC_ST_ADDR_LSB+:ECC_ADDR_W] :
                                    pick_set[1] ? sub_status[ECC_ST_ADDR_LSB+:ECC_ADDR_W] :
                                    group_status[ECC_ST_ADDR_LSB+:ECC_ADDR_W];

  // First error in time, an uncorrectable one replacing a corrected one
  reg                  first_valid_q;
  reg                  first_uncorr_q;
  reg [           1:0] first_level_q;
  reg [ECC_ADDR_W-1:0] first_addr_q;

  wire take = (fresh != 3'b000) && (!first_valid_q || (pick_uncorr && !first_uncorr_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_valid_q    <= 3'b000;
      ram_kind_q     <= 3'b000;
      clear_q        <= 1'b0;
      first_valid_q  <= 1'b0;
      first_uncorr_q <= 1'b0;
      first_level_q  <= LEVEL_QUEUE;
      first_addr_q   <= {ECC_ADDR_W{1'b0}};
    end else begin
      ram_valid_q <= ram_valid;
      ram_kind_q  <= ram_kind;
      clear_q     <= err_clear;

      if (err_clear) begin
        first_valid_q  <= 1'b0;
        first_uncorr_q <= 1'b0;
        first_level_q  <= LEVEL_QUEUE;
        first_addr_q   <= {ECC_ADDR_W{1'b0}};
      end else if (take) begin
        first_valid_q  <= 1'b1;
        first_uncorr_q <= pick_uncorr;
        first_level_q  <= pick_level;
        first_addr_q   <= pick_addr;
      end
    end
  end

  assign err_status[ECC_ST_CORR_LSB+:ECC_COUNT_W] = (corr_sum[SAT_W-1-:2] != 2'b00) ?
                                                    {ECC_COUNT_W{1'b1}} : corr_sum[ECC_COUNT_W-1:0];
  assign err_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W] = (uncorr_sum[SAT_W-1-:2] != 2'b00) ?
                                                      {ECC_COUNT_W{1'b1}} :
                                                      uncorr_sum[ECC_COUNT_W-1:0];
  assign err_status[ECC_ST_ADDR_LSB+:ECC_ADDR_W] = first_addr_q;
  assign err_status[ECC_ST_VALID_BIT] = first_valid_q;
  assign err_status[ECC_ST_KIND_BIT] = first_uncorr_q;
  assign err_status[ECC_ST_CORR_EVT] = queue_status[ECC_ST_CORR_EVT] ||
                                       sub_status[ECC_ST_CORR_EVT] || group_status[ECC_ST_CORR_EVT];
  assign err_status[ECC_ST_UNCORR_EVT] = queue_status[ECC_ST_UNCORR_EVT] ||
                                         sub_status[ECC_ST_UNCORR_EVT] ||
                                         group_status[ECC_ST_UNCORR_EVT];
  assign err_level = first_level_q;

endmodule
