rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_rr_pick.sv
rtl/hnv_irq_coalesce.sv
dv/unit/irq_coalesce/tb_irq_coalesce.sv
