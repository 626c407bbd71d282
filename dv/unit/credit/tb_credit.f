+incdir+rtl/include
rtl/link/tbl_credit_ret.v
rtl/link/tbl_credit_trk.v
dv/checkers/tbl_credit_ret_chk.sv
dv/checkers/tbl_credit_trk_chk.sv
dv/unit/credit/tb_credit.sv
