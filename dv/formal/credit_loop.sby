[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 6
cover: mode cover
cover: depth 16
timeout 2400

[engines]
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -G DEPTH=1 -G ACTIVE_VC=2 -I . tbl_credit_trk.v tbl_credit_ret.v tbl_credit_loop_fv.sv --top tbl_credit_loop_fv
prep -top tbl_credit_loop_fv

[files]
tbl_defs.vh ../../rtl/include/tbl_defs.vh
tbl_credit_trk.v ../../rtl/link/tbl_credit_trk.v
tbl_credit_ret.v ../../rtl/link/tbl_credit_ret.v
tbl_credit_loop_fv.sv
