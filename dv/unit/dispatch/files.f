rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_dispatch.sv
dv/unit/dispatch/tb_dispatch.sv
