// ============================================================================
// etm_sch_memb.v : list membership toggles, one copy
// ============================================================================

module etm_sch_memb (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          init_active,
    // Subscriber buses are 14 bits wide and smaller builds use the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                   init_addr,
    input  wire [13:0]                   rd_sub,
    input  wire [13:0]                   app_wr_sub,
    input  wire [13:0]                   stage_wr_sub,
    input  wire [13:0]                   rem_wr_sub,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          rd_en,
    output wire [2:0]                    app_rd,
    output wire [2:0]                    rem_rd,

    // First append (phase 0), second append through the stage, pick edit
    // (phase 1)
    input  wire                          app_wr_en,
    input  wire [2:0]                    app_wr_data,
    input  wire                          stage_wr_en,
    input  wire [2:0]                    stage_wr_data,
    input  wire                          rem_wr_en,
    input  wire [2:0]                    rem_wr_data
);

`include "etm_params.vh"

  wire [SUB_IDX_W-1:0] init_sub = init_addr[SUB_IDX_W-1:0];
  wire [SUB_IDX_W-1:0] read_sub = rd_sub[SUB_IDX_W-1:0];
  wire [SUB_IDX_W-1:0] app_sub   = app_wr_sub[SUB_IDX_W-1:0];
  wire [SUB_IDX_W-1:0] stage_sub = stage_wr_sub[SUB_IDX_W-1:0];
  wire [SUB_IDX_W-1:0] rem_sub   = rem_wr_sub[SUB_IDX_W-1:0];

  // ==========================================================================
  // Append toggles
  // ==========================================================================
  // The second append waits one cycle in the buffer and is written in the
  // phase 1 cycle, which no other write of this RAM uses.
  /* verilator lint_off PINCONNECTEMPTY */
  etm_sch_ram_buf #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(3)
  ) u_app (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (rd_en),
      .rd_addr    (read_sub),
      .rd_data    (app_rd),
      .wr_en      (init_active || app_wr_en),
      .wr_addr    (init_active ? init_sub : app_sub),
      .wr_data    (init_active ? 3'b000 : app_wr_data),
      .buf_wr_en  (!init_active && stage_wr_en),
      .buf_wr_addr(stage_sub),
      .buf_wr_data(stage_wr_data),
      .buf_valid  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Removal toggles
  // ==========================================================================
  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(3)
  ) u_rem (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(read_sub),
      .rd_data(rem_rd),
      .wr_en  (init_active || rem_wr_en),
      .wr_addr(init_active ? init_sub : rem_sub),
      .wr_data(init_active ? 3'b000 : rem_wr_data)
  );

endmodule
