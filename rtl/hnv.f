-f rtl/hnv_common.f
rtl/hnv_pkg.sv
rtl/hnv_regs.sv
rtl/hnv_recovery.sv
rtl/hnv_queue_events.sv
rtl/hnv_queue_ptrs.sv
rtl/hnv_queue_state.sv
rtl/hnv_cq_credit.sv
rtl/hnv_sq_arbiter.sv
rtl/hnv_sqe_stage.sv
rtl/hnv_sq_fetch.sv
rtl/hnv_cmd_parser.sv
rtl/hnv_tag_alloc.sv
rtl/hnv_ctx_update.sv
rtl/hnv_ctx_table.sv
rtl/hnv_fw_queue.sv
rtl/hnv_desc_pool.sv
rtl/hnv_fld_stage.sv
rtl/hnv_desc_list.sv
rtl/hnv_desc_fill.sv
rtl/hnv_desc_fetch.sv
rtl/hnv_seg_walk.sv
rtl/hnv_dispatch.sv
rtl/hnv_lane_shift.sv
rtl/hnv_dma_split.sv
rtl/hnv_dma_xfer.sv
rtl/hnv_dma_front.sv
rtl/hnv_reasm_ram.sv
rtl/hnv_dma_c2h.sv
rtl/hnv_dma_h2c.sv
rtl/hnv_host_port.sv
rtl/hnv_rr_pick.sv
rtl/hnv_cpl_list.sv
rtl/hnv_cpl_engine.sv
rtl/hnv_irq_coalesce.sv
rtl/hnv_top.sv
