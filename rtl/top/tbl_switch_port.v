// Tablas-SUL switch port

module tbl_switch_port (
    input wire clk,
    input wire rst_n,

    // Message streams toward the link, one per VC
    input wire [7:0] sw_tx_valid,
    output wire [7:0] sw_tx_ready,
    input wire [8191:0] sw_tx_data,
    input wire [31:0] sw_tx_nslots,
    input wire [7:0] sw_tx_sop,
    input wire [7:0] sw_tx_eop,

    // Message streams from the link, one per VC
    output wire [7:0] sw_rx_valid,
    input wire [7:0] sw_rx_ready,
    output wire [8191:0] sw_rx_data,
    output wire [31:0] sw_rx_nslots,
    output wire [7:0] sw_rx_sop,
    output wire [7:0] sw_rx_eop,

    // APB4 registers
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire irq,

    // PCS
    output wire pcs_tx_valid,
    input wire pcs_tx_ready,
    output wire pcs_tx_sof,
    output wire [1023:0] pcs_tx_data,
    input wire pcs_rx_valid,
    input wire pcs_rx_sof,
    input wire [1023:0] pcs_rx_data
);

  // Source v and consumer group v both serve VC v
  localparam integer NSRC = 8;
  localparam integer NCONS = 8;
  localparam [NSRC*3-1:0] SRC_VC = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
  localparam [NSRC*2-1:0] SRC_PORT = {NSRC{2'd0}};

  // Configuration from registers
  wire [63:0] cfg_vc_weight;
  wire [31:0] cfg_port_weight;
  wire [103:0] cfg_vc_cap;
  wire [35:0] cfg_class_limit;
  wire [7:0] cfg_credit_thresh;
  wire [7:0] cfg_credit_timer;
  wire [15:0] cfg_sync_interval;
  wire [15:0] cfg_replay_timeout;
  wire [7:0] cfg_retry_limit;
  wire [15:0] cfg_init_quiet;
  wire [7:0] cfg_die_id;
  wire cfg_restart;

  // Link status and events
  wire lc_up;
  wire lc_initializing;
  wire lc_failed;
  wire lc_flush;
  wire ev_crc;
  wire ev_seq;
  wire ev_replay;
  wire ev_timeout;
  wire ev_sync;
  wire ev_protocol;
  wire ev_link_fail;
  wire ev_peer_reset;


  // Consumers, group v reads VC v
  wire [7:0] rb_vc_avail;
  wire [NCONS-1:0] cn_req_valid;
  wire [NCONS*3-1:0] cn_req_vc;
  wire [NCONS-1:0] cn_req_ready;
  wire [NCONS-1:0] rb_rsp_valid;
  wire [NCONS*3-1:0] rb_rsp_vc;
  wire [NCONS*1024-1:0] rb_rsp_row;
  wire [NCONS*3-1:0] rb_rsp_first;
  wire [NCONS*4-1:0] rb_rsp_count;
  wire [NCONS-1:0] cn_free_valid;
  wire [NCONS*3-1:0] cn_free_vc;
  wire [NCONS-1:0] cn_free_pool;
  wire [NCONS*5-1:0] cn_free_cnt;

  // Class limits and die ID serve the bridges only
  wire [35:0] unused_class_limit = cfg_class_limit;
  wire [7:0] unused_die_id = cfg_die_id;
  wire [7:0] unused_sop = sw_tx_sop;

  // Mark no headers, since the ingress puts one message in each entry
  wire [63:0] src_hdr = 64'd0;

  // Each egress stream serves one VC and needs no VC from the response
  wire [NCONS*3-1:0] unused_rsp_vc = rb_rsp_vc;

  // Keep a message open at a flush, since the stream source goes on with it.
  // Grant six rows ahead of the fetch rather than two. With two, the aligner
  // runs dry while the next grants are picked and about a fifth of the flits
  // go out idle under saturation.
  tbl_link #(
      .NSRC           (NSRC),
      .NCONS          (NCONS),
      .SRC_VC         (SRC_VC),
      .SRC_PORT       (SRC_PORT),
      .KEEP_OPEN_MSG  (1),
      .GRANT_LEAD_ROWS(6)
  ) u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .pcs_tx_valid      (pcs_tx_valid),
      .pcs_tx_ready      (pcs_tx_ready),
      .pcs_tx_sof        (pcs_tx_sof),
      .pcs_tx_data       (pcs_tx_data),
      .pcs_rx_valid      (pcs_rx_valid),
      .pcs_rx_sof        (pcs_rx_sof),
      .pcs_rx_data       (pcs_rx_data),
      .src_valid         (sw_tx_valid),
      .src_ready         (sw_tx_ready),
      .src_row           (sw_tx_data),
      .src_nslots        (sw_tx_nslots),
      .src_hdr           (src_hdr),
      .src_eom           (sw_tx_eop),
      .rb_vc_avail       (rb_vc_avail),
      .cn_req_valid      (cn_req_valid),
      .cn_req_vc         (cn_req_vc),
      .cn_req_ready      (cn_req_ready),
      .rb_rsp_valid      (rb_rsp_valid),
      .rb_rsp_vc         (rb_rsp_vc),
      .rb_rsp_row        (rb_rsp_row),
      .rb_rsp_first      (rb_rsp_first),
      .rb_rsp_count      (rb_rsp_count),
      .cn_free_valid     (cn_free_valid),
      .cn_free_vc        (cn_free_vc),
      .cn_free_pool      (cn_free_pool),
      .cn_free_cnt       (cn_free_cnt),
      .cfg_vc_weight     (cfg_vc_weight),
      .cfg_port_weight   (cfg_port_weight),
      .cfg_vc_cap        (cfg_vc_cap),
      .cfg_credit_thresh (cfg_credit_thresh),
      .cfg_credit_timer  (cfg_credit_timer),
      .cfg_sync_interval (cfg_sync_interval),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retry_limit   (cfg_retry_limit),
      .cfg_init_quiet    (cfg_init_quiet),
      .cfg_restart       (cfg_restart),
      .lc_up             (lc_up),
      .lc_initializing   (lc_initializing),
      .lc_failed         (lc_failed),
      .lc_flush          (lc_flush),
      .ev_crc            (ev_crc),
      .ev_seq            (ev_seq),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .ev_sync           (ev_sync),
      .ev_protocol       (ev_protocol),
      .ev_link_fail      (ev_link_fail),
      .ev_peer_reset     (ev_peer_reset)
  );

  genvar v;
  generate
    for (v = 0; v < 8; v = v + 1) begin : g_egress
      tbl_sw_egress #(
          .VC(v)
      ) u_egress (
          .clk          (clk),
          .rst_n        (rst_n),
          .lc_flush     (lc_flush),
          .rb_vc_avail  (rb_vc_avail[v]),
          .cn_req_valid (cn_req_valid[v]),
          .cn_req_vc    (cn_req_vc[3*v+:3]),
          .cn_req_ready (cn_req_ready[v]),
          .rb_rsp_valid (rb_rsp_valid[v]),
          .rb_rsp_row   (rb_rsp_row[1024*v+:1024]),
          .rb_rsp_first (rb_rsp_first[3*v+:3]),
          .rb_rsp_count (rb_rsp_count[4*v+:4]),
          .cn_free_valid(cn_free_valid[v]),
          .cn_free_vc   (cn_free_vc[3*v+:3]),
          .cn_free_pool (cn_free_pool[v]),
          .cn_free_cnt  (cn_free_cnt[5*v+:5]),
          .sw_rx_valid  (sw_rx_valid[v]),
          .sw_rx_ready  (sw_rx_ready[v]),
          .sw_rx_data   (sw_rx_data[1024*v+:1024]),
          .sw_rx_nslots (sw_rx_nslots[4*v+:4]),
          .sw_rx_sop    (sw_rx_sop[v]),
          .sw_rx_eop    (sw_rx_eop[v])
      );
    end
  endgenerate

  tbl_apb_regs u_apb_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .cfg_vc_weight     (cfg_vc_weight),
      .cfg_port_weight   (cfg_port_weight),
      .cfg_vc_cap        (cfg_vc_cap),
      .cfg_class_limit   (cfg_class_limit),
      .cfg_credit_thresh (cfg_credit_thresh),
      .cfg_credit_timer  (cfg_credit_timer),
      .cfg_sync_interval (cfg_sync_interval),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retry_limit   (cfg_retry_limit),
      .cfg_init_quiet    (cfg_init_quiet),
      .cfg_die_id        (cfg_die_id),
      .cfg_restart       (cfg_restart),
      .st_up             (lc_up),
      .st_initializing   (lc_initializing),
      .st_failed         (lc_failed),
      .ev_crc            (ev_crc),
      .ev_seq            (ev_seq),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .ev_sync           (ev_sync),
      .ev_protocol       (ev_protocol),
      .ev_link_fail      (ev_link_fail),
      .ev_peer_reset     (ev_peer_reset)
  );

endmodule
