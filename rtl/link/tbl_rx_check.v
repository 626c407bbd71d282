// tbl_rx_check

module tbl_rx_check (
    input wire clk,
    input wire rst_n,
    input wire pcs_rx_valid,
    input wire pcs_rx_sof,
    input wire [1023:0] pcs_rx_data,
    input wire lc_rx_open,
    input wire lc_flush,
    output wire rx_flit_good,
    output wire [2:0] rx_flit_type,
    output wire rx_flit_linkup,
    output wire rx_flit_init_ack,
    output wire pr_ack_valid,
    output wire [9:0] pr_ack_seq,
    output wire pr_nak,
    output wire rc_valid,
    output wire [15:0] rc_mask,
    output wire [127:0] rc_cnt,
    output wire rc_sync_valid,
    output wire [207:0] rc_sync_cnt,
    output wire rc_init_valid,
    output wire [103:0] rc_init_res,
    output wire [12:0] rc_init_shared,
    output wire ru_valid,
    output wire ru_beat,
    output wire [1023:0] ru_data,
    output wire [29:0] ru_kinds,
    output wire [9:0] rx_ack_seq,
    output wire rx_nak_pending,
    input wire cm_nak_sent,
    output wire ev_crc,
    output wire ev_seq
);

  assign rx_flit_good = 1'b0;
  assign rx_flit_type = {3{1'b0}};
  assign rx_flit_linkup = 1'b0;
  assign rx_flit_init_ack = 1'b0;
  assign pr_ack_valid = 1'b0;
  assign pr_ack_seq = {10{1'b0}};
  assign pr_nak = 1'b0;
  assign rc_valid = 1'b0;
  assign rc_mask = {16{1'b0}};
  assign rc_cnt = {128{1'b0}};
  assign rc_sync_valid = 1'b0;
  assign rc_sync_cnt = {208{1'b0}};
  assign rc_init_valid = 1'b0;
  assign rc_init_res = {104{1'b0}};
  assign rc_init_shared = {13{1'b0}};
  assign ru_valid = 1'b0;
  assign ru_beat = 1'b0;
  assign ru_data = {1024{1'b0}};
  assign ru_kinds = {30{1'b0}};
  assign rx_ack_seq = {10{1'b0}};
  assign rx_nak_pending = 1'b0;
  assign ev_crc = 1'b0;
  assign ev_seq = 1'b0;

endmodule
