// tbl_tx_commit

module tbl_tx_commit (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_send_init,
    input wire lc_init_ack,
    input wire lc_flush,
    input wire pk_flit_valid,
    output wire pk_flit_ready,
    input wire [2047:0] pk_flit_data,
    input wire [29:0] pk_flit_kinds,
    input wire rp_replay_valid,
    input wire [2047:0] rp_replay_data,
    input wire [9:0] rp_replay_seq,
    input wire rp_replay_active,
    output wire cm_replay_take,
    input wire [9:0] rp_next_seq,
    input wire rp_space,
    output wire cm_store_valid,
    output wire cm_store_beat,
    output wire [1023:0] cm_store_data,
    input wire [25:0] cr_slot0_cu,
    input wire cr_credit_due,
    input wire [127:0] cr_credit_payload,
    input wire cr_sync_due,
    input wire [207:0] cr_sync_cnt,
    output wire cm_draw_valid,
    output wire [2:0] cm_draw_type,
    input wire [9:0] rx_ack_seq,
    input wire rx_nak_pending,
    output wire cm_nak_sent,
    output wire pcs_tx_valid,
    input wire pcs_tx_ready,
    output wire pcs_tx_sof,
    output wire [1023:0] pcs_tx_data
);

  assign pk_flit_ready = 1'b0;
  assign cm_replay_take = 1'b0;
  assign cm_store_valid = 1'b0;
  assign cm_store_beat = 1'b0;
  assign cm_store_data = {1024{1'b0}};
  assign cm_draw_valid = 1'b0;
  assign cm_draw_type = {3{1'b0}};
  assign cm_nak_sent = 1'b0;
  assign pcs_tx_valid = 1'b0;
  assign pcs_tx_sof = 1'b0;
  assign pcs_tx_data = {1024{1'b0}};

endmodule
