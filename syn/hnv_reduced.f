-f rtl/hnv.f
syn/hnv_queue_state_reduced.sv
syn/hnv_cpl_engine_reduced.sv
syn/hnv_sq_arbiter_reduced.sv
