// tbl_credit_trk

module tbl_credit_trk (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire rc_valid,
    input wire [15:0] rc_mask,
    input wire [127:0] rc_cnt,
    input wire rc_sync_valid,
    input wire [207:0] rc_sync_cnt,
    input wire rc_init_valid,
    input wire [103:0] rc_init_res,
    input wire [12:0] rc_init_shared,
    input wire [1:0] pk_debit_valid,
    input wire [5:0] pk_debit_vc,
    input wire [1:0] pk_debit_pool,
    input wire [9:0] pk_debit_cnt,
    output wire [103:0] trk_res_avail,
    output wire [103:0] trk_sh_used,
    output wire [12:0] trk_sh_avail,
    output wire ev_sync
);

  assign trk_res_avail = {104{1'b0}};
  assign trk_sh_used = {104{1'b0}};
  assign trk_sh_avail = {13{1'b0}};
  assign ev_sync = 1'b0;

endmodule
