rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_ctx_update.sv
formal/hnv_formal_fifo.sv
formal/hnv_formal_rr_arb.sv
formal/hnv_formal_ctx_update.sv
dv/unit/formal/tb_formal.sv
