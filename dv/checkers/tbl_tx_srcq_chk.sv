// Transmit source queue checker

module tbl_tx_srcq_chk #(
    parameter int DEPTH = 6,
    parameter int CNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic wr_valid,
    input logic wr_ready,
    input logic [3:0] wr_nslots,
    input logic wr_eom,
    input logic wr_fire,
    input logic [1:0] rd_pop,
    input logic desc_pop,
    input logic desc_push,
    input logic [CNT_W-1:0] row_count_q,
    input logic [CNT_W-1:0] desc_count_q,
    input logic [1:0] msg_rows_q,
    input logic in_msg_q,
    input logic [DEPTH-1:0] wr_oh_q,
    input logic [DEPTH-1:0] rd_oh_q,
    input logic [DEPTH-1:0] rd_next_oh_q
);

  a_row_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_fire |-> row_count_q < CNT_W'(DEPTH))
  else $error("source queue written while full");

  a_row_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) CNT_W'(rd_pop) <= row_count_q)
  else $error("source queue read past its rows");

  a_desc_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      desc_push |-> desc_count_q < CNT_W'(DEPTH) || desc_pop)
  else $error("descriptor queue overflow");

  a_desc_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) desc_pop |-> desc_count_q != '0)
  else $error("descriptor popped from an empty queue");

  a_desc_rows :
  assert property (@(posedge clk) disable iff (!rst_n || flush) desc_count_q <= row_count_q)
  else $error("more complete messages than rows");

  // Source row rules
  a_row_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_fire && !wr_eom |-> wr_nslots == 4'd8)
  else $error("a row other than the last of its message is not full");

  a_row_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_fire |-> wr_nslots != 4'd0 && wr_nslots <= 4'd8)
  else $error("row slot count out of range");

  a_msg_rows :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_fire && in_msg_q |-> msg_rows_q < 2'd3)
  else $error("message longer than three rows");

  // One-hot pointers
  a_pointers_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(wr_oh_q) && $onehot(rd_oh_q))
  else $error("row pointer not one-hot");

  a_next_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_next_oh_q == {rd_oh_q[DEPTH-2:0], rd_oh_q[DEPTH-1]})
  else $error("second row pointer out of step");

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !wr_ready)
  else $error("source ready in reset");

endmodule

bind tbl_tx_srcq tbl_tx_srcq_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready),
    .wr_nslots   (wr_nslots),
    .wr_eom      (wr_eom),
    .wr_fire     (wr_fire),
    .rd_pop      (rd_pop),
    .desc_pop    (desc_pop),
    .desc_push   (desc_push),
    .row_count_q (row_count_q),
    .desc_count_q(desc_count_q),
    .msg_rows_q  (msg_rows_q),
    .in_msg_q    (in_msg_q),
    .wr_oh_q     (wr_oh_q),
    .rd_oh_q     (rd_oh_q),
    .rd_next_oh_q(rd_next_oh_q)
);
