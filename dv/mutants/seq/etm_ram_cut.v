// ============================================================================
// etm_ram_cut.v : RAM wrapper cut with free read data
// ============================================================================

module etm_ram #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0]         rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data
);

  // Left undriven, so the proof makes it a free input. The miter ties it
  // between the two copies.
  wire [WIDTH-1:0] cut_data;

  assign rd_data = cut_data;

endmodule
