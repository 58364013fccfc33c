-f rtl/hnv_common.f
+incdir+dv/unit/common
dv/unit/common/tb_fifo_harness.sv
dv/unit/common/tb_fifo.sv
dv/unit/common/tb_ram_harness.sv
dv/unit/common/tb_ram.sv
dv/unit/common/tb_rr_arb_harness.sv
dv/unit/common/tb_rr_arb.sv
dv/unit/common/tb_reg_slice.sv
