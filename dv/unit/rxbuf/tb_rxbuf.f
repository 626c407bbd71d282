+incdir+rtl/include
rtl/common/tbl_ram_sp.v
rtl/link/tbl_rxbuf_gather.v
rtl/link/tbl_rxbuf_wq.v
rtl/link/tbl_rxbuf_bank.v
rtl/link/tbl_rxbuf_rsp.v
rtl/link/tbl_rxbuf_free.v
rtl/link/tbl_rxbuf_occ.v
rtl/link/tbl_rxbuf_msg.v
rtl/link/tbl_rxbuf_list.v
rtl/link/tbl_rxbuf.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/checkers/tbl_rxbuf_chk.sv
dv/checkers/tbl_rxbuf_occ_chk.sv
dv/unit/rxbuf/tb_rxbuf_env.sv
dv/unit/rxbuf/tb_rxbuf.sv
