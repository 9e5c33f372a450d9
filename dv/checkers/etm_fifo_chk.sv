// ============================================================================
// etm_fifo_chk.sv : FIFO handshake checker
// ============================================================================

module etm_fifo_chk (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire pop,
    input wire empty,
    input wire full
);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
    else $error("FIFO push while full");

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
    else $error("FIFO pop while empty");

endmodule

bind etm_fifo etm_fifo_chk u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
