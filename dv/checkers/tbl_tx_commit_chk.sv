// Transmit commit checker

module tbl_tx_commit_chk (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire pk_flit_valid,
    input wire pk_flit_ready,
    input wire rp_replay_valid,
    input wire rp_replay_active,
    input wire rp_space,
    input wire [9:0] rp_next_seq,
    input wire cm_replay_take,
    input wire cm_store_valid,
    input wire cm_store_beat,
    input wire [9:0] cm_store_seq,
    input wire [2:0] cm_store_type,
    input wire cm_draw_valid,
    input wire [2:0] cm_draw_type,
    input wire rx_nak_pending,
    input wire cm_nak_sent,
    input wire pcs_tx_valid,
    input wire pcs_tx_ready,
    input wire pcs_tx_sof,
    input wire [1023:0] pcs_tx_data,
    input wire [1:0] cm_fill_q
);

  // Count failures, so a testbench can fold them into its own result
  int failures = 0;

  task automatic fail(input string name);
    failures++;
    $error("%m: %s", name);
  endtask

  localparam [2:0] FT_DATA = 3'd1;

  // Track which beat of a flit the PCS sees next
  reg expect_beat1_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) expect_beat1_q <= 1'b0;
    else if (pcs_tx_valid && pcs_tx_ready) expect_beat1_q <= pcs_tx_sof;
  end

  // Nothing offered while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pcs_tx_valid && !cm_draw_valid && !pk_flit_ready &&
                   !cm_store_valid && !cm_replay_take)
  else fail("a_reset_quiet");

  // PCS handshake and beat pairing
  wire [1024:0] pcs_beat = {pcs_tx_sof, pcs_tx_data};

  a_pcs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcs_tx_valid && !pcs_tx_ready |=> pcs_tx_valid && $stable(
      pcs_beat
  ))
  else fail("a_pcs_hold");
  a_pcs_sof :
  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_valid |-> pcs_tx_sof == !expect_beat1_q)
  else fail("a_pcs_sof");

  // Draws and the choice
  a_draw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cm_draw_valid |=> !cm_draw_valid)
  else fail("a_draw_spacing");
  a_draw_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) lc_flush |-> !cm_draw_valid)
  else fail("a_draw_not_in_flush");
  a_take_is_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_replay_take |-> rp_replay_valid && cm_draw_valid && cm_draw_type == FT_DATA)
  else fail("a_take_is_data");
  a_take_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_draw_valid && rp_replay_valid && cm_draw_type == FT_DATA |-> cm_replay_take)
  else fail("a_take_first");
  a_ready_only_with_draw :
  assert property (@(posedge clk) disable iff (!rst_n) pk_flit_ready |-> cm_draw_valid)
  else fail("a_ready_only_with_draw");
  a_new_data_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_flit_ready |-> rp_space && !rp_replay_active && !rp_replay_valid)
  else fail("a_new_data_waits");
  a_new_data_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_flit_valid && pk_flit_ready |-> cm_draw_type == FT_DATA)
  else fail("a_new_data_type");
  a_nak_once :
  assert property (@(posedge clk) disable iff (!rst_n) cm_nak_sent |-> rx_nak_pending && cm_draw_valid)
  else fail("a_nak_once");

  // Store beats in consecutive cycles, beat 0 with the next sequence number
  a_store_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_store_valid && !cm_store_beat |=> (cm_store_valid && cm_store_beat) || lc_flush)
  else fail("a_store_pair");
  a_store_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n) cm_store_valid && cm_store_beat |-> $past(
      cm_store_valid && !cm_store_beat
  ))
  else fail("a_store_beat1");
  a_store_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_store_valid && !cm_store_beat |-> cm_store_seq == rp_next_seq &&
      cm_store_type == FT_DATA)
  else fail("a_store_seq");

  // Flit entries never overfill
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n) cm_draw_valid |-> cm_fill_q < 2'd3)
  else fail("a_fill");

endmodule

bind tbl_tx_commit tbl_tx_commit_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lc_flush        (lc_flush),
    .pk_flit_valid   (pk_flit_valid),
    .pk_flit_ready   (pk_flit_ready),
    .rp_replay_valid (rp_replay_valid),
    .rp_replay_active(rp_replay_active),
    .rp_space        (rp_space),
    .rp_next_seq     (rp_next_seq),
    .cm_replay_take  (cm_replay_take),
    .cm_store_valid  (cm_store_valid),
    .cm_store_beat   (cm_store_beat),
    .cm_store_seq    (cm_store_data[17:8]),
    .cm_store_type   (cm_store_data[2:0]),
    .cm_draw_valid   (cm_draw_valid),
    .cm_draw_type    (cm_draw_type),
    .rx_nak_pending  (rx_nak_pending),
    .cm_nak_sent     (cm_nak_sent),
    .pcs_tx_valid    (pcs_tx_valid),
    .pcs_tx_ready    (pcs_tx_ready),
    .pcs_tx_sof      (pcs_tx_sof),
    .pcs_tx_data     (pcs_tx_data),
    .cm_fill_q       (cm_fill_q)
);
