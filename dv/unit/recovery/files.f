rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_recovery.sv
dv/unit/recovery/tb_recovery.sv
