-f rtl/tbl_endpoint.f
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/checkers/tbl_apb_regs_chk.sv
dv/checkers/tbl_axi_in_chk.sv
dv/checkers/tbl_axi_out_chk.sv
dv/checkers/tbl_axi_out_fifo_chk.sv
dv/checkers/tbl_credit_ret_chk.sv
dv/checkers/tbl_credit_trk_chk.sv
dv/checkers/tbl_link_ctrl_chk.sv
dv/checkers/tbl_replay_chk.sv
dv/checkers/tbl_rx_check_chk.sv
dv/checkers/tbl_rx_unpack_chk.sv
dv/checkers/tbl_rxbuf_chk.sv
dv/checkers/tbl_rxbuf_occ_chk.sv
dv/checkers/tbl_tx_align_chk.sv
dv/checkers/tbl_tx_arb_chk.sv
dv/checkers/tbl_tx_commit_chk.sv
dv/checkers/tbl_tx_packer_chk.sv
dv/checkers/tbl_tx_srcq_chk.sv
dv/checkers/tbl_slot_mon.sv
dv/tb/tbl_tb_refmodel.sv
dv/tb/tbl_tb_share_ref.sv
dv/tb/tbl_tb_channel.sv
dv/tb/tbl_tb_axi_master.sv
dv/tb/tbl_tb_hbm.sv
dv/tb/tbl_tb_apb.sv
dv/tb/tb_endpoint.sv
