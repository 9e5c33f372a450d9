// ============================================================================
// etm_ecc_ram.v : SECDED RAM for owner-initialized tables
// ============================================================================
// The owner writes every word before its first read and holds scrub_spare
// low until then, because this wrapper has no clear sweep of its own.

module etm_ecc_ram (
    clk,
    rst_n,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data,
    rd_corr,
    rd_uncorr,
    repair_data,
    scrub_spare,
    scrub_urgent,
    event_corr,
    event_uncorr,
    event_addr
);

  parameter integer DEPTH = 1024;
  parameter integer WIDTH = 32;
  parameter integer FORWARD = 0;
  parameter integer REPAIR = 0;
  parameter integer URGENT_AFTER = 0;
  parameter integer WRITE_STAGE = 0;

  `include "etm_ecc.vh"

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer CHECK_W = ecc_check_bits(WIDTH);
  localparam integer CODE_W = WIDTH + CHECK_W + 1;
  localparam integer WAIT_W = (URGENT_AFTER > 1) ? $clog2(URGENT_AFTER + 1) : 1;
  localparam [WAIT_W-1:0] WAIT_LIMIT = URGENT_AFTER[WAIT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  output wire rd_corr;
  output wire rd_uncorr;
  // Only used with REPAIR
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WIDTH-1:0] repair_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire scrub_spare;
  output wire scrub_urgent;
  output reg event_corr;
  output reg event_uncorr;
  output reg [ADDR_W-1:0] event_addr;

  // ==========================================================================
  // Scrubber
  // ==========================================================================
  wire              scrub_rd;
  wire [ADDR_W-1:0] scrub_addr;
  wire              scrub_pass_done;

  etm_ecc_scrub #(
      .DEPTH(DEPTH)
  ) u_scrub (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b1),
      .spare     (scrub_spare && !rd_en),
      .scrub_rd  (scrub_rd),
      .scrub_addr(scrub_addr),
      .pass_done (scrub_pass_done)
  );

  // Scrub wait, for an owner that can free a read on request
  generate
    if (URGENT_AFTER > 0) begin : g_urgent
      reg [WAIT_W-1:0] scrub_wait_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scrub_wait_q <= {WAIT_W{1'b0}};
        end else if (scrub_rd || !scrub_spare) begin
          scrub_wait_q <= {WAIT_W{1'b0}};
        end else if (scrub_wait_q != WAIT_LIMIT) begin
          scrub_wait_q <= scrub_wait_q + 1'b1;
        end
      end

      assign scrub_urgent = (scrub_wait_q == WAIT_LIMIT);
    end else begin : g_no_urgent
      assign scrub_urgent = 1'b0;
    end
  endgenerate

  // ==========================================================================
  // Owner write stage
  // ==========================================================================
  // With WRITE_STAGE the owner's word is encoded and written a cycle after
  // wr_en, so the encoder is not behind the owner's update. A read of the
  // staged address takes the word from the stage, which needs FORWARD.
  wire              put_en;
  wire [ADDR_W-1:0] put_addr;
  wire [ WIDTH-1:0] put_data;

  generate
    if (WRITE_STAGE != 0) begin : g_stage
      reg              stage_valid_q;
      reg [ADDR_W-1:0] stage_addr_q;
      reg [ WIDTH-1:0] stage_data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid_q <= 1'b0;
        end else begin
          stage_valid_q <= wr_en;
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          stage_addr_q <= wr_addr;
          stage_data_q <= wr_data;
        end
      end

      assign put_en   = stage_valid_q;
      assign put_addr = stage_addr_q;
      assign put_data = stage_data_q;
    end else begin : g_direct
      assign put_en   = wr_en;
      assign put_addr = wr_addr;
      assign put_data = wr_data;
    end
  endgenerate

  // ==========================================================================
  // RAM ports
  // ==========================================================================
  reg               fix_valid_q;
  reg  [ADDR_W-1:0] fix_addr_q;
  reg  [ WIDTH-1:0] fix_data_q;

  wire [CODE_W-1:0] owner_code;
  wire [CODE_W-1:0] fix_code;
  wire [CODE_W-1:0] read_code;

  wire              ram_rd_en = rd_en || scrub_rd;
  wire [ADDR_W-1:0] ram_rd_addr = rd_en ? rd_addr : scrub_addr;
  wire              ram_wr_en = put_en || fix_valid_q;
  wire [ADDR_W-1:0] ram_wr_addr = put_en ? put_addr : fix_addr_q;

  // The write-back has its own encoder, because the owner's write enable
  // can arrive late and must not lead the XOR tree
  etm_ecc_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data(put_data),
      .code(owner_code)
  );

  etm_ecc_enc #(
      .DATA_W(WIDTH)
  ) u_fix_enc (
      .data(fix_data_q),
      .code(fix_code)
  );

  etm_ram #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(read_code),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(put_en ? owner_code : fix_code)
  );

  // ==========================================================================
  // Read check and correction
  // ==========================================================================
  reg              read_q;
  reg              scrub_q;
  reg              stale_q;
  reg              fix_hit_q;
  reg [ADDR_W-1:0] read_addr_q;
  reg [ WIDTH-1:0] bypass_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      scrub_q <= 1'b0;
    end else begin
      read_q  <= rd_en;
      scrub_q <= scrub_rd;
    end
  end

  // A read that meets a write of its address gets the old word, which is
  // being replaced. It reports no error and is not written back. A read that
  // meets the write-back of its word returns the written word, because a
  // replaced uncorrectable word must not reach the owner. The owner's write
  // of this cycle is newer than its staged one.
  wire in_hit  = wr_en && (wr_addr == ram_rd_addr);
  wire put_hit = put_en && (put_addr == ram_rd_addr);
  wire fix_hit = !put_en && fix_valid_q && (fix_addr_q == ram_rd_addr);

  always @(posedge clk) begin
    if (ram_rd_en) begin
      read_addr_q   <= ram_rd_addr;
      stale_q       <= in_hit || put_hit || fix_hit;
      fix_hit_q     <= !in_hit && !put_hit && fix_hit;
      bypass_data_q <= in_hit ? wr_data : put_hit ? put_data : fix_data_q;
    end
  end

  wire [WIDTH-1:0] dec_data;
  wire             dec_corr;
  wire             dec_uncorr;

  etm_ecc_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .code         (read_code),
      .data         (dec_data),
      .corrected    (dec_corr),
      .uncorrectable(dec_uncorr)
  );

  wire checked = (read_q || scrub_q) && !stale_q;
  wire found_corr = checked && dec_corr;
  wire found_uncorr = checked && dec_uncorr;

  assign rd_corr   = read_q && !stale_q && dec_corr;
  assign rd_uncorr = read_q && !stale_q && dec_uncorr;

  wire repair = (REPAIR != 0) && rd_uncorr;
  wire [WIDTH-1:0] owner_data = fix_hit_q ? bypass_data_q : repair ? repair_data : dec_data;

  // ==========================================================================
  // Read data
  // ==========================================================================
  // With FORWARD the owner sees etm_sch_ram: a write forwarded to a read of
  // the same cycle and the data held until the next owner read, although
  // scrub reads pass through the RAM output register in between.
  generate
    if (FORWARD != 0) begin : g_forward
      reg             owner_stale_q;
      reg [WIDTH-1:0] held_q;

      always @(posedge clk) begin
        if (rd_en) begin
          owner_stale_q <= in_hit || put_hit;
        end
        if (read_q) begin
          held_q <= rd_data;
        end
      end

      assign rd_data = !read_q ? held_q : owner_stale_q ? bypass_data_q : owner_data;
    end else begin : g_plain
      assign rd_data = owner_data;
    end
  endgenerate

  // ==========================================================================
  // Write-back
  // ==========================================================================
  // One word waits at a time, a corrected word or with REPAIR the owner's
  // replacement of an uncorrectable one. A later one that finds the register
  // busy is dropped and found again by the next read of its word.
  wire fix_written = fix_valid_q && !put_en;
  wire fix_cancel = fix_valid_q && ((wr_en && (wr_addr == fix_addr_q)) ||
                                    (put_en && (put_addr == fix_addr_q)));
  wire fix_free = !fix_valid_q || fix_written || fix_cancel;
  wire fix_repeat = fix_valid_q && (fix_addr_q == read_addr_q);
  wire fix_overwritten = (wr_en && (wr_addr == read_addr_q)) ||
                         (put_en && (put_addr == read_addr_q));
  wire fix_load = (found_corr || repair) && fix_free && !fix_repeat && !fix_overwritten;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
    end else if (fix_load) begin
      fix_valid_q <= 1'b1;
    end else if (fix_written || fix_cancel) begin
      fix_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fix_load) begin
      fix_addr_q <= read_addr_q;
      fix_data_q <= repair ? repair_data : dec_data;
    end
  end

  // ==========================================================================
  // Error events
  // ==========================================================================
  // A word read again while its fix waits is not counted twice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_corr   <= 1'b0;
      event_uncorr <= 1'b0;
    end else begin
      event_corr   <= found_corr && !fix_repeat;
      event_uncorr <= found_uncorr && !(repair && fix_repeat);
    end
  end

  always @(posedge clk) begin
    event_addr <= read_addr_q;
  end

  // Pass marker for the bound checker and tests
  wire unused_ecc_ram = &{1'b0, scrub_pass_done};

endmodule
