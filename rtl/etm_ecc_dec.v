// ============================================================================
// etm_ecc_dec.v : SECDED decoder and corrector
// ============================================================================

module etm_ecc_dec (
    code,
    data,
    corrected,
    uncorrectable
);

  parameter integer DATA_W = 32;

  `include "etm_ecc.vh"

  localparam integer CHECK_W = ecc_check_bits(DATA_W);
  localparam integer CODE_W = DATA_W + CHECK_W + 1;
  localparam integer LAST_POSITION = DATA_W + CHECK_W;
  localparam [CHECK_W-1:0] LAST_SYNDROME = LAST_POSITION[CHECK_W-1:0];

  input wire [CODE_W-1:0] code;
  output reg [DATA_W-1:0] data;
  output wire corrected;
  output wire uncorrectable;

  wire    [ DATA_W-1:0] stored_data = code[DATA_W-1:0];
  wire    [CHECK_W-1:0] stored_check = code[DATA_W+:CHECK_W];
  wire                  parity_odd = ^code;

  reg     [CHECK_W-1:0] syndrome;
  integer               position;
  integer               k;
  integer               fix_position;
  integer               fix_k;

  // Syndrome
  always @(*) begin
    syndrome = stored_check;
    k        = 0;
    for (position = 3; position <= LAST_POSITION; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        if (stored_data[k]) begin
          syndrome = syndrome ^ position[CHECK_W-1:0];
        end
        k = k + 1;
      end
    end
  end

  // A syndrome past the last position with odd parity is an odd number of
  // flips above one, so it is reported and nothing is corrected.
  wire syndrome_zero = (syndrome == {CHECK_W{1'b0}});
  wire syndrome_past;

  generate
    if (LAST_POSITION < (1 << CHECK_W) - 1) begin : g_spare_syndromes
      assign syndrome_past = (syndrome > LAST_SYNDROME);
    end else begin : g_full_syndromes
      assign syndrome_past = 1'b0;
    end
  endgenerate
  wire single = parity_odd && !syndrome_past;

  assign corrected     = single;
  assign uncorrectable = (!parity_odd && !syndrome_zero) || (parity_odd && syndrome_past);

  // Correction
  always @(*) begin
    data  = stored_data;
    fix_k = 0;
    for (fix_position = 3; fix_position <= LAST_POSITION; fix_position = fix_position + 1) begin
      if ((fix_position & (fix_position - 1)) != 0) begin
        if (single && (syndrome == fix_position[CHECK_W-1:0])) begin
          data[fix_k] = !stored_data[fix_k];
        end
        fix_k = fix_k + 1;
      end
    end
  end

endmodule
