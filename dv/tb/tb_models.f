dv/tb/tbl_tb_refmodel.sv
dv/tb/tbl_tb_share_ref.sv
dv/tb/tbl_tb_channel.sv
dv/tb/tbl_tb_hbm.sv
dv/tb/tb_models.sv
