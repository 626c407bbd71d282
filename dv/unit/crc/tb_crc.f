rtl/common/tbl_crc32_step.v
dv/unit/crc/tb_crc.sv
