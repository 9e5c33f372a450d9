// ============================================================================
// etm_fv_ecc_inv.sv : every word of a protected RAM is a code word
// ============================================================================
// A strengthening invariant of the inductive proofs. After the clear every
// stored word is the code word of its data bits, no correction waits and a
// word read out is a code word, so no read ever reports an error and the
// decoded data is the stored one. During the clear the words already swept
// are zero, which is the code word of zero.

/* verilator lint_off UNUSEDSIGNAL */
module etm_fv_ecc_inv #(
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 16,
    parameter integer CODE_W = 22,
    parameter integer ADDR_W = 3
) (
    input  wire [DEPTH*CODE_W-1:0] words,
    input  wire                    clearing,
    input  wire [      ADDR_W-1:0] clear_addr,
    input  wire                    fix_valid,
    input  wire                    reading,
    input  wire [      CODE_W-1:0] read_code,
    output reg                     ok
);

  localparam integer PORT_W = CODE_W;

  wire [CODE_W-1:0] code[0:DEPTH-1];
  wire [CODE_W-1:0] read_enc;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_word
      etm_ecc_enc #(
          .DATA_W(WIDTH)
      ) u_enc (
          .data(words[g*PORT_W+:WIDTH]),
          .code(code[g])
      );
    end
  endgenerate

  etm_ecc_enc #(
      .DATA_W(WIDTH)
  ) u_read_enc (
      .data(read_code[WIDTH-1:0]),
      .code(read_enc)
  );

  integer i;

  always @(*) begin
    ok = !fix_valid && (!reading || read_code[CODE_W-1:0] == read_enc);
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (clearing) begin
        if (i < clear_addr && words[i*PORT_W+:CODE_W] != {CODE_W{1'b0}}) ok = 1'b0;
      end else if (words[i*PORT_W+:CODE_W] != code[i]) begin
        ok = 1'b0;
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
