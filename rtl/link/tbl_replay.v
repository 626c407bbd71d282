// tbl_replay

module tbl_replay (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [15:0] cfg_replay_timeout,
    input wire [7:0] cfg_retry_limit,
    input wire cm_store_valid,
    input wire cm_store_beat,
    input wire [1023:0] cm_store_data,
    output wire [9:0] rp_next_seq,
    output wire rp_space,
    input wire pr_ack_valid,
    input wire [9:0] pr_ack_seq,
    input wire pr_nak,
    output wire rp_replay_valid,
    output wire [2047:0] rp_replay_data,
    output wire [9:0] rp_replay_seq,
    output wire rp_replay_active,
    input wire cm_replay_take,
    output wire ev_replay,
    output wire ev_timeout,
    output wire rp_link_fail
);

  assign rp_next_seq = {10{1'b0}};
  assign rp_space = 1'b0;
  assign rp_replay_valid = 1'b0;
  assign rp_replay_data = {2048{1'b0}};
  assign rp_replay_seq = {10{1'b0}};
  assign rp_replay_active = 1'b0;
  assign ev_replay = 1'b0;
  assign ev_timeout = 1'b0;
  assign rp_link_fail = 1'b0;

endmodule
