// Outbound bridge AXI port

module tbl_axi_out_port #(
    parameter [1:0] PORT = 2'd0
) (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [7:0] cfg_die_id,
    input wire [7:0] cfg_weight,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [5:0] s_axi_awid,
    input wire [47:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire [3:0] s_axi_awqos,
    input wire [7:0] s_axi_awuser,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    input wire [511:0] s_axi_wdata,
    input wire [63:0] s_axi_wstrb,
    // Beats are counted from AWLEN, so WLAST is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    output wire [5:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    input wire [5:0] s_axi_arid,
    input wire [47:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire [3:0] s_axi_arqos,
    input wire [7:0] s_axi_aruser,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
    output wire [5:0] s_axi_rid,
    output wire [511:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire [3:0] src_valid,
    input wire [3:0] src_ready,
    output wire [1023:0] src_row,
    output wire [3:0] src_nslots,
    output wire src_eom,
    input wire [3:0] rw_valid,
    input wire [31:0] rw_tag,
    input wire [2047:0] rw_data,
    input wire [7:0] rc_valid,
    input wire [63:0] rc_tag,
    input wire [15:0] rc_resp,
    input wire [7:0] wc_valid,
    input wire [79:0] wc_tag,
    input wire [15:0] wc_resp
);

  // Read splitter
  wire pc_valid;
  wire pc_ready;
  wire pc_fixed;
  wire [5:0] pc_id;
  wire [1:0] pc_class;
  wire [7:0] pc_user;
  wire [47:0] pc_addr;
  wire [4:0] pc_rlen;
  wire [7:0] pc_beat_addr;
  wire [2:0] pc_size;
  wire [7:0] pc_beats_m1;
  wire pc_last;

  tbl_axi_out_rdreq u_rdreq (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_aruser (s_axi_aruser),
      .pc_valid     (pc_valid),
      .pc_ready     (pc_ready),
      .pc_fixed     (pc_fixed),
      .pc_id        (pc_id),
      .pc_class     (pc_class),
      .pc_user      (pc_user),
      .pc_addr      (pc_addr),
      .pc_rlen      (pc_rlen),
      .pc_beat_addr (pc_beat_addr),
      .pc_size      (pc_size),
      .pc_beats_m1  (pc_beats_m1),
      .pc_last      (pc_last)
  );

  // Write splitter
  wire wr_sent;
  wire [1:0] wr_class;
  wire wt_drain_valid;
  wire [5:0] wt_drain_id;
  wire wp_valid;
  wire wp_pop;
  wire wp_nosend;
  wire [5:0] wp_id;
  wire [1:0] wp_class;
  wire [7:0] wp_user;
  wire [47:0] wp_addr;
  wire [4:0] wp_len;
  wire wp_last;
  wire wr_partial;
  wire [2047:0] wp_data;
  wire [255:0] wp_strb;

  tbl_axi_out_wrreq u_wrreq (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .wp_valid     (wp_valid),
      .wp_pop       (wp_pop),
      .wp_nosend    (wp_nosend),
      .wp_id        (wp_id),
      .wp_class     (wp_class),
      .wp_user      (wp_user),
      .wp_addr      (wp_addr),
      .wp_len       (wp_len),
      .wp_last      (wp_last),
      .wp_partial   (wr_partial),
      .wp_data      (wp_data),
      .wp_strb      (wp_strb),
      .wp_sent      (wr_sent),
      .wp_sent_class(wr_class),
      .drain_valid  (wt_drain_valid),
      .drain_id     (wt_drain_id)
  );

  // Trackers
  wire rt_alloc_valid;
  wire [7:0] rt_alloc_tag;
  wire rt_full;
  wire wt_alloc_valid;
  wire [9:0] wt_alloc_tag;
  wire wt_full;

  tbl_axi_out_rtrk u_rtrk (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .alloc_valid    (rt_alloc_valid),
      .alloc_fixed    (pc_fixed),
      .alloc_id       (pc_id),
      .alloc_beat_addr(pc_beat_addr),
      .alloc_size     (pc_size),
      .alloc_beats_m1 (pc_beats_m1),
      .alloc_last     (pc_last),
      .alloc_tag      (rt_alloc_tag),
      .alloc_full     (rt_full),
      .cpl_valid      (rc_valid),
      .cpl_tag        (rc_tag),
      .cpl_resp       (rc_resp),
      .rw_valid       (rw_valid),
      .rw_tag         (rw_tag),
      .rw_data        (rw_data),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast)
  );

  tbl_axi_out_wtrk u_wtrk (
      .clk         (clk),
      .rst_n       (rst_n),
      .lc_flush    (lc_flush),
      .alloc_valid (wt_alloc_valid),
      .alloc_fixed (wp_nosend),
      .alloc_id    (wp_id),
      .alloc_last  (wp_last),
      .alloc_tag   (wt_alloc_tag),
      .alloc_full  (wt_full),
      .cpl_valid   (wc_valid),
      .cpl_tag     (wc_tag),
      .cpl_resp    (wc_resp),
      .drain_valid (wt_drain_valid),
      .drain_id    (wt_drain_id),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid   (s_axi_bid),
      .s_axi_bresp (s_axi_bresp)
  );

  // Message emitter
  tbl_axi_out_emit #(
      .PORT(PORT)
  ) u_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_up         (lc_up),
      .lc_flush      (lc_flush),
      .cfg_die_id    (cfg_die_id),
      .cfg_weight    (cfg_weight),
      .pc_valid      (pc_valid),
      .pc_ready      (pc_ready),
      .pc_fixed      (pc_fixed),
      .pc_class      (pc_class),
      .pc_user       (pc_user),
      .pc_addr       (pc_addr),
      .pc_rlen       (pc_rlen),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_tag  (rt_alloc_tag),
      .rt_full       (rt_full),
      .wp_valid      (wp_valid),
      .wp_pop        (wp_pop),
      .wp_nosend     (wp_nosend),
      .wp_class      (wp_class),
      .wp_user       (wp_user),
      .wp_addr       (wp_addr),
      .wp_len        (wp_len),
      .wr_partial    (wr_partial),
      .wp_data       (wp_data),
      .wp_strb       (wp_strb),
      .wr_sent       (wr_sent),
      .wr_class      (wr_class),
      .wt_alloc_valid(wt_alloc_valid),
      .wt_alloc_tag  (wt_alloc_tag),
      .wt_full       (wt_full),
      .src_valid     (src_valid),
      .src_ready     (src_ready),
      .src_row       (src_row),
      .src_nslots    (src_nslots),
      .src_eom       (src_eom)
  );

endmodule
