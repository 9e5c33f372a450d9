// ============================================================================
// etm_sch_ram.v : scheduler RAM with write forwarding
// ============================================================================

module etm_sch_ram #(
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

  localparam integer ADDR_W = $clog2(DEPTH);

  wire [WIDTH-1:0] ram_data;

  etm_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // The wrapper returns old data on a same-cycle collision, so the write of
  // the read cycle is kept and returned instead. The addresses are compared
  // in the cycle after the read, which keeps a late write address off the
  // path into the register.
  reg              bypass_q;
  reg [ADDR_W-1:0] bypass_addr_q;
  reg [ADDR_W-1:0] read_addr_q;
  reg [WIDTH-1:0]  bypass_data_q;

  always @(posedge clk) begin
    if (rd_en) begin
      bypass_q      <= wr_en;
      bypass_addr_q <= wr_addr;
      read_addr_q   <= rd_addr;
      bypass_data_q <= wr_data;
    end
  end

  assign rd_data = (bypass_q && (bypass_addr_q == read_addr_q)) ? bypass_data_q : ram_data;

endmodule
