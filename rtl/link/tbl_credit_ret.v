// tbl_credit_ret

module tbl_credit_ret #(
    parameter integer NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [NCONS-1:0] cn_free_valid,
    input wire [NCONS*3-1:0] cn_free_vc,
    input wire [NCONS-1:0] cn_free_pool,
    input wire [NCONS*5-1:0] cn_free_cnt,
    input wire [7:0] cfg_credit_thresh,
    input wire [7:0] cfg_credit_timer,
    input wire [15:0] cfg_sync_interval,
    input wire cm_draw_valid,
    input wire [2:0] cm_draw_type,
    output wire [25:0] cr_slot0_cu,
    output wire cr_credit_due,
    output wire [127:0] cr_credit_payload,
    output wire cr_sync_due,
    output wire [207:0] cr_sync_cnt
);

  assign cr_slot0_cu = {26{1'b0}};
  assign cr_credit_due = 1'b0;
  assign cr_credit_payload = {128{1'b0}};
  assign cr_sync_due = 1'b0;
  assign cr_sync_cnt = {208{1'b0}};

endmodule
