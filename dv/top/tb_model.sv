// ============================================================================
// tb_model.sv : reference model checks without the design
// ============================================================================

module tb_model;

  import etm_tb_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void expect_true(bit good, string what);
    checks++;
    if (!good) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Decision record as laid out in the datasheet
  function automatic logic [86:0] record(int queue, int sub, int group, int port, int length,
                                         int debit, int prio, int cflag, int band);
    logic [86:0] value = '0;
    value[8:7] = port[1:0];
    value[9] = prio[0];
    value[18:10] = group[8:0];
    value[32:19] = sub[13:0];
    value[48:33] = queue[15:0];
    value[62:49] = length[13:0];
    value[77:63] = debit[14:0];
    value[80:78] = cflag[2:0];
    value[82:81] = band[1:0];
    value[84:83] = band[1:0];
    value[86:85] = band[1:0];
    return value;
  endfunction

  function automatic longint descriptor(int handle, int queue, int length, int color = 0);
    return {color[1:0], length[13:0], queue[15:0], handle};
  endfunction

  function automatic int decide(logic [86:0] value, longint now);
    return etm_model_decision(value[63:0], longint'(value[86:64]), 0, now);
  endfunction

  function automatic int release_of(longint data, int port, longint now);
    longint enqueue_time;
    return etm_model_release(data, port, 0, now, enqueue_time);
  endfunction

  function automatic int write(int addr, int data, longint now, int resp = 0);
    return etm_model_reg_write(addr, data, 15, resp, now, now + 4);
  endfunction

  // Subscriber entry with peak rate and burst codes
  function automatic int set_sub(int sub, int peak, int peak_burst, longint now);
    int found = 0;
    found += write(16'h0084, sub, now);
    found += write(16'h0090, 0, now);
    found += write(16'h0094, peak & 16'hFFFF, now);
    found += write(16'h0098, {4'h0, 12'hFFF, 4'h0, peak_burst[11:0]}, now);
    found += write(16'h009C, 32'h0000_1001, now);
    found += write(16'h0080, 32'h101, now);
    return found;
  endfunction

  // ==========================================================================
  // Codes
  // ==========================================================================
  task automatic check_codes();
    real worst = 0.0;
    expect_true(etm_model_rate_code(0.0) == 0, "rate code of zero");
    expect_true(etm_model_rate_code(0.5) == (17 << 11), "rate code of 0.5 bytes per cycle");
    expect_true(etm_model_rate_value(17 << 11) == 0.5, "rate value of E=17 F=0");
    expect_true(etm_model_rate_value(16'hFFFF) > 1.0e20, "unlimited rate");
    expect_true(etm_model_rate_value(16'h07FF) == 0.0, "E=0 is rate zero");
    for (int i = 0; i < 2000; i++) begin
      real value = $pow(2.0, -17.0 + 30.0 * real'($urandom_range(100000)) / 100000.0);
      real coded = etm_model_rate_value(etm_model_rate_code(value));
      real error = coded > value ? coded / value - 1.0 : 1.0 - coded / value;
      if (error > worst) worst = error;
    end
    expect_true(worst <= $pow(2.0, -12.0) * 1.0001,
                $sformatf("rate code error %g above 2^-12", worst));
    expect_true(etm_model_burst_code(256) == 0, "burst code of 256 bytes");
    expect_true(etm_model_burst_code(257) == 1, "burst code of 257 bytes");
    expect_true(etm_model_burst_code(9216) == ((5 << 8) | 32), "burst code of 9,216 bytes");
    expect_true(etm_model_burst_code(16744448) == 12'hFFF, "largest burst code");
  endtask

  // ==========================================================================
  // Admission, order and buckets
  // ==========================================================================
  task automatic check_flow();
    logic [86:0] value;
    longint base = (longint'(16744448) - 84) * 256;

    void'(etm_model_init(256, 4, 4096));
    etm_model_init_done(0);

    // Two packets through queue 5 in order
    void'(etm_model_enqueue(32'h11, 5, 64, 0, 10));
    void'(etm_model_enqueue(32'h12, 5, 64, 0, 12));
    void'(etm_model_step(60));
    expect_true(write(16'h0008, 1, 20) == 0, "enable");
    value = record(5, 1, 0, 0, 64, 84, 0, 0, 3);
    expect_true(decide(value, 61) == 0, "decision for the head of queue 5");
    expect_true(release_of(descriptor(32'h11, 5, 64), 0, 70) == 0, "release of the head");
    expect_true(etm_model_bucket(LVL_QUEUE, 5, 0) == base, "queue peak bucket after one release");
    expect_true(etm_model_bucket(LVL_SUB, 1, 1) == longint'(16744448) * 256,
                "committed bucket untouched by excess service");

    expect_true(decide(value, 71) == 0, "decision for the second packet");
    expect_true(release_of(descriptor(32'h12, 5, 64), 0, 72) == 0, "release of the second");
    expect_true(etm_model_errors() == 0, "no errors in order");

    // Errors the model must catch, one queue each
    expect_true(decide(record(5, 1, 0, 0, 64, 84, 0, 0, 3), 73) == 1, "pick of an empty queue");
    expect_true(etm_model_free(32'h99, 74) == 1, "free return of an admitted handle");
    for (int q = 8; q < 13; q++) begin
      void'(etm_model_enqueue(32'h100 + 2 * q, q, 100, 0, 80 + 4 * q));
      void'(etm_model_enqueue(32'h101 + 2 * q, q, 100, 0, 82 + 4 * q));
    end
    void'(etm_model_step(200));
    expect_true(decide(record(8, 2, 0, 0, 90, 120, 0, 0, 3), 201) == 1, "wrong head length");
    expect_true(decide(record(9, 2, 0, 0, 100, 121, 0, 0, 3), 203) == 1, "wrong debit");
    expect_true(decide(record(10, 2, 0, 0, 100, 120, 0, 1, 3), 205) == 1,
                "committed flag in the excess band");
    expect_true(decide(record(11, 2, 0, 1, 100, 120, 0, 0, 3), 207) == 1, "wrong port");
    expect_true(release_of(descriptor(32'h100 + 24, 12, 100), 0, 209) == 1,
                "release without a decision");
    expect_true(decide(record(12, 3, 0, 0, 100, 120, 0, 0, 3), 211) == 0, "pick of queue 12");
    expect_true(release_of(descriptor(32'h101 + 24, 12, 100), 0, 230) >= 1,
                "release out of order");
    expect_true(etm_model_errors() > 0, "error count");

    // Drops and free return in drop order
    void'(etm_model_init(256, 4, 4096));
    etm_model_init_done(0);
    void'(write(16'h0010, 1000, 5));
    void'(etm_model_enqueue(32'h21, 1024, 64, 0, 10));
    void'(etm_model_enqueue(32'h22, 7, 0, 0, 12));
    void'(etm_model_enqueue(32'h23, 7, 1001, 0, 14));
    void'(etm_model_enqueue(32'h24, 7, 64, 3, 16));
    void'(etm_model_enqueue(32'h25, 7, 1000, 0, 18));
    void'(etm_model_step(60));
    expect_true(etm_model_drops(1) == 1 && etm_model_drops(2) == 1 && etm_model_drops(3) == 1 &&
                etm_model_drops(4) == 1, "drop reasons 1 to 4");
    expect_true(etm_model_free(32'h21, 61) == 0, "first drop returned");
    expect_true(etm_model_free(32'h22, 62) == 0, "second drop returned");
    expect_true(etm_model_free(32'h23, 63) == 0, "third drop returned");
    expect_true(etm_model_free(32'h24, 64) == 0, "fourth drop returned");
    expect_true(etm_model_reg_read(16'h0028, 32'h8001_0400, 0, 65, 66) == 0, "first event");
    expect_true(etm_model_reg_read(16'h0030, 1, 0, 67, 68) == 0, "DROP_INVALID count");
    expect_true(etm_model_outstanding(70) == 1, "one descriptor stored");
    expect_true(etm_model_errors() == 0, "no errors in the drop sequence");

    // Peak bucket refill and conformance at 0.5 bytes per cycle
    void'(etm_model_init(256, 4, 4096));
    etm_model_init_done(0);
    expect_true(set_sub(1, 17 << 11, 0, 10) == 0, "subscriber write");
    expect_true(etm_model_sched_config(19, LVL_SUB, 1, 256, -1) == 0,
                "configuration return of the write, capped at the new burst");
    void'(write(16'h0008, 1, 20));
    for (int i = 0; i < 4; i++) void'(etm_model_enqueue(32'h31 + i, 5, 100, 0, 30 + 2 * i));
    void'(etm_model_step(80));
    expect_true(decide(record(5, 1, 0, 0, 100, 120, 0, 0, 3), 81) == 0, "first pick");
    expect_true(release_of(descriptor(32'h31, 5, 100), 0, 100) == 0, "first release");
    expect_true(etm_model_bucket(LVL_SUB, 1, 0) == 136 * 256, "bucket capped at burst, debited");
    expect_true(decide(record(5, 1, 0, 0, 100, 120, 0, 0, 3), 101) == 0, "second pick");
    expect_true(release_of(descriptor(32'h32, 5, 100), 0, 110) == 0, "second release");
    expect_true(etm_model_bucket(LVL_SUB, 1, 0) == 21 * 256, "refill of 10 cycles at 0.5");
    expect_true(decide(record(5, 1, 0, 0, 100, 120, 0, 0, 3), 111) == 0, "third pick");
    expect_true(release_of(descriptor(32'h33, 5, 100), 0, 120) == 0, "third release");
    expect_true(etm_model_bucket(LVL_SUB, 1, 0) == (21 + 5 - 120) * 256, "bucket below zero");
    expect_true(etm_model_errors() == 0, "conforming picks");
    expect_true(decide(record(5, 1, 0, 0, 100, 120, 0, 0, 3), 140) == 1,
                "pick of a parked subscriber");
  endtask

  // ==========================================================================
  // Port budget across a burst write
  // ==========================================================================
  // PORT_BURST goes from 16,384 to 1 MiB at a full budget, with the write
  // accepted in cycle 2510 and answered in 2516, and two 9,216-byte packets
  // are released after it. The budget allows the presentation only for a
  // write cycle of 2513 or earlier in the first case, and of 2509 in the
  // second, which is before the handshake.
  task automatic check_port_budget();
    for (int during = 0; during < 2; during++) begin
      int first = during ? 2511 : 2517;
      void'(etm_model_init(256, 4, 4096));
      etm_model_init_done(0);
      for (int i = 0; i < 3; i++) void'(etm_model_enqueue(32'h41 + i, 5, 9216, 0, 10 + 2 * i));
      void'(etm_model_step(60));
      void'(write(16'h0008, 1, 20));
      etm_model_reg_accept(16'h0100, 16'hFFFF, 15, 2500);
      expect_true(etm_model_reg_write(16'h0100, 16'hFFFF, 15, 0, 2500, 2503) == 0, "rate write");
      expect_true(etm_model_present(0, 0, 2505) == 0, "presentation at a full budget");
      etm_model_reg_accept(16'h0104, 1 << 20, 15, 2510);
      if (!during)
        expect_true(etm_model_reg_write(16'h0104, 1 << 20, 15, 0, 2510, 2516) == 0, "burst write");
      for (int i = 0; i < 2; i++) begin
        expect_true(decide(record(5, 1, 0, 0, 9216, 9236, 0, 0, 3), first + 2 * i) == 0,
                    "pick of a 9,216-byte packet");
        expect_true(release_of(descriptor(32'h41 + i, 5, 9216), 0, first + 2 * i + 1) == 0,
                    "release of a 9,216-byte packet");
      end
      if (during) begin
        expect_true(etm_model_reg_write(16'h0104, 1 << 20, 15, 0, 2510, 2516) == 0, "burst write");
        expect_true(etm_model_present(0, 0, 2517) == 1, "presentation before any write cycle allows");
        continue;
      end
      expect_true(etm_model_present(0, 0, 2521) == 0, "presentation with an early write cycle");
      expect_true(etm_model_errors() == 0, "no errors across the burst write");
      expect_true(decide(record(5, 1, 0, 0, 9216, 9236, 0, 0, 3), 2522) == 0, "third pick");
      expect_true(release_of(descriptor(32'h43, 5, 9216), 0, 2523) == 0, "third release");
      expect_true(etm_model_present(0, 0, 2524) == 1, "presentation below every write cycle");
    end
  endtask

  initial begin
    check_codes();
    check_flow();
    check_port_budget();
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
