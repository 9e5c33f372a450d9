// ============================================================================
// tb_ecc_ram.sv : owner-initialized protected RAM and table counters
// ============================================================================

module tb_ecc_ram;

  import etm_ecc_ref_pkg::*;

  localparam integer DEPTH = 64;
  localparam integer WIDTH = 20;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer CODE_W = ecc_ref_code_bits(WIDTH);
  localparam integer URGENT = 8;
  localparam integer SOURCES = 4;
  localparam integer ST_W = 52;
  localparam integer COUNT_MAX = 65535;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer checks = 0;
  integer errors = 0;
  integer cycle = 0;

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
  // Forwarding wrapper beside the scheduler RAM it stands for
  // ==========================================================================
  reg               fwd_rd_en = 1'b0;
  reg  [ADDR_W-1:0] fwd_rd_addr = '0;
  reg               fwd_wr_en = 1'b0;
  reg  [ADDR_W-1:0] fwd_wr_addr = '0;
  reg  [ WIDTH-1:0] fwd_wr_data = '0;
  reg               fwd_spare = 1'b0;
  wire [ WIDTH-1:0] fwd_rd_data;
  wire [ WIDTH-1:0] ref_rd_data;

  /* verilator lint_off PINCONNECTEMPTY */
  etm_ecc_ram #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .FORWARD(1)
  ) u_fwd (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (fwd_rd_en),
      .rd_addr     (fwd_rd_addr),
      .rd_data     (fwd_rd_data),
      .wr_en       (fwd_wr_en),
      .wr_addr     (fwd_wr_addr),
      .wr_data     (fwd_wr_data),
      .rd_corr     (),
      .rd_uncorr   (),
      .repair_data ({WIDTH{1'b0}}),
      .scrub_spare (fwd_spare),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  ()
  );

  // Same owner with the write stage, whose single-bit errors are corrected
  wire [ WIDTH-1:0] staged_rd_data;

  etm_ecc_ram #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .FORWARD    (1),
      .WRITE_STAGE(1)
  ) u_staged (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (fwd_rd_en),
      .rd_addr     (fwd_rd_addr),
      .rd_data     (staged_rd_data),
      .wr_en       (fwd_wr_en),
      .wr_addr     (fwd_wr_addr),
      .wr_data     (fwd_wr_data),
      .rd_corr     (),
      .rd_uncorr   (),
      .repair_data ({WIDTH{1'b0}}),
      .scrub_spare (fwd_spare),
      .scrub_urgent(),
      .event_corr  (),
      .event_uncorr(),
      .event_addr  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  etm_sch_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ref (
      .clk    (clk),
      .rd_en  (fwd_rd_en),
      .rd_addr(fwd_rd_addr),
      .rd_data(ref_rd_data),
      .wr_en  (fwd_wr_en),
      .wr_addr(fwd_wr_addr),
      .wr_data(fwd_wr_data)
  );

  // ==========================================================================
  // Repairing wrapper with an urgent scrubber and its table counters
  // ==========================================================================
  reg               rep_rd_want = 1'b0;
  reg  [ADDR_W-1:0] rep_rd_addr = '0;
  reg               rep_wr_en = 1'b0;
  reg  [ADDR_W-1:0] rep_wr_addr = '0;
  reg  [ WIDTH-1:0] rep_wr_data = '0;
  reg               rep_spare = 1'b0;
  reg               rep_clear = 1'b0;
  reg  [ WIDTH-1:0] rep_repair = '0;
  wire [ WIDTH-1:0] rep_rd_data;
  wire              rep_rd_corr;
  wire              rep_rd_uncorr;
  wire              rep_urgent;
  wire              rep_event_corr;
  wire              rep_event_uncorr;
  wire [ADDR_W-1:0] rep_event_addr;
  wire [  ST_W-1:0] rep_status;

  // The owner gives up its read while the scrubber is urgent
  wire              rep_rd_en = rep_rd_want && !rep_urgent;

  etm_ecc_ram #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .REPAIR      (1),
      .URGENT_AFTER(URGENT)
  ) u_rep (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (rep_rd_en),
      .rd_addr     (rep_rd_addr),
      .rd_data     (rep_rd_data),
      .wr_en       (rep_wr_en),
      .wr_addr     (rep_wr_addr),
      .wr_data     (rep_wr_data),
      .rd_corr     (rep_rd_corr),
      .rd_uncorr   (rep_rd_uncorr),
      .repair_data (rep_repair),
      .scrub_spare (rep_spare),
      .scrub_urgent(rep_urgent),
      .event_corr  (rep_event_corr),
      .event_uncorr(rep_event_uncorr),
      .event_addr  (rep_event_addr)
  );

  etm_ecc_table #(
      .ADDR_W(ADDR_W)
  ) u_rep_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (rep_clear),
      .corr_event  (rep_event_corr),
      .uncorr_event(rep_event_uncorr),
      .event_addr  (rep_event_addr),
      .status      (rep_status)
  );

  // ==========================================================================
  // Table counters of four sources
  // ==========================================================================
  reg  [       SOURCES-1:0] src_corr = '0;
  reg  [       SOURCES-1:0] src_uncorr = '0;
  reg  [SOURCES*ADDR_W-1:0] src_addr = '0;
  reg                       src_clear = 1'b0;
  wire [          ST_W-1:0] src_status;

  etm_ecc_table #(
      .SOURCES(SOURCES),
      .ADDR_W (ADDR_W)
  ) u_src_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (src_clear),
      .corr_event  (src_corr),
      .uncorr_event(src_uncorr),
      .event_addr  (src_addr),
      .status      (src_status)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic bit [CODE_W-1:0] stored(input int addr);
    return u_rep.u_ram.g_flops.mem[addr];
  endfunction

  task automatic flip(input int addr, input int bit_index);
    u_rep.u_ram.g_flops.mem[addr][bit_index] = !u_rep.u_ram.g_flops.mem[addr][bit_index];
  endtask

  function automatic bit [CODE_W-1:0] code_of(input bit [WIDTH-1:0] data);
    return CODE_W'(ecc_ref_encode(ECC_MODEL_W'(data), WIDTH));
  endfunction

  // ==========================================================================
  // Forwarding and held read data equal the scheduler RAM's
  // ==========================================================================
  task automatic test_forward();
    bit ref_valid = 1'b0;
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      fwd_wr_en   = 1'b1;
      fwd_wr_addr = a[ADDR_W-1:0];
      fwd_wr_data = WIDTH'($urandom);
    end
    @(negedge clk);
    fwd_wr_en = 1'b0;
    fwd_spare = 1'b1;
    for (int i = 0; i < 6000; i++) begin
      @(negedge clk);
      if (ref_valid) begin
        check(fwd_rd_data === ref_rd_data, $sformatf("forwarding read %h, scheduler RAM %h",
                                                     fwd_rd_data, ref_rd_data));
        check(staged_rd_data === ref_rd_data, $sformatf(
              "staged read %h, scheduler RAM %h", staged_rd_data, ref_rd_data));
      end
      // One flip at a time in a clean word of the staged RAM
      if ($urandom_range(15) == 0) begin
        int unsigned flip_addr;
        flip_addr = $urandom_range(0, 7);
        if (ecc_ref_clean(ECC_MODEL_W'(u_staged.u_ram.g_flops.mem[flip_addr]), WIDTH)) begin
          int unsigned flip_bit;
          flip_bit = $urandom_range(0, CODE_W - 1);
          u_staged.u_ram.g_flops.mem[flip_addr][flip_bit] =
              !u_staged.u_ram.g_flops.mem[flip_addr][flip_bit];
        end
      end
      ref_valid   = ref_valid || fwd_rd_en;
      fwd_rd_en   = $urandom_range(2) == 0;
      fwd_rd_addr = ADDR_W'($urandom_range(0, 7));
      fwd_wr_en   = $urandom_range(1);
      fwd_wr_addr = ADDR_W'($urandom_range(0, 7));
      fwd_wr_data = WIDTH'($urandom);
    end
    @(negedge clk);
    fwd_rd_en = 1'b0;
    fwd_wr_en = 1'b0;
  endtask

  // ==========================================================================
  // An owner that reads in every cycle leaves the scrubber a read only when
  // it is urgent. Every flipped word is then corrected within a pass of
  // URGENT + 2 cycles a word.
  // ==========================================================================
  task automatic test_urgent();
    bit [WIDTH-1:0] data[DEPTH];
    int             waited;
    bit             clean;
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      data[a]     = WIDTH'($urandom);
      rep_wr_en   = 1'b1;
      rep_wr_addr = a[ADDR_W-1:0];
      rep_wr_data = data[a];
    end
    @(negedge clk);
    rep_wr_en = 1'b0;
    rep_clear = 1'b1;
    @(negedge clk);
    rep_clear = 1'b0;

    // The owner reads word 0 alone, so only the scrubber finds the flips
    rep_rd_want = 1'b1;
    rep_rd_addr = '0;
    rep_spare = 1'b1;
    for (int a = 1; a < DEPTH; a++) flip(a, $urandom_range(0, CODE_W - 1));
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      clean = 1'b1;
      for (int a = 0; a < DEPTH; a++) clean &= stored(a) == code_of(data[a]);
    end while (!clean && waited < 4 * DEPTH * (URGENT + 2));
    $display("FIGURE urgent_scrub_pass %0d cycles for %0d words, bound %0d", waited, DEPTH,
             DEPTH * (URGENT + 2));
    check(clean, "flipped words not corrected under a reading owner");
    check(waited <= DEPTH * (URGENT + 2), $sformatf("urgent pass took %0d cycles", waited));
    repeat (4) @(negedge clk);
    check(rep_status[15:0] == DEPTH - 1, $sformatf("corrected count %0d, expected %0d",
                                                   rep_status[15:0], DEPTH - 1));
    check(rep_status[31:16] == 0, "uncorrectable count without a double flip");
    rep_spare   = 1'b0;
    rep_rd_want = 1'b0;
  endtask

  // ==========================================================================
  // An uncorrectable word is replaced on the read and in the RAM, counted
  // once, and a read in the cycle of the write-back gets the replacement
  // ==========================================================================
  task automatic test_repair();
    int addr = 9;
    bit [WIDTH-1:0] replacement = WIDTH'($urandom);
    rep_clear = 1'b1;
    @(negedge clk);
    rep_clear = 1'b0;
    flip(addr, 2);
    flip(addr, WIDTH + 1);
    rep_repair  = replacement;
    rep_rd_want = 1'b1;
    rep_rd_addr = ADDR_W'(addr);
    @(negedge clk);
    check(rep_rd_uncorr === 1'b1 && rep_rd_data === replacement,
          $sformatf("first read: uncorrectable %b, data %h, replacement %h", rep_rd_uncorr,
                    rep_rd_data, replacement));
    @(negedge clk);
    check(rep_rd_data === replacement, $sformatf("read before the write-back returned %h",
                                                 rep_rd_data));
    @(negedge clk);
    rep_rd_want = 1'b0;
    check(rep_rd_data === replacement && !rep_rd_uncorr,
          $sformatf("read beside the write-back returned %h", rep_rd_data));
    repeat (4) @(negedge clk);
    check(stored(addr) == code_of(replacement), "replacement not written back");
    check(rep_status[31:16] == 1, $sformatf("uncorrectable count %0d after one double flip",
                                            rep_status[31:16]));
    check(rep_status[49] && rep_status[48] && rep_status[32+:ADDR_W] == addr,
          $sformatf("capture %h", rep_status[49:32]));
    rep_rd_want = 1'b1;
    @(negedge clk);
    rep_rd_want = 1'b0;
    @(negedge clk);
    check(rep_rd_data === replacement && !rep_rd_uncorr, "replaced word read back wrong");
  endtask

  // ==========================================================================
  // Several sources: saturating sums, worst and lowest source captured,
  // clear against an event of its cycle
  // ==========================================================================
  int ref_corr = 0;
  int ref_uncorr = 0;
  bit ref_valid = 1'b0;
  bit ref_kind = 1'b0;
  int ref_addr = 0;

  task automatic reference_step(input bit clear, input bit [SOURCES-1:0] corr,
                                input bit [SOURCES-1:0] uncorr, input bit [SOURCES*ADDR_W-1:0] addr);
    int ncorr = $countones(corr);
    int nuncorr = $countones(uncorr);
    int worst = -1;
    bit worst_kind = 1'b0;
    for (int s = SOURCES - 1; s >= 0; s--) if (corr[s]) worst = s;
    for (int s = SOURCES - 1; s >= 0; s--)
      if (uncorr[s]) begin
        worst = s;
        worst_kind = 1'b1;
      end
    ref_corr = clear ? ncorr : (ref_corr + ncorr > COUNT_MAX ? COUNT_MAX : ref_corr + ncorr);
    ref_uncorr = clear ? nuncorr :
                 (ref_uncorr + nuncorr > COUNT_MAX ? COUNT_MAX : ref_uncorr + nuncorr);
    if (worst >= 0 && (!ref_valid || clear || (!ref_kind && worst_kind))) begin
      ref_valid = 1'b1;
      ref_kind  = worst_kind;
      ref_addr  = int'(addr[worst*ADDR_W+:ADDR_W]) * SOURCES + worst;
    end else if (clear) begin
      ref_valid = 1'b0;
      ref_kind  = 1'b0;
      ref_addr  = 0;
    end
  endtask

  // Status after the cycle of step i, against the reference
  task automatic check_sources(input int i);
    check(src_status[15:0] == ref_corr && src_status[31:16] == ref_uncorr,
          $sformatf("cycle %0d: counts %0d/%0d, reference %0d/%0d", i, src_status[15:0],
                    src_status[31:16], ref_corr, ref_uncorr));
    check(src_status[48] == ref_valid && (!ref_valid || (src_status[49] == ref_kind &&
          src_status[47:32] == ref_addr)),
          $sformatf("cycle %0d: capture %b %b %0d, reference %b %b %0d", i, src_status[48],
                    src_status[49], src_status[47:32], ref_valid, ref_kind, ref_addr));
  endtask

  task automatic test_sources();
    bit [SOURCES-1:0] corr;
    bit [SOURCES-1:0] uncorr;
    bit [SOURCES*ADDR_W-1:0] addr;
    bit clear;
    for (int i = 0; i <= 60000; i++) begin
      bit busy = i > 2000 && i < 40000;
      @(negedge clk);
      if (i > 0) check_sources(i - 1);
      corr = '0;
      uncorr = '0;
      for (int s = 0; s < SOURCES; s++) begin
        corr[s] = $urandom_range(99) < (busy ? 95 : 3);
        uncorr[s] = $urandom_range(99) < (busy ? 50 : 1);
      end
      addr  = {$urandom, $urandom};
      clear = (i % 977 == 0 && i < 2000) || i == 50000;
      src_corr = corr;
      src_uncorr = uncorr;
      src_addr = addr;
      src_clear = clear;
      reference_step(clear, corr, uncorr, addr);
    end
    check(ref_corr > 0, "no corrected event after the last clear");
    @(negedge clk);
    src_corr = '0;
    src_uncorr = '0;
  endtask

  // ==========================================================================
  // Two class RAMs finding errors in one cycle
  // ==========================================================================
  // Expected values follow the capture rule of the datasheet: the first error
  // after a clear, an uncorrectable one over a captured corrected one, and in
  // one cycle the uncorrectable error first, then the lowest class.
  task automatic event_cycle(input bit clear, input int corr_class, input int corr_sub,
                             input int uncorr_class, input int uncorr_sub);
    @(negedge clk);
    src_clear = clear;
    src_corr = '0;
    src_uncorr = '0;
    src_addr = '0;
    if (corr_class >= 0) begin
      src_corr[corr_class] = 1'b1;
      src_addr[corr_class*ADDR_W+:ADDR_W] = corr_sub;
    end
    if (uncorr_class >= 0) begin
      src_uncorr[uncorr_class] = 1'b1;
      src_addr[uncorr_class*ADDR_W+:ADDR_W] = uncorr_sub;
    end
    @(negedge clk);
    src_clear = 1'b0;
    src_corr = '0;
    src_uncorr = '0;
  endtask

  task automatic expect_status(input string what, input int corr, input int uncorr,
                               input bit valid, input bit kind, input int addr);
    check(src_status[15:0] == corr && src_status[31:16] == uncorr &&
          src_status[48] == valid && (!valid || (src_status[49] == kind &&
          src_status[47:32] == addr)),
          $sformatf("%s: counts %0d/%0d capture %b %b %0d, expected %0d/%0d %b %b %0d", what,
                    src_status[15:0], src_status[31:16], src_status[48], src_status[49],
                    src_status[47:32], corr, uncorr, valid, kind, addr));
  endtask

  task automatic test_same_cycle();
    event_cycle(1'b1, -1, 0, -1, 0);
    expect_status("after a clear", 0, 0, 1'b0, 1'b0, 0);
    event_cycle(1'b0, 1, 10, 3, 50);
    expect_status("class 1 corrected beside class 3 uncorrectable", 1, 1, 1'b1, 1'b1,
                  50 * SOURCES + 3);

    event_cycle(1'b1, 3, 50, 1, 10);
    expect_status("class 3 corrected beside class 1 uncorrectable", 1, 1, 1'b1, 1'b1,
                  10 * SOURCES + 1);

    event_cycle(1'b1, -1, 0, -1, 0);
    event_cycle(1'b0, 2, 5, -1, 0);
    event_cycle(1'b0, 0, 7, -1, 0);
    expect_status("first corrected error kept", 2, 0, 1'b1, 1'b0, 5 * SOURCES + 2);
    event_cycle(1'b0, 1, 9, 3, 3);
    expect_status("uncorrectable replaces a captured corrected one", 3, 1, 1'b1, 1'b1,
                  3 * SOURCES + 3);
    event_cycle(1'b0, -1, 0, 0, 1);
    expect_status("first uncorrectable error kept", 3, 2, 1'b1, 1'b1, 3 * SOURCES + 3);
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    test_forward();
    test_urgent();
    test_repair();
    test_sources();
    test_same_cycle();
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
