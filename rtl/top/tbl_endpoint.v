// Tablas-SUL endpoint

module tbl_endpoint (
    input wire clk,
    input wire rst_n,

    // AXI4 subordinate ports, write address
    input wire [3:0] s_axi_awvalid,
    output wire [3:0] s_axi_awready,
    input wire [23:0] s_axi_awid,
    input wire [191:0] s_axi_awaddr,
    input wire [31:0] s_axi_awlen,
    input wire [11:0] s_axi_awsize,
    input wire [7:0] s_axi_awburst,
    input wire [15:0] s_axi_awqos,
    input wire [31:0] s_axi_awuser,

    // AXI4 subordinate ports, write data
    input wire [3:0] s_axi_wvalid,
    output wire [3:0] s_axi_wready,
    input wire [2047:0] s_axi_wdata,
    input wire [255:0] s_axi_wstrb,
    input wire [3:0] s_axi_wlast,

    // AXI4 subordinate ports, write response
    output wire [3:0] s_axi_bvalid,
    input wire [3:0] s_axi_bready,
    output wire [23:0] s_axi_bid,
    output wire [7:0] s_axi_bresp,

    // AXI4 subordinate ports, read address
    input wire [3:0] s_axi_arvalid,
    output wire [3:0] s_axi_arready,
    input wire [23:0] s_axi_arid,
    input wire [191:0] s_axi_araddr,
    input wire [31:0] s_axi_arlen,
    input wire [11:0] s_axi_arsize,
    input wire [7:0] s_axi_arburst,
    input wire [15:0] s_axi_arqos,
    input wire [31:0] s_axi_aruser,

    // AXI4 subordinate ports, read data
    output wire [3:0] s_axi_rvalid,
    input wire [3:0] s_axi_rready,
    output wire [23:0] s_axi_rid,
    output wire [2047:0] s_axi_rdata,
    output wire [7:0] s_axi_rresp,
    output wire [3:0] s_axi_rlast,

    // AXI4 manager port to HBM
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
    input wire m_axi_rlast,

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

  // Source map: port p class c is source 4p+c on request VC c, class c
  // responses are sources 16 to 19 on response VC 4+c
  localparam integer NSRC = 20;
  localparam integer NCONS = 2;
  localparam [NSRC*3-1:0] SRC_VC = {
    3'd7, 3'd6, 3'd5, 3'd4,
    3'd3, 3'd2, 3'd1, 3'd0,
    3'd3, 3'd2, 3'd1, 3'd0,
    3'd3, 3'd2, 3'd1, 3'd0,
    3'd3, 3'd2, 3'd1, 3'd0
  };
  localparam [NSRC*2-1:0] SRC_PORT = {
    2'd0, 2'd0, 2'd0, 2'd0,
    2'd3, 2'd3, 2'd3, 2'd3,
    2'd2, 2'd2, 2'd2, 2'd2,
    2'd1, 2'd1, 2'd1, 2'd1,
    2'd0, 2'd0, 2'd0, 2'd0
  };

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

  // Sources
  wire [NSRC-1:0] src_valid;
  wire [NSRC-1:0] src_ready;
  wire [NSRC*1024-1:0] src_row;
  wire [NSRC*4-1:0] src_nslots;
  wire [NSRC*8-1:0] src_hdr;
  wire [NSRC-1:0] src_eom;

  // Consumers, group 0 inbound bridge, group 1 outbound bridge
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

  tbl_link #(
      .NSRC    (NSRC),
      .NCONS   (NCONS),
      .SRC_VC  (SRC_VC),
      .SRC_PORT(SRC_PORT)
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
      .src_valid         (src_valid),
      .src_ready         (src_ready),
      .src_row           (src_row),
      .src_nslots        (src_nslots),
      .src_hdr           (src_hdr),
      .src_eom           (src_eom),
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

  tbl_axi_out u_axi_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_up        (lc_up),
      .lc_flush     (lc_flush),
      .cfg_die_id   (cfg_die_id),
      .cfg_port_weight(cfg_port_weight),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_aruser (s_axi_aruser),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .ob_src_valid (src_valid[15:0]),
      .ob_src_ready (src_ready[15:0]),
      .ob_src_row   (src_row[16*1024-1:0]),
      .ob_src_nslots(src_nslots[16*4-1:0]),
      .ob_src_eom   (src_eom[15:0]),
      .rb_vc_avail  (rb_vc_avail),
      .cn_req_valid (cn_req_valid[1]),
      .cn_req_vc    (cn_req_vc[5:3]),
      .cn_req_ready (cn_req_ready[1]),
      .rb_rsp_valid (rb_rsp_valid[1]),
      .rb_rsp_vc    (rb_rsp_vc[5:3]),
      .rb_rsp_row   (rb_rsp_row[2047:1024]),
      .rb_rsp_first (rb_rsp_first[5:3]),
      .rb_rsp_count (rb_rsp_count[7:4]),
      .cn_free_valid(cn_free_valid[1]),
      .cn_free_vc   (cn_free_vc[5:3]),
      .cn_free_pool (cn_free_pool[1]),
      .cn_free_cnt  (cn_free_cnt[9:5])
  );

  // Mark no headers for the outbound bridge, which puts one message in each entry
  assign src_hdr[127:0] = 128'd0;

  tbl_axi_in u_axi_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .cfg_die_id     (cfg_die_id),
      .cfg_class_limit(cfg_class_limit),
      .rb_vc_avail    (rb_vc_avail),
      .cn_req_valid   (cn_req_valid[0]),
      .cn_req_vc      (cn_req_vc[2:0]),
      .cn_req_ready   (cn_req_ready[0]),
      .rb_rsp_valid   (rb_rsp_valid[0]),
      .rb_rsp_vc      (rb_rsp_vc[2:0]),
      .rb_rsp_row     (rb_rsp_row[1023:0]),
      .rb_rsp_first   (rb_rsp_first[2:0]),
      .rb_rsp_count   (rb_rsp_count[3:0]),
      .cn_free_valid  (cn_free_valid[0]),
      .cn_free_vc     (cn_free_vc[2:0]),
      .cn_free_pool   (cn_free_pool[0]),
      .cn_free_cnt    (cn_free_cnt[4:0]),
      .ib_src_valid   (src_valid[19:16]),
      .ib_src_ready   (src_ready[19:16]),
      .ib_src_row     (src_row[20*1024-1:16*1024]),
      .ib_src_nslots  (src_nslots[79:64]),
      .ib_src_hdr     (src_hdr[159:128]),
      .ib_src_eom     (src_eom[19:16]),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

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
