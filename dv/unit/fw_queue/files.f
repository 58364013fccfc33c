rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_fw_queue.sv
+incdir+dv/unit/common
dv/unit/fw_queue/tb_fw_queue.sv
