+incdir+rtl/include
rtl/common/tbl_crc32_step.v
rtl/common/tbl_ram_sp.v
rtl/link/tbl_link_ctrl.v
rtl/link/tbl_rx_check.v
rtl/link/tbl_rx_unpack.v
rtl/link/tbl_rxbuf_free.v
rtl/link/tbl_rxbuf_gather.v
rtl/link/tbl_rxbuf_occ.v
rtl/link/tbl_rxbuf_wq.v
rtl/link/tbl_rxbuf_bank.v
rtl/link/tbl_rxbuf_rsp.v
rtl/link/tbl_rxbuf.v
rtl/link/tbl_credit_ret.v
rtl/link/tbl_credit_trk.v
rtl/link/tbl_tx_srcq.v
rtl/link/tbl_tx_rowram.v
rtl/link/tbl_tx_arb_pick.v
rtl/link/tbl_tx_arb.v
rtl/link/tbl_tx_align.v
rtl/link/tbl_tx_packer.v
rtl/link/tbl_tx_commit.v
rtl/link/tbl_replay.v
rtl/link/tbl_link.v
rtl/switch/tbl_sw_egress.v
rtl/regs/tbl_apb_regs.v
rtl/top/tbl_switch_port.v
rtl/link/tbl_tx_slot_map.v
rtl/link/tbl_tx_debit_gate.v
rtl/link/tbl_link_events.v
rtl/link/tbl_rxbuf_msg.v
rtl/link/tbl_rxbuf_list.v
