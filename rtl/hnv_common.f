rtl/common/hnv_ram_pkg.sv
rtl/common/hnv_ram_tile.sv
rtl/common/hnv_ram_sp.sv
rtl/common/hnv_ram_1r1w.sv
rtl/common/hnv_fifo.sv
rtl/common/hnv_fifo_ram.sv
rtl/common/hnv_rr_arb.sv
rtl/common/hnv_reg_slice.sv
rtl/common/hnv_slot_pool.sv
