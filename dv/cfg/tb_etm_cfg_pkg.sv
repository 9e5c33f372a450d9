// ============================================================================
// tb_etm_cfg_pkg.sv : shared types and reference reciprocal
// ============================================================================

package tb_etm_cfg_pkg;

  typedef struct {
    longint unsigned start_cycle;
    longint unsigned done_cycle;
    bit              write;
    bit [3:0]        id;
    bit [15:0]       index;
    bit [127:0]      wdata;
    bit [15:0]       recip_peak;
    bit [15:0]       recip_commit;
    bit [127:0]      rdata;
    bit              busy;
  } table_request_t;

  // (2048 + F') 2^(E' - 19) x (2048 + F) 2^(E - 29) >= 1, compared as integers
  function automatic bit recip_covers(int unsigned recip_code, int unsigned rate_code);
    longint unsigned product;
    int shift;
    product = longint'(2048 + (recip_code & 11'h7FF)) * longint'(2048 + (rate_code & 11'h7FF));
    shift   = 48 - int'(recip_code >> 11) - int'(rate_code >> 11);
    if (shift <= 0) return 1'b1;
    return product >= (64'd1 << shift);
  endfunction

  // Smallest reciprocal code at or above 1 / rate, by bisection over the codes
  function automatic bit [15:0] recip_reference(int unsigned rate_code);
    int unsigned low, high, middle;
    if ((rate_code >> 11) == 0) return 16'hFFFF;
    if ((rate_code >> 11) == 31) return 16'h0000;
    low  = 16'h0800;
    high = 16'hF7FF;
    if (!recip_covers(high, rate_code)) return 16'hFFFF;
    while (low < high) begin
      middle = (low + high) / 2;
      if (recip_covers(middle, rate_code)) high = middle;
      else low = middle + 1;
    end
    return low[15:0];
  endfunction

endpackage
