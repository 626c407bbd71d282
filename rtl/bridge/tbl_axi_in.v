// tbl_axi_in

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

  assign cn_req_valid = 1'b0;
  assign cn_req_vc = {3{1'b0}};
  assign cn_free_valid = 1'b0;
  assign cn_free_vc = {3{1'b0}};
  assign cn_free_pool = 1'b0;
  assign cn_free_cnt = {5{1'b0}};
  assign ib_src_valid = {4{1'b0}};
  assign ib_src_row = {4096{1'b0}};
  assign ib_src_nslots = {16{1'b0}};
  assign ib_src_eom = {4{1'b0}};
  assign m_axi_awvalid = 1'b0;
  assign m_axi_awid = {4{1'b0}};
  assign m_axi_awaddr = {48{1'b0}};
  assign m_axi_awlen = {8{1'b0}};
  assign m_axi_awsize = {3{1'b0}};
  assign m_axi_awburst = {2{1'b0}};
  assign m_axi_wvalid = 1'b0;
  assign m_axi_wdata = {1024{1'b0}};
  assign m_axi_wstrb = {128{1'b0}};
  assign m_axi_wlast = 1'b0;
  assign m_axi_bready = 1'b0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_arid = {4{1'b0}};
  assign m_axi_araddr = {48{1'b0}};
  assign m_axi_arlen = {8{1'b0}};
  assign m_axi_arsize = {3{1'b0}};
  assign m_axi_arburst = {2{1'b0}};
  assign m_axi_rready = 1'b0;

endmodule
