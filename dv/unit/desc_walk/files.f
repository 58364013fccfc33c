rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_desc_pool.sv
rtl/hnv_fld_stage.sv
rtl/hnv_desc_fill.sv
rtl/hnv_desc_list.sv
rtl/hnv_desc_fetch.sv
rtl/hnv_seg_walk.sv
dv/unit/desc_walk/tb_desc_walk.sv
