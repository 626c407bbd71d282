// tbl_link_ctrl

module tbl_link_ctrl (
    input wire clk,
    input wire rst_n,
    input wire rx_flit_good,
    input wire [2:0] rx_flit_type,
    input wire rx_flit_linkup,
    input wire rx_flit_init_ack,
    input wire rp_link_fail,
    input wire cfg_restart,
    input wire [15:0] cfg_init_quiet,
    output wire lc_up,
    output wire lc_initializing,
    output wire lc_failed,
    output wire lc_send_init,
    output wire lc_init_ack,
    output wire lc_rx_open,
    output wire lc_flush,
    output wire ev_peer_reset
);

  assign lc_up = 1'b0;
  assign lc_initializing = 1'b0;
  assign lc_failed = 1'b0;
  assign lc_send_init = 1'b0;
  assign lc_init_ack = 1'b0;
  assign lc_rx_open = 1'b0;
  assign lc_flush = 1'b0;
  assign ev_peer_reset = 1'b0;

endmodule
