rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_lane_shift.sv
rtl/hnv_dma_split.sv
rtl/hnv_dma_xfer.sv
rtl/hnv_dma_front.sv
rtl/hnv_dma_c2h.sv
+incdir+dv/unit/common
dv/unit/dma_c2h/tb_dma_c2h.sv
