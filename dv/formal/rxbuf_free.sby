[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . tbl_rxbuf_free.v tbl_rxbuf_free_fv.sv --top tbl_rxbuf_free_fv
prep -top tbl_rxbuf_free_fv

[files]
tbl_defs.vh ../../rtl/include/tbl_defs.vh
tbl_rxbuf_free.v ../../rtl/link/tbl_rxbuf_free.v
tbl_rxbuf_free_fv.sv
