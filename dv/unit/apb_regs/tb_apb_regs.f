+incdir+rtl/include
rtl/regs/tbl_apb_regs.v
dv/checkers/tbl_apb_regs_chk.sv
dv/unit/apb_regs/tb_apb_regs.sv
