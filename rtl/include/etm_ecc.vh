// ============================================================================
// etm_ecc.vh : SECDED code sizing
// ============================================================================
// Included inside the module body of the ECC parts, which declare DATA_W.

// Hamming check bits for DATA_W data bits, overall parity not counted
function integer ecc_check_bits;
  input integer width;
  integer bits;
  begin
    bits = 2;
    while ((1 << bits) < width + bits + 1) begin
      bits = bits + 1;
    end
    ecc_check_bits = bits;
  end
endfunction
