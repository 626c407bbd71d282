// tbl_axi_out

module tbl_axi_out (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [7:0] cfg_die_id,
    input wire [31:0] cfg_port_weight,
    input wire [3:0] s_axi_awvalid,
    output wire [3:0] s_axi_awready,
    input wire [23:0] s_axi_awid,
    input wire [191:0] s_axi_awaddr,
    input wire [31:0] s_axi_awlen,
    input wire [11:0] s_axi_awsize,
    input wire [7:0] s_axi_awburst,
    input wire [15:0] s_axi_awqos,
    input wire [31:0] s_axi_awuser,
    input wire [3:0] s_axi_wvalid,
    output wire [3:0] s_axi_wready,
    input wire [2047:0] s_axi_wdata,
    input wire [255:0] s_axi_wstrb,
    input wire [3:0] s_axi_wlast,
    output wire [3:0] s_axi_bvalid,
    input wire [3:0] s_axi_bready,
    output wire [23:0] s_axi_bid,
    output wire [7:0] s_axi_bresp,
    input wire [3:0] s_axi_arvalid,
    output wire [3:0] s_axi_arready,
    input wire [23:0] s_axi_arid,
    input wire [191:0] s_axi_araddr,
    input wire [31:0] s_axi_arlen,
    input wire [11:0] s_axi_arsize,
    input wire [7:0] s_axi_arburst,
    input wire [15:0] s_axi_arqos,
    input wire [31:0] s_axi_aruser,
    output wire [3:0] s_axi_rvalid,
    input wire [3:0] s_axi_rready,
    output wire [23:0] s_axi_rid,
    output wire [2047:0] s_axi_rdata,
    output wire [7:0] s_axi_rresp,
    output wire [3:0] s_axi_rlast,
    output wire [15:0] ob_src_valid,
    input wire [15:0] ob_src_ready,
    output wire [16383:0] ob_src_row,
    output wire [63:0] ob_src_nslots,
    output wire [15:0] ob_src_eom,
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
    output wire [4:0] cn_free_cnt
);

  wire [3:0] port_src_valid[0:3];
  wire [3:0] port_src_ready[0:3];
  wire [1023:0] port_src_row[0:3];
  wire [3:0] port_src_nslots[0:3];
  wire port_src_eom[0:3];

  wire [15:0] sg_bank_valid;
  wire [127:0] sg_bank_tag;
  wire [8191:0] sg_bank_data;
  wire [7:0] sg_cpl_rd;
  wire [7:0] sg_cpl_wr;
  wire [15:0] sg_cpl_port;
  wire [319:0] sg_cpl_tag;
  wire [15:0] sg_cpl_resp;

  // Response consumer for VCs 4..7
  tbl_axi_out_rsp u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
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
      .sg_bank_valid(sg_bank_valid),
      .sg_bank_tag  (sg_bank_tag),
      .sg_bank_data (sg_bank_data),
      .sg_cpl_rd    (sg_cpl_rd),
      .sg_cpl_wr    (sg_cpl_wr),
      .sg_cpl_port  (sg_cpl_port),
      .sg_cpl_tag   (sg_cpl_tag),
      .sg_cpl_resp  (sg_cpl_resp)
  );

  // Completion steering
  wire [31:0] port_rc_valid;
  wire [31:0] port_wc_valid;

  tbl_axi_out_cpl_steer u_cpl_steer (
      .clk          (clk),
      .rst_n        (rst_n),
      .sg_cpl_rd    (sg_cpl_rd),
      .sg_cpl_wr    (sg_cpl_wr),
      .sg_cpl_port  (sg_cpl_port),
      .port_rc_valid(port_rc_valid),
      .port_wc_valid(port_wc_valid)
  );

  // AXI ports; port p feeds sources 4p..4p+3
  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_port
      wire [63:0] lane_rd_tag;

      // Take the read tags of this port's lanes
      genvar l;
      for (l = 0; l < 8; l = l + 1) begin : g_lane
        assign lane_rd_tag[8*l+:8] = sg_cpl_tag[80*p+10*l+:8];
      end

      tbl_axi_out_port #(
          .PORT(p[1:0])
      ) u_port (
          .clk          (clk),
          .rst_n        (rst_n),
          .lc_up        (lc_up),
          .lc_flush     (lc_flush),
          .cfg_die_id   (cfg_die_id),
          .cfg_weight   (cfg_port_weight[8*p+:8]),
          .s_axi_awvalid(s_axi_awvalid[p]),
          .s_axi_awready(s_axi_awready[p]),
          .s_axi_awid   (s_axi_awid[6*p+:6]),
          .s_axi_awaddr (s_axi_awaddr[48*p+:48]),
          .s_axi_awlen  (s_axi_awlen[8*p+:8]),
          .s_axi_awsize (s_axi_awsize[3*p+:3]),
          .s_axi_awburst(s_axi_awburst[2*p+:2]),
          .s_axi_awqos  (s_axi_awqos[4*p+:4]),
          .s_axi_awuser (s_axi_awuser[8*p+:8]),
          .s_axi_wvalid (s_axi_wvalid[p]),
          .s_axi_wready (s_axi_wready[p]),
          .s_axi_wdata  (s_axi_wdata[512*p+:512]),
          .s_axi_wstrb  (s_axi_wstrb[64*p+:64]),
          .s_axi_wlast  (s_axi_wlast[p]),
          .s_axi_bvalid (s_axi_bvalid[p]),
          .s_axi_bready (s_axi_bready[p]),
          .s_axi_bid    (s_axi_bid[6*p+:6]),
          .s_axi_bresp  (s_axi_bresp[2*p+:2]),
          .s_axi_arvalid(s_axi_arvalid[p]),
          .s_axi_arready(s_axi_arready[p]),
          .s_axi_arid   (s_axi_arid[6*p+:6]),
          .s_axi_araddr (s_axi_araddr[48*p+:48]),
          .s_axi_arlen  (s_axi_arlen[8*p+:8]),
          .s_axi_arsize (s_axi_arsize[3*p+:3]),
          .s_axi_arburst(s_axi_arburst[2*p+:2]),
          .s_axi_arqos  (s_axi_arqos[4*p+:4]),
          .s_axi_aruser (s_axi_aruser[8*p+:8]),
          .s_axi_rvalid (s_axi_rvalid[p]),
          .s_axi_rready (s_axi_rready[p]),
          .s_axi_rid    (s_axi_rid[6*p+:6]),
          .s_axi_rdata  (s_axi_rdata[512*p+:512]),
          .s_axi_rresp  (s_axi_rresp[2*p+:2]),
          .s_axi_rlast  (s_axi_rlast[p]),
          .src_valid    (port_src_valid[p]),
          .src_ready    (port_src_ready[p]),
          .src_row      (port_src_row[p]),
          .src_nslots   (port_src_nslots[p]),
          .src_eom      (port_src_eom[p]),
          .rw_valid     (sg_bank_valid[4*p+:4]),
          .rw_tag       (sg_bank_tag[32*p+:32]),
          .rw_data      (sg_bank_data[2048*p+:2048]),
          .rc_valid     (port_rc_valid[8*p+:8]),
          .rc_tag       (lane_rd_tag),
          .rc_resp      (sg_cpl_resp),
          .wc_valid     (port_wc_valid[8*p+:8]),
          .wc_tag       (sg_cpl_tag[80*p+:80]),
          .wc_resp      (sg_cpl_resp)
      );

      assign port_src_ready[p] = ob_src_ready[4*p+:4];
      assign ob_src_valid[4*p+:4] = port_src_valid[p];

      genvar c;
      for (c = 0; c < 4; c = c + 1) begin : g_class
        assign ob_src_row[1024*(4*p+c)+:1024] = port_src_row[p];
        assign ob_src_nslots[4*(4*p+c)+:4] = port_src_nslots[p];
        assign ob_src_eom[4*p+c] = port_src_eom[p];
      end
    end
  endgenerate

endmodule
