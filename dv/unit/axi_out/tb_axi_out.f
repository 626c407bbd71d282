+incdir+rtl/include
rtl/common/tbl_ram_sp.v
rtl/common/tbl_ram_2p.v
rtl/bridge/tbl_axi_out_fifo.v
rtl/bridge/tbl_axi_out_tag_pool.v
rtl/bridge/tbl_axi_out_order.v
rtl/bridge/tbl_axi_out_rdreq.v
rtl/bridge/tbl_axi_out_wrreq.v
rtl/bridge/tbl_axi_out_rtrk.v
rtl/bridge/tbl_axi_out_wtrk.v
rtl/bridge/tbl_axi_out_emit.v
rtl/bridge/tbl_axi_out_port.v
rtl/bridge/tbl_axi_out_rsp_scan.v
rtl/bridge/tbl_axi_out_rsp_parse.v
rtl/bridge/tbl_axi_out_rsp_bank.v
rtl/bridge/tbl_axi_out_rsp_free.v
rtl/bridge/tbl_axi_out_rsp.v
rtl/bridge/tbl_axi_out_cpl_steer.v
rtl/bridge/tbl_axi_out.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/checkers/tbl_axi_out_fifo_chk.sv
dv/checkers/tbl_axi_out_chk.sv
dv/unit/axi_out/tb_axi_out.sv
