+incdir+rtl/include
rtl/common/tbl_ram_sp.v
dv/models/fakeram7_64x256.v
dv/models/fakeram7_256x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
rtl/link/tbl_tx_srcq.v
rtl/link/tbl_tx_rowram.v
rtl/link/tbl_tx_arb_pick.v
rtl/link/tbl_tx_arb.v
rtl/link/tbl_tx_align.v
rtl/link/tbl_tx_slot_map.v
rtl/link/tbl_tx_debit_gate.v
rtl/link/tbl_tx_packer.v
dv/checkers/tbl_tx_srcq_chk.sv
dv/checkers/tbl_tx_arb_chk.sv
dv/checkers/tbl_tx_align_chk.sv
dv/checkers/tbl_tx_packer_chk.sv
dv/unit/tx_packer/tb_tx_packer.sv
