// ============================================================================
// etm_ram_asap7.v : RAM wrapper tiled from ASAP7 register-file macros
// ============================================================================

module etm_ram_asap7 #(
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

  localparam integer TILE_DEPTH = 128;
  localparam integer TILE_WIDTH = 64;
  localparam integer ADDR_W     = $clog2(DEPTH);
  localparam integer TILE_ADDR_W = 7;
  localparam integer ROWS       = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLUMNS    = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_WIDTH  = COLUMNS * TILE_WIDTH;

  wire [PAD_WIDTH-1:0] write_padded = {{(PAD_WIDTH - WIDTH){1'b0}}, wr_data};
  wire [PAD_WIDTH-1:0] row_data[0:ROWS-1];
  reg  [ROW_W-1:0]     read_row_q;

  wire [ROW_W-1:0]       read_row;
  wire [ROW_W-1:0]       write_row;
  wire [TILE_ADDR_W-1:0] read_offset;
  wire [TILE_ADDR_W-1:0] write_offset;

  // Address split
  generate
    if (ROWS > 1) begin : g_split
      assign read_row     = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign write_row    = wr_addr[ADDR_W-1:TILE_ADDR_W];
      assign read_offset  = rd_addr[TILE_ADDR_W-1:0];
      assign write_offset = wr_addr[TILE_ADDR_W-1:0];
    end else begin : g_single
      assign read_row     = 1'b0;
      assign write_row    = 1'b0;
      assign read_offset  = {{(TILE_ADDR_W - ADDR_W){1'b0}}, rd_addr};
      assign write_offset = {{(TILE_ADDR_W - ADDR_W){1'b0}}, wr_addr};
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      read_row_q <= read_row;
    end
  end

  // Macro grid
  genvar row;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (read_row == row)),
            .raddr_in (read_offset),
            .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (write_row == row)),
            .waddr_in (write_offset),
            .wdata_in (write_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end
  endgenerate

  assign rd_data = row_data[read_row_q][WIDTH-1:0];

endmodule
