// Tablas-SUL link layer

module tbl_link #(
    parameter integer NSRC = 20,
    parameter integer NCONS = 2,
    parameter [NSRC*3-1:0] SRC_VC = {NSRC{3'd0}},
    parameter [NSRC*2-1:0] SRC_PORT = {NSRC{2'd0}},
    parameter integer KEEP_OPEN_MSG = 0,
    parameter integer GRANT_LEAD_ROWS = 8
) (
    input wire clk,
    input wire rst_n,

    // PCS transmit
    output wire pcs_tx_valid,
    input wire pcs_tx_ready,
    output wire pcs_tx_sof,
    output wire [1023:0] pcs_tx_data,

    // PCS receive
    input wire pcs_rx_valid,
    input wire pcs_rx_sof,
    input wire [1023:0] pcs_rx_data,

    // Message sources
    input wire [NSRC-1:0] src_valid,
    output wire [NSRC-1:0] src_ready,
    input wire [NSRC*1024-1:0] src_row,
    input wire [NSRC*4-1:0] src_nslots,
    input wire [NSRC*8-1:0] src_hdr,
    input wire [NSRC-1:0] src_eom,

    // Receive buffer consumers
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

    // Configuration
    input wire [63:0] cfg_vc_weight,
    input wire [31:0] cfg_port_weight,
    input wire [103:0] cfg_vc_cap,
    input wire [7:0] cfg_credit_thresh,
    input wire [7:0] cfg_credit_timer,
    input wire [15:0] cfg_sync_interval,
    input wire [15:0] cfg_replay_timeout,
    input wire [7:0] cfg_retry_limit,
    input wire [15:0] cfg_init_quiet,
    input wire cfg_restart,

    // Status and events
    output wire lc_up,
    output wire lc_initializing,
    output wire lc_failed,
    output wire lc_flush,
    output wire ev_crc,
    output wire ev_seq,
    output wire ev_replay,
    output wire ev_timeout,
    output wire ev_sync,
    output wire ev_protocol,
    output wire ev_link_fail,
    output wire ev_peer_reset
);

  // Link control
  wire lc_send_init;
  wire lc_init_ack;
  wire lc_rx_open;

  // Receive checker outputs
  wire rx_flit_good;
  wire [2:0] rx_flit_type;
  wire rx_flit_linkup;
  wire rx_flit_init_ack;
  wire pr_ack_valid;
  wire [9:0] pr_ack_seq;
  wire pr_nak;
  wire rc_valid;
  wire [15:0] rc_mask;
  wire [127:0] rc_cnt;
  wire rc_sync_valid;
  wire [207:0] rc_sync_cnt;
  wire rc_init_valid;
  wire [103:0] rc_init_res;
  wire [12:0] rc_init_shared;
  wire ru_valid;
  wire ru_beat;
  wire [1023:0] ru_data;
  wire [29:0] ru_kinds;
  wire [9:0] rx_ack_seq;
  wire rx_nak_pending;
  wire cm_nak_sent;

  // Unpacker to receive buffer
  wire up_valid;
  wire [7:0] up_slot_valid;
  wire [23:0] up_slot_vc;
  wire [7:0] up_slot_pool;
  wire [7:0] up_slot_som;
  wire [7:0] up_slot_eom;
  wire [1023:0] up_slots;
  wire up_abort;
  wire [15:0] up_drop_mask;
  wire [63:0] up_drop_cnt;
  wire [15:0] rb_drop_valid;
  wire [79:0] rb_drop_cnt;
  wire rb_room_low;
  wire ev_malformed;
  wire ev_nofit;
  wire ev_overflow;

  // Credit tracker and packer
  wire [103:0] trk_res_avail;
  wire [103:0] trk_sh_used;
  wire [12:0] trk_sh_avail;
  wire [1:0] pk_debit_valid;
  wire [5:0] pk_debit_vc;
  wire [1:0] pk_debit_pool;
  wire [9:0] pk_debit_cnt;

  // Packer to commit
  wire pk_flit_valid;
  wire pk_flit_ready;
  wire [2047:0] pk_flit_data;
  wire [29:0] pk_flit_kinds;

  // Credit return to commit
  wire [25:0] cr_slot0_cu;
  wire cr_credit_due;
  wire [127:0] cr_credit_payload;
  wire cr_sync_due;
  wire [207:0] cr_sync_cnt;
  wire cm_draw_valid;
  wire [2:0] cm_draw_type;

  // Replay engine and commit
  wire cm_store_valid;
  wire cm_store_beat;
  wire [1023:0] cm_store_data;
  wire [9:0] rp_next_seq;
  wire rp_space;
  wire rp_replay_valid;
  wire [2047:0] rp_replay_data;
  wire [9:0] rp_replay_seq;
  wire rp_replay_active;
  wire cm_replay_take;
  wire rp_link_fail;

  assign ev_link_fail = rp_link_fail;

  tbl_link_events u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .ev_malformed(ev_malformed),
      .ev_nofit    (ev_nofit),
      .ev_overflow (ev_overflow),
      .ev_protocol (ev_protocol)
  );

  tbl_link_ctrl u_link_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_flit_good    (rx_flit_good),
      .rx_flit_type    (rx_flit_type),
      .rx_flit_linkup  (rx_flit_linkup),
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
      .ev_peer_reset   (ev_peer_reset)
  );

  tbl_rx_check u_rx_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .pcs_rx_valid    (pcs_rx_valid),
      .pcs_rx_sof      (pcs_rx_sof),
      .pcs_rx_data     (pcs_rx_data),
      .lc_rx_open      (lc_rx_open),
      .lc_flush        (lc_flush),
      .rx_flit_good    (rx_flit_good),
      .rx_flit_type    (rx_flit_type),
      .rx_flit_linkup  (rx_flit_linkup),
      .rx_flit_init_ack(rx_flit_init_ack),
      .pr_ack_valid    (pr_ack_valid),
      .pr_ack_seq      (pr_ack_seq),
      .pr_nak          (pr_nak),
      .rc_valid        (rc_valid),
      .rc_mask         (rc_mask),
      .rc_cnt          (rc_cnt),
      .rc_sync_valid   (rc_sync_valid),
      .rc_sync_cnt     (rc_sync_cnt),
      .rc_init_valid   (rc_init_valid),
      .rc_init_res     (rc_init_res),
      .rc_init_shared  (rc_init_shared),
      .ru_valid        (ru_valid),
      .ru_beat         (ru_beat),
      .ru_data         (ru_data),
      .ru_kinds        (ru_kinds),
      .rx_ack_seq      (rx_ack_seq),
      .rx_nak_pending  (rx_nak_pending),
      .cm_nak_sent     (cm_nak_sent),
      .ev_crc          (ev_crc),
      .ev_seq          (ev_seq)
  );

  tbl_rx_unpack u_rx_unpack (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .ru_valid     (ru_valid),
      .ru_beat      (ru_beat),
      .ru_data      (ru_data),
      .ru_kinds     (ru_kinds),
      .up_valid     (up_valid),
      .up_slot_valid(up_slot_valid),
      .up_slot_vc   (up_slot_vc),
      .up_slot_pool (up_slot_pool),
      .up_slot_som  (up_slot_som),
      .up_slot_eom  (up_slot_eom),
      .up_slots     (up_slots),
      .up_abort     (up_abort),
      .up_drop_mask (up_drop_mask),
      .up_drop_cnt  (up_drop_cnt),
      .rb_room_low  (rb_room_low),
      .ev_malformed (ev_malformed),
      .ev_nofit     (ev_nofit)
  );

  tbl_rxbuf #(
      .NCONS(NCONS)
  ) u_rxbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .up_valid     (up_valid),
      .up_slot_valid(up_slot_valid),
      .up_slot_vc   (up_slot_vc),
      .up_slot_pool (up_slot_pool),
      .up_slot_som  (up_slot_som),
      .up_slot_eom  (up_slot_eom),
      .up_slots     (up_slots),
      .up_abort     (up_abort),
      .up_drop_mask (up_drop_mask),
      .up_drop_cnt  (up_drop_cnt),
      .rb_drop_valid(rb_drop_valid),
      .rb_drop_cnt  (rb_drop_cnt),
      .rb_room_low  (rb_room_low),
      .rb_vc_avail  (rb_vc_avail),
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
      .ev_overflow  (ev_overflow)
  );

  // Return the slots the receive buffer drops as sixteen more frees, one for
  // each (VC, pool) pair
  localparam [47:0] DROP_VC = {
    3'd7, 3'd7, 3'd6, 3'd6, 3'd5, 3'd5, 3'd4, 3'd4, 3'd3, 3'd3, 3'd2, 3'd2, 3'd1, 3'd1, 3'd0, 3'd0
  };
  localparam [15:0] DROP_POOL = 16'hAAAA;

  tbl_credit_ret #(
      .NCONS(NCONS + 16)
  ) u_credit_ret (
      .clk              (clk),
      .rst_n            (rst_n),
      .lc_flush         (lc_flush),
      .cn_free_valid    ({rb_drop_valid, cn_free_valid}),
      .cn_free_vc       ({DROP_VC, cn_free_vc}),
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

  tbl_credit_trk u_credit_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .rc_valid      (rc_valid),
      .rc_mask       (rc_mask),
      .rc_cnt        (rc_cnt),
      .rc_sync_valid (rc_sync_valid),
      .rc_sync_cnt   (rc_sync_cnt),
      .rc_init_valid (rc_init_valid),
      .rc_init_res   (rc_init_res),
      .rc_init_shared(rc_init_shared),
      .pk_debit_valid(pk_debit_valid),
      .pk_debit_vc   (pk_debit_vc),
      .pk_debit_pool (pk_debit_pool),
      .pk_debit_cnt  (pk_debit_cnt),
      .trk_res_avail (trk_res_avail),
      .trk_sh_used   (trk_sh_used),
      .trk_sh_avail  (trk_sh_avail),
      .ev_sync       (ev_sync)
  );

  tbl_tx_packer #(
      .NSRC           (NSRC),
      .SRC_VC         (SRC_VC),
      .SRC_PORT       (SRC_PORT),
      .KEEP_OPEN_MSG  (KEEP_OPEN_MSG),
      .GRANT_LEAD_ROWS(GRANT_LEAD_ROWS)
  ) u_tx_packer (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_up          (lc_up),
      .lc_flush       (lc_flush),
      .src_valid      (src_valid),
      .src_ready      (src_ready),
      .src_row        (src_row),
      .src_nslots     (src_nslots),
      .src_hdr        (src_hdr),
      .src_eom        (src_eom),
      .cfg_vc_weight  (cfg_vc_weight),
      .cfg_port_weight(cfg_port_weight),
      .cfg_vc_cap     (cfg_vc_cap),
      .trk_res_avail  (trk_res_avail),
      .trk_sh_used    (trk_sh_used),
      .trk_sh_avail   (trk_sh_avail),
      .pk_debit_valid (pk_debit_valid),
      .pk_debit_vc    (pk_debit_vc),
      .pk_debit_pool  (pk_debit_pool),
      .pk_debit_cnt   (pk_debit_cnt),
      .pk_flit_valid  (pk_flit_valid),
      .pk_flit_ready  (pk_flit_ready),
      .pk_flit_data   (pk_flit_data),
      .pk_flit_kinds  (pk_flit_kinds)
  );

  tbl_tx_commit u_tx_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .lc_up            (lc_up),
      .lc_send_init     (lc_send_init),
      .lc_init_ack      (lc_init_ack),
      .lc_flush         (lc_flush),
      .pk_flit_valid    (pk_flit_valid),
      .pk_flit_ready    (pk_flit_ready),
      .pk_flit_data     (pk_flit_data),
      .pk_flit_kinds    (pk_flit_kinds),
      .rp_replay_valid  (rp_replay_valid),
      .rp_replay_data   (rp_replay_data),
      .rp_replay_seq    (rp_replay_seq),
      .rp_replay_active (rp_replay_active),
      .cm_replay_take   (cm_replay_take),
      .rp_next_seq      (rp_next_seq),
      .rp_space         (rp_space),
      .cm_store_valid   (cm_store_valid),
      .cm_store_beat    (cm_store_beat),
      .cm_store_data    (cm_store_data),
      .cr_slot0_cu      (cr_slot0_cu),
      .cr_credit_due    (cr_credit_due),
      .cr_credit_payload(cr_credit_payload),
      .cr_sync_due      (cr_sync_due),
      .cr_sync_cnt      (cr_sync_cnt),
      .cm_draw_valid    (cm_draw_valid),
      .cm_draw_type     (cm_draw_type),
      .rx_ack_seq       (rx_ack_seq),
      .rx_nak_pending   (rx_nak_pending),
      .cm_nak_sent      (cm_nak_sent),
      .pcs_tx_valid     (pcs_tx_valid),
      .pcs_tx_ready     (pcs_tx_ready),
      .pcs_tx_sof       (pcs_tx_sof),
      .pcs_tx_data      (pcs_tx_data)
  );

  tbl_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .lc_up             (lc_up),
      .lc_flush          (lc_flush),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retry_limit   (cfg_retry_limit),
      .cm_store_valid    (cm_store_valid),
      .cm_store_beat     (cm_store_beat),
      .cm_store_data     (cm_store_data),
      .rp_next_seq       (rp_next_seq),
      .rp_space          (rp_space),
      .pr_ack_valid      (pr_ack_valid),
      .pr_ack_seq        (pr_ack_seq),
      .pr_nak            (pr_nak),
      .rp_replay_valid   (rp_replay_valid),
      .rp_replay_data    (rp_replay_data),
      .rp_replay_seq     (rp_replay_seq),
      .rp_replay_active  (rp_replay_active),
      .cm_replay_take    (cm_replay_take),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .rp_link_fail      (rp_link_fail)
  );

endmodule
