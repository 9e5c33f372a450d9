// ============================================================================
// tb_wrappers.sv : RAM, FIFO and synchronizer wrapper tests
// ============================================================================

module tb_wrappers;

`ifdef TB_RAM_DEPTH
  localparam integer DEPTH = `TB_RAM_DEPTH;
  localparam integer WIDTH = `TB_RAM_WIDTH;
`elsif TB_LARGE_RAM
  localparam integer DEPTH = 512;
  localparam integer WIDTH = 70;
`else
  localparam integer DEPTH = 64;
  localparam integer WIDTH = 12;
`endif
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FIFO_DEPTH = 5;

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

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) $fatal(1, "watchdog");
  end

  // ==========================================================================
  // RAM
  // ==========================================================================
  reg              ram_rd_en = 1'b0;
  reg  [ADDR_W-1:0] ram_rd_addr = '0;
  wire [WIDTH-1:0] ram_rd_data;
  reg              ram_wr_en = 1'b0;
  reg  [ADDR_W-1:0] ram_wr_addr = '0;
  reg  [WIDTH-1:0] ram_wr_data = '0;
  reg  [WIDTH-1:0] ram_model[0:DEPTH-1];
  bit              ram_known[0:DEPTH-1];

  etm_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // ==========================================================================
  // FIFO
  // ==========================================================================
  reg              fifo_push = 1'b0;
  reg  [7:0]       fifo_push_data = 8'd0;
  reg              fifo_pop = 1'b0;
  wire [7:0]       fifo_pop_data;
  wire             fifo_empty;
  wire             fifo_full;
  wire [2:0]       fifo_count;
  byte unsigned    fifo_model[$];

  etm_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(8)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(fifo_push_data),
      .pop      (fifo_pop),
      .pop_data (fifo_pop_data),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  reg  [3:0] async_level = 4'd0;
  wire [3:0] sync_level;
  wire       rst_sync_n;
  reg  [3:0] level_history[0:2];

  etm_sync #(
      .WIDTH(4)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_level),
      .sync_out(sync_level)
  );

  etm_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin : main
    integer step;
    integer expect_valid;
    reg [ADDR_W-1:0] last_rd_addr;
    reg [WIDTH-1:0] expected;
    integer pushes;

    $display("RAM %0d x %0d", DEPTH, WIDTH);

    // Reset behaviour of the synchronizers
    repeat (3) @(posedge clk);
    check(rst_sync_n === 1'b0, "reset synchronizer released during reset");
    check(sync_level === 4'd0, "level synchronizer not cleared in reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(rst_sync_n === 1'b0, "reset released after one edge");
    @(negedge clk);
    check(rst_sync_n === 1'b1, "reset not released after two edges");

    // Level synchronizer: two cycles of latency
    for (step = 0; step < 200; step = step + 1) begin
      @(negedge clk);
      async_level = $urandom;
      level_history[2] = level_history[1];
      level_history[1] = level_history[0];
      level_history[0] = async_level;
      @(posedge clk);
      @(negedge clk);
      if (step >= 2) check(sync_level === level_history[1], "synchronizer latency");
    end

    // RAM: random reads and writes, read-during-write returns old data
    for (step = 0; step < DEPTH; step = step + 1) begin
      @(negedge clk);
      ram_wr_en = 1'b1;
      ram_wr_addr = step;
      ram_wr_data = {$urandom, $urandom, $urandom};
      ram_model[step] = ram_wr_data;
      ram_known[step] = 1'b1;
    end
    @(negedge clk);
    ram_wr_en = 1'b0;
    expect_valid = 0;
    for (step = 0; step < 4000; step = step + 1) begin
      @(negedge clk);
      if (expect_valid) check(ram_rd_data === expected, $sformatf("RAM read of %0d", last_rd_addr));
      ram_rd_en = $urandom_range(0, 3) != 0;
      ram_rd_addr = $urandom_range(0, DEPTH - 1);
      ram_wr_en = $urandom_range(0, 1);
      ram_wr_addr = ($urandom_range(0, 3) == 0) ? ram_rd_addr : $urandom_range(0, DEPTH - 1);
      ram_wr_data = {$urandom, $urandom, $urandom};
      expect_valid = ram_rd_en;
      expected = ram_model[ram_rd_addr];
      last_rd_addr = ram_rd_addr;
      if (ram_wr_en) ram_model[ram_wr_addr] = ram_wr_data;
    end
    @(negedge clk);
    ram_rd_en = 1'b0;
    ram_wr_en = 1'b0;

    // FIFO: random push and pop against a queue model
    pushes = 0;
    for (step = 0; step < 4000; step = step + 1) begin
      @(negedge clk);
      check(fifo_count == fifo_model.size(), "FIFO count");
      check(fifo_empty == (fifo_model.size() == 0), "FIFO empty flag");
      check(fifo_full == (fifo_model.size() == FIFO_DEPTH), "FIFO full flag");
      if (fifo_model.size() != 0) check(fifo_pop_data === fifo_model[0], "FIFO data");
      fifo_push = !fifo_full && ($urandom_range(0, 1) == 1);
      fifo_pop = !fifo_empty && ($urandom_range(0, 2) == 0);
      fifo_push_data = $urandom;
      @(posedge clk);
      if (fifo_pop) void'(fifo_model.pop_front());
      if (fifo_push) begin
        fifo_model.push_back(fifo_push_data);
        pushes = pushes + 1;
      end
    end
    check(pushes > 1000, "FIFO stimulus too thin");

    // Reset in mid-traffic empties the FIFO, and it works in the first cycle after
    @(negedge clk);
    fifo_push = 1'b1;
    fifo_pop = 1'b0;
    rst_n = 1'b0;
    @(posedge clk);
    check(fifo_empty === 1'b1, "FIFO not empty in reset");
    check(rst_sync_n === 1'b0, "reset synchronizer not asserted at once");
    fifo_model.delete();
    @(negedge clk);
    rst_n = 1'b1;
    fifo_push = 1'b1;
    fifo_push_data = 8'hA5;
    @(negedge clk);
    fifo_push = 1'b0;
    check(fifo_count == 1 && fifo_pop_data == 8'hA5, "FIFO push in the first cycle after reset");

    repeat (4) @(posedge clk);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
