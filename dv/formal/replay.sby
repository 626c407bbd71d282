[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -I . tbl_ram_sp.v tbl_replay.v tbl_replay_fv.sv --top tbl_replay_fv
prep -top tbl_replay_fv

[files]
tbl_defs.vh ../../rtl/include/tbl_defs.vh
tbl_ram_sp.v ../../rtl/common/tbl_ram_sp.v
tbl_replay.v ../../rtl/link/tbl_replay.v
tbl_replay_fv.sv
