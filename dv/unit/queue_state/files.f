rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_queue_events.sv
rtl/hnv_queue_ptrs.sv
rtl/hnv_queue_state.sv
rtl/hnv_cq_credit.sv
rtl/hnv_sq_arbiter.sv
+incdir+dv/unit/common
dv/unit/queue_state/tb_queue_state.sv
dv/unit/queue_state/tb_queue_flags.sv
