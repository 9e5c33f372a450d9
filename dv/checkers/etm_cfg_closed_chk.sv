// ============================================================================
// etm_cfg_closed_chk.sv : closed-node list checker
// ============================================================================

module etm_cfg_closed_chk #(
    parameter int LEVELS  = 3,
    parameter int SLOTS   = 8,
    parameter int INDEX_W = 16
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire [           LEVELS*SLOTS-1:0] list_valid,
    input wire [   LEVELS*SLOTS*INDEX_W-1:0] list_index,
    input wire [                 LEVELS-1:0] close_valid,
    input wire [         LEVELS*INDEX_W-1:0] close_index
);

  // A node is listed at most once per level
  function automatic bit repeated(input logic [LEVELS*SLOTS-1:0] valid,
                                  input logic [LEVELS*SLOTS*INDEX_W-1:0] index);
    for (int l = 0; l < LEVELS; l++)
      for (int a = 0; a < SLOTS; a++)
        for (int b = a + 1; b < SLOTS; b++)
          if (valid[l*SLOTS+a] && valid[l*SLOTS+b] &&
              index[(l*SLOTS+a)*INDEX_W+:INDEX_W] == index[(l*SLOTS+b)*INDEX_W+:INDEX_W])
            return 1'b1;
    return 1'b0;
  endfunction

  // A closing is listed in the next cycle unless its level was full
  function automatic bit listed(input int l, input logic [INDEX_W-1:0] node,
                                input logic [LEVELS*SLOTS-1:0] valid,
                                input logic [LEVELS*SLOTS*INDEX_W-1:0] index);
    for (int s = 0; s < SLOTS; s++)
      if (valid[l*SLOTS+s] && index[(l*SLOTS+s)*INDEX_W+:INDEX_W] == node) return 1'b1;
    return 1'b0;
  endfunction

  a_listed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !repeated(list_valid, list_index))
  else $error("a node is listed twice at one level");

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    a_closing_listed :
    assert property (@(posedge clk) disable iff (!rst_n)
        close_valid[l] && !(&list_valid[l*SLOTS+:SLOTS]) |=>
        listed(l, $past(close_index[l*INDEX_W+:INDEX_W]), list_valid, list_index))
    else $error("a closing at level %0d is not listed", l);
  end

endmodule

bind etm_cfg_closed etm_cfg_closed_chk #(
    .LEVELS (CLOSED_LEVELS),
    .SLOTS  (CLOSED_SLOTS),
    .INDEX_W(ECC_ADDR_W)
) u_cfg_closed_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .list_valid (list_valid),
    .list_index (list_index),
    .close_valid(close_valid),
    .close_index(close_index)
);
