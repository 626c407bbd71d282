// Transmit slot aligner checker

module tbl_tx_align_chk #(
    parameter int GQ_DEPTH = 16,
    parameter int GQ_CNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [1:0] gnt_valid,
    input logic grant_room,
    input logic [GQ_CNT_W-1:0] gq_count_q,
    input logic [1:0] gq_push,
    input logic [1:0] gq_pop,
    input logic [5:0] fill_q,
    input logic fetch_valid_q,
    input logic pack_take,
    input logic emit,
    input logic out_valid_q,
    input logic pk_flit_ready,
    input logic [29:0] out_kinds_q
);

  // Grant queue
  a_gq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(gq_count_q) + 32'(gq_push) <= GQ_DEPTH)
  else $error("grant queue overflow");

  a_gq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) GQ_CNT_W'(gq_pop) <= gq_count_q)
  else $error("grant queue underflow");

  a_gnt_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) gnt_valid != 2'b00 |-> $past(
      grant_room
  ))
  else $error("grant without room in the grant queue");

  // Pack stage
  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= 6'd23)
  else $error("open flit holds more than 23 slots");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      emit |-> !out_valid_q || pk_flit_ready)
  else $error("flit overwritten before it was taken");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pack_take |-> fetch_valid_q)
  else $error("pack stage took an empty fetch");

  // Empty slots only at the end of a flit
  logic kinds_packed;
  always_comb begin
    logic seen_empty;
    seen_empty   = 1'b0;
    kinds_packed = 1'b1;
    for (int s = 0; s < 15; s++) begin
      if (out_kinds_q[2*s+:2] == 2'd0) seen_empty = 1'b1;
      else if (seen_empty) kinds_packed = 1'b0;
    end
  end

  a_kinds_packed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q |-> kinds_packed)
  else $error("used slot after an empty slot");

endmodule

bind tbl_tx_align tbl_tx_align_chk #(
    .GQ_DEPTH(GQ_DEPTH),
    .GQ_CNT_W(GQ_CNT_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .gnt_valid    (gnt_valid),
    .grant_room   (grant_room),
    .gq_count_q   (gq_count_q),
    .gq_push      (gq_push),
    .gq_pop       (gq_pop),
    .fill_q       (fill_q),
    .fetch_valid_q(fetch_valid_q),
    .pack_take    (pack_take),
    .emit         (emit),
    .out_valid_q  (out_valid_q),
    .pk_flit_ready(pk_flit_ready),
    .out_kinds_q  (out_kinds_q)
);
