// ============================================================================
// etm_cfg_chk.sv : configuration unit table and time checks
// ============================================================================

module etm_cfg_chk (
    input wire         clk,
    input wire         rst_n,
    input wire [31:0]  now,
    input wire         init_done,
    input wire         cfg_tbl_adm_valid,
    input wire         cfg_tbl_sch_valid,
    input wire         cfg_tbl_tok_valid,
    input wire         cfg_tbl_write,
    input wire [3:0]   cfg_tbl_id,
    input wire [15:0]  cfg_tbl_index,
    input wire [127:0] cfg_tbl_wdata,
    input wire [15:0]  cfg_tbl_recip_peak,
    input wire [15:0]  cfg_tbl_recip_commit,
    input wire         adm_tbl_done,
    input wire         sch_tbl_done,
    input wire         tok_tbl_done,
    input wire         cfg_tbl_sts_valid,
    input wire         sts_tbl_done
);

  localparam [3:0] TBL_QUEUE_CFG    = 4'd0;
  localparam [3:0] TBL_SUB_CFG      = 4'd1;
  localparam [3:0] TBL_GROUP_CFG    = 4'd2;
  localparam [3:0] TBL_GROUP_BUCKET = 4'd5;
  localparam [3:0] TBL_QUEUE_STATS  = 4'd6;
  localparam [3:0] TBL_SUB_DROPS    = 4'd9;

  wire any_valid = cfg_tbl_adm_valid || cfg_tbl_sch_valid || cfg_tbl_tok_valid ||
                   cfg_tbl_sts_valid;
  wire stats_id  = (cfg_tbl_id >= TBL_QUEUE_STATS) && (cfg_tbl_id <= TBL_SUB_DROPS);
  wire guarded   = cfg_tbl_write && ((cfg_tbl_id == TBL_SUB_CFG) || (cfg_tbl_id == TBL_GROUP_CFG));

  // ==========================================================================
  // Request held until done, then withdrawn
  // ==========================================================================
  a_adm_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_adm_valid && !adm_tbl_done |=> cfg_tbl_adm_valid)
    else $error("admission table request withdrawn before done");

  a_sch_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_sch_valid && !sch_tbl_done |=> cfg_tbl_sch_valid)
    else $error("scheduler table request withdrawn before done");

  a_tok_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_tok_valid && !tok_tbl_done |=> cfg_tbl_tok_valid)
    else $error("token engine table request withdrawn before done");

  a_sts_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_sts_valid && !sts_tbl_done |=> cfg_tbl_sts_valid)
    else $error("statistics table request withdrawn before done");

  a_sts_drop : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_sts_valid && sts_tbl_done |=> !cfg_tbl_sts_valid)
    else $error("statistics table request held after done");

  a_adm_drop : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_adm_valid && adm_tbl_done |=> !cfg_tbl_adm_valid)
    else $error("admission table request held after done");

  a_sch_drop : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_sch_valid && sch_tbl_done |=> !cfg_tbl_sch_valid)
    else $error("scheduler table request held after done");

  a_tok_drop : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_tok_valid && tok_tbl_done |=> !cfg_tbl_tok_valid)
    else $error("token engine table request held after done");

  // ==========================================================================
  // Request payload
  // ==========================================================================
  a_stable : assert property (@(posedge clk) disable iff (!rst_n)
      any_valid |=> !any_valid ||
                    $stable({cfg_tbl_write, cfg_tbl_id, cfg_tbl_index, cfg_tbl_wdata}))
    else $error("table request changed while pending");

  // The token engine takes the reciprocals only with a write. A read may
  // follow a write that never reached it while that write's division runs.
  a_recip_stable : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_tok_valid && cfg_tbl_write |=> !cfg_tbl_tok_valid ||
                                             $stable({cfg_tbl_recip_peak, cfg_tbl_recip_commit}))
    else $error("reciprocal codes changed while the token engine write is pending");

  a_known_table : assert property (@(posedge clk) disable iff (!rst_n)
      any_valid |-> (cfg_tbl_id <= TBL_SUB_DROPS) && !(cfg_tbl_write && cfg_tbl_id > TBL_GROUP_CFG))
    else $error("request for an unbuilt or read-only table");

  a_sch_alone : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_sch_valid && guarded |-> !cfg_tbl_adm_valid && !cfg_tbl_tok_valid)
    else $error("guarded write sent to other units before the scheduler answered");

  a_adm_tables : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_adm_valid |-> (cfg_tbl_id == TBL_QUEUE_CFG) || (cfg_tbl_id == TBL_SUB_CFG))
    else $error("admission asked for a table it does not hold");

  a_sts_tables : assert property (@(posedge clk) disable iff (!rst_n)
      any_valid |-> (cfg_tbl_sts_valid == stats_id) &&
                    !(stats_id && (cfg_tbl_adm_valid || cfg_tbl_sch_valid || cfg_tbl_tok_valid)))
    else $error("statistics table request sent to the wrong unit");

  a_after_init : assert property (@(posedge clk) disable iff (!rst_n) any_valid |-> init_done)
    else $error("table request before initialization finished");

  // ==========================================================================
  // Time base
  // ==========================================================================
  // The first edge after reset release still samples the reset value
  a_now_counts : assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> now == $past(now) + 32'd1)
    else $error("time base skipped");

  a_now_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(now))
    else $error("time base unknown");

endmodule

bind etm_cfg etm_cfg_chk u_cfg_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .now                 (now),
    .init_done           (init_done),
    .cfg_tbl_adm_valid   (cfg_tbl_adm_valid),
    .cfg_tbl_sch_valid   (cfg_tbl_sch_valid),
    .cfg_tbl_tok_valid   (cfg_tbl_tok_valid),
    .cfg_tbl_write       (cfg_tbl_write),
    .cfg_tbl_id          (cfg_tbl_id),
    .cfg_tbl_index       (cfg_tbl_index),
    .cfg_tbl_wdata       (cfg_tbl_wdata),
    .cfg_tbl_recip_peak  (cfg_tbl_recip_peak),
    .cfg_tbl_recip_commit(cfg_tbl_recip_commit),
    .adm_tbl_done        (adm_tbl_done),
    .sch_tbl_done        (sch_tbl_done),
    .tok_tbl_done        (tok_tbl_done),
    .cfg_tbl_sts_valid   (cfg_tbl_sts_valid),
    .sts_tbl_done        (sts_tbl_done)
);

bind etm_cfg etm_axil_chk #(
    .ADDR_W(16),
    .DATA_W(32)
) u_axil_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .awvalid (s_axil_awvalid),
    .awready (s_axil_awready),
    .awaddr  (s_axil_awaddr),
    .awprot  (s_axil_awprot),
    .wvalid  (s_axil_wvalid),
    .wready  (s_axil_wready),
    .wdata   (s_axil_wdata),
    .wstrb   (s_axil_wstrb),
    .bvalid  (s_axil_bvalid),
    .bready  (s_axil_bready),
    .bresp   (s_axil_bresp),
    .arvalid (s_axil_arvalid),
    .arready (s_axil_arready),
    .araddr  (s_axil_araddr),
    .arprot  (s_axil_arprot),
    .rvalid  (s_axil_rvalid),
    .rready  (s_axil_rready),
    .rdata   (s_axil_rdata),
    .rresp   (s_axil_rresp),
    .wr_valid(wr_valid)
);
