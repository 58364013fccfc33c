rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_regs.sv
dv/unit/regs/tb_regs.sv
