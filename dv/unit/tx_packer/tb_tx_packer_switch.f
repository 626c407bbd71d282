+define+TB_SWITCH
-f dv/unit/tx_packer/tb_tx_packer.f
