rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_rr_pick.sv
rtl/hnv_cpl_list.sv
rtl/hnv_cpl_engine.sv
dv/unit/cpl_engine/tb_cpl_engine.sv
dv/unit/cpl_engine/tb_cpl_engine_large.sv
