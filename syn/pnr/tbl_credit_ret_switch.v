// Switch-port credit return

module tbl_credit_ret_switch (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [7:0] cn_free_valid,
    input wire [7:0] cn_free_pool,
    input wire [39:0] cn_free_cnt,
    input wire [15:0] rb_drop_valid,
    input wire [79:0] rb_drop_cnt,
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

  // Tie the drop ports' VC and pool as the link does, one port per pair
  localparam [47:0] DROP_VC = {
    3'd7, 3'd7, 3'd6, 3'd6, 3'd5, 3'd5, 3'd4, 3'd4, 3'd3, 3'd3, 3'd2, 3'd2, 3'd1, 3'd1, 3'd0, 3'd0
  };
  localparam [15:0] DROP_POOL = 16'hAAAA;

  // Tie the VC of each egress stream, which serves its own VC alone
  localparam [23:0] EGRESS_VC = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

  tbl_credit_ret #(
      .NCONS(24)
  ) u_credit_ret (
      .clk              (clk),
      .rst_n            (rst_n),
      .lc_flush         (lc_flush),
      .cn_free_valid    ({rb_drop_valid, cn_free_valid}),
      .cn_free_vc       ({DROP_VC, EGRESS_VC}),
      .cn_free_pool     ({DROP_POOL, cn_free_pool}),
      .cn_free_cnt      ({rb_drop_cnt, cn_free_cnt}),
      .cfg_credit_thresh(cfg_credit_thresh),
      .cfg_credit_timer (cfg_credit_timer),
      .cfg_sync_interval(cfg_sync_interval),
      .cm_draw_valid    (cm_draw_valid),
      .cm_draw_type     (cm_draw_type),
      .cr_slot0_cu      (cr_slot0_cu),
      .cr_credit_due    (cr_credit_due),
      .cr_credit_payload(cr_credit_payload),
      .cr_sync_due      (cr_sync_due),
      .cr_sync_cnt      (cr_sync_cnt)
  );

endmodule
