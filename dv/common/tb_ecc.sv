// ============================================================================
// tb_ecc.sv : SECDED codec, protected RAM and scrubber tests
// ============================================================================

module tb_ecc;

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
  localparam integer SMALL_COUNT_W = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer checks = 0;
  integer errors = 0;
  integer cycle = 0;
  integer codecs_done = 0;

  task automatic check(input bit ok, input string what);
    checks = checks + 1;
    if (!ok) begin
      errors = errors + 1;
      $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Codec at several widths
  // ==========================================================================
  // Every single flip of every code bit is corrected and every double flip
  // is detected. Widths 4 and 11 use every syndrome, 16 and 48 leave some.
  localparam int CODEC_WIDTHS[4] = '{4, 11, 16, 48};

  genvar w;
  generate
    for (w = 0; w < 4; w = w + 1) begin : g_codec
      localparam integer DW = CODEC_WIDTHS[w];
      localparam integer CW = DW + ecc_ref_check_bits(DW) + 1;

      reg  [DW-1:0] enc_data;
      wire [CW-1:0] enc_code;
      reg  [CW-1:0] dec_code;
      wire [DW-1:0] dec_data;
      wire          dec_corr;
      wire          dec_uncorr;

      etm_ecc_enc #(
          .DATA_W(DW)
      ) u_enc (
          .data(enc_data),
          .code(enc_code)
      );

      etm_ecc_dec #(
          .DATA_W(DW)
      ) u_dec (
          .code         (dec_code),
          .data         (dec_data),
          .corrected    (dec_corr),
          .uncorrectable(dec_uncorr)
      );

      initial begin : codec
        bit [ECC_MODEL_W-1:0] expected;
        bit [DW-1:0] value;
        int first_bad;
        first_bad = errors;
        for (int trial = 0; trial < 40; trial++) begin
          value = (trial == 0) ? '0 : (trial == 1) ? '1 : {$urandom, $urandom};
          enc_data = value;
          #1;
          expected = ecc_ref_encode(value, DW);
          check(enc_code === expected[CW-1:0],
                $sformatf("width %0d encode of %h: %h, model %h", DW, value, enc_code, expected[CW-1:0]));
          dec_code = expected[CW-1:0];
          #1;
          check(dec_data === value && !dec_corr && !dec_uncorr,
                $sformatf("width %0d clean word flagged or changed", DW));

          // Every single flip
          for (int b = 0; b < CW; b++) begin
            dec_code = expected[CW-1:0];
            dec_code[b] = !dec_code[b];
            #1;
            check(dec_data === value && dec_corr === 1'b1 && dec_uncorr === 1'b0,
                  $sformatf("width %0d single flip of bit %0d not corrected", DW, b));
          end

          // Every double flip for the first words, random pairs later
          for (int a = 0; a < CW; a++) begin
            for (int b = a + 1; b < CW; b++) begin
              if (trial < 3 || $urandom_range(0, 7) == 0) begin
                dec_code = expected[CW-1:0];
                dec_code[a] = !dec_code[a];
                dec_code[b] = !dec_code[b];
                #1;
                check(dec_uncorr === 1'b1 && dec_corr === 1'b0,
                      $sformatf("width %0d double flip of bits %0d and %0d missed", DW, a, b));
              end
            end
          end
        end
        if (errors == first_bad) $display("codec width %0d: clean", DW);
        codecs_done = codecs_done + 1;
      end
    end
  endgenerate

  // ==========================================================================
  // Protected RAM
  // ==========================================================================
  localparam integer CODE_W = WIDTH + ecc_ref_check_bits(WIDTH) + 1;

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

  // Scrub passes seen
  integer passes = 0;
  always @(posedge clk) begin
    if (u_ram_ecc.u_scrub.pass_done) passes <= passes + 1;
  end

  // Fault injection and inspection through the RAM model. A macro build has
  // four register-file tiles of 64 words, one code word to a row (too wide to
  // fold), reached through the model's task.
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

  task automatic clear_errors();
    @(negedge clk);
    err_clear = 1'b1;
    @(negedge clk);
    err_clear = 1'b0;
    @(negedge clk);
    check(corr_count == 0 && uncorr_count == 0 && !first_valid, "error block not cleared");
  endtask

  task automatic read_word(input integer addr);
    @(negedge clk);
    rd_en = 1'b1;
    rd_addr = addr;
    @(negedge clk);
    rd_en = 1'b0;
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

  // ==========================================================================
  // Error block saturation and capture
  // ==========================================================================
  reg                      small_clear = 1'b0;
  reg                      small_corr = 1'b0;
  reg                      small_uncorr = 1'b0;
  reg  [              7:0] small_addr = '0;
  wire [SMALL_COUNT_W-1:0] small_corr_count;
  wire [SMALL_COUNT_W-1:0] small_uncorr_count;
  wire                     small_valid;
  wire                     small_kind;
  wire [              7:0] small_first;

  etm_ecc_err #(
      .ADDR_W (8),
      .COUNT_W(SMALL_COUNT_W)
  ) u_small_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (small_clear),
      .corr_event  (small_corr),
      .uncorr_event(small_uncorr),
      .event_addr  (small_addr),
      .corr_count  (small_corr_count),
      .uncorr_count(small_uncorr_count),
      .first_valid (small_valid),
      .first_uncorr(small_kind),
      .first_addr  (small_first)
  );

  task automatic small_event(input bit corr, input bit uncorr, input bit clear, input int addr);
    @(negedge clk);
    small_corr = corr;
    small_uncorr = uncorr;
    small_clear = clear;
    small_addr = addr;
    @(negedge clk);
    small_corr = 1'b0;
    small_uncorr = 1'b0;
    small_clear = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin : main
    bit [ECC_MODEL_W-1:0] expected;
    bit [WIDTH-1:0] last_expected;
    int first_addr_seen;
    int flipped[$];
    int double_addr;
    int injected;
    int reads;
    int start;
    bit expect_read;
    int last_addr;

    $display("protected RAM %0d x %0d, code %0d bits", DEPTH, WIDTH, CODE_W);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Initialization sweep clears every word to the zero code word
    start = cycle;
    wait (init_done === 1'b1);
    check(cycle - start >= DEPTH && cycle - start <= DEPTH + 2,
          $sformatf("initialization took %0d cycles", cycle - start));
    for (int a = 0; a < DEPTH; a++) begin
      check(stored(a) === '0, $sformatf("word %0d not cleared", a));
      model[a] = '0;
    end

    // Fill and compare the stored words with the reference code
    for (int a = 0; a < DEPTH; a++) write_word(a, {$urandom, $urandom});
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++) check(stored_clean(a), $sformatf("stored code of word %0d", a));

    // Single flips of every code bit, corrected on read and written back
    first_addr_seen = -1;
    for (int b = 0; b < CODE_W; b++) begin
      automatic int addr = $urandom_range(0, DEPTH - 1);
      if (first_addr_seen < 0) first_addr_seen = addr;
      flip(addr, b);
      read_word(addr);
      check(rd_data === model[addr] && rd_corr === 1'b1 && rd_uncorr === 1'b0,
            $sformatf("single flip of bit %0d at %0d: data %h, model %h", b, addr, rd_data, model[addr]));
      repeat (2) @(negedge clk);
      check(stored_clean(addr), $sformatf("bit %0d at %0d not written back", b, addr));
    end
    check(corr_count == CODE_W && uncorr_count == 0,
          $sformatf("counts after single flips: %0d corrected, %0d uncorrectable", corr_count, uncorr_count));
    check(first_valid && !first_uncorr && first_addr == first_addr_seen, "first corrected address");

    // Double flips are reported and left in place
    clear_errors();
    first_addr_seen = -1;
    for (int trial = 0; trial < 50; trial++) begin
      automatic int addr = $urandom_range(0, DEPTH - 1);
      automatic int a = $urandom_range(0, CODE_W - 1);
      automatic int b = (a + $urandom_range(1, CODE_W - 1)) % CODE_W;
      bit [CODE_W-1:0] held_word;
      if (first_addr_seen < 0) first_addr_seen = addr;
      flip(addr, a);
      flip(addr, b);
      held_word = stored(addr);
      read_word(addr);
      check(rd_uncorr === 1'b1 && rd_corr === 1'b0, $sformatf("double flip %0d,%0d at %0d missed", a, b, addr));
      repeat (2) @(negedge clk);
      check(stored(addr) === held_word, "uncorrectable word was rewritten");
      write_word(addr, {$urandom, $urandom});
    end
    check(uncorr_count == 50 && corr_count == 0, $sformatf("uncorrectable count %0d", uncorr_count));
    check(first_valid && first_uncorr && first_addr == first_addr_seen, "first uncorrectable address");

    // Scrub pass on an idle RAM corrects every single flip
    clear_errors();
    flipped.delete();
    for (int a = 0; a < DEPTH; a += 3) begin
      flip(a, $urandom_range(0, CODE_W - 1));
      flipped.push_back(a);
    end
    double_addr = 1;
    flip(double_addr, 0);
    flip(double_addr, CODE_W - 1);
    @(negedge clk);
    passes = 0;
    scrub_spare = 1'b1;
    start = cycle;
    wait (passes == 1);
    check(cycle - start <= DEPTH + 2, $sformatf("idle scrub pass took %0d cycles", cycle - start));
    repeat (4) @(negedge clk);
    scrub_spare = 1'b0;
    repeat (4) @(negedge clk);
    foreach (flipped[i]) check(stored_clean(flipped[i]), $sformatf("scrub missed word %0d", flipped[i]));
    check(corr_count == flipped.size(), $sformatf("scrub corrected %0d of %0d", corr_count, flipped.size()));
    check(uncorr_count >= 1 && uncorr_count <= passes + 1, "scrub did not report the double flip");
    check(!stored_clean(double_addr), "double flip was rewritten by the scrubber");
    write_word(double_addr, {$urandom, $urandom});

    // Traffic with scrubbing and single flips on clean words
    clear_errors();
    injected = 0;
    reads = 0;
    expect_read = 1'b0;
    passes = 0;
    for (int step = 0; step < 6000; step++) begin
      @(negedge clk);
      if (expect_read) begin
        check(rd_data === last_expected && rd_uncorr === 1'b0,
              $sformatf("read of %0d in traffic: %h, model %h", last_addr, rd_data, last_expected));
        reads++;
      end
      if ($urandom_range(0, 20) == 0) begin
        automatic int addr = $urandom_range(0, DEPTH - 1);
        if (stored_clean(addr) && !(wr_en && wr_addr == addr)) begin
          flip(addr, $urandom_range(0, CODE_W - 1));
          injected++;
        end
      end
      rd_en = $urandom_range(0, 2) != 0;
      rd_addr = $urandom_range(0, DEPTH - 1);
      wr_en = $urandom_range(0, 2) == 0;
      wr_addr = ($urandom_range(0, 3) == 0) ? rd_addr : $urandom_range(0, DEPTH - 1);
      wr_data = {$urandom, $urandom};
      scrub_spare = $urandom_range(0, 1);
      expect_read = rd_en;
      last_expected = model[rd_addr];
      last_addr = rd_addr;
      if (wr_en) model[wr_addr] = wr_data;
    end
    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    scrub_spare = 1'b1;
    check(passes >= 1, "no scrub pass completed during traffic");
    passes = 0;
    wait (passes == 2);
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++) check(stored_clean(a), $sformatf("word %0d dirty after traffic", a));
    check(uncorr_count == 0, "uncorrectable error reported in traffic");
    check(corr_count >= 1 && corr_count <= injected,
          $sformatf("corrected %0d of %0d injected", corr_count, injected));
    check(reads > 3000, "traffic too thin");
    $display("traffic: %0d reads, %0d flips injected, %0d corrected", reads, injected, corr_count);
    scrub_spare = 1'b0;

    // Saturation, same-cycle clear and capture priority
    for (int i = 0; i < 10; i++) small_event(1'b1, 1'b0, 1'b0, 8'h10 + i);
    check(small_corr_count == 3'd7, "corrected count does not saturate");
    check(small_valid && !small_kind && small_first == 8'h10, "first corrected address");
    small_event(1'b0, 1'b1, 1'b0, 8'h40);
    check(small_valid && small_kind && small_first == 8'h40, "uncorrectable error does not take the capture");
    small_event(1'b1, 1'b1, 1'b0, 8'h41);
    check(small_first == 8'h40 && small_uncorr_count == 3'd2, "capture not held");
    small_event(1'b1, 1'b0, 1'b1, 8'h55);
    check(small_corr_count == 3'd1 && small_uncorr_count == 3'd0, "clear with an event in the same cycle");
    check(small_valid && !small_kind && small_first == 8'h55, "capture of the event at the clear");
    small_event(1'b0, 1'b0, 1'b1, 8'h00);
    check(!small_valid && small_corr_count == 0 && small_first == 0, "clear");

    // Reset in mid-traffic, then a write in the first cycle after initialization
    @(negedge clk);
    rd_en = 1'b1;
    wr_en = 1'b0;
    scrub_spare = 1'b1;
    rst_n = 1'b0;
    @(negedge clk);
    check(init_done === 1'b0 && corr_count == 0 && !first_valid, "reset did not clear the wrapper");
    rd_en = 1'b0;
    rst_n = 1'b1;
    wait (init_done === 1'b1);
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++) model[a] = '0;
    wr_en = 1'b1;
    wr_addr = DEPTH - 1;
    wr_data = {$urandom, $urandom};
    model[DEPTH-1] = wr_data;
    @(negedge clk);
    wr_en = 1'b0;
    read_word(DEPTH - 1);
    check(rd_data === model[DEPTH-1] && !rd_corr && !rd_uncorr, "write in the first cycle after initialization");
    read_word(0);
    check(rd_data === '0 && !rd_corr && !rd_uncorr, "word cleared after reset");

    wait (codecs_done == 4);
    repeat (4) @(posedge clk);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
