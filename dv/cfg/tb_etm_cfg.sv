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
    return word inside {16'h0000, 16'h0004, 16'h000C, 16'h0028, 16'h0034, 16'h0088};
  endfunction

  function automatic bit is_ecc(input bit [15:0] word);
    return word >= 16'h0200 && word < 16'h0280;
  endfunction

  function automatic bit is_mapped(input bit [15:0] word);
    return rw_mask(word) != 0 || is_read_only(word) || is_ecc(word) ||
           word inside {16'h0020, 16'h002C, 16'h0030};
  endfunction

  // ECC register words from the status bus of each table
  function automatic bit [31:0] ecc_word(input bit [15:0] word);
    bit [ECC_ST_W-1:0] status;
    status = ecc_status[word[6:3]*ECC_ST_W+:ECC_ST_W];
    if (word[2] == 1'b0) return {status[31:16], status[15:0]};
    return {status[48], status[49], 14'd0, status[47:32]};
  endfunction

  function automatic void model_clear();
    model.delete();
    for (int a = 0; a < 16'h0140; a += 4) begin
      if (rw_mask(a[15:0]) != 0) model[a[15:0]] = reset_value(a[15:0]);
    end
    model_int_status = '0;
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
      default:  return is_ecc(word) ? ecc_word(word) : 0;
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
        1:       address = $urandom_range(16'h00FC, 16'h00A0);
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
      TBL_QUEUE_CFG, TBL_QUEUE_BUCKET, TBL_QUEUE_STATS, TBL_QUEUE_DROPS:
        return `ETM_NUM_SUBSCRIBERS * `ETM_QUEUES_PER_SUBSCRIBER;
      TBL_SUB_CFG, TBL_SUB_BUCKET, TBL_SUB_STATS, TBL_SUB_DROPS:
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
  task automatic run_command(input bit write, input bit [3:0] id, input bit [15:0] index);
    bit   [127:0]   data;
    logic [1:0]     response;
    logic [1:0]     expected_response;
    logic [31:0]    value;
    bit   [1:0]     expected_result;
    bit   [127:0]   expected_rdata;
    bit   [31:0]    command;
    bit             use_adm, use_sch, use_tok, use_sts, guarded, refused;
    table_request_t request;

    data = {$urandom, $urandom, $urandom, $urandom};
    data[47:32] = random_rate();
    data[63:48] = random_rate();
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
    u_sch.refuse_percent = 35;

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
    use_tok = !use_sts;
    guarded = write && id inside {TBL_SUB_CFG, TBL_GROUP_CFG};
    if (id > TBL_SUB_DROPS || (write && id > TBL_GROUP_CFG)) expected_result = TBL_BAD_TABLE;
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
    expected_rdata = '0;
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
    check(value == {29'd0, expected_result, 1'b0}, $sformatf("TBL_STATUS 0x%08h, expected result %0d",
                                                              value, expected_result));
    if (!write && expected_result == TBL_OK) begin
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
    for (int t = 0; t < 10; t++) begin
      for (int w = 0; w < 2; w++) begin
        run_command(w, t, table_limit(t) - 1);
        if (table_limit(t) < 65536) run_command(w, t, table_limit(t));
      end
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

    // A write of any value to a count word clears that table alone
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
        REG_ECC_BASE, REG_ECC_COUNT, REG_ECC_ADDR, ECC_TABLES, ECC_TBL_DSC_DATA, ECC_TBL_DSC_FREE,
        ECC_TBL_DSC_FLINK, ECC_TBL_DSC_RLINK, ECC_TBL_QTB_DEPTH, ECC_TBL_QTB_HEAD, ECC_TBL_QTB_TAIL,
        ECC_TBL_TOK_QSTATE, ECC_TBL_TOK_QCFG, ECC_TBL_TOK_SSTATE, ECC_TBL_TOK_SCFG,
        ECC_TBL_TOK_GSTATE, ECC_TBL_TOK_GCFG, ECC_TBL_SCH_APPEND, ECC_TBL_SCH_APPCPY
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
    if (name == "reset" || name == "all") test_reset();
    if (name == "header" || name == "all") test_header();

    repeat (5) @(negedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
