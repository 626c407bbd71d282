[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 7
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . tbl_credit_trk.v tbl_credit_ret.v tbl_rxbuf_occ.v tbl_credit_loop_fv.sv --top tbl_credit_loop_fv
prep -top tbl_credit_loop_fv

[files]
tbl_defs.vh ../../rtl/include/tbl_defs.vh
tbl_credit_trk.v ../../rtl/link/tbl_credit_trk.v
tbl_credit_ret.v ../../rtl/link/tbl_credit_ret.v
tbl_rxbuf_occ.v ../../rtl/link/tbl_rxbuf_occ.v
tbl_credit_loop_fv.sv
