// ============================================================================
// etm_cfg.v : configuration unit, registers and table access
// ============================================================================

module etm_cfg (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    now,
    cfg_enable,
    cfg_mode_100g,
    cfg_max_len,
    cfg_pool_size,
    cfg_prio_reserve,
    cfg_dyn_shift,
    cfg_port_rate,
    cfg_port_burst,
    cfg_port_overhead,
    cfg_port_quantum,
    cfg_tbl_adm_valid,
    cfg_tbl_sch_valid,
    cfg_tbl_tok_valid,
    cfg_tbl_write,
    cfg_tbl_id,
    cfg_tbl_index,
    cfg_tbl_wdata,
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
    cfg_tbl_clear,
    sts_tbl_done,
    sts_tbl_rdata,
    init_done,
    fatal,
    ecc_status,
    cfg_ecc_clear,
    cfg_closed_valid,
    cfg_closed_index,
    adm_used_count,
    adm_evt_valid,
    adm_evt_data,
    adm_drop_invalid
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer DATA_W      = 32;
  localparam integer STRB_W      = DATA_W / 8;
  localparam integer PROT_W      = 3;
  localparam integer RATE_W      = 16;
  localparam integer BURST_W     = 24;
  localparam integer SHIFT_W     = 12;
  localparam integer TBL_INDEX_W = 16;
  localparam integer CLOSED_ENTRIES = CLOSED_LEVELS * CLOSED_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXI_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are accepted and ignored
  input wire [PROT_W-1:0] s_axil_awprot;
  input wire [PROT_W-1:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXI_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire irq;
  output wire [TIME_W-1:0] now;
  output wire cfg_enable;
  output wire cfg_mode_100g;
  output wire [LEN_W-1:0] cfg_max_len;
  output wire [COUNT_W-1:0] cfg_pool_size;
  output wire [COUNT_W-1:0] cfg_prio_reserve;
  output wire [SHIFT_W-1:0] cfg_dyn_shift;
  output wire [NUM_PORTS*RATE_W-1:0] cfg_port_rate;
  output wire [NUM_PORTS*BURST_W-1:0] cfg_port_burst;
  output wire [NUM_PORTS*OVERHEAD_W-1:0] cfg_port_overhead;
  output wire [NUM_PORTS*QUANTUM_W-1:0] cfg_port_quantum;
  output wire cfg_tbl_adm_valid;
  output wire cfg_tbl_sch_valid;
  output wire cfg_tbl_tok_valid;
  output wire cfg_tbl_write;
  output wire [TBL_ID_W-1:0] cfg_tbl_id;
  output wire [TBL_INDEX_W-1:0] cfg_tbl_index;
  output wire [TBL_DATA_W-1:0] cfg_tbl_wdata;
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
  output wire cfg_tbl_clear;
  input wire sts_tbl_done;
  input wire [TBL_DATA_W-1:0] sts_tbl_rdata;
  input wire init_done;
  input wire fatal;
  input wire [ECC_TABLES*ECC_ST_W-1:0] ecc_status;
  output wire [ECC_TABLES-1:0] cfg_ecc_clear;
  output wire [CLOSED_ENTRIES-1:0] cfg_closed_valid;
  output wire [CLOSED_ENTRIES*ECC_ADDR_W-1:0] cfg_closed_index;
  input wire [COUNT_W-1:0] adm_used_count;
  input wire adm_evt_valid;
  input wire [EVT_W-1:0] adm_evt_data;
  input wire adm_drop_invalid;

  // ==========================================================================
  // AXI4-Lite front end
  // ==========================================================================
  wire                  wr_valid;
  wire [AXI_ADDR_W-1:0] wr_addr;
  wire [DATA_W-1:0]     wr_data;
  wire [STRB_W-1:0]     wr_strb;
  wire                  wr_done;
  wire                  wr_error;
  wire                  rd_valid;
  wire [AXI_ADDR_W-1:0] rd_addr;
  wire                  rd_done;
  wire                  rd_error;
  wire [DATA_W-1:0]     rd_data;

  etm_cfg_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_done       (rd_done),
      .rd_error      (rd_error),
      .rd_data       (rd_data)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire                     tbl_start;
  wire                     tbl_busy;
  wire                     tbl_done;
  wire [TBL_RESULT_W-1:0]  tbl_result;
  wire [TBL_DATA_W-1:0]    tbl_rdata;
  wire                     dir_write;
  wire [TBL_ID_W-1:0]      dir_id;
  wire [TBL_INDEX_W-1:0]   dir_index;
  wire [TBL_DATA_W-1:0]    dir_wdata;
  wire                     shd_commit_valid;
  wire [1:0]               shd_commit_level;
  wire [TBL_INDEX_W-1:0]   shd_commit_index;
  wire                     shd_commit_done;
  wire                     shd_commit_error;
  wire [DATA_W-1:0]        shd_status;
  wire                     shd_status_clear;
  wire [SHD_LEVEL_LSB+1:0] shd_error_node;
  wire [1:0]               shd_ecc_level;
  wire [ECC_TABLES*ECC_ST_W-1:0] ecc_status_all;
  wire [ECC_TABLES*ECC_ST_W-1:0] ecc_status_regs;
  wire [ECC_TABLES-1:0]    regs_ecc_clear;
  wire                     closed_lost_clear;
  wire [CLOSED_LOST_W-1:0] closed_lost;

  etm_cfg_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_valid         (wr_valid),
      .wr_addr          (wr_addr),
      .wr_data          (wr_data),
      .wr_strb          (wr_strb),
      .wr_done          (wr_done),
      .wr_error         (wr_error),
      .rd_valid         (rd_valid),
      .rd_addr          (rd_addr),
      .rd_done          (rd_done),
      .rd_error         (rd_error),
      .rd_data          (rd_data),
      .irq              (irq),
      .now              (now),
      .cfg_enable       (cfg_enable),
      .cfg_mode_100g    (cfg_mode_100g),
      .cfg_max_len      (cfg_max_len),
      .cfg_pool_size    (cfg_pool_size),
      .cfg_prio_reserve (cfg_prio_reserve),
      .cfg_dyn_shift    (cfg_dyn_shift),
      .cfg_port_rate    (cfg_port_rate),
      .cfg_port_burst   (cfg_port_burst),
      .cfg_port_overhead(cfg_port_overhead),
      .cfg_port_quantum (cfg_port_quantum),
      .tbl_start        (tbl_start),
      .tbl_write        (dir_write),
      .tbl_clear        (cfg_tbl_clear),
      .tbl_id           (dir_id),
      .tbl_index        (dir_index),
      .tbl_wdata        (dir_wdata),
      .tbl_busy         (tbl_busy),
      .tbl_done         (tbl_done),
      .tbl_result       (tbl_result),
      .tbl_rdata        (tbl_rdata),
      .shd_commit_valid (shd_commit_valid),
      .shd_commit_level (shd_commit_level),
      .shd_commit_index (shd_commit_index),
      .shd_commit_done  (shd_commit_done),
      .shd_commit_error (shd_commit_error),
      .shd_status       (shd_status),
      .shd_status_clear (shd_status_clear),
      .shd_error_node   (shd_error_node),
      .init_done        (init_done),
      .fatal            (fatal),
      .ecc_status       (ecc_status_regs),
      .ecc_clear        (regs_ecc_clear),
      .shd_ecc_level    (shd_ecc_level),
      .closed_valid     (cfg_closed_valid),
      .closed_index     (cfg_closed_index),
      .closed_lost      (closed_lost),
      .closed_lost_clear(closed_lost_clear),
      .adm_used_count   (adm_used_count),
      .adm_evt_valid    (adm_evt_valid),
      .adm_evt_data     (adm_evt_data),
      .adm_drop_invalid (adm_drop_invalid)
  );

  // ==========================================================================
  // Commit queue and command arbiter
  // ==========================================================================
  wire                    seq_start;
  wire                    seq_commit;
  wire                    seq_busy;
  wire                    seq_done;
  wire [TBL_RESULT_W-1:0] seq_result;
  wire [TBL_DATA_W-1:0]   seq_rdata;

  etm_cfg_shadow_commit u_commit (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_valid(shd_commit_valid),
      .commit_level(shd_commit_level),
      .commit_index(shd_commit_index),
      .commit_done (shd_commit_done),
      .commit_error(shd_commit_error),
      .status_clear(shd_status_clear),
      .status      (shd_status),
      .error_node  (shd_error_node),
      .dir_start   (tbl_start),
      .dir_write   (dir_write),
      .dir_id      (dir_id),
      .dir_index   (dir_index),
      .dir_wdata   (dir_wdata),
      .dir_busy    (tbl_busy),
      .dir_done    (tbl_done),
      .dir_result  (tbl_result),
      .seq_start   (seq_start),
      .seq_write   (cfg_tbl_write),
      .seq_commit  (seq_commit),
      .seq_id      (cfg_tbl_id),
      .seq_index   (cfg_tbl_index),
      .seq_wdata   (cfg_tbl_wdata),
      .seq_busy    (seq_busy),
      .seq_done    (seq_done),
      .seq_result  (seq_result),
      .seq_rdata   (seq_rdata)
  );

  assign tbl_rdata = seq_rdata;

  // ==========================================================================
  // Shadow tables
  // ==========================================================================
  wire                  shd_valid;
  wire                  shd_done;
  wire                  shd_uncorr;
  wire [TBL_DATA_W-1:0] shd_rdata;
  wire                  shd_ecc_clear;
  wire [ECC_ST_W-1:0]   shd_ecc_status;
  wire                  shd_init_done;

  etm_cfg_shadow u_shadow (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_valid     (shd_valid),
      .tbl_write     (cfg_tbl_write),
      .tbl_id        (cfg_tbl_id),
      .tbl_index     (cfg_tbl_index),
      .tbl_wdata     (cfg_tbl_wdata),
      .shd_tbl_done  (shd_done),
      .shd_tbl_uncorr(shd_uncorr),
      .shd_tbl_rdata (shd_rdata),
      .err_clear     (shd_ecc_clear),
      .err_status    (shd_ecc_status),
      .err_level     (shd_ecc_level),
      .init_done     (shd_init_done)
  );

  // The shadow status replaces its slot (table 15) of the register block's
  // status bus, and the register block's clear of that table clears the
  // three shadow RAMs.
  generate
    if (ECC_TBL_CFG_SHADOW < ECC_TABLES) begin : g_shd_ecc
      assign shd_ecc_clear = regs_ecc_clear[ECC_TBL_CFG_SHADOW];
      assign ecc_status_all = (ecc_status &
                               ~({{((ECC_TABLES - 1) * ECC_ST_W) {1'b0}}, {ECC_ST_W{1'b1}}} <<
                                 (ECC_TBL_CFG_SHADOW * ECC_ST_W))) |
                              ({{((ECC_TABLES - 1) * ECC_ST_W) {1'b0}}, shd_ecc_status} <<
                               (ECC_TBL_CFG_SHADOW * ECC_ST_W));
    end else begin : g_no_shd_ecc
      assign shd_ecc_clear  = 1'b0;
      assign ecc_status_all = ecc_status;
    end
  endgenerate

  // ==========================================================================
  // Closed nodes
  // ==========================================================================
  // The error capture of a token configuration table is cleared in every
  // cycle in which it holds an error, so its status shows each error one
  // cycle after it is found, with its node. The counters and captured
  // address of these tables are kept here from that stream, one cycle later
  // than in the token engine. Every uncorrectable error of them closes its
  // node, and a write or commit of the node's configuration opens it again.
  wire [CLOSED_LEVELS-1:0]            close_valid;
  wire [CLOSED_LEVELS*ECC_ADDR_W-1:0] close_index;
  wire [ECC_TABLES-1:0]               drain_clear;

  genvar t;
  generate
    for (t = 0; t < ECC_TABLES; t = t + 1) begin : g_ecc
      wire [ECC_ST_W-1:0] status = ecc_status_all[t*ECC_ST_W+:ECC_ST_W];

      if (t == ECC_TBL_TOK_QCFG || t == ECC_TBL_TOK_SCFG || t == ECC_TBL_TOK_GCFG) begin : g_drain
        localparam integer LEVEL = (t - ECC_TBL_TOK_QCFG) / 2;
        wire                   found = status[ECC_ST_VALID_BIT];
        wire                   found_uncorr = found && status[ECC_ST_KIND_BIT];
        wire [ECC_ADDR_W-1:0]  found_addr = status[ECC_ST_ADDR_LSB+:ECC_ADDR_W];
        wire [ECC_COUNT_W-1:0] corr_count;
        wire [ECC_COUNT_W-1:0] uncorr_count;
        wire                   first_valid;
        wire                   first_uncorr;
        wire [ ECC_ADDR_W-1:0] first_addr;

        etm_ecc_err #(
            .ADDR_W (ECC_ADDR_W),
            .COUNT_W(ECC_COUNT_W)
        ) u_err (
            .clk         (clk),
            .rst_n       (rst_n),
            .clear       (regs_ecc_clear[t]),
            .corr_event  (found && !found_uncorr),
            .uncorr_event(found_uncorr),
            .event_addr  (found_addr),
            .corr_count  (corr_count),
            .uncorr_count(uncorr_count),
            .first_valid (first_valid),
            .first_uncorr(first_uncorr),
            .first_addr  (first_addr)
        );

        assign drain_clear[t] = found;
        assign close_valid[LEVEL] = found_uncorr;
        assign close_index[LEVEL*ECC_ADDR_W+:ECC_ADDR_W] = found_addr;
        assign ecc_status_regs[t*ECC_ST_W+:ECC_ST_W] = {
          status[ECC_ST_UNCORR_EVT],
          status[ECC_ST_CORR_EVT],
          first_uncorr,
          first_valid,
          first_addr,
          uncorr_count,
          corr_count
        };
      end else begin : g_pass
        assign drain_clear[t] = 1'b0;
        assign ecc_status_regs[t*ECC_ST_W+:ECC_ST_W] = status;
      end
    end
  endgenerate

  assign cfg_ecc_clear = regs_ecc_clear | drain_clear;

  // A write of table 0, 1 or 2 that was carried out, a commit's included
  wire open_valid = seq_done && cfg_tbl_write && (seq_result == TBL_OK) &&
                    (cfg_tbl_id <= TBL_GROUP_CFG);

  etm_cfg_closed u_closed (
      .clk        (clk),
      .rst_n      (rst_n),
      .close_valid(close_valid),
      .close_index(close_index),
      .open_valid (open_valid),
      .open_level (cfg_tbl_id[1:0]),
      .open_index (cfg_tbl_index),
      .lost_clear (closed_lost_clear),
      .list_valid (cfg_closed_valid),
      .list_index (cfg_closed_index),
      .lost_count (closed_lost)
  );

  // ==========================================================================
  // Table sequencer
  // ==========================================================================
  etm_cfg_tbl u_tbl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (seq_start),
      .cmd_write           (cfg_tbl_write),
      .cmd_commit          (seq_commit),
      .cmd_id              (cfg_tbl_id),
      .cmd_index           (cfg_tbl_index),
      .cmd_peak_rate       (cfg_tbl_wdata[TE_PRATE_LSB+:RATE_CODE_W]),
      .cmd_commit_rate     (cfg_tbl_wdata[TE_CRATE_LSB+:RATE_CODE_W]),
      .busy                (seq_busy),
      .done                (seq_done),
      .result              (seq_result),
      .rdata               (seq_rdata),
      .init_done           (init_done && shd_init_done),
      .cfg_tbl_adm_valid   (cfg_tbl_adm_valid),
      .cfg_tbl_sch_valid   (cfg_tbl_sch_valid),
      .cfg_tbl_tok_valid   (cfg_tbl_tok_valid),
      .cfg_tbl_recip_peak  (cfg_tbl_recip_peak),
      .cfg_tbl_recip_commit(cfg_tbl_recip_commit),
      .adm_tbl_done        (adm_tbl_done),
      .adm_tbl_rdata       (adm_tbl_rdata),
      .sch_tbl_done        (sch_tbl_done),
      .sch_tbl_busy        (sch_tbl_busy),
      .sch_tbl_rdata       (sch_tbl_rdata),
      .tok_tbl_done        (tok_tbl_done),
      .tok_tbl_rdata       (tok_tbl_rdata),
      .cfg_tbl_sts_valid   (cfg_tbl_sts_valid),
      .sts_tbl_done        (sts_tbl_done),
      .sts_tbl_rdata       (sts_tbl_rdata),
      .cfg_tbl_shd_valid   (shd_valid),
      .shd_tbl_done        (shd_done),
      .shd_tbl_uncorr      (shd_uncorr),
      .shd_tbl_rdata       (shd_rdata)
  );

endmodule
