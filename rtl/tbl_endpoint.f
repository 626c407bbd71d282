+incdir+rtl/include
rtl/common/tbl_crc32_step.v
rtl/common/tbl_ram_sp.v
rtl/common/tbl_ram_2p.v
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
rtl/bridge/tbl_axi_out_fifo.v
rtl/bridge/tbl_axi_out_tag_pool.v
rtl/bridge/tbl_axi_out_order.v
rtl/bridge/tbl_axi_out_rdreq.v
rtl/bridge/tbl_axi_out_wrreq.v
rtl/bridge/tbl_axi_out_rtrk.v
rtl/bridge/tbl_axi_out_wtrk.v
rtl/bridge/tbl_axi_out_rsp_scan.v
rtl/bridge/tbl_axi_out_rsp_parse.v
rtl/bridge/tbl_axi_out_rsp_bank.v
rtl/bridge/tbl_axi_out_rsp_free.v
rtl/bridge/tbl_axi_out_rsp.v
rtl/bridge/tbl_axi_out_port.v
rtl/bridge/tbl_axi_out.v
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
rtl/bridge/tbl_axi_in.v
rtl/regs/tbl_apb_regs.v
rtl/top/tbl_endpoint.v
rtl/link/tbl_tx_slot_map.v
rtl/bridge/tbl_axi_out_emit.v
rtl/bridge/tbl_axi_out_cpl_steer.v
rtl/link/tbl_tx_debit_gate.v
rtl/link/tbl_link_events.v
rtl/bridge/tbl_axi_in_read_qual.v
rtl/link/tbl_rxbuf_msg.v
rtl/link/tbl_rxbuf_list.v
