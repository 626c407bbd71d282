rtl/common/tbl_ram_2p.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/unit/ram_2p/tb_ram_2p.sv
