// ============================================================================
// etm_sch_ram_2w.v : scheduler RAM with two write ports
// ============================================================================

module etm_sch_ram_2w #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0]         rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data,
    input  wire                     second_wr_en,
    input  wire [$clog2(DEPTH)-1:0] second_wr_addr,
    input  wire [WIDTH-1:0]         second_wr_data
);

  // ==========================================================================
  // One bank per write port
  // ==========================================================================
  wire [WIDTH-1:0] first_data;
  wire [WIDTH-1:0] second_data;

  etm_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_first (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(first_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  etm_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_second (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(second_data),
      .wr_en  (second_wr_en),
      .wr_addr(second_wr_addr),
      .wr_data(second_wr_data)
  );

  // ==========================================================================
  // Live value table
  // ==========================================================================
  // One bit per word names the bank written last. The second port wins when
  // both ports write one word in the same cycle. The table is written by the
  // initialization sweep like every bank, so no word relies on its reset.
  reg [DEPTH-1:0] live_q;
  reg             live_rd_q;

  always @(posedge clk) begin
    if (wr_en) begin
      live_q[wr_addr] <= 1'b0;
    end
    if (second_wr_en) begin
      live_q[second_wr_addr] <= 1'b1;
    end
    if (rd_en) begin
      live_rd_q <= live_q[rd_addr];
    end
  end

  // ==========================================================================
  // Forwarding of a write in the read cycle
  // ==========================================================================
  reg              bypass_q;
  reg  [WIDTH-1:0] bypass_data_q;

  always @(posedge clk) begin
    if (rd_en) begin
      bypass_q      <= (wr_en && (wr_addr == rd_addr)) ||
                       (second_wr_en && (second_wr_addr == rd_addr));
      bypass_data_q <= (second_wr_en && (second_wr_addr == rd_addr)) ? second_wr_data : wr_data;
    end
  end

  assign rd_data = bypass_q ? bypass_data_q : (live_rd_q ? second_data : first_data);

endmodule
