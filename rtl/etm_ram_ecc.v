// ============================================================================
// etm_ram_ecc.v : SECDED-protected RAM wrapper with scrubber
// ============================================================================
// Unlike etm_ram, read data is valid only in the cycle after rd_en, because
// scrub reads share the RAM output register. Owners wait for init_done,
// since the clear after reset holds the write port until then.

module etm_ram_ecc (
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
    scrub_spare,
    err_clear,
    err_status,
    init_done
);

  parameter integer DEPTH = 1024;
  parameter integer WIDTH = 32;

  `include "etm_params.vh"
  `include "etm_defs.vh"
  `include "etm_ecc.vh"

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer CHECK_W = ecc_check_bits(WIDTH);
  localparam integer CODE_W = WIDTH + CHECK_W + 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];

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
  input wire scrub_spare;
  input wire err_clear;
  output wire [ECC_ST_W-1:0] err_status;
  output wire init_done;

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================
  reg              init_busy_q;
  reg [ADDR_W-1:0] init_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= {ADDR_W{1'b0}};
    end else if (init_busy_q) begin
      init_busy_q <= (init_addr_q != LAST);
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign init_done = !init_busy_q;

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
      .enable    (!init_busy_q),
      .spare     (scrub_spare && !rd_en),
      .scrub_rd  (scrub_rd),
      .scrub_addr(scrub_addr),
      .pass_done (scrub_pass_done)
  );

  // ==========================================================================
  // RAM ports
  // ==========================================================================
  // A corrected word waits in the fix register for a cycle without a write
  // of the owner.
  reg               fix_valid_q;
  reg  [ADDR_W-1:0] fix_addr_q;
  reg  [ WIDTH-1:0] fix_data_q;

  wire [CODE_W-1:0] write_code;
  wire [CODE_W-1:0] read_code;

  wire              ram_rd_en = rd_en || scrub_rd;
  wire [ADDR_W-1:0] ram_rd_addr = rd_en ? rd_addr : scrub_addr;
  wire              ram_wr_en = init_busy_q || wr_en || fix_valid_q;
  wire [ADDR_W-1:0] ram_wr_addr = init_busy_q ? init_addr_q : wr_en ? wr_addr : fix_addr_q;
  wire [CODE_W-1:0] ram_wr_code = init_busy_q ? {CODE_W{1'b0}} : write_code;

  etm_ecc_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data(wr_en ? wr_data : fix_data_q),
      .code(write_code)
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
      .wr_data(ram_wr_code)
  );

  // ==========================================================================
  // Read check and correction
  // ==========================================================================
  reg              read_q;
  reg              scrub_q;
  reg              stale_q;
  reg [ADDR_W-1:0] read_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      scrub_q <= 1'b0;
    end else begin
      read_q  <= rd_en;
      scrub_q <= scrub_rd;
    end
  end

  // A read that meets a write of its address returns the old word, which is
  // being replaced, so it reports no error and is not written back.
  always @(posedge clk) begin
    if (ram_rd_en) begin
      read_addr_q <= ram_rd_addr;
      stale_q     <= ram_wr_en && (ram_wr_addr == ram_rd_addr);
    end
  end

  wire dec_corr;
  wire dec_uncorr;

  etm_ecc_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .code         (read_code),
      .data         (rd_data),
      .corrected    (dec_corr),
      .uncorrectable(dec_uncorr)
  );

  wire checked = (read_q || scrub_q) && !stale_q;
  wire found_corr = checked && dec_corr;
  wire found_uncorr = checked && dec_uncorr;

  assign rd_corr   = read_q && !stale_q && dec_corr;
  assign rd_uncorr = read_q && !stale_q && dec_uncorr;

  // ==========================================================================
  // Write-back
  // ==========================================================================
  // One fix waits at a time. A later correction that finds the register
  // busy is dropped, and the scrubber finds that word again on its next pass.
  wire fix_written = fix_valid_q && !wr_en && !init_busy_q;
  wire fix_cancel = fix_valid_q && wr_en && (wr_addr == fix_addr_q);
  wire fix_free = !fix_valid_q || fix_written || fix_cancel;
  wire fix_repeat = fix_valid_q && (fix_addr_q == read_addr_q);
  wire fix_overwritten = wr_en && (wr_addr == read_addr_q);
  wire fix_load = found_corr && fix_free && !fix_repeat && !fix_overwritten;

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
      fix_data_q <= rd_data;
    end
  end

  // ==========================================================================
  // Error counters
  // ==========================================================================
  reg              event_corr_q;
  reg              event_uncorr_q;
  reg [ADDR_W-1:0] event_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_corr_q   <= 1'b0;
      event_uncorr_q <= 1'b0;
    end else begin
      event_corr_q   <= found_corr && !fix_repeat;
      event_uncorr_q <= found_uncorr;
    end
  end

  always @(posedge clk) begin
    event_addr_q <= read_addr_q;
  end

  wire [ECC_COUNT_W-1:0] corr_count;
  wire [ECC_COUNT_W-1:0] uncorr_count;
  wire                   first_valid;
  wire                   first_uncorr;
  wire [     ADDR_W-1:0] first_addr;

  etm_ecc_err #(
      .ADDR_W (ADDR_W),
      .COUNT_W(ECC_COUNT_W)
  ) u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (err_clear),
      .corr_event  (event_corr_q),
      .uncorr_event(event_uncorr_q),
      .event_addr  (event_addr_q),
      .corr_count  (corr_count),
      .uncorr_count(uncorr_count),
      .first_valid (first_valid),
      .first_uncorr(first_uncorr),
      .first_addr  (first_addr)
  );

  wire [ECC_ADDR_W-1:0] first_addr_wide;

  generate
    if (ADDR_W < ECC_ADDR_W) begin : g_addr_pad
      assign first_addr_wide = {{(ECC_ADDR_W - ADDR_W) {1'b0}}, first_addr};
    end else begin : g_addr_full
      assign first_addr_wide = first_addr;
    end
  endgenerate

  assign err_status = {
    event_uncorr_q,
    event_corr_q,
    first_uncorr,
    first_valid,
    first_addr_wide,
    uncorr_count,
    corr_count
  };

  // Pass marker for the bound checker and tests
  wire unused_ram_ecc = &{1'b0, scrub_pass_done};

endmodule
