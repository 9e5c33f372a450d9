// ============================================================================
// etm_ecc_enc.v : SECDED encoder, extended Hamming code
// ============================================================================
// The code word is {overall parity, check bits, data}. Data bit k sits at
// the k-th Hamming position that is not a power of two, so check bit i is
// the parity of the data bits whose position has bit i set.

module etm_ecc_enc (
    data,
    code
);

  parameter integer DATA_W = 32;

  `include "etm_ecc.vh"

  localparam integer CHECK_W = ecc_check_bits(DATA_W);
  localparam integer CODE_W = DATA_W + CHECK_W + 1;
  localparam integer LAST_POSITION = DATA_W + CHECK_W;

  input wire [DATA_W-1:0] data;
  output wire [CODE_W-1:0] code;

  reg     [CHECK_W-1:0] check;
  integer               position;
  integer               k;

  // Check bits: XOR of the positions of the set data bits
  always @(*) begin
    check = {CHECK_W{1'b0}};
    k     = 0;
    for (position = 3; position <= LAST_POSITION; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        if (data[k]) begin
          check = check ^ position[CHECK_W-1:0];
        end
        k = k + 1;
      end
    end
  end

  assign code = {^{check, data}, check, data};

endmodule
