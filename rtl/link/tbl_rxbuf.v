// Receive buffer manager

module tbl_rxbuf #(
    parameter integer NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [23:0] up_slot_vc,
    input wire [7:0] up_slot_pool,
    input wire [7:0] up_slot_som,
    input wire [7:0] up_slot_eom,
    input wire [1023:0] up_slots,
    input wire up_abort,
    input wire [15:0] up_drop_mask,
    input wire [63:0] up_drop_cnt,
    output wire [15:0] rb_drop_valid,
    output wire [79:0] rb_drop_cnt,
    output wire rb_room_low,
    output wire [7:0] rb_vc_avail,
    input wire [NCONS-1:0] cn_req_valid,
    input wire [NCONS*3-1:0] cn_req_vc,
    output wire [NCONS-1:0] cn_req_ready,
    output wire [NCONS-1:0] rb_rsp_valid,
    output wire [NCONS*3-1:0] rb_rsp_vc,
    output wire [NCONS*1024-1:0] rb_rsp_row,
    output wire [NCONS*3-1:0] rb_rsp_first,
    output wire [NCONS*4-1:0] rb_rsp_count,
    input wire [NCONS-1:0] cn_free_valid,
    input wire [NCONS*3-1:0] cn_free_vc,
    input wire [NCONS-1:0] cn_free_pool,
    input wire [NCONS*5-1:0] cn_free_cnt,
    output wire ev_overflow
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NV = TBL_NUM_VC;
  localparam integer NB = TBL_RB_BANKS;
  localparam integer RW = TBL_BEAT_W;
  localparam integer AW = TBL_RB_ROW_W;
  localparam integer BANK_AW = AW - 2;

  // Open message
  wire rb_abort;
  wire rb_commit;
  wire [2:0] rb_om_vc;
  wire rb_om_pool;
  wire [4:0] rb_om_cnt;
  wire [2:0] rb_om_start;
  wire [4:0] rb_abort_slots;
  wire rb_restore;
  wire rb_wq_live;
  wire [NV-1:0] rb_push_last;
  wire [NV-1:0] rb_push_held;
  wire [NV*3-1:0] rb_vis_cnt;
  wire rb_om_open_next;
  wire [2:0] rb_om_vc_next;
  wire [2:0] rb_om_start_next;

  // Tail rows
  wire [NV*RW-1:0] rb_tail_row;
  wire [NV*3-1:0] rb_tail_cnt;
  wire [NV*3-1:0] rb_tail_cnt_next;
  wire [NV*5-1:0] rb_tail_sum;
  wire [NV-1:0] rb_done;
  wire [NV*RW-1:0] rb_done_row;

  // Row-write queue. The drop flag and count are read by the bound checker
  // and the unit testbench only.
  wire [NV-1:0] rb_push_taken;
  wire [1:0] rb_held_count;
  wire [RW-1:0] rb_held_row;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rb_wq_drop;
  wire [4:0] rb_wq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rb_wq_valid;
  wire [2:0] rb_wq_vc;
  wire [RW-1:0] rb_wq_row;
  wire rb_wq_head_held;

  // Consumer requests
  wire [NCONS-1:0] rb_accept;
  wire [NCONS-1:0] rb_want_ram;
  wire [NCONS-1:0] rb_want_tail;
  wire [NCONS*3-1:0] rb_req_vc_flat;
  wire [NCONS*2-1:0] rb_req_bank_flat;
  wire [NCONS*BANK_AW-1:0] rb_req_row_flat;
  wire [NB-1:0] rb_bank_wanted;
  wire [NCONS*3-1:0] rb_req_first;
  wire [NCONS*3-1:0] rb_req_tail_cnt;

  // Banks. The VCs read, the free counts and the steal flag are read by the
  // bound checker and the unit testbench only.
  wire [NCONS-1:0] rb_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NB-1:0] rb_rd_en;
  wire [NB*BANK_AW-1:0] rb_rd_row;
  wire [NB*3-1:0] rb_rd_vc;
  wire [NB-1:0] rb_wr_bank_oh;
  wire rb_wr_steal;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NB*9-1:0] rb_free_count;
  wire [6:0] rb_unwritten;
  wire rb_wr_en;
  wire rb_must_write;
  wire [AW-1:0] rb_wr_id;
  wire [NB*RW-1:0] rb_bank_rdata;

  // Pool occupancy, read by the bound checkers and the slot monitor only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16*TBL_CNT_W-1:0] rb_occ;
  wire [TBL_CNT_W:0] rb_occ_shared;
  /* verilator lint_on UNUSEDSIGNAL */

  tbl_rxbuf_msg u_msg (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .up_valid        (up_valid),
      .up_slot_valid   (up_slot_valid),
      .up_slot_vc      (up_slot_vc),
      .up_slot_pool    (up_slot_pool),
      .up_slot_som     (up_slot_som),
      .up_slot_eom     (up_slot_eom),
      .up_abort        (up_abort),
      .up_drop_mask    (up_drop_mask),
      .up_drop_cnt     (up_drop_cnt),
      .rb_drop_valid   (rb_drop_valid),
      .rb_drop_cnt     (rb_drop_cnt),
      .rb_room_low     (rb_room_low),
      .ms_tail_cnt     (rb_tail_cnt),
      .ms_tail_sum     (rb_tail_sum),
      .ms_held_count   (rb_held_count),
      .ms_wq_valid     (rb_wq_valid),
      .ms_wq_head_held (rb_wq_head_held),
      .ms_free_count   (rb_free_count),
      .ms_unwritten    (rb_unwritten),
      .ms_abort        (rb_abort),
      .ms_commit       (rb_commit),
      .ms_om_vc        (rb_om_vc),
      .ms_om_pool      (rb_om_pool),
      .ms_om_cnt       (rb_om_cnt),
      .ms_om_start     (rb_om_start),
      .ms_abort_slots  (rb_abort_slots),
      .ms_restore      (rb_restore),
      .ms_wq_live      (rb_wq_live),
      .ms_push_last    (rb_push_last),
      .ms_push_held    (rb_push_held),
      .ms_vis_cnt      (rb_vis_cnt),
      .ms_om_open_next (rb_om_open_next),
      .ms_om_vc_next   (rb_om_vc_next),
      .ms_om_start_next(rb_om_start_next)
  );

  tbl_rxbuf_gather u_gather (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .up_valid        (up_valid),
      .up_slot_valid   (up_slot_valid),
      .up_slot_vc      (up_slot_vc),
      .up_slots        (up_slots),
      .ga_abort        (rb_abort),
      .ga_abort_vc     (rb_om_vc),
      .ga_abort_cnt    (rb_om_start),
      .ga_restore      (rb_restore),
      .ga_restore_row  (rb_held_row),
      .ga_tail_row     (rb_tail_row),
      .ga_tail_cnt     (rb_tail_cnt),
      .ga_tail_cnt_next(rb_tail_cnt_next),
      .ga_tail_sum     (rb_tail_sum),
      .ga_done         (rb_done),
      .ga_done_row     (rb_done_row)
  );

  tbl_rxbuf_wq u_wq (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .wq_push      (rb_done),
      .wq_stage_row (rb_done_row),
      .wq_push_last (rb_push_last),
      .wq_push_held (rb_push_held),
      .wq_push_taken(rb_push_taken),
      .wq_commit    (rb_commit),
      .wq_abort     (rb_abort),
      .wq_held_count(rb_held_count),
      .wq_held_row  (rb_held_row),
      .wq_drop      (rb_wq_drop),
      .wq_pop       (rb_wr_en),
      .wq_pop_sure  (rb_must_write),
      .wq_head_valid(rb_wq_valid),
      .wq_head_vc   (rb_wq_vc),
      .wq_head_row  (rb_wq_row),
      .wq_head_held (rb_wq_head_held),
      .wq_count     (rb_wq_count)
  );

  tbl_rxbuf_list #(
      .NCONS(NCONS)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .cn_req_valid    (cn_req_valid),
      .cn_req_vc       (cn_req_vc),
      .cn_req_ready    (cn_req_ready),
      .rb_vc_avail     (rb_vc_avail),
      .ls_vis_cnt      (rb_vis_cnt),
      .ls_tail_cnt_next(rb_tail_cnt_next),
      .ls_om_open_next (rb_om_open_next),
      .ls_om_vc_next   (rb_om_vc_next),
      .ls_om_start_next(rb_om_start_next),
      .ls_commit       (rb_commit),
      .ls_abort        (rb_abort),
      .ls_om_vc        (rb_om_vc),
      .ls_held_count   (rb_held_count),
      .ls_push_taken   (rb_push_taken),
      .ls_push_held    (rb_push_held),
      .ls_wq_vc        (rb_wq_vc),
      .ls_grant        (rb_grant),
      .ls_wr_en        (rb_wr_en),
      .ls_wr_id        (rb_wr_id),
      .ls_accept       (rb_accept),
      .ls_want_ram     (rb_want_ram),
      .ls_want_tail    (rb_want_tail),
      .ls_req_vc       (rb_req_vc_flat),
      .ls_req_bank     (rb_req_bank_flat),
      .ls_req_row      (rb_req_row_flat),
      .ls_bank_wanted  (rb_bank_wanted),
      .ls_req_first    (rb_req_first),
      .ls_req_tail_cnt (rb_req_tail_cnt)
  );

  tbl_rxbuf_bank #(
      .NCONS(NCONS)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .up_valid      (up_valid),
      .up_slot_valid (up_slot_valid),
      .bk_abort_slots(rb_abort_slots),
      .bk_wq_valid   (rb_wq_live),
      .bk_wq_row     (rb_wq_row),
      .bk_want_ram   (rb_want_ram),
      .bk_req_vc     (rb_req_vc_flat),
      .bk_req_bank   (rb_req_bank_flat),
      .bk_req_row    (rb_req_row_flat),
      .bk_bank_wanted(rb_bank_wanted),
      .bk_must_write (rb_must_write),
      .bk_grant      (rb_grant),
      .bk_rd_en      (rb_rd_en),
      .bk_rd_row     (rb_rd_row),
      .bk_rd_vc      (rb_rd_vc),
      .bk_wr_en      (rb_wr_en),
      .bk_wr_bank_oh (rb_wr_bank_oh),
      .bk_wr_id      (rb_wr_id),
      .bk_wr_steal   (rb_wr_steal),
      .bk_unwritten  (rb_unwritten),
      .bk_bank_rdata (rb_bank_rdata),
      .bk_free_count (rb_free_count)
  );

  tbl_rxbuf_rsp #(
      .NCONS(NCONS)
  ) u_rsp (
      .clk         (clk),
      .rst_n       (rst_n),
      .rs_accept   (rb_accept),
      .rs_tail     (rb_want_tail),
      .rs_vc       (rb_req_vc_flat),
      .rs_bank     (rb_req_bank_flat),
      .rs_first    (rb_req_first),
      .rs_tail_cnt (rb_req_tail_cnt),
      .rs_tail_row (rb_tail_row),
      .rs_bank_row (rb_bank_rdata),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp_vc   (rb_rsp_vc),
      .rb_rsp_row  (rb_rsp_row),
      .rb_rsp_first(rb_rsp_first),
      .rb_rsp_count(rb_rsp_count)
  );

  tbl_rxbuf_occ #(
      .NCONS(NCONS + 1)
  ) u_occ (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .up_valid     (up_valid),
      .up_slot_valid(up_slot_valid),
      .up_slot_vc   (up_slot_vc),
      .up_slot_pool (up_slot_pool),
      .cn_free_valid({rb_abort, cn_free_valid}),
      .cn_free_vc   ({rb_om_vc, cn_free_vc}),
      .cn_free_pool ({rb_om_pool, cn_free_pool}),
      .cn_free_cnt  ({rb_om_cnt, cn_free_cnt}),
      .oc_occ       (rb_occ),
      .oc_shared    (rb_occ_shared),
      .ev_overflow  (ev_overflow)
  );

endmodule
