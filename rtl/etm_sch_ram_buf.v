// ============================================================================
// etm_sch_ram_buf.v : scheduler RAM with a one-entry write buffer
// ============================================================================

module etm_sch_ram_buf #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0]         rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data,
    input  wire                     buf_wr_en,
    input  wire [$clog2(DEPTH)-1:0] buf_wr_addr,
    input  wire [WIDTH-1:0]         buf_wr_data,
    output wire                     buf_valid
);

  localparam integer ADDR_W = $clog2(DEPTH);

  reg              buf_valid_q;
  reg [ADDR_W-1:0] buf_addr_q;
  reg [WIDTH-1:0]  buf_data_q;

  // ==========================================================================
  // Write port
  // ==========================================================================
  // The buffered write takes every cycle in which the port has no write.
  wire              port_en   = wr_en || buf_valid_q;
  wire [ADDR_W-1:0] port_addr = wr_en ? wr_addr : buf_addr_q;
  wire [WIDTH-1:0]  port_data = wr_en ? wr_data : buf_data_q;
  wire [WIDTH-1:0]  ram_data;

  etm_sch_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_data),
      .wr_en  (port_en),
      .wr_addr(port_addr),
      .wr_data(port_data)
  );

  // ==========================================================================
  // Buffer
  // ==========================================================================
  // A port write to the buffered word is the newer one and empties the
  // buffer in its own cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q <= 1'b0;
    end else if (buf_wr_en) begin
      buf_valid_q <= 1'b1;
    end else if (!wr_en || (wr_addr == buf_addr_q)) begin
      buf_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (buf_wr_en) begin
      buf_addr_q <= buf_wr_addr;
      buf_data_q <= buf_wr_data;
    end
  end

  assign buf_valid = buf_valid_q;

  // ==========================================================================
  // Read order
  // ==========================================================================
  // A port write of the read cycle comes first and is forwarded by the RAM
  // wrapper, then a write entering the buffer, then a buffered word that
  // stays in the buffer, then the RAM. The addresses are compared in the
  // cycle after the read.
  reg [ADDR_W-1:0] read_addr_q;
  reg              port_q;
  reg [ADDR_W-1:0] port_addr_q;
  reg              enter_q;
  reg [ADDR_W-1:0] enter_addr_q;
  reg [WIDTH-1:0]  enter_data_q;
  reg              held_q;
  reg [ADDR_W-1:0] held_addr_q;
  reg [WIDTH-1:0]  held_data_q;

  always @(posedge clk) begin
    if (rd_en) begin
      read_addr_q  <= rd_addr;
      port_q       <= port_en;
      port_addr_q  <= port_addr;
      enter_q      <= buf_wr_en;
      enter_addr_q <= buf_wr_addr;
      enter_data_q <= buf_wr_data;
      held_q       <= buf_valid_q && wr_en;
      held_addr_q  <= buf_addr_q;
      held_data_q  <= buf_data_q;
    end
  end

  wire port_hit  = port_q && (port_addr_q == read_addr_q);
  wire enter_hit = enter_q && (enter_addr_q == read_addr_q);
  wire held_hit  = held_q && (held_addr_q == read_addr_q);

  assign rd_data = (port_hit || !(enter_hit || held_hit)) ? ram_data :
                   enter_hit ? enter_data_q : held_data_q;

endmodule
