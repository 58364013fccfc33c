rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_lane_shift.sv
rtl/hnv_dma_split.sv
rtl/hnv_dma_xfer.sv
rtl/hnv_dma_front.sv
rtl/hnv_reasm_ram.sv
rtl/hnv_dma_h2c.sv
+incdir+dv/unit/common
dv/unit/dma_h2c/tb_dma_h2c.sv
