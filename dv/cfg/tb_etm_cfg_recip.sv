// ============================================================================
// tb_etm_cfg_recip.sv : every rate code through the reciprocal unit
// ============================================================================

module tb_etm_cfg_recip;

  import tb_etm_cfg_pkg::*;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer MAX_LATENCY = 14;
  localparam integer WATCHDOG    = 2_000_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        start = 1'b0;
  logic [15:0] rate = '0;
  logic        busy;
  logic [15:0] recip;

  int unsigned checks = 0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  etm_cfg_recip dut (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .rate (rate),
      .busy (busy),
      .recip(recip)
  );

  // ==========================================================================
  // Sweep
  // ==========================================================================
  task automatic run_code(int unsigned code);
    int latency;
    int unsigned want;
    @(negedge clk);
    start = 1'b1;
    rate  = code[15:0];
    @(negedge clk);
    start   = 1'b0;
    rate    = $urandom;
    latency = 1;
    while (busy) begin
      @(negedge clk);
      latency++;
    end
    want = recip_reference(code);
    checks++;
    if (recip !== want[15:0]) begin
      errors++;
      $error("rate 0x%04h: reciprocal 0x%04h, expected 0x%04h", code, recip, want);
    end
    checks++;
    if (latency > MAX_LATENCY) begin
      errors++;
      $error("rate 0x%04h: reciprocal took %0d cycles", code, latency);
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Spot values worked by hand
    checks++;
    if (recip_reference(16'h5800) != 16'h7800 || recip_reference(16'hD000) != 16'h0800 ||
        recip_reference(16'h0800) != 16'hC800 || recip_reference(16'hC001) != 16'h0FFF) begin
      errors++;
      $error("reference model fails its own spot values");
    end

    for (int unsigned code = 0; code < 65536; code++) run_code(code);

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
