rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_ctx_update.sv
rtl/hnv_cpl_list.sv
rtl/hnv_tag_alloc.sv
formal/hnv_formal_fifo.sv
formal/hnv_formal_rr_arb.sv
formal/hnv_formal_ctx_update.sv
formal/hnv_formal_cpl_list.sv
formal/hnv_formal_tag_alloc.sv
dv/unit/formal/tb_formal.sv
