// Transmit source queue checker

module tbl_tx_srcq_chk #(
    parameter int DEPTH = 6,
    parameter int CNT_W = 3,
    parameter int PTR_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic wr_valid,
    input logic [3:0] wr_nslots,
    input logic [7:0] wr_hdr,
    input logic [1:0] hdr_op,
    input logic wr_eom,
    input logic wr_fire,
    input logic [1:0] rd_pop,
    input logic desc_pop,
    input logic [CNT_W-1:0] desc_count_d,
    input logic [CNT_W-1:0] row_count_q,
    input logic [1:0] rd_pop_q,
    input logic [CNT_W-1:0] desc_count_q,
    input logic [1:0] msg_rows_q,
    input logic in_msg_q,
    input logic [PTR_W-1:0] wr_slot_q,
    input logic [PTR_W-1:0] st_slot_q,
    input logic [PTR_W-1:0] rd_slot_q,
    input logic [PTR_W-1:0] rd_next_slot_q,
    input logic [2:0] st_count_q,
    input logic [3:0] st_stored_q,
    input logic [1:0] st_valid,
    input logic [1:0] st_take,
    input logic wr_ready
);

  // Stage entries follow the row slots modulo four
  initial begin
    if (DEPTH % 4 != 0) $fatal(1, "source queue depth %0d is not a multiple of four", DEPTH);
  end

  // The row count takes the last cycle's fetches a cycle late
  int rows_held;
  assign rows_held = 32'(row_count_q) - 32'(rd_pop_q);

  a_row_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rows_held >= 0)
  else $error("row count below the rows fetched in the last cycle");

  a_row_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wr_fire |-> rows_held < DEPTH)
  else $error("source queue written while full");

  a_row_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) 32'(rd_pop) <= rows_held)
  else $error("source queue read past its rows");

  // At most two descriptors are counted in a cycle
  int desc_push;
  assign desc_push = 32'(desc_count_d) - 32'(desc_count_q) + 32'(desc_pop);

  a_desc_push :
  assert property (@(posedge clk) disable iff (!rst_n || flush) desc_push >= 0 && desc_push <= 2)
  else $error("descriptor count moved by %0d", desc_push);

  a_desc_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) 32'(desc_count_d) <= DEPTH)
  else $error("descriptor queue overflow");

  a_desc_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) desc_pop |-> desc_count_q != '0)
  else $error("descriptor popped from an empty queue");

  a_desc_rows :
  assert property (@(posedge clk) disable iff (!rst_n || flush) 32'(desc_count_q) <= rows_held)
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

  // A row of write responses marks every slot past slot 0
  a_write_rsp_marks :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_fire && !in_msg_q && hdr_op == 2'd3 |->
      &(wr_hdr[7:1] | ~(((8'd1 << wr_nslots) - 8'd1) >> 1)))
  else $error("row of write responses with an unmarked header");

  // Slot pointers
  a_pointers_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wr_slot_q) < DEPTH && 32'(st_slot_q) < DEPTH && 32'(rd_slot_q) < DEPTH)
  else $error("row slot pointer out of range");

  a_next_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(rd_next_slot_q) == (32'(rd_slot_q) + 1) % DEPTH)
  else $error("second row pointer out of step");

  // Staged rows go to the row store in order, ahead of their fetch
  a_stage_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush) st_count_q <= 3'd4)
  else $error("more than four staged rows");

  a_stage_slot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(wr_slot_q) == (32'(st_slot_q) + 32'(st_count_q)) % DEPTH)
  else $error("staged rows out of step with the row slots");

  a_stage_take :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (st_take & ~st_valid) == 2'b00)
  else $error("row store took a row that the stage did not offer");

  // Only the two oldest staged rows may be marked as stored
  logic [3:0] head_mask;
  assign head_mask = ((st_count_q > 3'd0) ? 4'(1 << (32'(st_slot_q) % 4)) : 4'd0) |
      ((st_count_q > 3'd1) ? 4'(1 << ((32'(st_slot_q) + 1) % 4)) : 4'd0);

  a_stage_stored :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (st_stored_q & ~head_mask) == 4'd0)
  else $error("a staged row other than the two oldest is marked stored");

  // Two staged rows leave together only when both are in the row store
  a_desc_push_two :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      desc_push == 2 |-> st_count_q >= 3'd2)
  else $error("two descriptors counted with fewer than two staged rows");

  // Only rows already in the row store are fetched
  a_fetch_stored :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(rd_pop) + 32'(st_count_q) <= rows_held)
  else $error("row fetched before it reached the row store");

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !wr_ready)
  else $error("source ready in reset");

endmodule

bind tbl_tx_srcq tbl_tx_srcq_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W),
    .PTR_W(PTR_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .wr_valid      (wr_valid),
    .wr_ready      (wr_ready),
    .wr_nslots     (wr_nslots),
    .wr_hdr        (wr_hdr),
    .hdr_op        (hdr_op),
    .wr_eom        (wr_eom),
    .wr_fire       (wr_fire),
    .rd_pop        (rd_pop),
    .desc_pop      (desc_pop),
    .desc_count_d  (desc_count_d),
    .row_count_q   (row_count_q),
    .rd_pop_q      (rd_pop_q),
    .desc_count_q  (desc_count_q),
    .msg_rows_q    (msg_rows_q),
    .in_msg_q      (in_msg_q),
    .wr_slot_q     (wr_slot_q),
    .st_slot_q     (st_slot_q),
    .rd_slot_q     (rd_slot_q),
    .rd_next_slot_q(rd_next_slot_q),
    .st_count_q    (st_count_q),
    .st_stored_q   (st_stored_q),
    .st_valid      (st_valid),
    .st_take       (st_take)
);
