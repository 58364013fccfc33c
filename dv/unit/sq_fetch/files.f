rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_sqe_stage.sv
rtl/hnv_sq_fetch.sv
dv/unit/sq_fetch/tb_sq_fetch.sv
