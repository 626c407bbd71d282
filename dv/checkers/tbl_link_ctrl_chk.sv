// Link control checker

module tbl_link_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic rx_flit_good,
    input logic [2:0] rx_flit_type,
    input logic rx_flit_init_ack,
    input logic rp_link_fail,
    input logic cfg_restart,
    input logic [15:0] cfg_init_quiet,
    input logic lc_up,
    input logic lc_initializing,
    input logic lc_failed,
    input logic lc_send_init,
    input logic lc_init_ack,
    input logic lc_rx_open,
    input logic lc_flush,
    input logic ev_peer_reset,
    input logic [4:0] lc_state_q
);

  localparam logic [2:0] FT_INIT = 3'd4;

  // Count cycles since the last flush and keep the quiet length it took
  logic [16:0] since_flush_q;
  logic [15:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_flush_q <= '0;
      quiet_q <= '0;
    end else if (lc_flush) begin
      since_flush_q <= 17'd1;
      quiet_q <= cfg_init_quiet;
    end else if (since_flush_q != '1) begin
      since_flush_q <= since_flush_q + 17'd1;
    end
  end

  // Check the state encoding and the outputs
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(lc_state_q));
  a_up_open :
  assert property (@(posedge clk) disable iff (!rst_n) lc_up |-> lc_rx_open);
  a_ack_open :
  assert property (@(posedge clk) disable iff (!rst_n) lc_init_ack |-> lc_rx_open && !lc_up);
  a_send_init :
  assert property (@(posedge clk) disable iff (!rst_n) lc_send_init == !lc_up);
  a_initializing :
  assert property (@(posedge clk) disable iff (!rst_n) lc_initializing == !lc_up);

  // Check flush and re-initialization
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush && !rp_link_fail && !cfg_restart |=> !lc_flush);
  a_flush_closed :
  assert property (@(posedge clk) disable iff (!rst_n) lc_flush |-> !lc_rx_open && !lc_up);
  a_fail_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rp_link_fail |=> lc_flush && lc_failed);
  a_restart_flush :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_restart |=> lc_flush);
  a_peer_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_up && rx_flit_good && rx_flit_type == FT_INIT && !rx_flit_init_ack |=>
      lc_flush && ev_peer_reset);
  a_peer_reset_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ev_peer_reset |-> lc_flush);
  a_down_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(lc_up) |-> lc_flush);
  a_stale_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_up && rx_flit_good && rx_flit_type == FT_INIT && rx_flit_init_ack &&
      !rp_link_fail && !cfg_restart |=> lc_up);

  // Check the quiet period and coming up
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_rx_open |-> since_flush_q > {1'b0, quiet_q});
  a_open_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lc_rx_open
  ) |-> $past(
      rx_flit_good && rx_flit_type == FT_INIT
  ));
  a_up_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lc_up) |-> $past(rx_flit_good));
  a_failed_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(lc_failed) |-> lc_up);

endmodule

bind tbl_link_ctrl tbl_link_ctrl_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_flit_good    (rx_flit_good),
    .rx_flit_type    (rx_flit_type),
    .rx_flit_init_ack(rx_flit_init_ack),
    .rp_link_fail    (rp_link_fail),
    .cfg_restart     (cfg_restart),
    .cfg_init_quiet  (cfg_init_quiet),
    .lc_up           (lc_up),
    .lc_initializing (lc_initializing),
    .lc_failed       (lc_failed),
    .lc_send_init    (lc_send_init),
    .lc_init_ack     (lc_init_ack),
    .lc_rx_open      (lc_rx_open),
    .lc_flush        (lc_flush),
    .ev_peer_reset   (ev_peer_reset),
    .lc_state_q      (lc_state_q)
);
