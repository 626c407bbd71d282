dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/gate/tbl_gate_scopes.sv
dv/gate/tbl_gate_bind_endpoint.sv
dv/tb/tbl_tb_refmodel.sv
dv/tb/tbl_tb_share_ref.sv
dv/tb/tbl_tb_channel.sv
dv/tb/tbl_tb_axi_master.sv
dv/tb/tbl_tb_hbm.sv
dv/tb/tbl_tb_apb.sv
dv/tb/tb_endpoint.sv
