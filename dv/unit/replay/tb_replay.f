+incdir+rtl/include
rtl/common/tbl_crc32_step.v
rtl/common/tbl_ram_sp.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
rtl/link/tbl_tx_commit.v
rtl/link/tbl_replay.v
dv/checkers/tbl_tx_commit_chk.sv
dv/checkers/tbl_replay_chk.sv
dv/unit/replay/tb_replay.sv
