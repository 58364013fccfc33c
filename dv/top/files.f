-f rtl/hnv.f
+incdir+dv/top
dv/top/tb_waivers.vlt
dv/top/hnv_tb_pkg.sv
dv/top/hnv_ref_model.sv
dv/top/hnv_tb_if.sv
dv/top/hnv_host_mem.sv
dv/top/hnv_buf_mem.sv
dv/top/hnv_backend_model.sv
dv/top/hnv_msix_sink.sv
dv/top/hnv_tb_xrsp_check.sv
dv/top/hnv_tb_sqe_stop.sv
dv/top/hnv_tb_port_bounds.sv
dv/top/hnv_tb_host_ledger.sv
dv/top/hnv_tb_checks.sv
dv/top/hnv_tb_cover.sv
dv/top/hnv_tb_env.sv
dv/top/tb_top.sv
