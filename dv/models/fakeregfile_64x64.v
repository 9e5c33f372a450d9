// ============================================================================
// fakeregfile_64x64.v : simulation model of the ASAP7 register file
// ============================================================================
// The kit ships timing views only. This model reads on the rising edge and
// returns the old word when a read and a write meet on one address.

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [5:0]  raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [5:0]  waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:63];

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Fault injection, called by testbenches through a hierarchical reference
  task flip_bit;
    input integer addr;
    input integer bit_index;
    begin
      mem[addr][bit_index] = !mem[addr][bit_index];
    end
  endtask

endmodule
