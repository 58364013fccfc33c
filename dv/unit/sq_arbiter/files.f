rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_cq_credit.sv
rtl/hnv_sq_arbiter.sv
dv/unit/sq_arbiter/tb_sq_arbiter.sv
