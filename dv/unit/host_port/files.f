rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_host_port.sv
dv/unit/host_port/tb_host_port.sv
