// Receive checker checker

module tbl_rx_check_chk (
    input logic clk,
    input logic rst_n,
    input logic pcs_rx_valid,
    input logic lc_rx_open,
    input logic lc_flush,
    input logic rx_flit_good,
    input logic [2:0] rx_flit_type,
    input logic pr_ack_valid,
    input logic rc_valid,
    input logic [15:0] rc_mask,
    input logic [127:0] rc_cnt,
    input logic rc_sync_valid,
    input logic rc_init_valid,
    input logic ru_valid,
    input logic ru_beat,
    input logic [29:0] ru_kinds,
    input logic [9:0] rx_ack_seq,
    input logic rx_nak_pending,
    input logic cm_nak_sent,
    input logic ev_crc,
    input logic ev_seq
);

  localparam logic [2:0] FT_DATA = 3'd1;
  localparam logic [2:0] FT_SYNC = 3'd3;
  localparam logic [2:0] FT_INIT = 3'd4;

  // Find lanes with a count but no mask bit
  logic lanes_clean;

  always_comb begin
    lanes_clean = 1'b1;
    for (int i = 0; i < 16; i++) begin
      if (!rc_mask[i] && rc_cnt[8*i+:8] != 8'd0) lanes_clean = 1'b0;
    end
  end

  // Remember the last cycle's expected number and flush
  logic [9:0] ack_last_q;
  logic flush_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_last_q   <= '0;
      flush_last_q <= 1'b0;
    end else begin
      ack_last_q   <= rx_ack_seq;
      flush_last_q <= lc_flush;
    end
  end

  // Check the beats toward the unpacker
  a_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ru_valid && !ru_beat |=> (ru_valid && ru_beat) || lc_flush);
  a_beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) ru_valid && ru_beat |-> $past(
      ru_valid && !ru_beat
  ));
  a_kinds_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ru_valid && ru_beat |-> $stable(ru_kinds));
  a_beat0_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ru_valid && !ru_beat |-> rx_flit_good && rx_flit_type == FT_DATA && pr_ack_valid);

  // Check that results come one flit at a time and agree with each other
  a_flit_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_flit_good || ev_crc |=> !rx_flit_good && !ev_crc);
  a_good_or_crc :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_flit_good && ev_crc));
  a_ack_credit :
  assert property (@(posedge clk) disable iff (!rst_n) pr_ack_valid == rc_valid);
  a_ack_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_ack_valid || rc_sync_valid |-> rx_flit_good && $past(
      lc_rx_open && !lc_flush
  ));
  a_sync_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_sync_valid |-> rx_flit_type == FT_SYNC && !pr_ack_valid);
  a_init_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_init_valid |-> rx_flit_good && rx_flit_type == FT_INIT);
  a_lanes_clean :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> lanes_clean);

  // Check the expected number and the NAK state
  a_seq_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_seq && !lc_flush |-> pr_ack_valid && rx_flit_type == FT_DATA && !ru_valid);
  a_expected_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush_last_q && rx_ack_seq != ack_last_q |->
      rx_ack_seq == ack_last_q + 10'd1 && (lc_flush || (ru_valid && !ru_beat)));
  a_expected_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush |=> rx_ack_seq == 10'd0 && !rx_nak_pending);
  a_nak_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_nak_pending && !cm_nak_sent && !lc_flush |=> rx_nak_pending);
  a_nak_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rx_nak_pending) |-> ev_seq);

  // Keep valids known
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pcs_rx_valid, ru_valid}));

endmodule

bind tbl_rx_check tbl_rx_check_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pcs_rx_valid  (pcs_rx_valid),
    .lc_rx_open    (lc_rx_open),
    .lc_flush      (lc_flush),
    .rx_flit_good  (rx_flit_good),
    .rx_flit_type  (rx_flit_type),
    .pr_ack_valid  (pr_ack_valid),
    .rc_valid      (rc_valid),
    .rc_mask       (rc_mask),
    .rc_cnt        (rc_cnt),
    .rc_sync_valid (rc_sync_valid),
    .rc_init_valid (rc_init_valid),
    .ru_valid      (ru_valid),
    .ru_beat       (ru_beat),
    .ru_kinds      (ru_kinds),
    .rx_ack_seq    (rx_ack_seq),
    .rx_nak_pending(rx_nak_pending),
    .cm_nak_sent   (cm_nak_sent),
    .ev_crc        (ev_crc),
    .ev_seq        (ev_seq)
);
