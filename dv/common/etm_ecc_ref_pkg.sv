// ============================================================================
// etm_ecc_ref_pkg.sv : reference SECDED code for the testbenches
// ============================================================================

package etm_ecc_ref_pkg;

  localparam int ECC_MODEL_W = 128;

  function automatic int ecc_ref_check_bits(input int width);
    int bits = 0;
    while ((1 << bits) < width + bits + 1) bits++;
    return bits;
  endfunction

  function automatic int ecc_ref_code_bits(input int width);
    return width + ecc_ref_check_bits(width) + 1;
  endfunction

  // Textbook construction: data in the Hamming positions that are not powers
  // of two, check bit i at position 2^i as the parity of every position with
  // bit i set, overall parity over the whole word. The result is laid out as
  // {overall, check bits, data}.
  function automatic bit [ECC_MODEL_W-1:0] ecc_ref_encode(input bit [ECC_MODEL_W-1:0] data,
                                                          input int width);
    int bits = ecc_ref_check_bits(width);
    int last = width + bits;
    bit hamming[ECC_MODEL_W];
    bit overall = 1'b0;
    bit [ECC_MODEL_W-1:0] code = '0;
    int next = 0;
    for (int position = 1; position <= last; position++) begin
      if ((position & (position - 1)) == 0) hamming[position] = 1'b0;
      else hamming[position] = data[next++];
    end
    for (int i = 0; i < bits; i++) begin
      bit parity = 1'b0;
      for (int position = 1; position <= last; position++) begin
        if (position[i]) parity ^= hamming[position];
      end
      hamming[1<<i] = parity;
    end
    for (int position = 1; position <= last; position++) overall ^= hamming[position];
    for (int k = 0; k < width; k++) code[k] = data[k];
    for (int i = 0; i < bits; i++) code[width+i] = hamming[1<<i];
    code[width+bits] = overall;
    return code;
  endfunction

  // A stored word is clean when it is the code word of its own data bits
  function automatic bit ecc_ref_clean(input bit [ECC_MODEL_W-1:0] word, input int width);
    bit [ECC_MODEL_W-1:0] data = '0;
    bit [ECC_MODEL_W-1:0] code;
    int code_w = ecc_ref_code_bits(width);
    for (int k = 0; k < width; k++) data[k] = word[k];
    code = ecc_ref_encode(data, width);
    for (int k = 0; k < code_w; k++) if (code[k] !== word[k]) return 1'b0;
    return 1'b1;
  endfunction

endpackage
