// Outbound bridge FIFO checker

module tbl_axi_out_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && push |-> !full || pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && pop |-> !empty);

endmodule

bind tbl_axi_out_fifo tbl_axi_out_fifo_chk u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
