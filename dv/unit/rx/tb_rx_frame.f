-f rtl/tbl_switch_port.f
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/checkers/tbl_credit_ret_chk.sv
dv/checkers/tbl_rx_unpack_chk.sv
dv/checkers/tbl_rxbuf_chk.sv
dv/checkers/tbl_rxbuf_occ_chk.sv
dv/unit/rx/tb_rx_frame.sv
