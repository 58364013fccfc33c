rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_recovery.sv
+incdir+dv/unit/common
dv/unit/recovery/tb_recovery.sv
