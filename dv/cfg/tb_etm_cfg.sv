// ============================================================================
// tb_etm_cfg.sv : configuration unit testbench
// ============================================================================

module tb_etm_cfg;

  import tb_etm_cfg_pkg::*;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer WATCHDOG = 3_000_000;

  localparam [1:0] OKAY   = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset is asserted with a falling edge at time 0 so that it acts at once
  initial #0 rst_n = 1'b0;

  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  logic [31:0]     expected_now = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  // The time base is 0 in the first cycle after reset and counts every cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected_now <= 0;
    else expected_now <= expected_now + 1;
  end

  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic         awvalid = 1'b0;
  logic         awready;
  logic [15:0]  awaddr = '0;
  logic [2:0]   awprot = '0;
  logic         wvalid = 1'b0;
  logic         wready;
  logic [31:0]  wdata = '0;
  logic [3:0]   wstrb = '0;
  logic         bvalid;
  logic         bready = 1'b0;
  logic [1:0]   bresp;
  logic         arvalid = 1'b0;
  logic         arready;
  logic [15:0]  araddr = '0;
  logic [2:0]   arprot = '0;
  logic         rvalid;
  logic         rready = 1'b0;
  logic [31:0]  rdata;
  logic [1:0]   rresp;
  logic         irq;
  logic [31:0]  now;
  logic         cfg_enable;
  logic         cfg_mode_100g;
  logic [13:0]  cfg_max_len;
  logic [16:0]  cfg_pool_size;
  logic [16:0]  cfg_prio_reserve;
  logic [11:0]  cfg_dyn_shift;
  logic [63:0]  cfg_port_rate;
  logic [95:0]  cfg_port_burst;
  logic [31:0]  cfg_port_overhead;
  logic [63:0]  cfg_port_quantum;
  logic         adm_valid;
  logic         sch_valid;
  logic         tok_valid;
  logic         tbl_write;
  logic [3:0]   tbl_id;
  logic [15:0]  tbl_index;
  logic [127:0] tbl_wdata;
  logic [15:0]  recip_peak;
  logic [15:0]  recip_commit;
  logic         adm_done;
  logic [127:0] adm_rdata;
  logic         sch_done;
  logic         sch_busy;
  logic [127:0] sch_rdata;
  logic         tok_done;
  logic [127:0] tok_rdata;
  logic         sts_valid;
  logic         tbl_clear;
  logic         sts_done;
  logic [127:0] sts_rdata;
  logic         init_done = 1'b0;
  logic [16:0]  used_count = '0;
  logic         evt_valid = 1'b0;
  logic [21:0]  evt_data = '0;
  logic         drop_invalid = 1'b0;
  logic         fatal = 1'b0;
  logic [ECC_TABLES*ECC_ST_W-1:0] ecc_status = '0;
  wire  [ECC_TABLES-1:0] ecc_clear;

  etm_cfg dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (awvalid),
      .s_axil_awready      (awready),
      .s_axil_awaddr       (awaddr),
      .s_axil_awprot       (awprot),
      .s_axil_wvalid       (wvalid),
      .s_axil_wready       (wready),
      .s_axil_wdata        (wdata),
      .s_axil_wstrb        (wstrb),
      .s_axil_bvalid       (bvalid),
      .s_axil_bready       (bready),
      .s_axil_bresp        (bresp),
      .s_axil_arvalid      (arvalid),
      .s_axil_arready      (arready),
      .s_axil_araddr       (araddr),
      .s_axil_arprot       (arprot),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (rready),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .irq                 (irq),
      .now                 (now),
      .cfg_enable          (cfg_enable),
      .cfg_mode_100g       (cfg_mode_100g),
      .cfg_max_len         (cfg_max_len),
      .cfg_pool_size       (cfg_pool_size),
      .cfg_prio_reserve    (cfg_prio_reserve),
      .cfg_dyn_shift       (cfg_dyn_shift),
      .cfg_port_rate       (cfg_port_rate),
      .cfg_port_burst      (cfg_port_burst),
      .cfg_port_overhead   (cfg_port_overhead),
      .cfg_port_quantum    (cfg_port_quantum),
      .cfg_tbl_adm_valid   (adm_valid),
      .cfg_tbl_sch_valid   (sch_valid),
      .cfg_tbl_tok_valid   (tok_valid),
      .cfg_tbl_write       (tbl_write),
      .cfg_tbl_id          (tbl_id),
      .cfg_tbl_index       (tbl_index),
      .cfg_tbl_wdata       (tbl_wdata),
      .cfg_tbl_recip_peak  (recip_peak),
      .cfg_tbl_recip_commit(recip_commit),
      .adm_tbl_done        (adm_done),
      .adm_tbl_rdata       (adm_rdata),
      .sch_tbl_done        (sch_done),
      .sch_tbl_busy        (sch_busy),
      .sch_tbl_rdata       (sch_rdata),
      .tok_tbl_done        (tok_done),
      .tok_tbl_rdata       (tok_rdata),
      .cfg_tbl_sts_valid   (sts_valid),
      .cfg_tbl_clear       (tbl_clear),
      .sts_tbl_done        (sts_done),
      .sts_tbl_rdata       (sts_rdata),
      .init_done           (init_done),
      .fatal               (fatal),
      .ecc_status          (ecc_status),
      .cfg_ecc_clear       (ecc_clear),
      .cfg_closed_valid    (),
      .cfg_closed_index    (),
      .adm_used_count      (used_count),
      .adm_evt_valid       (evt_valid),
      .adm_evt_data        (evt_data),
      .adm_drop_invalid    (drop_invalid)
  );

  // ==========================================================================
  // Table unit stubs
  // ==========================================================================
  /* verilator lint_off PINCONNECTEMPTY */
  tb_etm_cfg_unit u_adm (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .valid       (adm_valid),
      .write       (tbl_write),
      .id          (tbl_id),
      .index       (tbl_index),
      .wdata       (tbl_wdata),
      .recip_peak  (recip_peak),
      .recip_commit(recip_commit),
      .done        (adm_done),
      .busy        (),
      .rdata       (adm_rdata)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  tb_etm_cfg_unit #(
      .CAN_REFUSE(1'b1)
  ) u_sch (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .valid       (sch_valid),
      .write       (tbl_write),
      .id          (tbl_id),
      .index       (tbl_index),
      .wdata       (tbl_wdata),
      .recip_peak  (recip_peak),
      .recip_commit(recip_commit),
      .done        (sch_done),
      .busy        (sch_busy),
      .rdata       (sch_rdata)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  tb_etm_cfg_unit u_tok (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .valid       (tok_valid),
      .write       (tbl_write),
      .id          (tbl_id),
      .index       (tbl_index),
      .wdata       (tbl_wdata),
      .recip_peak  (recip_peak),
      .recip_commit(recip_commit),
      .done        (tok_done),
      .busy        (),
      .rdata       (tok_rdata)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  tb_etm_cfg_unit u_sts (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .valid       (sts_valid),
      .write       (tbl_write),
      .id          (tbl_id),
      .index       (tbl_index),
      .wdata       (tbl_wdata),
      .recip_peak  (recip_peak),
      .recip_commit(recip_commit),
      .done        (sts_done),
      .busy        (),
      .rdata       (sts_rdata)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Any table request while initialization runs is counted
  int unsigned early_requests = 0;

  always @(posedge clk) begin
    if (rst_n && !init_done && (adm_valid || sch_valid || tok_valid || sts_valid))
      early_requests++;
  end

  // Time base against the count of the testbench
  always @(negedge clk) begin
    if (rst_n) check(now == expected_now, $sformatf("now %0d, expected %0d", now, expected_now));
  end

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================
  // Signals change at the falling edge. A handshake takes place at the rising
  // edge after a falling edge that saw VALID and READY high.
  int unsigned max_gap = 2;
  int unsigned max_ready_delay = 2;

  task automatic gap();
    repeat ($urandom_range(max_gap, 0)) @(negedge clk);
  endtask

  task automatic send_aw(input logic [15:0] address);
    awvalid = 1'b1;
    awaddr  = address;
    awprot  = $urandom;
    while (!awready) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = $urandom;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strobe);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strobe;
    while (!wready) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = $urandom;
    wstrb  = $urandom;
  endtask

  task automatic take_b(output logic [1:0] response);
    bit early;
    early = $urandom_range(1, 0);
    if (early) bready = 1'b1;
    while (!bvalid) @(negedge clk);
    if (!early) begin
      repeat ($urandom_range(max_ready_delay, 0)) @(negedge clk);
      bready = 1'b1;
    end
    response = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic send_ar(input logic [15:0] address);
    arvalid = 1'b1;
    araddr  = address;
    arprot  = $urandom;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = $urandom;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] response);
    bit early;
    early = $urandom_range(1, 0);
    if (early) rready = 1'b1;
    while (!rvalid) @(negedge clk);
    if (!early) begin
      repeat ($urandom_range(max_ready_delay, 0)) @(negedge clk);
      rready = 1'b1;
    end
    data     = rdata;
    response = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Address and data in either order or together
  task automatic axi_write(input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] response);
    case ($urandom_range(2, 0))
      0: begin
        gap();
        send_aw(address);
        gap();
        send_w(data, strobe);
      end
      1: begin
        gap();
        send_w(data, strobe);
        gap();
        send_aw(address);
      end
      default: begin
        gap();
        fork
          send_aw(address);
          send_w(data, strobe);
        join
      end
    endcase
    take_b(response);
  endtask

  task automatic axi_read(input logic [15:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    gap();
    send_ar(address);
    take_r(data, response);
  endtask

  // ==========================================================================
  // Register model
  // ==========================================================================
  bit [31:0] model[bit [15:0]];
  bit [5:0]  model_int_status;

  function automatic bit [31:0] byte_mask(input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = strobe[b] ? 8'hFF : 8'h00;
  endfunction

  function automatic bit is_port(input bit [15:0] word);
    return word >= 16'h0100 && word < 16'h0140;
  endfunction

  // Writable bits of a read-write register, 0 for any other address
  function automatic bit [31:0] rw_mask(input bit [15:0] word);
    if (is_port(word)) begin
      case (word[3:0])
        4'h0:    return 32'h0000FFFF;
        4'h4:    return 32'h00FFFFFF;
        4'h8:    return 32'h000000FF;
        default: return 32'h0000FFFF;
      endcase
    end
    case (word)
      16'h0008: return 32'h00000003;
      16'h0010: return 32'h00003FFF;
      16'h0014: return 32'h0001FFFF;
      16'h0018: return 32'h0001FFFF;
      16'h001C: return 32'h00000FFF;
      16'h0024: return 32'h0000003F;
      16'h0080: return 32'h0000030F;
      16'h0084: return 32'h0000FFFF;
      16'h0090, 16'h0094, 16'h0098, 16'h009C: return 32'hFFFFFFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] reset_value(input bit [15:0] word);
    if (is_port(word)) begin
      case (word[3:0])
        4'h0:    return 32'h07D0;
        4'h4:    return 16384;
        4'h8:    return 20;
        default: return 256;
      endcase
    end
    case (word)
      16'h0010: return 9216;
      16'h0014: return `ETM_NUM_DESCRIPTORS;
      16'h001C: return 32'h210;
      default:  return 0;
    endcase
  endfunction

  function automatic bit is_read_only(input bit [15:0] word);
    return word inside {16'h0000, 16'h0004, 16'h000C, 16'h0028, 16'h0034, 16'h0088, 16'h00A8};
  endfunction

  function automatic bit is_ecc(input bit [15:0] word);
    return word >= 16'h0200 && word < 16'h0280;
  endfunction

  function automatic bit is_mapped(input bit [15:0] word);
    return rw_mask(word) != 0 || is_read_only(word) || is_ecc(word) || is_closed_node(word) ||
           word inside {16'h0020, 16'h002C, 16'h0030, 16'h00A0, 16'h00A4, 16'h0300};
  endfunction

  // Shadow entries written so far, by level and index; the rest hold the reset fields
  localparam bit [127:0] SHADOW_FIELDS = 128'h000000FF_0FFF0FFF_FFFFFFFF_00000000;
  localparam bit [127:0] SHADOW_RESET  = 128'h00000001_0FFF0FFF_0000FFFF_00000000;

  bit [127:0]  shadow_model[int];
  bit [31:0]   commit_word;
  int unsigned commits_applied;
  bit          commit_repeat;
  bit          commit_error;
  bit [17:0]   commit_error_node;
  bit          shadow_uncorr;

  function automatic bit [127:0] shadow_entry(input int level, input int index);
    int key;
    key = level * 65536 + index;
    return shadow_model.exists(key) ? shadow_model[key] : SHADOW_RESET;
  endfunction

  function automatic void shadow_store(input int level, input int index, input bit [127:0] data);
    shadow_model[level*65536+index] = data & SHADOW_FIELDS;
  endfunction

  // With no commit queued
  function automatic bit [31:0] shadow_status();
    return {commits_applied[15:0], 5'd0, commit_error, commit_repeat, 9'd0};
  endfunction

  // Reference of the token configuration tables' counters and capture, and
  // of the closed-node lists, from the error stream on the status buses
  int unsigned ref_corr[3];
  int unsigned ref_uncorr[3];
  bit          ref_valid[3];
  bit          ref_kind[3];
  bit   [15:0] ref_addr[3];
  bit          ref_slot_valid[3][CLOSED_SLOTS];
  bit   [15:0] ref_slot_node[3][CLOSED_SLOTS];
  int unsigned ref_lost;

  // ECC register words from the status bus of each table. The token
  // configuration tables report each error once, one cycle after it is
  // found, and the unit keeps their counters and capture.
  function automatic int tok_cfg_level(input int table_index);
    if (table_index == ECC_TBL_TOK_QCFG) return 0;
    if (table_index == ECC_TBL_TOK_SCFG) return 1;
    if (table_index == ECC_TBL_TOK_GCFG) return 2;
    return -1;
  endfunction

  function automatic bit [31:0] ecc_word(input bit [15:0] word);
    bit [ECC_ST_W-1:0] status;
    int level;
    status = ecc_status[word[6:3]*ECC_ST_W+:ECC_ST_W];
    level  = tok_cfg_level(int'(word[6:3]));
    // Table 15 comes from the shadow RAMs inside the unit, with their level
    if (int'(word[6:3]) == ECC_TBL_CFG_SHADOW) begin
      status = dut.shd_ecc_status;
      if (word[2] == 1'b0) return {status[31:16], status[15:0]};
      return {status[48], status[49], dut.shd_ecc_level, 12'd0, status[47:32]};
    end
    if (level >= 0) begin
      if (word[2] == 1'b0) return {ref_uncorr[level][15:0], ref_corr[level][15:0]};
      return {ref_valid[level], ref_kind[level], 14'd0, ref_addr[level]};
    end
    if (word[2] == 1'b0) return {status[31:16], status[15:0]};
    return {status[48], status[49], 14'd0, status[47:32]};
  endfunction

  // Closed-node lists: a closing takes the lowest free slot of its level
  function automatic bit [31:0] closed_count_word();
    bit [31:0] value = '0;
    for (int l = 0; l < CLOSED_LEVELS; l++)
      for (int s = 0; s < CLOSED_SLOTS; s++) value[8*l+:4] += ref_slot_valid[l][s];
    value[31:24] = ref_lost;
    return value;
  endfunction

  function automatic bit is_closed_node(input bit [15:0] word);
    return word >= 16'h0340 && word < 16'h0340 + 4 * CLOSED_LEVELS * CLOSED_SLOTS;
  endfunction

  function automatic bit [31:0] closed_node_word(input bit [15:0] word);
    int entry = (word - 16'h0340) / 4;
    int l = entry / CLOSED_SLOTS;
    int s = entry % CLOSED_SLOTS;
    return ref_slot_valid[l][s] ? {1'b1, 15'd0, ref_slot_node[l][s]} : 32'd0;
  endfunction

  function automatic void model_clear();
    model.delete();
    for (int a = 0; a < 16'h0140; a += 4) begin
      if (rw_mask(a[15:0]) != 0) model[a[15:0]] = reset_value(a[15:0]);
    end
    model_int_status = '0;
    shadow_model.delete();
    commit_word     = '0;
    commits_applied = 0;
    commit_repeat   = 1'b0;
    commit_error    = 1'b0;
    commit_error_node = '0;
    shadow_uncorr   = 1'b0;
  endfunction

  function automatic bit [31:0] build_value();
    return ($clog2(`ETM_NUM_DESCRIPTORS) << 16) | (`ETM_QUEUES_PER_SUBSCRIBER << 8) |
           $clog2(`ETM_NUM_SUBSCRIBERS);
  endfunction

  // Expected response of a write to anything but TBL_CMD, with its effect on the model
  function automatic logic [1:0] model_write(input logic [15:0] address, input logic [31:0] data,
                                             input logic [3:0] strobe);
    bit [15:0] word;
    bit [31:0] merged;
    word = {address[15:2], 2'b00};
    if (rw_mask(word) != 0) begin
      merged = ((model[word] & ~byte_mask(strobe)) | (data & byte_mask(strobe))) & rw_mask(word);
      if (word == 16'h0008 && merged[1] != model[word][1] &&
          (model[word][0] || merged[0] || used_count != 0)) return SLVERR;
      if (is_port(word) && word[3:0] == 4'hC && merged < 256) return SLVERR;
      model[word] = merged;
      return OKAY;
    end
    case (word)
      16'h0020: begin
        model_int_status &= ~(data[5:0] & byte_mask(strobe)[5:0]);
        return OKAY;
      end
      16'h002C, 16'h0030: return OKAY;
      16'h0300: begin
        ref_lost = 0;
        return OKAY;
      end
      16'h00A4: begin
        commit_repeat     = 1'b0;
        commit_error      = 1'b0;
        commit_error_node = '0;
        return OKAY;
      end
      default: return (is_ecc(word) && word[2:0] == 3'd0) ? OKAY : SLVERR;
    endcase
  endfunction

  // Expected read value of a register whose value the model knows
  function automatic bit [31:0] model_read(input bit [15:0] word);
    if (rw_mask(word) != 0) return model[word];
    case (word)
      16'h0000: return ETM_ID_VALUE;
      16'h0004: return build_value();
      16'h000C: return {28'd0, model[16'h0008][0], used_count == 0, fatal, init_done};
      16'h0020: return model_int_status;
      16'h00A0: return commit_word;
      16'h00A4: return shadow_status();
      16'h00A8: return {14'd0, commit_error_node};
      16'h0300: return closed_count_word();
      default:  return is_ecc(word) ? ecc_word(word) : is_closed_node(word) ? closed_node_word(word) : 0;
    endcase
  endfunction

  task automatic write_check(input logic [15:0] address, input logic [31:0] data,
                             input logic [3:0] strobe);
    logic [1:0] response;
    logic [1:0] expected;
    expected = model_write(address, data, strobe);
    axi_write(address, data, strobe, response);
    check(response == expected, $sformatf("write 0x%04h = 0x%08h strobe %b: response %0d, expected %0d",
                                          address, data, strobe, response, expected));
  endtask

  task automatic read_check(input logic [15:0] address);
    logic [31:0] data;
    logic [1:0]  response;
    bit   [15:0] word;
    word = {address[15:2], 2'b00};
    axi_read(address, data, response);
    check(response == (is_mapped(word) ? OKAY : SLVERR),
          $sformatf("read 0x%04h: response %0d", address, response));
    check(data == model_read(word), $sformatf("read 0x%04h: 0x%08h, expected 0x%08h", address, data,
                                              model_read(word)));
  endtask

  task automatic read_value(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] response;
    axi_read(address, data, response);
    check(response == OKAY, $sformatf("read 0x%04h: response %0d", address, response));
  endtask

  // ==========================================================================
  // Global outputs against the model
  // ==========================================================================
  task automatic check_outputs();
    check(cfg_enable == model[16'h0008][0] && cfg_mode_100g == model[16'h0008][1], "cfg_enable or mode");
    check(cfg_max_len == model[16'h0010][13:0], "cfg_max_len");
    check(cfg_pool_size == model[16'h0014][16:0], "cfg_pool_size");
    check(cfg_prio_reserve == model[16'h0018][16:0], "cfg_prio_reserve");
    check(cfg_dyn_shift == model[16'h001C][11:0], "cfg_dyn_shift");
    for (int p = 0; p < 4; p++) begin
      check(cfg_port_rate[16*p+:16] == model[16'h0100+16*p][15:0], $sformatf("cfg_port_rate %0d", p));
      check(cfg_port_burst[24*p+:24] == model[16'h0104+16*p][23:0], $sformatf("cfg_port_burst %0d", p));
      check(cfg_port_overhead[8*p+:8] == model[16'h0108+16*p][7:0], $sformatf("cfg_port_overhead %0d", p));
      check(cfg_port_quantum[16*p+:16] == model[16'h010C+16*p][15:0], $sformatf("cfg_port_quantum %0d", p));
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    awvalid   = 1'b0;
    wvalid    = 1'b0;
    arvalid   = 1'b0;
    bready    = 1'b0;
    rready    = 1'b0;
    evt_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    // Let the ready outputs follow the reset before anything samples them
    #0;
    model_reset();
  endtask

  // INIT_DONE is raised again when initialization is already complete
  function automatic void model_reset();
    model_clear();
    if (init_done) model_int_status[INT_INIT_DONE] = 1'b1;
  endfunction

  // ==========================================================================
  // Test: reset values, access types and error responses
  // ==========================================================================
  task automatic test_reset_values();
    logic [31:0] data;
    logic [1:0]  response;
    bit   [15:0] address;

    for (int a = 0; a < 16'h0200; a += 4) begin
      if (a != 16'h0034) read_check(a[15:0]);
    end
    repeat (40) begin
      address = $urandom_range(16'hFFFF, 16'h0140);
      read_check(address);
    end
    check_outputs();

    // Read-only registers refuse and keep their value
    for (int i = 0; i < 5; i++) begin
      bit [15:0] read_only[5];
      read_only = '{16'h0000, 16'h0004, 16'h000C, 16'h0028, 16'h0088};
      write_check(read_only[i], $urandom, 4'hF);
      read_check(read_only[i]);
    end
    write_check(16'h0034, $urandom, 4'hF);

    // Unmapped writes refuse and change nothing
    repeat (40) begin
      case ($urandom_range(3, 0))
        0:       address = $urandom_range(16'h007C, 16'h0038);
        1:       address = $urandom_range(16'h00FC, 16'h00A8);
        2:       address = 16'h008C | $urandom_range(3, 0);
        default: address = $urandom_range(16'hFFFF, 16'h0140);
      endcase
      write_check(address, $urandom, $urandom);
    end
    for (int a = 0; a < 16'h0140; a += 4) begin
      if (a != 16'h0034 && a != 16'h0028) read_check(a[15:0]);
    end

    // TIME reads lie between the address and data handshakes
    repeat (8) begin
      longint unsigned earliest;
      earliest = expected_now;
      axi_read(16'h0034, data, response);
      check(response == OKAY && data >= earliest && data <= expected_now,
            $sformatf("TIME %0d outside %0d..%0d", data, earliest, expected_now));
    end
  endtask

  // ==========================================================================
  // Test: read-write registers with strobes, CTRL and PORT_QUANTUM rules
  // ==========================================================================
  bit [15:0] plain_registers[$];

  task automatic collect_registers();
    plain_registers.delete();
    for (int a = 16'h0010; a < 16'h0140; a += 4) begin
      if (rw_mask(a[15:0]) != 0 && a != 16'h0080) plain_registers.push_back(a[15:0]);
    end
  endtask

  function automatic logic [31:0] random_data();
    case ($urandom_range(5, 0))
      0:       return $urandom_range(300, 0);
      1:       return 32'hFFFFFFFF;
      default: return $urandom;
    endcase
  endfunction

  task automatic test_access();
    bit [15:0] word;
    collect_registers();
    repeat (400) begin
      word = plain_registers[$urandom_range(plain_registers.size() - 1, 0)];
      write_check(word | $urandom_range(3, 0), random_data(), $urandom);
      read_check(word);
    end
    check_outputs();

    // Quantum floor with full and partial strobes
    for (int p = 0; p < 4; p++) begin
      word = 16'h010C + 16 * p;
      write_check(word, 255, 4'hF);
      write_check(word, 256, 4'hF);
      write_check(word, 32'h00000000, 4'h1);
      write_check(word, 32'h0000_0000, 4'h2);
      write_check(word, 32'hFFFF_0001, 4'hC);
      read_check(word);
    end

    // Mode changes against ENABLE and drained state
    used_count = 0;
    write_check(16'h0008, 32'h0, 4'hF);
    write_check(16'h0008, 32'h2, 4'hF);
    write_check(16'h0008, 32'h3, 4'hF);
    write_check(16'h0008, 32'h1, 4'hF);
    write_check(16'h0008, 32'h0, 4'hF);
    write_check(16'h0008, 32'h2, 4'hF);
    write_check(16'h0008, 32'h0, 4'hF);
    write_check(16'h0008, 32'h1, 4'hF);
    write_check(16'h0008, 32'h0, 4'hF);
    read_check(16'h0008);
    write_check(16'h0008, 32'h2, 4'h0);
    used_count = $urandom_range(17'h1FFFF, 1);
    read_check(16'h000C);
    write_check(16'h0008, 32'h2, 4'hF);
    write_check(16'h0008, 32'h1, 4'hF);
    write_check(16'h0008, 32'h0, 4'hF);
    read_check(16'h0008);
    used_count = 0;
    read_check(16'h000C);
    write_check(16'h0008, 32'h2, 4'hF);
    write_check(16'h0008, 32'h0, 4'hF);
    repeat (60) begin
      if ($urandom_range(3, 0) == 0) used_count = $urandom_range(3, 0);
      write_check(16'h0008, $urandom, $urandom);
      read_check(16'h0008);
    end
    used_count = 0;
    check_outputs();
  endtask

  // ==========================================================================
  // Test: channel order and backpressure, reads beside writes
  // ==========================================================================
  task automatic test_axi_timing();
    bit [15:0] writer_set[$];
    bit [15:0] reader_set[$];
    for (int a = 16'h0084; a < 16'h0140; a += 4) begin
      if (rw_mask(a[15:0]) != 0) writer_set.push_back(a[15:0]);
    end
    reader_set = '{16'h0000, 16'h0004, 16'h0010, 16'h0014, 16'h0018, 16'h001C, 16'h0024, 16'h0200};
    foreach (reader_set[i]) begin
      if (rw_mask(reader_set[i]) != 0) write_check(reader_set[i], $urandom, 4'hF);
    end

    for (int phase = 0; phase < 3; phase++) begin
      int unsigned gaps[3];
      int unsigned delays[3];
      gaps            = '{0, 3, 12};
      delays          = '{0, 4, 20};
      max_gap         = gaps[phase];
      max_ready_delay = delays[phase];
      fork
        repeat (100) begin
          bit [15:0] word;
          word = writer_set[$urandom_range(writer_set.size() - 1, 0)];
          write_check(word, random_data(), $urandom);
        end
        repeat (100) read_check(reader_set[$urandom_range(reader_set.size() - 1, 0)]);
      join
      foreach (writer_set[i]) read_check(writer_set[i]);
    end
    max_gap         = 2;
    max_ready_delay = 2;
    check_outputs();
  endtask

  // Second address and data sent while the first response is held
  task automatic test_outstanding();
    logic [1:0]  response[2];
    logic [1:0]  expected[2];
    logic [31:0] data[2];
    bit   [15:0] word[2];
    repeat (40) begin
      for (int i = 0; i < 2; i++) begin
        word[i] = 16'h010C + 16 * $urandom_range(3, 0);
        data[i] = $urandom_range(600, 0);
        expected[i] = model_write(word[i], data[i], 4'hF);
      end
      for (int i = 0; i < 2; i++) begin
        fork
          send_aw(word[i]);
          send_w(data[i], 4'hF);
        join
      end
      repeat ($urandom_range(6, 0)) @(negedge clk);
      take_b(response[0]);
      take_b(response[1]);
      for (int i = 0; i < 2; i++) begin
        check(response[i] == expected[i], $sformatf("queued write %0d to 0x%04h = %0d: response %0d", i,
                                                    word[i], data[i], response[i]));
      end

      word[0] = 16'h0100 + 4 * $urandom_range(15, 0);
      word[1] = $urandom_range(1, 0) ? 16'h0000 : 16'h0200;
      send_ar(word[0]);
      send_ar(word[1]);
      repeat ($urandom_range(6, 0)) @(negedge clk);
      for (int i = 0; i < 2; i++) begin
        take_r(data[i], response[i]);
        check(data[i] == model_read(word[i]) && response[i] == (is_mapped(word[i]) ? OKAY : SLVERR),
              $sformatf("queued read %0d of 0x%04h: 0x%08h response %0d", i, word[i], data[i],
                        response[i]));
      end
    end
  endtask

  // ==========================================================================
  // Table commands
  // ==========================================================================
  function automatic int unsigned table_limit(input bit [3:0] id);
    case (id)
      TBL_QUEUE_CFG, TBL_QUEUE_BUCKET, TBL_QUEUE_STATS, TBL_QUEUE_DROPS, TBL_QUEUE_SHADOW:
        return `ETM_NUM_SUBSCRIBERS * `ETM_QUEUES_PER_SUBSCRIBER;
      TBL_SUB_CFG, TBL_SUB_BUCKET, TBL_SUB_STATS, TBL_SUB_DROPS, TBL_SUB_SHADOW:
        return `ETM_NUM_SUBSCRIBERS;
      default:                         return 512;
    endcase
  endfunction

  function automatic bit [15:0] random_rate();
    case ($urandom_range(5, 0))
      0:       return {5'd0, 11'($urandom)};
      1:       return {5'd31, 11'($urandom)};
      2:       return {5'($urandom_range(30, 24)), 11'($urandom)};
      default: return $urandom;
    endcase
  endfunction

  // Writes TBL_INDEX and TBL_DATA, issues the command and checks every unit
  task automatic run_command(input bit write, input bit [3:0] id, input bit [15:0] index,
                             input bit use_given = 1'b0, input bit [127:0] given = '0);
    bit   [127:0]   data;
    logic [1:0]     response;
    logic [1:0]     expected_response;
    logic [31:0]    value;
    bit   [2:0]     expected_result;
    bit   [127:0]   expected_rdata = '0;
    bit   [31:0]    command;
    bit             use_adm, use_sch, use_tok, use_sts, guarded, refused;
    table_request_t request;

    data = {$urandom, $urandom, $urandom, $urandom};
    data[47:32] = random_rate();
    data[63:48] = random_rate();
    if (use_given) data = given;
    write_check(16'h0084, {16'($urandom), index}, 4'hF);
    for (int w = 0; w < 4; w++) write_check(16'h0090 + 4 * w, data[32*w+:32], 4'hF);

    u_adm.requests.delete();
    u_sch.requests.delete();
    u_tok.requests.delete();
    u_sts.requests.delete();
    u_adm.max_delay = $urandom_range(6, 0);
    u_sch.max_delay = $urandom_range(6, 0);
    u_tok.max_delay = $urandom_range(6, 0);
    u_sts.max_delay = $urandom_range(6, 0);
    u_sch.refuse_percent = use_given ? 0 : 35;

    command       = $urandom;
    command[8]    = write;
    command[3:0]  = id;
    axi_write(16'h0080, command, 4'hF, response);
    model[16'h0080] = command & 32'h30F;
    check(tbl_clear == command[9], "clear option not passed on with the command");

    // Expected outcome from the table rules
    use_adm = id inside {TBL_QUEUE_CFG, TBL_SUB_CFG};
    use_sch = id inside {TBL_QUEUE_CFG, TBL_SUB_CFG, TBL_GROUP_CFG};
    use_sts = id inside {TBL_QUEUE_STATS, TBL_SUB_STATS, TBL_QUEUE_DROPS, TBL_SUB_DROPS};
    use_tok = !use_sts && !(id inside {TBL_QUEUE_SHADOW, TBL_SUB_SHADOW, TBL_GROUP_SHADOW});
    guarded = write && id inside {TBL_SUB_CFG, TBL_GROUP_CFG};
    if (id > TBL_GROUP_SHADOW || (write && id > TBL_GROUP_CFG && id < TBL_QUEUE_SHADOW))
      expected_result = TBL_BAD_TABLE;
    else if (index >= table_limit(id)) expected_result = TBL_BAD_INDEX;
    else expected_result = TBL_OK;

    refused = 1'b0;
    if (expected_result != TBL_OK) begin
      use_adm = 1'b0;
      use_sch = 1'b0;
      use_tok = 1'b0;
      use_sts = 1'b0;
    end else if (guarded) begin
      check(u_sch.requests.size() == 1, "guarded write: no scheduler request");
      if (u_sch.requests.size() == 1 && u_sch.requests[0].busy) begin
        refused         = 1'b1;
        expected_result = TBL_NODE_BUSY;
        use_adm         = 1'b0;
        use_tok         = 1'b0;
      end
    end
    expected_response = (expected_result == TBL_OK) ? OKAY : SLVERR;

    // Shadow copy: written by shadow writes and direct configuration writes
    if (expected_result == TBL_OK && id >= TBL_QUEUE_SHADOW) begin
      if (write) shadow_store(id - TBL_QUEUE_SHADOW, index, data);
      else expected_rdata = shadow_entry(id - TBL_QUEUE_SHADOW, index);
      // A word set up with two flipped bits is returned as stored, with ECC_ERROR
      if (!write && shadow_uncorr) begin
        expected_result   = TBL_ECC_ERROR;
        expected_response = SLVERR;
      end
    end else if (expected_result == TBL_OK && write && id <= TBL_GROUP_CFG) begin
      shadow_store(id, index, data);
    end

    check(response == expected_response,
          $sformatf("table %0d index %0d write %0d: response %0d, expected %0d", id, index, write,
                    response, expected_response));
    check(u_adm.requests.size() == use_adm, $sformatf("table %0d: %0d admission requests", id,
                                                     u_adm.requests.size()));
    check(u_sch.requests.size() == use_sch, $sformatf("table %0d: %0d scheduler requests", id,
                                                     u_sch.requests.size()));
    check(u_tok.requests.size() == use_tok, $sformatf("table %0d: %0d token engine requests", id,
                                                     u_tok.requests.size()));
    check(u_sts.requests.size() == use_sts, $sformatf("table %0d: %0d statistics requests", id,
                                                     u_sts.requests.size()));

    // Payload seen by every unit, reciprocals at the token engine
    if (id < TBL_QUEUE_SHADOW) expected_rdata = '0;
    for (int u = 0; u < 4; u++) begin
      table_request_t queue[$];
      case (u)
        0:       queue = u_adm.requests;
        1:       queue = u_sch.requests;
        2:       queue = u_tok.requests;
        default: queue = u_sts.requests;
      endcase
      foreach (queue[r]) begin
        request = queue[r];
        check(request.write == write && request.id == id && request.index == index &&
              request.wdata == data, $sformatf("unit %0d: request payload", u));
        expected_rdata |= request.rdata;
        if (guarded && u != 1 && u_sch.requests.size() == 1) begin
          check(request.start_cycle > u_sch.requests[0].done_cycle,
                $sformatf("unit %0d asked before the scheduler answered", u));
        end
        if (u == 2 && write) begin
          check(request.recip_peak == recip_reference(data[47:32]),
                $sformatf("peak reciprocal of 0x%04h: 0x%04h, expected 0x%04h", data[47:32],
                          request.recip_peak, recip_reference(data[47:32])));
          check(request.recip_commit == recip_reference(data[63:48]),
                $sformatf("committed reciprocal of 0x%04h: 0x%04h, expected 0x%04h", data[63:48],
                          request.recip_commit, recip_reference(data[63:48])));
        end
      end
    end

    read_value(16'h0088, value);
    check(value == {28'd0, expected_result, 1'b0}, $sformatf("TBL_STATUS 0x%08h, expected result %0d",
                                                              value, expected_result));
    if (!write && (expected_result == TBL_OK || expected_result == TBL_ECC_ERROR)) begin
      for (int w = 0; w < 4; w++) model[16'h0090+4*w] = expected_rdata[32*w+:32];
    end
    for (int w = 0; w < 4; w++) read_check(16'h0090 + 4 * w);
    read_check(16'h0080);
    read_check(16'h0084);
  endtask

  task automatic test_table();
    bit [3:0]  id;
    bit [15:0] index;
    bit        write;
    init_done = 1'b1;
    repeat (300) begin
      case ($urandom_range(9, 0))
        0:       id = $urandom_range(15, 6);
        1, 2:    id = $urandom_range(5, 3);
        3:       id = $urandom_range(12, 10);
        default: id = $urandom_range(2, 0);
      endcase
      write = $urandom_range(1, 0);
      case ($urandom_range(5, 0))
        0: begin
          if (table_limit(id) < 65536) index = table_limit(id) + $urandom_range(65535 - table_limit(id), 0);
          else index = $urandom;
        end
        1:       index = table_limit(id) - 1;
        default: index = $urandom_range(table_limit(id) - 1, 0);
      endcase
      run_command(write, id, index);
    end

    // Each table at its last index and one past it
    for (int t = 0; t < 13; t++) begin
      for (int w = 0; w < 2; w++) begin
        run_command(w, t, table_limit(t) - 1);
        if (table_limit(t) < 65536) run_command(w, t, table_limit(t));
      end
    end
  endtask

  // ==========================================================================
  // Test: a token engine read queued behind a write it never sees
  // ==========================================================================
  // A shadow write, a write past the last index and a refused guarded write
  // start the reciprocals but end without a token engine request. A read
  // taken while such a write waits for its response can reach the token
  // engine before that division ends.
  function automatic bit [15:0] divided_rate();
    return {5'($urandom_range(24, 1)), 11'($urandom_range(2047, 1))};
  endfunction

  task automatic test_recip_hold();
    bit   [3:0]   write_id;
    bit   [3:0]   read_id;
    bit   [15:0]  index;
    bit   [127:0] data;
    bit   [127:0] expected_rdata;
    bit   [31:0]  command[2];
    logic [1:0]   response[2];
    logic [1:0]   expected_response;
    logic [31:0]  value;
    int           kind;
    init_done = 1'b1;

    repeat (60) begin
      kind = $urandom_range(2, 0);
      case (kind)
        // Shadow write
        0: begin
          write_id = TBL_QUEUE_SHADOW + 4'($urandom_range(2, 0));
          index    = $urandom_range(level_limit(write_id - TBL_QUEUE_SHADOW) - 1, 0);
        end
        // Index valid for the read's table only
        1: begin
          write_id = TBL_GROUP_CFG;
          for (int t = 0; t < 3; t++) begin
            if (table_limit(t) < table_limit(write_id)) write_id = t;
          end
        end
        // Guarded write refused by the scheduler
        default: begin
          write_id = $urandom_range(1, 0) ? TBL_SUB_CFG : TBL_GROUP_CFG;
          index    = $urandom_range(table_limit(write_id) - 1, 0);
        end
      endcase

      do read_id = $urandom_range(5, 0);
      while (kind == 1 && table_limit(read_id) <= table_limit(write_id));
      if (kind == 1) index = table_limit(write_id) +
                             $urandom_range(table_limit(read_id) - table_limit(write_id) - 1, 0);
      else if (index >= table_limit(read_id)) index = $urandom_range(table_limit(read_id) - 1, 0);

      data        = {$urandom, $urandom, $urandom, $urandom};
      data[47:32] = divided_rate();
      data[63:48] = divided_rate();
      write_check(16'h0084, {16'($urandom), index}, 4'hF);
      for (int w = 0; w < 4; w++) write_check(16'h0090 + 4 * w, data[32*w+:32], 4'hF);

      clear_requests();
      set_delays(0, 2);
      u_tok.min_delay      = 4;
      u_tok.max_delay      = 8;
      u_sch.refuse_percent = (kind == 2) ? 100 : 0;
      if (kind == 2) u_sch.max_delay = 0;
      command[0] = {23'd0, 1'b1, 4'd0, write_id};
      command[1] = {23'd0, 1'b0, 4'd0, read_id};

      // The read is taken while the write waits for its response
      bready = 1'b1;
      for (int c = 0; c < 2; c++) begin
        fork
          send_aw(16'h0080);
          send_w(command[c], 4'hF);
        join
      end
      for (int c = 0; c < 2; c++) begin
        while (!bvalid) @(negedge clk);
        response[c] = bresp;
        @(negedge clk);
      end
      bready = 1'b0;
      model[16'h0080] = command[1] & 32'h30F;

      expected_response = (kind == 0) ? OKAY : SLVERR;
      check(response[0] == expected_response,
            $sformatf("write of table %0d index %0d: response %0d, expected %0d", write_id, index,
                      response[0], expected_response));
      check(response[1] == OKAY, $sformatf("read of table %0d index %0d behind a write: response %0d",
                                           read_id, index, response[1]));
      check(u_tok.requests.size() == 1 && !u_tok.requests[0].write && u_tok.requests[0].id == read_id &&
            u_tok.requests[0].index == index,
            $sformatf("read of table %0d behind a write of table %0d: %0d token engine requests",
                      read_id, write_id, u_tok.requests.size()));
      if (kind == 0) shadow_store(write_id - TBL_QUEUE_SHADOW, index, data);

      expected_rdata = '0;
      foreach (u_adm.requests[r]) if (!u_adm.requests[r].write) expected_rdata |= u_adm.requests[r].rdata;
      foreach (u_sch.requests[r]) if (!u_sch.requests[r].write) expected_rdata |= u_sch.requests[r].rdata;
      foreach (u_tok.requests[r]) expected_rdata |= u_tok.requests[r].rdata;
      for (int w = 0; w < 4; w++) model[16'h0090+4*w] = expected_rdata[32*w+:32];

      read_value(16'h0088, value);
      check(value == {28'd0, TBL_OK, 1'b0}, $sformatf("TBL_STATUS 0x%08h after the read", value));
      for (int w = 0; w < 4; w++) read_check(16'h0090 + 4 * w);
      read_check(16'h0080);

      // A write that reaches the token engine carries its own reciprocals
      data[47:32] = divided_rate();
      data[63:48] = divided_rate();
      clear_requests();
      run_command(1'b1, 4'($urandom_range(2, 0)), index % table_limit(TBL_GROUP_CFG), 1'b1, data);
    end
  endtask

  // ==========================================================================
  // Test: commands wait for initialization, registers still answer
  // ==========================================================================
  task automatic test_init_wait();
    logic [1:0]  response;
    logic [31:0] value;
    bit          finished;

    check(!init_done, "initialization already done");
    read_check(16'h000C);
    read_check(16'h0020);
    write_check(16'h0084, 5, 4'hF);

    // A refused command waits as well
    for (int c = 0; c < 3; c++) begin
      bit [31:0] command;
      command  = (c == 0) ? 32'h0000 : (c == 1) ? 32'h0102 : 32'h010F;
      finished = 1'b0;
      fork
        begin
          axi_write(16'h0080, command, 4'hF, response);
          finished = 1'b1;
        end
        begin
          repeat (12) @(negedge clk);
          repeat (40) begin
            read_value(16'h0088, value);
            check(value[0] == 1'b1 || finished, "TBL_STATUS not busy while waiting");
            read_check(16'h0010);
            read_check(16'h0000);
          end
          check(!finished, "table command finished during initialization");
          check(early_requests == 0, "table request during initialization");
          @(negedge clk);
          init_done = 1'b1;
          wait (finished);
        end
      join
      model[16'h0080] = command & 32'h30F;
      check(response == ((c == 2) ? SLVERR : OKAY), $sformatf("table command 0x%03h: response %0d",
                                                               command, response));
      if (c != 2) begin
        model_int_status[INT_INIT_DONE] = 1'b1;
        read_check(16'h0020);
        read_check(16'h000C);
        init_done = 1'b0;
        apply_reset(3);
        write_check(16'h0084, 5, 4'hF);
      end
    end
  endtask

  // ==========================================================================
  // Test: drop event FIFO, lost count, invalid-queue count
  // ==========================================================================
  bit [21:0] event_queue[$];
  int unsigned pushed_events = 0;
  int unsigned popped_events = 0;

  task automatic push_event(input bit [21:0] data);
    evt_valid = 1'b1;
    evt_data  = data;
    @(negedge clk);
    evt_valid = 1'b0;
    evt_data  = $urandom;
  endtask

  task automatic pop_check();
    logic [31:0] value;
    bit   [31:0] expected;
    expected = event_queue.size() ? {1'b1, 9'd0, event_queue.pop_front()} : 0;
    read_value(16'h0028, value);
    check(value == expected, $sformatf("EVENT 0x%08h, expected 0x%08h", value, expected));
  endtask

  task automatic test_events();
    logic [31:0] value;
    int unsigned lost;

    init_done = 1'b1;
    model_int_status[INT_INIT_DONE] = 1'b1;
    pop_check();

    // Fill with gaps, then drain
    repeat (12) begin
      bit [21:0] data;
      data = $urandom;
      event_queue.push_back(data);
      push_event(data);
      repeat ($urandom_range(3, 0)) @(negedge clk);
    end
    model_int_status[INT_EVENT] = 1'b1;
    read_check(16'h0020);

    // Reads of other registers leave the FIFO alone
    for (int a = 0; a < 16'h0200; a += 4) begin
      logic [31:0] value;
      logic [1:0]  response;
      if (a != 16'h0028) axi_read(a[15:0], value, response);
    end
    while (event_queue.size()) pop_check();
    pop_check();
    read_check(16'h002C);

    // Overflow: the first 16 stay, the rest are lost and counted
    repeat (21) begin
      bit [21:0] data;
      data = $urandom;
      if (event_queue.size() < 16) event_queue.push_back(data);
      push_event(data);
    end
    model_int_status[INT_EVENT_LOST] = 1'b1;
    read_check(16'h0020);
    read_value(16'h002C, value);
    check(value == 5, $sformatf("EVENT_LOST %0d, expected 5", value));
    write_check(16'h0020, 32'h3, 4'hF);
    read_check(16'h0020);
    write_check(16'h002C, $urandom, $urandom);
    read_value(16'h002C, value);
    check(value == 0, "EVENT_LOST not cleared");
    while (event_queue.size()) pop_check();

    // Pops beside pushes, never full
    fork
      repeat (60) begin
        bit [21:0] data;
        while (pushed_events - popped_events >= 15) @(negedge clk);
        data = $urandom;
        event_queue.push_back(data);
        pushed_events++;
        push_event(data);
        repeat ($urandom_range(4, 0)) @(negedge clk);
      end
      repeat (60) begin
        while (pushed_events == popped_events) @(negedge clk);
        pop_check();
        popped_events++;
      end
    join
    pop_check();
    read_value(16'h002C, value);
    check(value == 0, "event lost while the FIFO had room");

    // Saturation of the lost count
    repeat (16) begin
      bit [21:0] data;
      data = $urandom;
      event_queue.push_back(data);
      push_event(data);
    end
    evt_valid = 1'b1;
    repeat (65540) @(negedge clk);
    evt_valid = 1'b0;
    read_value(16'h002C, value);
    check(value == 16'hFFFF, $sformatf("EVENT_LOST %0d, expected saturation", value));

    // A clear beside a lost event keeps the new one
    evt_valid = 1'b1;
    write_check(16'h002C, 0, 4'hF);
    evt_valid = 1'b0;
    read_value(16'h002C, value);
    check(value >= 1 && value < 40, $sformatf("EVENT_LOST %0d after a clear under loss", value));
    repeat (16) pop_check();

    // Invalid-queue drops
    lost = 0;
    repeat (50) begin
      drop_invalid = $urandom_range(1, 0);
      lost += drop_invalid;
      @(negedge clk);
    end
    drop_invalid = 1'b0;
    read_value(16'h0030, value);
    check(value == lost, $sformatf("DROP_INVALID %0d, expected %0d", value, lost));
    write_check(16'h0030, $urandom, 4'hF);
    read_value(16'h0030, value);
    check(value == 0, "DROP_INVALID not cleared");
  endtask

  // ==========================================================================
  // Test: interrupt
  // ==========================================================================
  task automatic expect_irq(input bit level, input int limit);
    int waited;
    waited = 0;
    while (irq != level && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(irq == level, $sformatf("irq not %0d within %0d cycles", level, limit));
  endtask

  task automatic test_irq();
    init_done = 1'b0;
    write_check(16'h0024, 32'h3F, 4'hF);
    check(irq == 1'b0, "irq without cause");

    @(negedge clk);
    init_done = 1'b1;
    @(negedge clk);
    check(irq == 1'b0, "irq too early");
    expect_irq(1'b1, 2);
    model_int_status[INT_INIT_DONE] = 1'b1;
    read_check(16'h0020);

    // Masked cause keeps irq low
    write_check(16'h0024, 32'h1F, 4'hF);
    expect_irq(1'b0, 3);
    write_check(16'h0020, 32'h20, 4'h0);
    read_check(16'h0020);
    write_check(16'h0020, 32'h20, 4'h1);
    read_check(16'h0020);

    push_event($urandom);
    model_int_status[INT_EVENT] = 1'b1;
    expect_irq(1'b1, 3);
    write_check(16'h0024, 32'h0, 4'hF);
    expect_irq(1'b0, 3);
    write_check(16'h0024, 32'h1, 4'hF);
    expect_irq(1'b1, 3);
    write_check(16'h0020, 32'h1, 4'hF);
    expect_irq(1'b0, 3);
    read_check(16'h0020);

    // A cause in the cycle of its clear stays set
    fork
      write_check(16'h0020, 32'h1, 4'hF);
      begin
        while (!dut.wr_valid) @(negedge clk);
        evt_valid = 1'b1;
        @(negedge clk);
        evt_valid = 1'b0;
      end
    join
    model_int_status[INT_EVENT] = 1'b1;
    read_check(16'h0020);
    expect_irq(1'b1, 3);
    write_check(16'h0020, 32'h1, 4'hF);
    read_check(16'h0020);
    repeat (30) begin
      logic [31:0] value;
      read_value(16'h0028, value);
      push_event($urandom);
      model_int_status[INT_EVENT] = 1'b1;
      expect_irq(1'b1, 3);
      write_check(16'h0020, 32'h1, 4'hF);
      read_check(16'h0020);
      expect_irq(1'b0, 3);
    end
  endtask

  // ==========================================================================
  // Test: ECC counters, clears and the fatal status
  // ==========================================================================
  int unsigned ecc_clears[ECC_TABLES];

  function automatic void ref_reset();
    for (int l = 0; l < 3; l++) begin
      ref_corr[l] = 0;
      ref_uncorr[l] = 0;
      ref_valid[l] = 1'b0;
      ref_kind[l] = 1'b0;
      ref_addr[l] = '0;
      for (int s = 0; s < CLOSED_SLOTS; s++) ref_slot_valid[l][s] = 1'b0;
    end
    ref_lost = 0;
  endfunction

  function automatic void ref_close(input int l, input bit [15:0] node);
    for (int s = 0; s < CLOSED_SLOTS; s++) if (ref_slot_valid[l][s] && ref_slot_node[l][s] == node) return;
    for (int s = 0; s < CLOSED_SLOTS; s++) begin
      if (!ref_slot_valid[l][s]) begin
        ref_slot_valid[l][s] = 1'b1;
        ref_slot_node[l][s]  = node;
        return;
      end
    end
    if (ref_lost < 255) ref_lost++;
  endfunction

  function automatic void ref_open(input int l, input bit [15:0] node);
    for (int s = 0; s < CLOSED_SLOTS; s++)
      if (ref_slot_valid[l][s] && ref_slot_node[l][s] == node) ref_slot_valid[l][s] = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_reset();
    end else begin
      for (int l = 0; l < 3; l++) begin
        bit [ECC_ST_W-1:0] status;
        bit found, uncorr, clear, keep;
        status = ecc_status[(ECC_TBL_TOK_QCFG + 2 * l)*ECC_ST_W+:ECC_ST_W];
        found  = status[ECC_ST_VALID_BIT];
        uncorr = found && status[ECC_ST_KIND_BIT];
        clear  = dut.regs_ecc_clear[ECC_TBL_TOK_QCFG + 2 * l];
        if (clear) begin
          ref_corr[l]   = found && !uncorr;
          ref_uncorr[l] = uncorr;
        end else begin
          if (found && !uncorr && ref_corr[l] < 16'hFFFF) ref_corr[l]++;
          if (uncorr && ref_uncorr[l] < 16'hFFFF) ref_uncorr[l]++;
        end
        keep = ref_valid[l] && !clear && (ref_kind[l] || !uncorr);
        if (found && !keep) begin
          ref_valid[l] = 1'b1;
          ref_kind[l]  = uncorr;
          ref_addr[l]  = status[ECC_ST_ADDR_LSB+:16];
        end else if (clear) begin
          ref_valid[l] = 1'b0;
          ref_kind[l]  = 1'b0;
          ref_addr[l]  = '0;
        end
        if (uncorr) ref_close(l, status[ECC_ST_ADDR_LSB+:16]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < ECC_TABLES; t++) ecc_clears[t] += ecc_clear[t];
    end
  end

  task automatic pulse_ecc_event(input int table_index, input int bit_index);
    @(negedge clk);
    ecc_status[table_index*ECC_ST_W+bit_index] = 1'b1;
    @(negedge clk);
    ecc_status[table_index*ECC_ST_W+bit_index] = 1'b0;
  endtask

  task automatic test_ecc();
    // Counters and captured addresses of every table
    repeat (6) begin
      for (int t = 0; t < ECC_TABLES; t++) begin
        ecc_status[t*ECC_ST_W+:50] = {$urandom, $urandom};
      end
      for (int a = 16'h0200; a < 16'h0240; a += 4) read_check(a[15:0]);
    end

    // A write of any value to a count word clears that table alone. The
    // status buses go quiet first, because the unit clears the capture of
    // a token configuration table in every cycle that shows an error.
    ecc_status = '0;
    for (int t = 0; t < ECC_TABLES; t++) ecc_clears[t] = 0;
    for (int t = 0; t < ECC_TABLES; t++) begin
      write_check(16'h0200 + 8 * t, $urandom, $urandom);
      write_check(16'h0204 + 8 * t, $urandom, 4'hF);
      repeat (2) @(negedge clk);
      for (int u = 0; u < ECC_TABLES; u++) begin
        check(ecc_clears[u] == (u <= t), $sformatf("table %0d cleared %0d times after the clear of table %0d",
                                                   u, ecc_clears[u], t));
      end
    end

    // Event bits raise their interrupt causes
    write_check(16'h0024, 32'h1C, 4'hF);
    for (int t = 0; t < ECC_TABLES; t++) begin
      // The shadow table's status comes from inside the unit (test shadow_ecc)
      if (t == ECC_TBL_CFG_SHADOW) continue;
      pulse_ecc_event(t, ECC_ST_CORR_EVT);
      model_int_status[INT_ECC_CORR] = 1'b1;
      expect_irq(1'b1, 3);
      read_check(16'h0020);
      write_check(16'h0020, 32'h08, 4'hF);
      expect_irq(1'b0, 3);
      pulse_ecc_event(t, ECC_ST_UNCORR_EVT);
      model_int_status[INT_ECC_UNCORR] = 1'b1;
      expect_irq(1'b1, 3);
      read_check(16'h0020);
      write_check(16'h0020, 32'h10, 4'hF);
      expect_irq(1'b0, 3);
    end

    // Fatal status holds and raises its cause once
    read_check(16'h000C);
    @(negedge clk);
    fatal = 1'b1;
    model_int_status[INT_FATAL] = 1'b1;
    expect_irq(1'b1, 3);
    read_check(16'h000C);
    read_check(16'h0020);
    write_check(16'h0020, 32'h04, 4'hF);
    expect_irq(1'b0, 3);
    read_check(16'h0020);
    read_check(16'h000C);
    apply_reset(2);
    fatal = 1'b0;
    ecc_status = '0;
    read_check(16'h000C);
  endtask

  // ==========================================================================
  // Test: closed-node lists
  // ==========================================================================
  // One error of a token configuration table on its status bus for one
  // cycle, as the capture shows it
  task automatic tok_cfg_error(input int level, input bit [15:0] node, input bit uncorr);
    int t = ECC_TBL_TOK_QCFG + 2 * level;
    @(negedge clk);
    ecc_status[t*ECC_ST_W+ECC_ST_VALID_BIT] = 1'b1;
    ecc_status[t*ECC_ST_W+ECC_ST_KIND_BIT] = uncorr;
    ecc_status[t*ECC_ST_W+ECC_ST_ADDR_LSB+:16] = node;
    @(negedge clk);
    ecc_status[t*ECC_ST_W+ECC_ST_VALID_BIT] = 1'b0;
    ecc_status[t*ECC_ST_W+ECC_ST_KIND_BIT] = 1'b0;
  endtask

  task automatic read_closed();
    read_check(16'h0300);
    for (int e = 0; e < CLOSED_LEVELS * CLOSED_SLOTS; e++) read_check(16'h0340 + 4 * e);
    for (int t = ECC_TBL_TOK_QCFG; t <= ECC_TBL_TOK_GCFG; t += 2) begin
      read_check(16'h0200 + 8 * t);
      read_check(16'h0204 + 8 * t);
    end
  endtask

  task automatic test_closed();
    int drains = 0;
    read_closed();

    // Two queues, a subscriber and a group, a repeat and a corrected error
    tok_cfg_error(0, 100, 1'b1);
    tok_cfg_error(0, 7, 1'b1);
    tok_cfg_error(1, 3, 1'b1);
    tok_cfg_error(2, 9, 1'b1);
    tok_cfg_error(0, 7, 1'b1);
    tok_cfg_error(0, 55, 1'b0);
    repeat (2) @(negedge clk);
    read_closed();

    // Errors of all three tables in one cycle, and the capture cleared on each
    for (int t = 0; t < ECC_TABLES; t++) ecc_clears[t] = 0;
    @(negedge clk);
    for (int l = 0; l < 3; l++) begin
      ecc_status[(ECC_TBL_TOK_QCFG+2*l)*ECC_ST_W+ECC_ST_VALID_BIT] = 1'b1;
      ecc_status[(ECC_TBL_TOK_QCFG+2*l)*ECC_ST_W+ECC_ST_KIND_BIT] = 1'b1;
      ecc_status[(ECC_TBL_TOK_QCFG+2*l)*ECC_ST_W+ECC_ST_ADDR_LSB+:16] = 16'(200 + l);
    end
    @(negedge clk);
    ecc_status = '0;
    repeat (2) @(negedge clk);
    for (int l = 0; l < 3; l++) drains += ecc_clears[ECC_TBL_TOK_QCFG + 2 * l];
    check(drains == 3, $sformatf("%0d capture clears for three errors", drains));
    read_closed();

    // A full queue list counts the closings it cannot hold
    for (int i = 0; i < CLOSED_SLOTS; i++) tok_cfg_error(0, 16'(1000 + i), 1'b1);
    repeat (2) @(negedge clk);
    read_closed();
    write_check(16'h0300, $urandom, 4'hF);
    read_closed();

    // Writes of the node's configuration open it
    init_done = 1'b1;
    run_command(1'b1, 4'd0, 16'd7, 1'b1, {$urandom, $urandom, $urandom, $urandom});
    ref_open(0, 7);
    run_command(1'b1, 4'd2, 16'd9, 1'b1, {$urandom, $urandom, $urandom, 32'd0});
    ref_open(2, 9);
    read_closed();
    tok_cfg_error(0, 16'd7, 1'b1);
    repeat (2) @(negedge clk);
    read_closed();
    for (int e = 0; e < CLOSED_LEVELS * CLOSED_SLOTS; e++) begin
      check(dut.cfg_closed_valid[e] == ref_slot_valid[e/CLOSED_SLOTS][e%CLOSED_SLOTS],
            $sformatf("closed list output %0d valid", e));
      if (ref_slot_valid[e/CLOSED_SLOTS][e%CLOSED_SLOTS])
        check(dut.cfg_closed_index[16*e+:16] == ref_slot_node[e/CLOSED_SLOTS][e%CLOSED_SLOTS],
              $sformatf("closed list output %0d node", e));
    end

    // ECC clear of a token configuration table keeps its list
    write_check(16'h0200 + 8 * ECC_TBL_TOK_QCFG, 0, 4'hF);
    repeat (2) @(negedge clk);
    read_closed();
  endtask

  // ==========================================================================
  // Test: reset in mid-access and access in the first cycle after reset
  // ==========================================================================
  task automatic first_cycle_access();
    logic [1:0]  response;
    logic [31:0] value;
    bit   [31:0] data;
    data = $urandom_range(16'hFFFF, 0);

    @(negedge clk);
    rst_n     = 1'b0;
    bready    = 1'b0;
    rready    = 1'b0;
    awvalid   = 1'b1;
    awaddr    = 16'h0010;
    wvalid    = 1'b1;
    wdata     = data;
    wstrb     = 4'hF;
    arvalid   = 1'b1;
    araddr    = 16'h0034;
    @(negedge clk);
    check(!awready && !wready && !arready, "ready while in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #0;
    model_reset();
    check(awready && wready && arready, "not ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    take_r(value, response);
    check(response == OKAY && value <= 4, $sformatf("TIME %0d read in the first cycles", value));
    take_b(response);
    model[16'h0010] = data & 32'h3FFF;
    check(response == OKAY, "first-cycle write refused");
    read_check(16'h0010);
  endtask

  task automatic test_reset();
    logic [1:0] response;

    // Write held in B, read held in R
    write_check(16'h0014, 1234, 4'hF);
    fork
      begin
        send_aw(16'h0018);
        send_w(32'h777, 4'hF);
      end
      send_ar(16'h0000);
    join
    repeat (5) @(negedge clk);
    check(bvalid && rvalid, "responses not pending");
    apply_reset(2);
    check(!bvalid && !rvalid, "response survived reset");
    repeat (10) begin
      @(negedge clk);
      check(!bvalid && !rvalid, "stale response after reset");
    end
    for (int a = 0; a < 16'h0140; a += 4) begin
      if (a != 16'h0034 && a != 16'h0028) read_check(a[15:0]);
    end
    check_outputs();

    // Reset with a table command waiting on a slow unit
    init_done = 1'b1;
    u_tok.min_delay = 40;
    u_adm.min_delay = 40;
    u_sch.min_delay = 40;
    u_tok.max_delay = 60;
    u_adm.max_delay = 60;
    u_sch.max_delay = 60;
    u_sch.refuse_percent = 0;

    // Commands also wait for the sweep of the shadow tables after reset
    wait (dut.shd_init_done);
    @(negedge clk);
    fork
      begin
        send_aw(16'h0080);
        send_w(32'h0, 4'hF);
      end
    join
    repeat (8) @(negedge clk);
    check(adm_valid || sch_valid || tok_valid, "table command not started");
    apply_reset(1);
    check(!adm_valid && !sch_valid && !tok_valid, "table request survived reset");
    repeat (80) begin
      @(negedge clk);
      check(!bvalid && !adm_valid && !sch_valid && !tok_valid, "table command resumed after reset");
    end
    u_tok.min_delay = 0;
    u_adm.min_delay = 0;
    u_sch.min_delay = 0;
    u_tok.max_delay = 3;
    u_adm.max_delay = 3;
    u_sch.max_delay = 3;
    read_check(16'h0088);
    run_command(1'b0, TBL_QUEUE_CFG, 1);

    // Reset in the middle of a write, then access at once
    fork
      send_aw(16'h0010);
    join
    apply_reset(1);
    read_check(16'h0010);
    repeat (5) first_cycle_access();
  endtask

  // ==========================================================================
  // Test: shadow tables and commits
  // ==========================================================================
  function automatic int unsigned level_limit(input int level);
    return table_limit(TBL_QUEUE_CFG + level[3:0]);
  endfunction

  function automatic bit [127:0] random_fields();
    bit [127:0] data;
    data        = {$urandom, $urandom, $urandom, $urandom};
    data[47:32] = random_rate();
    data[63:48] = random_rate();
    return data;
  endfunction

  function automatic void clear_requests();
    u_adm.requests.delete();
    u_sch.requests.delete();
    u_tok.requests.delete();
    u_sts.requests.delete();
  endfunction

  function automatic void set_delays(input int unsigned low, input int unsigned high);
    u_adm.min_delay = low;
    u_sch.min_delay = low;
    u_tok.min_delay = low;
    u_sts.min_delay = low;
    u_adm.max_delay = high;
    u_sch.max_delay = high;
    u_tok.max_delay = high;
    u_sts.max_delay = high;
    u_sch.refuse_percent = 0;
  endfunction

  // Expected response of a commit write, with its effect on the model
  function automatic logic [1:0] model_commit(input bit [31:0] data, input bit [3:0] strobe);
    commit_word = ((commit_word & ~byte_mask(strobe)) | (data & byte_mask(strobe))) & 32'h0003FFFF;
    if (commit_word[17:16] == 2'd3 || commit_word[15:0] >= level_limit(commit_word[17:16]))
      return SLVERR;
    return OKAY;
  endfunction

  task automatic commit_node(input int level, input int index, output int unsigned latency,
                             input bit [3:0] strobe = 4'hF);
    logic [1:0]      response;
    logic [1:0]      expected;
    longint unsigned start;
    bit   [31:0]     data;
    data     = {$urandom_range(16383, 0), 2'(level), 16'(index)};
    expected = model_commit(data, strobe);
    start    = cycle;
    axi_write(16'h00A0, data, strobe, response);
    latency = int'(cycle - start);
    check(response == expected, $sformatf("commit of level %0d node %0d: response %0d, expected %0d",
                                          level, index, response, expected));
  endtask

  // Commit acceptance timing: counted three cycles after the later of the
  // address and data handshakes, BVALID two cycles after that
  longint unsigned commit_aw_cycle = 0;
  longint unsigned commit_w_cycle = 0;
  longint unsigned commit_counted = 0;
  bit              commit_timed = 1'b0;
  bit              commit_room = 1'b0;
  logic [3:0]      queued_seen = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) begin
        commit_timed    = (awaddr[15:2] == 14'h0028);
        commit_aw_cycle = cycle;
        commit_room     = (dut.u_commit.count_q < 4'd8);
      end
      if (wvalid && wready) commit_w_cycle = cycle;
      if (dut.u_commit.count_q == queued_seen + 4'd1 && commit_timed && commit_room) begin
        commit_counted = cycle;
        check(cycle - ((commit_aw_cycle > commit_w_cycle) ? commit_aw_cycle : commit_w_cycle) == 3,
              $sformatf("commit counted %0d cycles after its handshake",
                        cycle - ((commit_aw_cycle > commit_w_cycle) ? commit_aw_cycle :
                                 commit_w_cycle)));
      end
      if (bvalid && commit_timed && commit_room && commit_counted != 0) begin
        check(cycle - commit_counted == 2, $sformatf("commit BVALID %0d cycles after it was counted",
                                                     cycle - commit_counted));
        commit_counted = 0;
        commit_timed   = 1'b0;
      end
      queued_seen = dut.u_commit.count_q;
    end
  end

  // Polls SHD_STATUS until the queue is empty
  task automatic wait_commits();
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      read_value(16'h00A4, value);
      polls++;
    end while (value[3:0] != 0 && polls < 2000);
    check(value[3:0] == 0, "commit queue never drained");
  endtask

  // Read then write of the active entry, write data from the shadow. The
  // read goes only to the units whose fields are kept.
  function automatic int commit_requests(input int level, input int unit_index);
    case (unit_index)
      0:       return (level == 2) ? 0 : 2;
      1:       return (level == 0) ? 1 : 2;
      default: return 1;
    endcase
  endfunction

  task automatic check_commit(input int level, input int index);
    bit [127:0]     active;
    bit [127:0]     expected;
    table_request_t queue[$];
    active   = '0;
    for (int u = 0; u < 3; u++) begin
      case (u)
        0:       queue = u_adm.requests;
        1:       queue = u_sch.requests;
        default: queue = u_tok.requests;
      endcase
      check(queue.size() == commit_requests(level, u),
            $sformatf("commit of level %0d: unit %0d saw %0d requests", level, u, queue.size()));
      if (queue.size() == 2) begin
        check(!queue[0].write && queue[0].id == level && queue[0].index == index,
              $sformatf("commit of level %0d node %0d: unit %0d first request is not the read", level,
                        index, u));
        active |= queue[0].rdata;
      end
    end
    check(u_sts.requests.size() == 0, "commit reached the statistics unit");
    expected = (active & ~SHADOW_FIELDS) | shadow_entry(level, index);
    for (int u = 0; u < 3; u++) begin
      table_request_t last;
      case (u)
        0:       queue = u_adm.requests;
        1:       queue = u_sch.requests;
        default: queue = u_tok.requests;
      endcase
      if (queue.size() > 0 && queue.size() == commit_requests(level, u)) begin
        last = queue[queue.size()-1];
        check(last.write && last.id == level && last.index == index && last.wdata == expected,
              $sformatf("commit of level %0d node %0d: unit %0d write 0x%032h, expected 0x%032h",
                        level, index, u, last.wdata, expected));
        if (level != 0 && u != 1 && u_sch.requests.size() == 2)
          check(last.start_cycle > u_sch.requests[1].done_cycle,
                $sformatf("commit of level %0d: unit %0d written before the scheduler answered",
                          level, u));
        if (u == 2) begin
          check(last.recip_peak == recip_reference(expected[47:32]) &&
                last.recip_commit == recip_reference(expected[63:48]),
                "commit: reciprocals at the token engine");
        end
      end
    end
  endtask

  // Shadow writes reach no unit, both copies read back, one commit at a time
  task automatic test_shadow();
    int          level;
    int          index;
    int unsigned latency;
    bit [127:0]  data;
    init_done = 1'b1;

    // Untouched entries hold the reset configuration
    for (int l = 0; l < 3; l++) begin
      run_command(1'b0, TBL_QUEUE_SHADOW + l, 0);
      run_command(1'b0, TBL_QUEUE_SHADOW + l, level_limit(l) - 1);
    end

    repeat (60) begin
      level = $urandom_range(2, 0);
      index = ($urandom_range(3, 0) == 0) ? level_limit(level) - 1 :
              $urandom_range(level_limit(level) - 1, 0);
      set_delays(0, 6);
      data = random_fields();
      run_command(1'b1, TBL_QUEUE_SHADOW + level, index, 1'b1, data);
      run_command(1'b0, TBL_QUEUE_SHADOW + level, index);
      run_command(1'b0, level, index);
      if ($urandom_range(3, 0) == 0) begin
        run_command(1'b1, level, index, 1'b1, random_fields());
        run_command(1'b0, TBL_QUEUE_SHADOW + level, index);
      end
      if ($urandom_range(1, 0) == 0) begin
        run_command(1'b1, TBL_QUEUE_SHADOW + level, index, 1'b1, random_fields());
      end

      clear_requests();
      set_delays($urandom_range(3, 0), 8);
      commit_node(level, index, latency);
      check(latency < 16, $sformatf("commit answered after %0d cycles", latency));
      commits_applied++;
      wait_commits();
      read_check(16'h00A4);
      read_check(16'h00A0);
      read_check(16'h0088);
      check_commit(level, index);

      // The commit leaves the shadow as it was
      run_command(1'b0, TBL_QUEUE_SHADOW + level, index);
    end

    // Byte strobes: the level byte alone, then the index bytes alone
    for (int c = 0; c < 8; c++) begin
      bit [3:0] strobe;
      strobe = (c % 2 == 0) ? 4'b0100 : 4'b0011;
      clear_requests();
      commit_node($urandom_range(3, 0), $urandom_range(65535, 0), latency, strobe);
      if (commit_word[17:16] != 2'd3 && commit_word[15:0] < level_limit(commit_word[17:16]))
        commits_applied++;
      wait_commits();
      read_check(16'h00A0);
      read_check(16'h00A4);
    end
  endtask

  // Queue full, repeated nodes, refused commits and a command behind commits
  task automatic test_commit_wait();
    int unsigned     latency;
    int unsigned     applied_before;
    int              levels[$];
    int              indexes[$];
    bit              repeated;
    bit              sure;
    logic [31:0]     value;
    logic [1:0]      response;
    longint unsigned last_done;
    table_request_t  queue[$];
    init_done = 1'b1;

    repeat (6) begin
      write_check(16'h00A4, 32'h0, 4'hF);
      clear_requests();
      set_delays(20, 30);
      applied_before   = commits_applied;
      repeated = 1'b0;
      levels.delete();
      indexes.delete();

      // Twelve commits back to back, some to one node twice. A repeat is
      // certain to meet its predecessor when two commits were queued before it.
      for (int c = 0; c < 12; c++) begin
        int level;
        int index;
        level = $urandom_range(2, 0);
        index = $urandom_range(level_limit(level) - 1, 0);
        sure  = 1'b0;
        if (c > 0 && $urandom_range(2, 0) == 0) begin
          level = levels[c-1];
          index = indexes[c-1];
          read_value(16'h00A4, value);
          sure     = (value[3:0] >= 4'd2);
          repeated = 1'b1;
        end
        levels.push_back(level);
        indexes.push_back(index);
        commit_node(level, index, latency);
        read_value(16'h00A4, value);
        check(int'(value[3:0]) + int'(value[31:16] - applied_before[15:0]) == c + 1,
              $sformatf("SHD_STATUS 0x%08h after %0d commits", value, c + 1));
        check(value[8] == (value[3:0] == 4'd8), $sformatf("SHD_STATUS 0x%08h: FULL", value));
        check(value[3:0] <= 4'd8, "more than eight commits queued");
        if (sure) check(value[9], "REPEAT not reported");
        if (!repeated) check(!value[9], "REPEAT without a repeated node");
      end

      // Refused commits queue nothing
      commit_node(3, 0, latency);
      if (level_limit(0) < 65536) commit_node(0, level_limit(0), latency);
      commit_node(1, level_limit(1), latency);
      commit_node(2, 512 + $urandom_range(1000, 0), latency);

      // A direct command waits for every commit before it
      write_check(16'h0084, $urandom_range(511, 0), 4'hF);
      axi_write(16'h0080, TBL_GROUP_CFG, 4'hF, response);
      model[16'h0080] = TBL_GROUP_CFG;
      check(response == OKAY, "direct read behind commits refused");
      commits_applied += 12;
      queue = u_sch.requests;
      begin
        int expected_requests;
        expected_requests = 1;
        foreach (levels[c]) expected_requests += commit_requests(levels[c], 1);
        check(queue.size() == expected_requests,
              $sformatf("%0d scheduler requests for twelve commits and a read, expected %0d",
                        queue.size(), expected_requests));
      end
      last_done = 0;
      for (int r = 0; r + 1 < queue.size(); r++) begin
        if (queue[r].done_cycle > last_done) last_done = queue[r].done_cycle;
      end
      if (queue.size() > 0) begin
        check(queue[queue.size()-1].id == TBL_GROUP_CFG && !queue[queue.size()-1].write &&
              queue[queue.size()-1].start_cycle > last_done,
              "direct command started before the commits ahead of it were applied");
      end
      begin
        int r;
        r = 0;
        for (int c = 0; c < 12 && r < queue.size(); c++) begin
          if (commit_requests(levels[c], 1) == 2) begin
            check(!queue[r].write, $sformatf("commit %0d: no read before its write", c));
            r++;
          end
          if (r < queue.size())
            check(queue[r].write && queue[r].id == levels[c] && queue[r].index == indexes[c],
                  $sformatf("commit %0d applied out of order", c));
          r++;
        end
      end
      if (queue.size() > 0 && u_tok.requests.size() > 0) begin
        bit [127:0] gathered;
        gathered = queue[queue.size()-1].rdata | u_tok.requests[u_tok.requests.size()-1].rdata;
        for (int w = 0; w < 4; w++) model[16'h0090+4*w] = gathered[32*w+:32];
      end
      write_check(16'h00A4, $urandom, 4'hF);
      read_check(16'h00A4);
    end
    axi_write(16'h00A4, 32'h0, 4'h0, response);
    check(response == OKAY, "SHD_STATUS clear refused");
  endtask

  // ==========================================================================
  // Test: shadow RAM protection
  // ==========================================================================
  // Flips stored bits of one word of each shadow RAM. A single flip reads back
  // corrected and counts once, a double flip reads back as stored and counts
  // as uncorrectable. The three RAMs report as one table.
  task automatic flip_shadow(input int level, input int index, input int bit_index);
    case (level)
      0: dut.u_shadow.u_queue_ram.u_ram.g_flops.mem[index][bit_index] =
             !dut.u_shadow.u_queue_ram.u_ram.g_flops.mem[index][bit_index];
      1: dut.u_shadow.u_sub_ram.u_ram.g_flops.mem[index][bit_index] =
             !dut.u_shadow.u_sub_ram.u_ram.g_flops.mem[index][bit_index];
      default: dut.u_shadow.u_group_ram.u_ram.g_flops.mem[index][bit_index] =
                   !dut.u_shadow.u_group_ram.u_ram.g_flops.mem[index][bit_index];
    endcase
  endtask

  task automatic test_shadow_ecc();
    bit [ECC_ST_W-1:0] status;
    int                corrected;
    int                uncorrectable;
    int                index;
    int                flip;
    bit [127:0]        data;
    bit [127:0]        stored;
    int unsigned       latency;
    init_done = 1'b1;
    set_delays(0, 4);
    corrected     = 0;
    uncorrectable = 0;
    for (int level = 0; level < 3; level++) begin
      index = $urandom_range(level_limit(level) - 1, 0);
      data  = random_fields();
      run_command(1'b1, TBL_QUEUE_SHADOW + level, index, 1'b1, data);
      flip = $urandom_range(71, 0);
      flip_shadow(level, index, flip);
      run_command(1'b0, TBL_QUEUE_SHADOW + level, index);
      corrected++;
      status = dut.shd_ecc_status;
      check(status[ECC_ST_CORR_LSB+:16] == corrected && status[ECC_ST_UNCORR_LSB+:16] == uncorrectable,
            $sformatf("shadow level %0d bit %0d: counts %0d %0d", level, flip,
                      status[ECC_ST_CORR_LSB+:16], status[ECC_ST_UNCORR_LSB+:16]));
      check(status[ECC_ST_VALID_BIT], "shadow error not captured");

      // Double flip in a data bit pair: the word is returned as stored
      run_command(1'b1, TBL_QUEUE_SHADOW + level, index, 1'b1, data);
      flip_shadow(level, index, 3);
      flip_shadow(level, index, 40);
      stored = shadow_entry(level, index);
      shadow_store(level, index, stored ^ ((128'd1 << 35) | (128'd1 << 72)));
      shadow_uncorr = 1'b1;
      run_command(1'b0, TBL_QUEUE_SHADOW + level, index);
      shadow_uncorr = 1'b0;

      // The scrubber may find the word as well, and counts it on each pass
      status = dut.shd_ecc_status;
      check(status[ECC_ST_UNCORR_LSB+:16] > uncorrectable,
            $sformatf("shadow level %0d: %0d uncorrectable, expected above %0d", level,
                      status[ECC_ST_UNCORR_LSB+:16], uncorrectable));
      uncorrectable = status[ECC_ST_UNCORR_LSB+:16];

      // A commit of the bad word writes no unit, raises ERROR and moves on
      commit_bad_word(level, index);
      status = dut.shd_ecc_status;
      check(status[ECC_ST_UNCORR_LSB+:16] > uncorrectable,
            $sformatf("shadow level %0d: commit read not counted", level));

      // The scrubber counts the word on each pass until it is written again
      run_command(1'b1, TBL_QUEUE_SHADOW + level, index, 1'b1, data);
      status = dut.shd_ecc_status;
      uncorrectable = status[ECC_ST_UNCORR_LSB+:16];

      // The node commits normally once the shadow is written again
      clear_requests();
      commit_node(level, index, latency);
      commits_applied++;
      wait_commits();
      check_commit(level, index);
      read_check(16'h00A4);
      read_check(16'h00A8);
      write_check(16'h00A4, $urandom, 4'hF);
      read_check(16'h00A4);
      read_check(16'h00A8);
    end
  endtask

  // Commit of a shadow word that holds two flipped bits, with a good commit
  // of another node queued behind it
  task automatic commit_bad_word(input int level, input int index);
    int unsigned latency;
    int          other_level;
    int          other_index;
    bit [17:0]   node;
    other_level = (level + 1) % 3;
    other_index = $urandom_range(level_limit(other_level) - 1, 0);
    node        = {2'(level), 16'(index)};
    set_delays(10, 20);
    clear_requests();
    commit_node(level, index, latency);
    commit_node(other_level, other_index, latency);
    commits_applied += 2;
    if (!commit_error) commit_error_node = node;
    commit_error = 1'b1;
    wait_commits();
    read_check(16'h00A4);
    read_check(16'h00A8);
    foreach (u_adm.requests[r])
      check(u_adm.requests[r].id != level || u_adm.requests[r].index != index,
            $sformatf("bad shadow word of level %0d node %0d reached admission", level, index));
    foreach (u_sch.requests[r])
      check(u_sch.requests[r].id != level || u_sch.requests[r].index != index,
            $sformatf("bad shadow word of level %0d node %0d reached the scheduler", level, index));
    foreach (u_tok.requests[r])
      check(u_tok.requests[r].id != level || u_tok.requests[r].index != index,
            $sformatf("bad shadow word of level %0d node %0d reached the token engine", level,
                      index));
    check_commit(other_level, other_index);

    // ERROR keeps the first node until it is cleared
    shadow_uncorr = 1'b1;
    clear_requests();
    commit_node(level, index, latency);
    commits_applied++;
    wait_commits();
    shadow_uncorr = 1'b0;
    check(u_adm.requests.size() + u_sch.requests.size() + u_tok.requests.size() == 0,
          "second commit of a bad shadow word reached a unit");
    read_check(16'h00A4);
    read_check(16'h00A8);
    set_delays(0, 4);
  endtask

  // ==========================================================================
  // Test: captured address of the shadow RAMs in time order
  // ==========================================================================
  // The group RAM is scrubbed every 512 cycles, so a flipped group word is
  // found within that time; a queue word is found at once by a table read.
  // The three counters and captures of table 15 are cleared together.
  task automatic clear_shadow_errors();
    @(negedge clk);
    force dut.shd_ecc_clear = 1'b1;
    @(negedge clk);
    release dut.shd_ecc_clear;
    repeat (4) @(negedge clk);
  endtask

  task automatic shadow_error(input int level, input int index, input bit double);
    bit [127:0] data;
    data = random_fields();
    run_command(1'b1, TBL_QUEUE_SHADOW + level, index, 1'b1, data);
    flip_shadow(level, index, 5);
    if (double) begin
      flip_shadow(level, index, 50);
      shadow_store(level, index, shadow_entry(level, index) ^ ((128'd1 << 37) | (128'd1 << 86)));
    end
    if (level == 0) begin
      shadow_uncorr = double;
      run_command(1'b0, TBL_QUEUE_SHADOW, index);
      shadow_uncorr = 1'b0;
    end else begin
      repeat (2 * NUM_GROUPS + 8) @(negedge clk);
    end
  endtask

  task automatic check_capture(input string name, input int level, input int index,
                               input bit uncorr);
    bit [ECC_ST_W-1:0] status;
    repeat (4) @(negedge clk);
    status = dut.shd_ecc_status;
    check(status[ECC_ST_VALID_BIT] && status[ECC_ST_KIND_BIT] == uncorr &&
          status[ECC_ST_ADDR_LSB+:16] == index && dut.shd_ecc_level == level,
          $sformatf("%s: captured valid %0d kind %0d level %0d index %0d, expected %0d %0d %0d", name,
                    status[ECC_ST_VALID_BIT], status[ECC_ST_KIND_BIT], dut.shd_ecc_level,
                    status[ECC_ST_ADDR_LSB+:16], uncorr, level, index));

    // Through the registers once the status bus holds table 15
    if (ECC_TABLES > ECC_TBL_CFG_SHADOW) begin
      logic [31:0] value;
      read_value(REG_ECC_BASE + 8 * ECC_TBL_CFG_SHADOW + REG_ECC_ADDR, value);
      check(value == {1'b1, uncorr, 2'(level), 12'd0, 16'(index)},
            $sformatf("%s: ECC_ADDR of table 15 0x%08h", name, value));
    end
  endtask

  task automatic test_shadow_capture();
    int group;
    int queue;
    int sub;
    init_done = 1'b1;
    set_delays(0, 4);
    wait (dut.shd_init_done);
    for (int round = 0; round < 3; round++) begin
      group = $urandom_range(NUM_GROUPS - 1, 0);
      queue = $urandom_range(level_limit(0) - 1, 0);
      sub   = $urandom_range(level_limit(1) - 1, 0);

      // Uncorrectable group word, then a corrected queue word: the group stays
      clear_shadow_errors();
      shadow_error(2, group, 1'b1);
      check_capture("group uncorrectable first", 2, group, 1'b1);
      shadow_error(0, queue, 1'b0);
      check_capture("corrected queue second", 2, group, 1'b1);
      run_command(1'b1, TBL_GROUP_SHADOW, group);

      // Corrected queue word, then an uncorrectable group word replaces it
      clear_shadow_errors();
      shadow_error(0, queue, 1'b0);
      check_capture("corrected queue first", 0, queue, 1'b0);
      shadow_error(2, group, 1'b1);
      check_capture("group uncorrectable second", 2, group, 1'b1);
      run_command(1'b1, TBL_GROUP_SHADOW, group);

      // Two corrected errors: the earlier one is kept, whatever its RAM
      clear_shadow_errors();
      shadow_error(1, sub, 1'b0);
      repeat (2 * level_limit(1) + 8) @(negedge clk);
      check_capture("corrected subscriber first", 1, sub, 1'b0);
      shadow_error(0, queue, 1'b0);
      check_capture("corrected queue after a subscriber", 1, sub, 1'b0);

      // Uncorrectable queue word, then an uncorrectable group word
      clear_shadow_errors();
      shadow_error(0, queue, 1'b1);
      check_capture("queue uncorrectable first", 0, queue, 1'b1);
      shadow_error(2, group, 1'b1);
      check_capture("group uncorrectable second", 0, queue, 1'b1);
      run_command(1'b1, TBL_GROUP_SHADOW, group);
      run_command(1'b1, TBL_QUEUE_SHADOW, queue);
    end
    clear_shadow_errors();
    check(!dut.shd_ecc_status[ECC_ST_VALID_BIT], "capture survived the clear");
  endtask

  // ==========================================================================
  // Test: shadow RAM counters and capture through SHD_ECC_COUNT and
  // SHD_ECC_ADDR (0x0278, 0x027C)
  // ==========================================================================
  localparam bit [15:0] SHD_ECC_COUNT = REG_ECC_BASE + 8 * ECC_TBL_CFG_SHADOW + REG_ECC_COUNT;
  localparam bit [15:0] SHD_ECC_ADDR  = REG_ECC_BASE + 8 * ECC_TBL_CFG_SHADOW + REG_ECC_ADDR;

  // Both words against the values given here and against the internal bus
  task automatic expect_shadow_regs(input string name, input bit [15:0] corr,
                                    input bit [15:0] uncorr, input bit valid, input bit kind,
                                    input bit [1:0] level, input bit [15:0] index);
    logic [31:0] value;
    repeat (4) @(negedge clk);
    read_value(SHD_ECC_COUNT, value);
    check(value == {uncorr, corr},
          $sformatf("%s: SHD_ECC_COUNT 0x%08h, expected 0x%08h", name, value, {uncorr, corr}));
    read_check(SHD_ECC_COUNT);
    read_value(SHD_ECC_ADDR, value);
    check(value == {valid, kind, level, 12'd0, index},
          $sformatf("%s: SHD_ECC_ADDR 0x%08h, expected 0x%08h", name, value,
                    {valid, kind, level, 12'd0, index}));
    read_check(SHD_ECC_ADDR);
  endtask

  // A single flip in one shadow word, found by a table read of the word
  task automatic shadow_single(input int level, input int index);
    run_command(1'b1, TBL_QUEUE_SHADOW + level, index, 1'b1, random_fields());
    flip_shadow(level, index, $urandom_range(71, 0));
    run_command(1'b0, TBL_QUEUE_SHADOW + level, index);
  endtask

  task automatic test_shadow_ecc_regs();
    int          index[3];
    int          order[3];
    int          clears_before[ECC_TABLES];
    bit [127:0]  data;
    int unsigned uncorr;
    init_done = 1'b1;
    set_delays(0, 4);
    wait (dut.shd_init_done);
    for (int l = 0; l < 3; l++) index[l] = $urandom_range(level_limit(l) - 1, 0);
    write_check(16'h0024, 32'h18, 4'hF);
    write_check(16'h0020, 32'h3F, 4'hF);
    model_int_status = '0;
    expect_irq(1'b0, 3);
    expect_shadow_regs("after reset", 0, 0, 1'b0, 1'b0, 2'd0, 16'd0);

    for (int round = 0; round < 2; round++) begin
      // One corrected word in each RAM: each counts once, the first stays
      // captured with its level, ECC_CORR is raised. Round 0 starts with
      // the queue RAM, round 1 with the subscriber RAM.
      order = (round == 0) ? '{0, 1, 2} : '{1, 2, 0};
      for (int n = 0; n < 3; n++) begin
        shadow_single(order[n], index[order[n]]);
        model_int_status[INT_ECC_CORR] = 1'b1;
        expect_irq(1'b1, 8);
        expect_shadow_regs($sformatf("round %0d corrected level %0d", round, order[n]),
                           16'(n + 1), 16'd0, 1'b1, 1'b0, 2'(order[0]), 16'(index[order[0]]));
      end
      read_check(16'h0020);
      write_check(16'h0020, 32'h08, 4'hF);
      expect_irq(1'b0, 3);

      // An uncorrectable group word replaces the captured corrected one and
      // raises ECC_UNCORR. It is written again at once, so the count settles
      // (the scrubber may have found it as well).
      data = random_fields();
      run_command(1'b1, TBL_GROUP_SHADOW, index[2], 1'b1, data);
      flip_shadow(2, index[2], 3);
      flip_shadow(2, index[2], 40);
      shadow_store(2, index[2], shadow_entry(2, index[2]) ^ ((128'd1 << 35) | (128'd1 << 72)));
      shadow_uncorr = 1'b1;
      run_command(1'b0, TBL_GROUP_SHADOW, index[2]);
      shadow_uncorr = 1'b0;
      run_command(1'b1, TBL_GROUP_SHADOW, index[2], 1'b1, data);
      model_int_status[INT_ECC_UNCORR] = 1'b1;
      expect_irq(1'b1, 8);
      repeat (4) @(negedge clk);
      uncorr = dut.shd_ecc_status[ECC_ST_UNCORR_LSB+:16];
      check(uncorr >= 1, $sformatf("round %0d: uncorrectable group word not counted", round));
      expect_shadow_regs($sformatf("round %0d uncorrectable group", round), 16'd3, 16'(uncorr),
                         1'b1, 1'b1, 2'd2, 16'(index[2]));
      read_check(16'h0020);

      // SHD_ECC_ADDR is read only: SLVERR, nothing cleared
      for (int t = 0; t < ECC_TABLES; t++) clears_before[t] = ecc_clears[t];
      write_check(SHD_ECC_ADDR, $urandom, 4'hF);
      expect_shadow_regs($sformatf("round %0d after a write to SHD_ECC_ADDR", round), 16'd3,
                         16'(uncorr), 1'b1, 1'b1, 2'd2, 16'(index[2]));
      for (int t = 0; t < ECC_TABLES; t++)
        check(ecc_clears[t] == clears_before[t],
              $sformatf("write to SHD_ECC_ADDR cleared table %0d", t));

      // Any write to SHD_ECC_COUNT clears the counters and capture of the
      // three RAMs, and of no other table
      write_check(SHD_ECC_COUNT, $urandom, $urandom);
      repeat (2) @(negedge clk);
      for (int t = 0; t < ECC_TABLES; t++)
        check(ecc_clears[t] == clears_before[t] + (t == ECC_TBL_CFG_SHADOW),
              $sformatf("write to SHD_ECC_COUNT: table %0d cleared %0d times", t,
                        ecc_clears[t] - clears_before[t]));
      expect_shadow_regs($sformatf("round %0d cleared", round), 16'd0, 16'd0, 1'b0, 1'b0, 2'd0,
                         16'd0);
      write_check(16'h0020, 32'h18, 4'hF);
      expect_irq(1'b0, 3);
      read_check(16'h0020);
    end
  endtask

  // ==========================================================================
  // Test: commit written in the first cycle after reset
  // ==========================================================================
  // The shadow RAMs start from random contents in this test, so a commit that
  // ran before the clear sweep would read a random word.
  task automatic test_commit_init();
    logic [1:0]  response;
    logic [31:0] value;
    int          level;
    int          index;
    for (int round = 0; round < 3; round++) begin
      level = round;
      index = $urandom_range(level_limit(level) - 1, 0);
      set_delays(0, 4);
      @(negedge clk);
      rst_n     = 1'b0;
      init_done = 1'b0;
      bready    = 1'b0;
      awvalid   = 1'b1;
      awaddr    = 16'h00A0;
      wvalid    = 1'b1;
      wdata     = {14'd0, 2'(level), 16'(index)};
      wstrb     = 4'hF;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      #0;
      model_reset();
      clear_requests();
      early_requests = 0;
      check(awready && wready, "commit not taken in the first cycle after reset");
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      commit_word = {14'd0, 2'(level), 16'(index)};
      take_b(response);
      check(response == OKAY, "first-cycle commit refused");
      read_value(16'h00A4, value);
      check(value[3:0] == 4'd1 && value[31:16] == 0,
            $sformatf("SHD_STATUS 0x%08h while initialization runs", value));
      wait (dut.shd_init_done);
      repeat ($urandom_range(200, 20)) @(negedge clk);
      read_value(16'h00A4, value);
      check(value[3:0] == 4'd1, "commit applied before INIT_DONE");
      check(early_requests == 0, "commit reached a unit during initialization");
      init_done = 1'b1;
      commits_applied++;
      wait_commits();
      check_commit(level, index);
      read_check(16'h00A4);
    end
  endtask

  // ==========================================================================
  // Test: register header against the RTL definitions
  // ==========================================================================
  import "DPI-C" function int unsigned etm_hdr_count();
  import "DPI-C" function int unsigned etm_hdr_value(input int unsigned index);

  task automatic test_header();
    int unsigned rtl_values[$];
    rtl_values = '{
        REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_MAX_LEN, REG_POOL_SIZE, REG_PRIO_RESERVE,
        REG_DYN_SHIFT, REG_INT_STATUS, REG_INT_ENABLE, REG_EVENT, REG_EVENT_LOST, REG_DROP_INVALID,
        REG_TIME, REG_TBL_CMD, REG_TBL_INDEX, REG_TBL_STATUS, REG_TBL_DATA0, REG_TBL_DATA1,
        REG_TBL_DATA2, REG_TBL_DATA3, REG_PORT_BASE, REG_PORT_RATE, REG_PORT_BURST, REG_PORT_OVERHEAD,
        REG_PORT_QUANTUM, ETM_ID_VALUE,
        1 << INT_EVENT, 1 << INT_EVENT_LOST, 1 << INT_FATAL, 1 << INT_ECC_CORR, 1 << INT_ECC_UNCORR,
        1 << INT_INIT_DONE,
        1 << EVT_VALID_BIT, EVT_QUEUE_LSB, EVT_REASON_LSB, EVT_COLOR_LSB,
        DROP_INVALID_QUEUE, DROP_ZERO_LENGTH, DROP_OVERSIZE, DROP_COLOR, DROP_QUEUE_DISABLED,
        DROP_QUEUE_STATIC, DROP_QUEUE_DYNAMIC, DROP_SUB_STATIC, DROP_POOL, DROP_NO_DESCRIPTOR,
        COLOR_GREEN, COLOR_YELLOW, COLOR_RED,
        TBL_OK, TBL_BAD_INDEX, TBL_NODE_BUSY, TBL_BAD_TABLE,
        TBL_QUEUE_CFG, TBL_SUB_CFG, TBL_GROUP_CFG, TBL_QUEUE_BUCKET, TBL_SUB_BUCKET,
        TBL_GROUP_BUCKET, TBL_QUEUE_STATS, TBL_SUB_STATS,
        TE_QSTATIC_LSB, TE_QENABLE_BIT, TE_GROUP_LSB, TE_PRIO_EN_BIT, TE_ADJ_LSB, TE_PORT_LSB,
        TE_PRATE_LSB, TE_CRATE_LSB, TE_PBURST_LSB, TE_CBURST_LSB, TE_WEIGHT_LSB, TE_SSTATIC_LSB,
        TE_BC_LSB, TE_BP_LSB, TE_BTS_LSB, TE_BCFRAC_LSB, TE_BPFRAC_LSB,
        CODE_FRAC_W, RATE_BIAS, RECIP_BIAS, RATE_ZERO, RATE_UNLIMITED, RECIP_ZERO, RECIP_NEVER,
        BURST_FRAC_W, BURST_MAX, DEFAULT_MAX_LEN, NUM_PORTS, TBL_DATA_W / 32,
        TBL_QUEUE_DROPS, TBL_SUB_DROPS, TE_PACKETS_LSB, TE_BYTES_LSB, 1 << 9,
        REG_SHD_COMMIT, REG_SHD_STATUS, TBL_QUEUE_SHADOW, TBL_SUB_SHADOW, TBL_GROUP_SHADOW,
        SHD_LEVEL_LSB, 1 << SHD_FULL_BIT, 1 << SHD_REPEAT_BIT, SHD_APPLIED_LSB, SHD_QUEUE_DEPTH,
        ECC_TBL_CFG_SHADOW,
        REG_ECC_BASE, REG_ECC_COUNT, REG_ECC_ADDR, ECC_TABLES, ECC_TBL_DSC_DATA, ECC_TBL_DSC_FREE,
        ECC_TBL_DSC_FLINK, ECC_TBL_DSC_RLINK, ECC_TBL_QTB_DEPTH, ECC_TBL_QTB_HEAD, ECC_TBL_QTB_TAIL,
        ECC_TBL_TOK_QSTATE, ECC_TBL_TOK_QCFG, ECC_TBL_TOK_SSTATE, ECC_TBL_TOK_SCFG,
        ECC_TBL_TOK_GSTATE, ECC_TBL_TOK_GCFG, ECC_TBL_SCH_APPEND, ECC_TBL_SCH_APPCPY,
        REG_SHD_ERROR, 1 << SHD_ERROR_BIT, TBL_ECC_ERROR, ((1 << TBL_RESULT_W) - 1) << 1, 28,
        DROP_CLOSED, REG_CLOSED_COUNT, REG_CLOSED_NODE, 4 * CLOSED_SLOTS, CLOSED_LEVELS,
        SHD_ECC_COUNT, SHD_ECC_ADDR, REG_ECC_BASE + 8 * ECC_TBL_CFG_SHADOW + REG_ECC_COUNT,
        LEVEL_SUB, LEVEL_GROUP
    };
    check(etm_hdr_count() == rtl_values.size(),
          $sformatf("header lists %0d values, RTL %0d", etm_hdr_count(), rtl_values.size()));
    foreach (rtl_values[i]) begin
      check(etm_hdr_value(i) == rtl_values[i],
            $sformatf("header value %0d is 0x%0h, RTL 0x%0h", i, etm_hdr_value(i), rtl_values[i]));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "all";
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (name == "reset_values" || name == "all") test_reset_values();
    if (name == "init_wait" || name == "all") begin
      apply_reset(2);
      init_done = 1'b0;
      test_init_wait();
    end
    if (name == "access" || name == "all") test_access();
    if (name == "axi_timing" || name == "all") begin
      test_axi_timing();
      test_outstanding();
    end
    if (name == "table" || name == "all") test_table();
    if (name == "recip_hold") test_recip_hold();
    if (name == "events" || name == "all") begin
      apply_reset(2);
      event_queue.delete();
      test_events();
    end
    if (name == "irq" || name == "all") begin
      apply_reset(2);
      init_done = 1'b0;
      event_queue.delete();
      test_irq();
    end
    if (name == "ecc" || name == "all") begin
      apply_reset(2);
      event_queue.delete();
      test_ecc();
    end
    if (name == "closed" || name == "all") begin
      apply_reset(2);
      event_queue.delete();
      test_closed();
    end
    if (name == "shadow" || name == "all") test_shadow();
    if (name == "commit_wait" || name == "all") test_commit_wait();
    if (name == "shadow_ecc" || name == "all") test_shadow_ecc();
    if (name == "shadow_capture" || name == "all") test_shadow_capture();
    if (name == "shadow_ecc_regs" || name == "all") test_shadow_ecc_regs();
    if (name == "commit_init" || name == "all") test_commit_init();
    if (name == "reset" || name == "all") test_reset();
    if (name == "header" || name == "all") test_header();

    repeat (5) @(negedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
