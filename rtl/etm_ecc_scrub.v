// ============================================================================
// etm_ecc_scrub.v : ECC scrub address walker
// ============================================================================

module etm_ecc_scrub (
    clk,
    rst_n,
    enable,
    spare,
    scrub_rd,
    scrub_addr,
    pass_done
);

  parameter integer DEPTH = 1024;

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire spare;
  output wire scrub_rd;
  output reg [ADDR_W-1:0] scrub_addr;
  output reg pass_done;

  assign scrub_rd = enable && spare;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_addr <= {ADDR_W{1'b0}};
      pass_done  <= 1'b0;
    end else begin
      pass_done <= scrub_rd && (scrub_addr == LAST);
      if (scrub_rd) begin
        scrub_addr <= (scrub_addr == LAST) ? {ADDR_W{1'b0}} : scrub_addr + 1'b1;
      end
    end
  end

endmodule
