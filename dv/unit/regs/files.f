rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_regs.sv
+incdir+dv/unit/common
dv/unit/regs/tb_regs.sv
