+incdir+rtl/include
rtl/common/tbl_crc32_step.v
rtl/link/tbl_link_ctrl.v
rtl/link/tbl_rx_check.v
rtl/link/tbl_rx_unpack.v
dv/checkers/tbl_link_ctrl_chk.sv
dv/checkers/tbl_rx_check_chk.sv
dv/checkers/tbl_rx_unpack_chk.sv
dv/unit/rx/tb_rx.sv
