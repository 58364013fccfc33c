rtl/hnv_pkg.sv
dv/unit/regs_header/tb_regs_header.sv
dv/unit/regs_header/hnv_regs_header.c
