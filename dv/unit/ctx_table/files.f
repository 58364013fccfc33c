rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_tag_alloc.sv
rtl/hnv_ctx_update.sv
rtl/hnv_ctx_table.sv
dv/unit/ctx_table/tb_ctx_table.sv
