// ============================================================================
// tb_ecc_race.sv : protected RAM write-back against owner writes
// ============================================================================

module tb_ecc_race;

  import etm_ecc_ref_pkg::*;

`ifdef TB_ECC_WIDE
  localparam integer DEPTH = 256;
  localparam integer WIDTH = 48;
`else
  localparam integer DEPTH = 64;
  localparam integer WIDTH = 12;
`endif
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer ST_W = 52;
  localparam integer CODE_W = WIDTH + ecc_ref_check_bits(WIDTH) + 1;
  localparam integer LAST_OFFSET = 4;
  localparam integer REPEATS = 4;

  localparam bit OWNER_READ = 1'b0;
  localparam bit SCRUB_READ = 1'b1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer checks = 0;
  integer errors = 0;
  longint edges = 0;

  task automatic check(input bit ok, input string what);
    checks = checks + 1;
    if (!ok) begin
      errors = errors + 1;
      $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > 400000) $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Protected RAM
  // ==========================================================================
  reg               rd_en = 1'b0;
  reg  [ADDR_W-1:0] rd_addr = '0;
  wire [ WIDTH-1:0] rd_data;
  reg               wr_en = 1'b0;
  reg  [ADDR_W-1:0] wr_addr = '0;
  reg  [ WIDTH-1:0] wr_data = '0;
  wire              rd_corr;
  wire              rd_uncorr;
  reg               scrub_spare = 1'b0;
  reg               err_clear = 1'b0;
  wire [  ST_W-1:0] err_status;
  wire              init_done;

  reg  [ WIDTH-1:0] model[0:DEPTH-1];

  etm_ecc_ram #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .CLEAR   (1),
      .COUNTERS(1)
  ) u_ram_ecc (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (rd_en),
      .rd_addr     (rd_addr),
      .rd_data     (rd_data),
      .wr_en       (wr_en),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .rd_corr     (rd_corr),
      .rd_uncorr   (rd_uncorr),
      .repair_data ({WIDTH{1'b0}}),
      .scrub_spare (scrub_spare),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  (),
      .err_clear   (err_clear),
      .err_status  (err_status),
      .init_done   (init_done)
  );

  wire [15:0] corr_count = err_status[15:0];
  wire [15:0] uncorr_count = err_status[31:16];
  wire [15:0] first_addr = err_status[47:32];
  wire        first_valid = err_status[48];
  wire        first_uncorr = err_status[49];

  // ==========================================================================
  // RAM model access
  // ==========================================================================
  // A read on the RAM model's port without an owner read is the scrubber's.
  // Its last address gives the next one, because the scrubber walks in order.
  bit               scrub_seen = 1'b0;
  reg  [ADDR_W-1:0] scrub_last = '0;
  longint           scrub_edge = -1;

  always @(posedge clk) begin
    if (u_ram_ecc.u_ram.rd_en && !rd_en) begin
      scrub_seen <= 1'b1;
      scrub_last <= u_ram_ecc.u_ram.rd_addr;
      scrub_edge <= edges;
    end
  end

`ifdef ETM_ASAP7_MACROS
  localparam integer TILE_DEPTH = 64;

  task automatic flip(input integer addr, input integer bit_index);
    case (addr / TILE_DEPTH)
      0: u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[0].u_macro.flip_bit(addr % TILE_DEPTH, bit_index);
      1: u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[1].u_macro.flip_bit(addr % TILE_DEPTH, bit_index);
      2: u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[2].u_macro.flip_bit(addr % TILE_DEPTH, bit_index);
      default: u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[3].u_macro.flip_bit(addr % TILE_DEPTH, bit_index);
    endcase
  endtask

  function automatic bit [CODE_W-1:0] stored(input integer addr);
    case (addr / TILE_DEPTH)
      0: return u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[0].u_macro.mem[addr%TILE_DEPTH];
      1: return u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[1].u_macro.mem[addr%TILE_DEPTH];
      2: return u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[2].u_macro.mem[addr%TILE_DEPTH];
      default: return u_ram_ecc.u_ram.g_macro.u_macro.g_rest.g_row[3].u_macro.mem[addr%TILE_DEPTH];
    endcase
  endfunction
`else
  task automatic flip(input integer addr, input integer bit_index);
    u_ram_ecc.u_ram.g_flops.mem[addr][bit_index] = !u_ram_ecc.u_ram.g_flops.mem[addr][bit_index];
  endtask

  function automatic bit [CODE_W-1:0] stored(input integer addr);
    return u_ram_ecc.u_ram.g_flops.mem[addr];
  endfunction
`endif

  function automatic bit stored_clean(input integer addr);
    bit [ECC_MODEL_W-1:0] expected = ecc_ref_encode(model[addr], WIDTH);
    return stored(addr) === expected[CODE_W-1:0];
  endfunction

  // ==========================================================================
  // Port tasks
  // ==========================================================================
  task automatic clear_errors();
    @(negedge clk);
    err_clear = 1'b1;
    @(negedge clk);
    err_clear = 1'b0;
    @(negedge clk);
    check(corr_count == 0 && uncorr_count == 0 && !first_valid, "error block not cleared");
  endtask

  task automatic write_word(input integer addr, input bit [WIDTH-1:0] value);
    @(negedge clk);
    wr_en = 1'b1;
    wr_addr = addr;
    wr_data = value;
    model[addr] = value;
    @(negedge clk);
    wr_en = 1'b0;
  endtask

  task automatic read_word(input integer addr);
    @(negedge clk);
    rd_en = 1'b1;
    rd_addr = addr;
    @(negedge clk);
    rd_en = 1'b0;
  endtask

  function automatic int other_address(input int a, input int b);
    int pick;
    do pick = $urandom_range(0, DEPTH - 1); while (pick == a || pick == b);
    return pick;
  endfunction

  // ==========================================================================
  // One race
  // ==========================================================================
  // A single flip is planted in word A, which is then read by the owner or by
  // the scrubber in the cycle ending at edge R. The owner writes A (or B when
  // same_address is 0) in the cycle ending at edge R + offset. With busy set,
  // the owner also writes a third word C in every cycle before that, so a
  // correction has to wait for the write port.
  int cases = 0;
  int case_counts[2][2][LAST_OFFSET+1];

  task automatic race(input bit source, input bit same_address, input int offset, input bit busy);
    int addr_a = $urandom_range(0, DEPTH - 1);
    int addr_b = other_address(addr_a, addr_a);
    int addr_c = other_address(addr_a, addr_b);
    int target = same_address ? addr_a : addr_b;
    int flip_bit = $urandom_range(0, CODE_W - 1);
    int expect_count = (same_address && offset == 0) ? 0 : 1;
    bit [WIDTH-1:0] old_a;
    bit [WIDTH-1:0] new_value = {$urandom, $urandom};
    longint read_edge;
    string name = $sformatf("%s read of %0d, write of %0s at +%0d%s, bit %0d",
                            source == SCRUB_READ ? "scrub" : "owner", addr_a,
                            same_address ? "it" : "another word", offset,
                            busy ? " after busy writes" : "", flip_bit);

    write_word(addr_a, {$urandom, $urandom});
    write_word(addr_b, {$urandom, $urandom});
    write_word(addr_c, {$urandom, $urandom});
    old_a = model[addr_a];
    clear_errors();
    flip(addr_a, flip_bit);

    // Read in the cycle ending at the next edge
    if (source == SCRUB_READ) begin
      while (!(scrub_seen && scrub_last + 1'b1 == addr_a[ADDR_W-1:0])) begin
        scrub_spare = 1'b1;
        @(negedge clk);
      end
      scrub_spare = 1'b1;
    end else begin
      @(negedge clk);
      rd_en = 1'b1;
      rd_addr = addr_a;
    end
    read_edge = edges;

    for (int step = 0; step <= offset + 1; step++) begin
      if (step > 0) begin
        @(negedge clk);
        rd_en = 1'b0;
        scrub_spare = 1'b0;
      end

      // Read flags in the cycle after the read
      if (step == 1) begin
        if (source == SCRUB_READ)
          check(scrub_edge == read_edge && scrub_last == addr_a[ADDR_W-1:0],
                $sformatf("%s: scrubber read %0d at edge %0d, expected at %0d", name, scrub_last,
                          scrub_edge, read_edge));
        else if (same_address && offset == 0)
          check(!rd_corr && !rd_uncorr, $sformatf("%s: error reported by a replaced read", name));
        else
          check(rd_data === old_a && rd_corr === 1'b1 && rd_uncorr === 1'b0,
                $sformatf("%s: read %h corr %b uncorr %b, expected %h corrected", name, rd_data,
                          rd_corr, rd_uncorr, old_a));
      end

      // Owner writes
      if (step == offset) begin
        wr_en = 1'b1;
        wr_addr = target;
        wr_data = new_value;
        model[target] = new_value;
      end else if (busy && step < offset) begin
        wr_en = 1'b1;
        wr_addr = addr_c;
        wr_data = {$urandom, $urandom};
        model[addr_c] = wr_data;
      end else begin
        wr_en = 1'b0;
      end
    end
    @(negedge clk);
    wr_en = 1'b0;
    repeat (6) @(negedge clk);

    // Words, counts and capture
    check(stored_clean(addr_a), $sformatf("%s: word %0d holds %h, expected the code of %h", name,
                                          addr_a, stored(addr_a), model[addr_a]));
    check(stored_clean(addr_b), $sformatf("%s: word %0d not clean", name, addr_b));
    check(stored_clean(addr_c), $sformatf("%s: word %0d not clean", name, addr_c));
    check(corr_count == expect_count && uncorr_count == 0,
          $sformatf("%s: counts %0d corrected, %0d uncorrectable, expected %0d corrected", name,
                    corr_count, uncorr_count, expect_count));
    check(first_valid == (expect_count != 0) && !first_uncorr &&
          (expect_count == 0 || first_addr == addr_a),
          $sformatf("%s: capture valid %b uncorr %b address %0d", name, first_valid,
                    first_uncorr, first_addr));

    // A later read returns the owner's data with no error
    read_word(addr_a);
    check(rd_data === model[addr_a] && !rd_corr && !rd_uncorr,
          $sformatf("%s: later read %h corr %b, expected %h", name, rd_data, rd_corr,
                    model[addr_a]));
    read_word(target);
    check(rd_data === model[target] && !rd_corr && !rd_uncorr,
          $sformatf("%s: later read of the written word %h, expected %h", name, rd_data,
                    model[target]));
    @(negedge clk);
    check(corr_count == expect_count, $sformatf("%s: counted again by a later read", name));

    cases++;
    case_counts[source][same_address][offset]++;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin : main
    $display("protected RAM %0d x %0d, code %0d bits", DEPTH, WIDTH, CODE_W);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done === 1'b1);
    for (int a = 0; a < DEPTH; a++) model[a] = '0;

    // Let the scrubber show its position once
    @(negedge clk);
    scrub_spare = 1'b1;
    repeat (3) @(negedge clk);
    scrub_spare = 1'b0;
    check(scrub_seen, "no scrub read with the enable set");

    for (int repeat_index = 0; repeat_index < REPEATS; repeat_index++)
      for (int source = 0; source < 2; source++)
        for (int same_address = 1; same_address >= 0; same_address--)
          for (int offset = 0; offset <= LAST_OFFSET; offset++)
            race(source[0], same_address[0], offset, repeat_index[0]);

    // Cases run per read source, address and offset
    for (int source = 0; source < 2; source++)
      for (int same_address = 1; same_address >= 0; same_address--) begin
        automatic string line = $sformatf("%s read, write of %s:", source ? "scrub" : "owner",
                                same_address ? "the same word" : "another word ");
        for (int offset = 0; offset <= LAST_OFFSET; offset++)
          line = {line, $sformatf("  +%0d %0d", offset, case_counts[source][same_address][offset])};
        $display("%s", line);
      end

    repeat (4) @(posedge clk);
    if (errors == 0 && cases > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
