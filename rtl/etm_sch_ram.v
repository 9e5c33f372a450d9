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

  wire [WIDTH-1:0] ram_data;
  reg              bypass_q;
  reg  [WIDTH-1:0] bypass_data_q;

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

  // The wrapper returns old data on a same-cycle collision. Capture the
  // write instead so a read issued in the write cycle sees the new value.
  always @(posedge clk) begin
    if (rd_en) begin
      bypass_q      <= wr_en && (wr_addr == rd_addr);
      bypass_data_q <= wr_data;
    end
  end

  assign rd_data = bypass_q ? bypass_data_q : ram_data;

endmodule
