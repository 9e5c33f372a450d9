// ============================================================================
// etm_ram.v : one-read one-write RAM wrapper
// ============================================================================
// Registered read with one cycle of latency. A read and a write of the same
// address in one cycle return the old data, so callers forward where needed.

module etm_ram #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output reg  [WIDTH-1:0]         rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data
);

  // Arrays over 4,096 bits go to macros in a layout build. A build point can
  // lower the bound with ETM_RAM_MACRO_BITS.
`ifdef ETM_ASAP7_MACROS
`ifdef ETM_RAM_MACRO_BITS
  localparam integer MACRO_BITS = `ETM_RAM_MACRO_BITS;
`else
  localparam integer MACRO_BITS = 4096;
`endif
  localparam integer USE_MACRO = (DEPTH * WIDTH > MACRO_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
`ifdef ETM_ASAP7_MACROS
      wire [WIDTH-1:0] macro_rd_data;

      etm_ram_asap7 #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_macro (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(macro_rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );

      always @(*) begin
        rd_data = macro_rd_data;
      end
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end
    end
  endgenerate

endmodule
