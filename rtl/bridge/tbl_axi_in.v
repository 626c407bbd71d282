// Inbound AXI bridge

module tbl_axi_in (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [7:0] cfg_die_id,
    input wire [35:0] cfg_class_limit,
    input wire [7:0] rb_vc_avail,
    output wire cn_req_valid,
    output wire [2:0] cn_req_vc,
    input wire cn_req_ready,
    input wire rb_rsp_valid,
    input wire [2:0] rb_rsp_vc,
    input wire [1023:0] rb_rsp_row,
    input wire [2:0] rb_rsp_first,
    input wire [3:0] rb_rsp_count,
    output wire cn_free_valid,
    output wire [2:0] cn_free_vc,
    output wire cn_free_pool,
    output wire [4:0] cn_free_cnt,
    output wire [3:0] ib_src_valid,
    input wire [3:0] ib_src_ready,
    output wire [4095:0] ib_src_row,
    output wire [15:0] ib_src_nslots,
    output wire [31:0] ib_src_hdr,
    output wire [3:0] ib_src_eom,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [3:0] m_axi_awid,
    output wire [47:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [1023:0] m_axi_wdata,
    output wire [127:0] m_axi_wstrb,
    output wire m_axi_wlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [3:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [3:0] m_axi_arid,
    output wire [47:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [3:0] m_axi_rid,
    input wire [1023:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast
);

  // Leave response VCs to the outbound bridge
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] ib_unused_avail = rb_vc_avail[7:4];
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer DEC_W = 29;

  wire [1023:0] hd_row;
  wire [8*DEC_W-1:0] hd_dec;
  wire [2:0] hd_fst;
  wire [3:0] hd_end;
  wire [3:0] vc_rows;
  wire [3:0] vc_last;
  wire [1:0] pr_vc;
  wire [1:0] pr_vc_next;
  wire pr_move;
  wire [1:0] pr_other_vc;
  wire hd_valid;
  wire pr_pop;
  wire pr_adv;
  wire [2:0] pr_fst_new;
  wire [5:0] fr_add0;
  wire [5:0] fr_add1;
  wire [3:0] rq_class_ok;
  wire rq_idx_ok_wr;
  wire rq_open_valid;
  wire [1:0] rq_open_class;
  wire rq_open_read;
  wire [11:0] rq_abort_cls;
  wire [15:0] rq_abort_rows;
  wire rq_abort2_valid;
  wire [1:0] rq_abort2_class;
  wire rq_abort2_read;
  wire [2:0] bq_free;
  wire [1:0] bq_free_data;
  wire pa_valid;
  wire pa_opened;
  wire [1:0] pa_open_slot;
  wire pa_close;
  wire [1:0] pa_close_slot;
  wire [7:0] pa_data_old;
  wire [7:0] pa_data_new;
  wire [15:0] pa_tgt;
  wire [1023:0] pa_row;
  wire [31:0] pa_pos;
  wire [1:0] pa_ln_valid;
  wire pa_ln_new;
  wire [1:0] pa_ln_slot;
  wire [5:0] pa_ln_idx;
  wire [9:0] pa_ln_base;
  wire [9:0] pa_ln_limit;
  wire [63:0] pa_mask_old;
  wire [15:0] pa_mask_new;
  wire pa_read;
  wire [1:0] pa_class;
  wire [1:0] pa_port;
  wire [7:0] pa_weight;
  wire [7:0] pa_die;
  wire [39:0] pa_blk;
  wire [3:0] pa_start;
  wire [4:0] pa_end;
  wire [4:0] pa_nmsg;
  wire [303:0] pa_msgs;
  wire pa_ins;
  wire [3:0] pa_ins_at;
  wire [18:0] pa_ins_msg;
  wire bq_valid;
  wire bq_pend;
  wire bq_read;
  wire [1:0] bq_class;
  wire [1:0] bq_port;
  wire [7:0] bq_weight;
  wire [7:0] bq_die;
  wire [39:0] bq_blk;
  wire [3:0] bq_start;
  wire [4:0] bq_end;
  wire [4:0] bq_nmsg;
  wire [303:0] bq_msgs;
  wire [2047:0] bq_data;
  wire [255:0] bq_strb;
  wire [7:0] fl_head0;
  wire [7:0] fl_head1;
  wire [1:0] fl_head_bank;
  wire [1:0] fl_bank_after;
  wire al_valid;
  wire al_read;
  wire al_two;
  wire [1:0] al_class;
  wire dw_valid;
  wire [7:0] dw_idx;
  wire [364:0] dw_data;
  wire ap_valid;
  wire [4:0] ap_list;
  wire [7:0] ap_txn;
  wire it_req;
  wire it_grant;
  wire [1:0] it_class;
  wire [7:0] it_idx0;
  wire [7:0] it_idx1;
  wire it_two;
  wire sw_valid;
  wire [7:0] sw_idx;
  wire [31:0] ls_ready;
  wire [31:0] ls_ready2;
  wire [63:0] ls_bank;
  wire tk_valid;
  wire [4:0] tk_list;
  wire [7:0] tk_txn;
  wire tk_stale;
  wire [3:0] tk_resp;
  wire [7:0] tk_sec;
  wire rt_valid;
  wire [1:0] rt_class;
  wire [7:0] rt_idx0;
  wire [7:0] rt_idx1;
  wire rt_two;
  // Leave the room of all ports unread, since the parser checks each header's own port
  /* verilator lint_off UNUSEDSIGNAL */
  wire eq_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [35:0] eq_free;
  wire [3:0] rd_class_ok;
  wire rd_ok;
  wire is_want;
  wire [1:0] is_port;
  wire [1:0] is_class;
  wire is_two;
  wire [7:0] is_die;
  wire [39:0] is_blk;
  wire [3:0] is_start;
  wire [4:0] is_nmsg;
  wire [303:0] is_msgs;
  wire is_take;

  tbl_axi_in_fetch #(
      .DEC_W(DEC_W)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .rb_vc_avail  (rb_vc_avail[3:0]),
      .cn_req_valid (cn_req_valid),
      .cn_req_vc    (cn_req_vc),
      .cn_req_ready (cn_req_ready),
      .rb_rsp_valid (rb_rsp_valid),
      .rb_rsp_vc    (rb_rsp_vc),
      .rb_rsp_row   (rb_rsp_row),
      .rb_rsp_first (rb_rsp_first),
      .rb_rsp_count (rb_rsp_count),
      .cn_free_valid(cn_free_valid),
      .cn_free_vc   (cn_free_vc),
      .cn_free_pool (cn_free_pool),
      .cn_free_cnt  (cn_free_cnt),
      .pr_vc        (pr_vc),
      .pr_vc_next   (pr_vc_next),
      .pr_move      (pr_move),
      .pr_other_vc  (pr_other_vc),
      .pr_pop       (pr_pop),
      .pr_adv       (pr_adv),
      .pr_fst_new   (pr_fst_new),
      .fr_add0      (fr_add0),
      .fr_add1      (fr_add1),
      .hd_row       (hd_row),
      .hd_dec       (hd_dec),
      .hd_fst       (hd_fst),
      .hd_end       (hd_end),
      .hd_valid     (hd_valid),
      .vc_rows      (vc_rows),
      .vc_last      (vc_last)
  );

  tbl_axi_in_req #(
      .DEC_W(DEC_W)
  ) u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .hd_row       (hd_row),
      .hd_dec       (hd_dec),
      .hd_fst       (hd_fst),
      .hd_end       (hd_end),
      .hd_valid     (hd_valid),
      .vc_rows      (vc_rows),
      .vc_last      (vc_last),
      .pr_vc        (pr_vc),
      .pr_vc_next   (pr_vc_next),
      .pr_move      (pr_move),
      .pr_other_vc  (pr_other_vc),
      .pr_pop       (pr_pop),
      .pr_adv       (pr_adv),
      .pr_fst_new   (pr_fst_new),
      .fr_add0      (fr_add0),
      .fr_add1      (fr_add1),
      .rq_class_ok  (rq_class_ok),
      .rq_idx_ok_wr (rq_idx_ok_wr),
      .rq_free      (eq_free),
      .rq_open_valid(rq_open_valid),
      .rq_open_class(rq_open_class),
      .rq_open_read (rq_open_read),
      .rq_abort_cls (rq_abort_cls),
      .rq_abort_rows(rq_abort_rows),
      .bq_free      (bq_free),
      .bq_free_data (bq_free_data),
      .bq_pend_read (bq_read),
      .bq_pend      (bq_pend),
      .bq_pend_port (bq_port),
      .pa_valid     (pa_valid),
      .pa_opened    (pa_opened),
      .pa_open_slot (pa_open_slot),
      .pa_close     (pa_close),
      .pa_close_slot(pa_close_slot),
      .pa_data_old  (pa_data_old),
      .pa_data_new  (pa_data_new),
      .pa_tgt       (pa_tgt),
      .pa_row       (pa_row),
      .pa_pos       (pa_pos),
      .pa_ln_valid  (pa_ln_valid),
      .pa_ln_new    (pa_ln_new),
      .pa_ln_slot   (pa_ln_slot),
      .pa_ln_idx    (pa_ln_idx),
      .pa_ln_base   (pa_ln_base),
      .pa_ln_limit  (pa_ln_limit),
      .pa_mask_old  (pa_mask_old),
      .pa_mask_new  (pa_mask_new),
      .pa_read      (pa_read),
      .pa_class     (pa_class),
      .pa_port      (pa_port),
      .pa_weight    (pa_weight),
      .pa_die       (pa_die),
      .pa_blk       (pa_blk),
      .pa_start     (pa_start),
      .pa_end       (pa_end),
      .pa_nmsg      (pa_nmsg),
      .pa_msgs      (pa_msgs),
      .pa_ins       (pa_ins),
      .pa_ins_at    (pa_ins_at),
      .pa_ins_msg   (pa_ins_msg)
  );

  tbl_axi_in_img u_img (
      .clk(clk),
      .rst_n(rst_n),
      .lc_flush(lc_flush),
      .pa_valid(pa_valid),
      .pa_opened(pa_opened),
      .pa_open_slot(pa_open_slot),
      .pa_close(pa_close),
      .pa_close_slot(pa_close_slot),
      .pa_data_old(pa_data_old),
      .pa_data_new(pa_data_new),
      .pa_tgt(pa_tgt),
      .pa_row(pa_row),
      .pa_pos(pa_pos),
      .pa_ln_valid(pa_ln_valid),
      .pa_ln_new(pa_ln_new),
      .pa_ln_slot(pa_ln_slot),
      .pa_ln_idx(pa_ln_idx),
      .pa_ln_base(pa_ln_base),
      .pa_ln_limit(pa_ln_limit),
      .pa_mask_old(pa_mask_old),
      .pa_mask_new(pa_mask_new),
      .pa_read(pa_read),
      .pa_class(pa_class),
      .pa_port(pa_port),
      .pa_weight(pa_weight),
      .pa_die(pa_die),
      .pa_blk(pa_blk),
      .pa_start(pa_start),
      .pa_end(pa_end),
      .pa_nmsg(pa_nmsg),
      .pa_msgs(pa_msgs),
      .pa_ins(pa_ins),
      .pa_ins_at(pa_ins_at),
      .pa_ins_msg(pa_ins_msg),
      .rq_abort2_valid(rq_abort2_valid),
      .rq_abort2_class(rq_abort2_class),
      .rq_abort2_read(rq_abort2_read),
      .bq_valid(bq_valid),
      .bq_pend(bq_pend),
      .bq_read(bq_read),
      .bq_class(bq_class),
      .bq_port(bq_port),
      .bq_weight(bq_weight),
      .bq_die(bq_die),
      .bq_blk(bq_blk),
      .bq_start(bq_start),
      .bq_end(bq_end),
      .bq_nmsg(bq_nmsg),
      .bq_msgs(bq_msgs),
      .bq_data(bq_data),
      .bq_strb(bq_strb)
  );

  // Read qualifiers
  wire eq_valid;
  wire dw_pend;

  tbl_axi_in_read_qual u_read_qual (
      .clk     (clk),
      .rst_n   (rst_n),
      .bq_valid(bq_valid),
      .bq_read (bq_read),
      .bq_pend (bq_pend),
      .is_want (is_want),
      .eq_valid(eq_valid),
      .dw_pend (dw_pend)
  );

  tbl_axi_in_rdq u_rdq (
      .clk        (clk),
      .rst_n      (rst_n),
      .lc_flush   (lc_flush),
      .eq_valid   (eq_valid),
      .eq_port    (bq_port),
      .eq_class   (bq_class),
      .eq_weight  (bq_weight),
      .eq_die     (bq_die),
      .eq_blk     (bq_blk),
      .eq_start   (bq_start),
      .eq_end     (bq_end),
      .eq_nmsg    (bq_nmsg),
      .eq_msgs    (bq_msgs),
      .eq_room    (eq_room),
      .eq_free    (eq_free),
      .is_class_ok(rd_class_ok),
      .is_want    (is_want),
      .is_port    (is_port),
      .is_class   (is_class),
      .is_two     (is_two),
      .is_die     (is_die),
      .is_blk     (is_blk),
      .is_start   (is_start),
      .is_nmsg    (is_nmsg),
      .is_msgs    (is_msgs),
      .is_take    (is_take)
  );

  tbl_axi_in_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .bq_valid     (bq_valid),
      .bq_free      (bq_free),
      .bq_free_data (bq_free_data),
      .bq_read      (bq_read),
      .bq_class     (bq_class),
      .bq_port      (bq_port),
      .bq_die       (bq_die),
      .bq_blk       (bq_blk),
      .bq_start     (bq_start),
      .bq_end       (bq_end),
      .bq_nmsg      (bq_nmsg),
      .bq_msgs      (bq_msgs),
      .bq_data      (bq_data),
      .bq_strb      (bq_strb),
      .is_want      (is_want),
      .is_port      (is_port),
      .is_class     (is_class),
      .is_two       (is_two),
      .is_die       (is_die),
      .is_blk       (is_blk),
      .is_start     (is_start),
      .is_nmsg      (is_nmsg),
      .is_msgs      (is_msgs),
      .is_ok        (rd_ok),
      .is_take      (is_take),
      .fl_head0     (fl_head0),
      .fl_head1     (fl_head1),
      .al_valid     (al_valid),
      .al_read      (al_read),
      .al_two       (al_two),
      .al_class     (al_class),
      .dw_valid     (dw_valid),
      .dw_idx       (dw_idx),
      .dw_data      (dw_data),
      .ap_valid     (ap_valid),
      .ap_list      (ap_list),
      .ap_txn       (ap_txn),
      .rt_req       (it_req),
      .rt_grant     (it_grant),
      .rt_class     (it_class),
      .rt_idx0      (it_idx0),
      .rt_idx1      (it_idx1),
      .rt_two       (it_two),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst)
  );

  tbl_axi_in_txn u_txn (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .cfg_class_limit(cfg_class_limit),
      .rq_open_valid  (rq_open_valid),
      .rq_open_class  (rq_open_class),
      .rq_open_read   (rq_open_read),
      .rq_abort_cls   (rq_abort_cls),
      .rq_abort_rows  (rq_abort_rows),
      .rq_abort2_valid(rq_abort2_valid),
      .rq_abort2_class(rq_abort2_class),
      .rq_abort2_read (rq_abort2_read),
      .rq_class_ok    (rq_class_ok),
      .rq_idx_ok_wr   (rq_idx_ok_wr),
      .rd_want        (is_want),
      .rd_class       (is_class),
      .rd_two         (is_two),
      .rd_class_ok    (rd_class_ok),
      .rd_ok          (rd_ok),
      .al_valid       (al_valid),
      .al_read        (al_read),
      .al_two         (al_two),
      .al_class       (al_class),
      .fl_head0       (fl_head0),
      .fl_head1       (fl_head1),
      .fl_head_bank   (fl_head_bank),
      .fl_bank_after  (fl_bank_after),
      .ap_valid       (ap_valid),
      .ap_list        (ap_list),
      .ap_txn         (ap_txn),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .sw_valid       (sw_valid),
      .sw_idx         (sw_idx),
      .ls_ready       (ls_ready),
      .ls_ready2      (ls_ready2),
      .ls_bank        (ls_bank),
      .tk_valid       (tk_valid),
      .tk_list        (tk_list),
      .tk_txn         (tk_txn),
      .tk_stale       (tk_stale),
      .tk_resp        (tk_resp),
      .tk_sec         (tk_sec),
      .rt_valid       (rt_valid),
      .rt_class       (rt_class),
      .rt_idx0        (rt_idx0),
      .rt_idx1        (rt_idx1),
      .rt_two         (rt_two),
      .it_req         (it_req),
      .it_grant       (it_grant),
      .it_class       (it_class),
      .it_idx0        (it_idx0),
      .it_idx1        (it_idx1),
      .it_two         (it_two)
  );

  tbl_axi_in_rsp u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .cfg_die_id   (cfg_die_id),
      .dw_valid     (dw_valid),
      .dw_pend      (dw_pend),
      .dw_bank      (fl_head_bank),
      .dw_bank_after(fl_bank_after),
      .dw_idx       (dw_idx),
      .dw_data      (dw_data),
      .sw_valid     (sw_valid),
      .sw_idx       (sw_idx),
      .m_axi_rdata  (m_axi_rdata),
      .ls_ready     (ls_ready),
      .ls_ready2    (ls_ready2),
      .ls_bank      (ls_bank),
      .tk_valid     (tk_valid),
      .tk_list      (tk_list),
      .tk_txn       (tk_txn),
      .tk_stale     (tk_stale),
      .tk_resp      (tk_resp),
      .tk_sec       (tk_sec),
      .rt_valid     (rt_valid),
      .rt_class     (rt_class),
      .rt_idx0      (rt_idx0),
      .rt_idx1      (rt_idx1),
      .rt_two       (rt_two),
      .ib_src_valid (ib_src_valid),
      .ib_src_ready (ib_src_ready),
      .ib_src_row   (ib_src_row),
      .ib_src_nslots(ib_src_nslots),
      .ib_src_hdr   (ib_src_hdr),
      .ib_src_eom   (ib_src_eom)
  );

endmodule
