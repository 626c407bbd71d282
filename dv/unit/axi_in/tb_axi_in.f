+incdir+rtl/include
rtl/common/tbl_ram_sp.v
rtl/common/tbl_ram_2p.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
rtl/bridge/tbl_axi_in_fetch.v
rtl/bridge/tbl_axi_in_open.v
rtl/bridge/tbl_axi_in_req.v
rtl/bridge/tbl_axi_in_decide.v
rtl/bridge/tbl_axi_in_steer.v
rtl/bridge/tbl_axi_in_take.v
rtl/bridge/tbl_axi_in_img.v
rtl/bridge/tbl_axi_in_rdarb.v
rtl/bridge/tbl_axi_in_rdq.v
rtl/bridge/tbl_axi_in_issue.v
rtl/bridge/tbl_axi_in_txn.v
rtl/bridge/tbl_axi_in_rsp.v
rtl/bridge/tbl_axi_in_rsp_desc.v
rtl/bridge/tbl_axi_in_rsp_stage.v
rtl/bridge/tbl_axi_in_rsp_row.v
rtl/bridge/tbl_axi_in_read_qual.v
rtl/bridge/tbl_axi_in.v
dv/checkers/tbl_axi_in_chk.sv
dv/unit/axi_in/tb_axi_in.sv
