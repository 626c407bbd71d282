// tbl_axi_out

module tbl_axi_out (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [7:0] cfg_die_id,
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

  assign s_axi_awready = {4{1'b0}};
  assign s_axi_wready = {4{1'b0}};
  assign s_axi_bvalid = {4{1'b0}};
  assign s_axi_bid = {24{1'b0}};
  assign s_axi_bresp = {8{1'b0}};
  assign s_axi_arready = {4{1'b0}};
  assign s_axi_rvalid = {4{1'b0}};
  assign s_axi_rid = {24{1'b0}};
  assign s_axi_rdata = {2048{1'b0}};
  assign s_axi_rresp = {8{1'b0}};
  assign s_axi_rlast = {4{1'b0}};
  assign ob_src_valid = {16{1'b0}};
  assign ob_src_row = {16384{1'b0}};
  assign ob_src_nslots = {64{1'b0}};
  assign ob_src_eom = {16{1'b0}};
  assign cn_req_valid = 1'b0;
  assign cn_req_vc = {3{1'b0}};
  assign cn_free_valid = 1'b0;
  assign cn_free_vc = {3{1'b0}};
  assign cn_free_pool = 1'b0;
  assign cn_free_cnt = {5{1'b0}};

endmodule
