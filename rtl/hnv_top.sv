// Hualalai-NVMe I/O command and data path.
module hnv_top
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    parameter type lite_req_t = hnv_lite_req_t,
    parameter type lite_rsp_t = hnv_lite_rsp_t,
    parameter type host_req_t = hnv_host_req_t,
    parameter type host_rsp_t = hnv_host_rsp_t,
    parameter type buf_req_t = hnv_buf_req_t,
    parameter type buf_rsp_t = hnv_buf_rsp_t,
    parameter type be_req_t = hnv_be_req_t,
    parameter type be_rsp_t = hnv_be_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // register target
    input  lite_req_t            reg_req_i,
    output lite_rsp_t            reg_rsp_o,
    // host memory
    output host_req_t            host_req_o,
    input  host_rsp_t            host_rsp_i,
    // data buffer
    output buf_req_t             buf_req_o,
    input  buf_rsp_t             buf_rsp_i,
    // MSI-X
    output logic                 msix_valid_o,
    output logic      [VecW-1:0] msix_vector_o,
    input  logic                 msix_ready_i,
    // back end
    output be_req_t              be_req_o,
    input  be_rsp_t              be_rsp_i,
    // firmware interrupt
    output logic                 fw_irq_o
);

  // CONTROL

  hnv_ctrl_t                                          ctrl;
  hnv_cc_t                                            cc;
  hnv_aqa_t                                           aqa;
  logic            [      HostAddrW-1:0]              asq;
  logic            [      HostAddrW-1:0]              acq;
  logic                                               csts_rdy;
  logic            [                7:0]              fw_status;
  logic                                               drain_ack;
  logic                                               tags_clear;
  logic            [     NumIdleSrc-1:0]              unit_idle;
  logic                                               drain;
  logic                                               db_evt_lost;

  // EVENTS

  logic            [      NumEvtSrc-1:0]              evt_valid;
  hnv_event_t      [      NumEvtSrc-1:0]              evt;
  logic            [      NumEvtSrc-1:0]              evt_ready;

  // QUEUES

  logic                                               db_valid;
  hnv_doorbell_t                                      db;
  logic                                               qcmd_fw_valid;
  hnv_queue_cmd_t                                     qcmd_fw;
  logic                                               qcmd_fw_ready;
  logic                                               qcmd_admin_valid;
  hnv_queue_cmd_t                                     qcmd_admin;
  logic                                               qcmd_admin_ready;
  logic            [   NumQueuesMax-1:0]              sq_ready;
  hnv_qprio_e      [   NumQueuesMax-1:0]              sq_prio;
  logic            [   NumQueuesMax-1:0][        2:0] sq_burst;
  logic            [   NumQueuesMax-1:0]              sq_deleting;
  logic            [   NumQueuesMax-1:0]              sq_idle;
  logic            [   NumQueuesMax-1:0]              sq_drop_busy;
  logic            [   NumQueuesMax-1:0]              sq_grant_busy;
  logic            [   NumQueuesMax-1:0][   QidW-1:0] sq_cqid;
  logic                                               sq_create_valid;
  logic            [           QidW-1:0]              sq_create_qid;
  logic                                               cq_cfg_valid;
  hnv_cq_cfg_t                                        cq_cfg;
  logic                                               cq_head_valid;
  hnv_cq_head_t                                       cq_head;
  logic                                               cq_tail_rd_valid;
  logic            [           QidW-1:0]              cq_tail_rd_qid;
  logic            [          QPtrW-1:0]              cq_tail_rd;
  logic                                               sq_head_rd_valid;
  logic            [           QidW-1:0]              sq_head_rd_qid;
  logic            [          QPtrW-1:0]              sq_head_rd;
  logic                                               sq_lookup_valid;
  logic            [           QidW-1:0]              sq_lookup_qid;
  logic                                               sq_info_valid;
  hnv_sq_info_t                                       sq_info;
  logic                                               cq_lookup_valid;
  logic            [           QidW-1:0]              cq_lookup_qid;
  logic                                               cq_info_valid;
  hnv_cq_info_t                                       cq_info;
  logic                                               fetch_adv_valid;
  hnv_sq_adv_t                                        fetch_adv;
  logic                                               head_adv_valid;
  hnv_sq_adv_t                                        head_adv;
  logic                                               sq_halt_valid;
  hnv_sq_halt_t                                       sq_halt;
  hnv_arb_cfg_t                                       arb_cfg;
  logic                                               ns_valid;
  hnv_ns_entry_t                                      ns_entry;
  logic                                               vec_valid;
  hnv_vec_cfg_t                                       vec_cfg;

  // ARBITRATION AND FETCH

  logic                                               grant_valid;
  hnv_grant_t                                         grant;
  logic                                               grant_ready;
  logic            [       NumPools-1:0]              read_slot_ok;
  logic            [       NumPools-1:0][CreditW-1:0] ctx_ret;
  logic            [       NumPools-1:0][CreditW-1:0] stage_ret;
  logic                                               ctx_free_valid;
  hnv_pool_e                                          ctx_free_pool;
  logic                                               sq_count_inc_valid;
  hnv_sq_adv_t                                        sq_count_inc;
  logic                                               sq_count_dec_valid;
  hnv_sq_adv_t                                        sq_count_dec;
  logic                                               size_ret_valid;
  hnv_sq_adv_t                                        size_ret;
  logic                                               sqe_valid;
  hnv_staged_sqe_t                                    sqe;
  logic                                               sqe_ready;

  // CONTEXTS

  logic                                               tag_valid;
  logic            [           TagW-1:0]              tag;
  logic                                               tag_ready;
  logic                                               ctx_new_valid;
  hnv_ctx_new_t                                       ctx_new;
  logic                                               ctx_new_ready;
  logic                                               rcmd_valid;
  hnv_rcmd_t                                          rcmd;
  logic                                               rcmd_ready;
  logic                                               rcmd_head_valid;
  hnv_rcmd_t                                          rcmd_head;
  logic            [     RcmdCountW-1:0]              rcmd_count;
  logic                                               rcmd_pop;
  logic                                               fw_cpl_valid;
  hnv_fw_cpl_t                                        fw_cpl;
  logic                                               fw_cpl_ready;
  logic                                               fw_xfer_valid;
  hnv_fw_xfer_t                                       fw_xfer;
  logic                                               fw_xfer_ready;
  logic                                               fw_fetch_valid;
  hnv_fw_fetch_t                                      fw_fetch;
  logic                                               fw_fetch_ready;
  logic            [NumFieldClients-1:0]              fld_req_valid;
  logic            [NumFieldClients-1:0][   TagW-1:0] fld_req_tag;
  logic            [NumFieldClients-1:0]              fld_req_ready;
  logic            [NumFieldClients-1:0]              fld_rsp_valid;
  hnv_ctx_fields_t                                    fld_rsp;
  logic            [      NumCtxSrc-1:0]              ev_valid;
  hnv_ctx_ev_t     [      NumCtxSrc-1:0]              ev;
  logic            [      NumCtxSrc-1:0]              ev_ready;
  logic            [      NumCtxSrc-1:0]              ev_rsp_valid;
  hnv_ctx_ev_rsp_t                                    ev_rsp;
  logic                                               hw_cmd_valid;
  logic            [           TagW-1:0]              hw_cmd_tag;
  logic                                               hw_cmd_ready;
  logic                                               data_done_valid;
  logic            [           TagW-1:0]              data_done_tag;
  logic                                               data_done_ready;
  logic                                               cpl_valid;
  hnv_cpl_req_t                                       cpl;
  logic                                               cpl_ready;
  logic                                               cqe_done_valid;
  hnv_cqe_done_t                                      cqe_done;

  // DESCRIPTORS, TRANSFERS AND SEGMENTS

  logic                                               desc_ready_valid;
  logic            [           TagW-1:0]              desc_ready_tag;
  logic                                               desc_ready_ready;
  logic                                               desc_rd_valid;
  hnv_desc_rd_t                                       desc_rd;
  logic                                               desc_rd_ready;
  logic                                               desc_rsp_valid;
  logic            [          DescW-1:0]              desc_rsp;
  logic                                               xfer_valid;
  hnv_xfer_t                                          xfer;
  logic                                               xfer_ready;
  logic                                               c2h_seg_valid;
  hnv_seg_t                                           c2h_seg;
  logic                                               c2h_seg_ready;
  logic                                               h2c_seg_valid;
  hnv_seg_t                                           h2c_seg;
  logic                                               h2c_seg_ready;
  logic                                               c2h_rsp_valid;
  hnv_xfer_rsp_t                                      c2h_rsp;
  logic                                               c2h_rsp_ready;
  logic                                               h2c_rsp_valid;
  hnv_xfer_rsp_t                                      h2c_rsp;
  logic                                               h2c_rsp_ready;
  logic                                               credit_valid;
  logic            [           VecW-1:0]              credit_vector;

  // HOST AND BUFFER CHANNELS

  logic            [   NumHostRdSrc-1:0]              host_ar_valid;
  hnv_host_ax_t    [   NumHostRdSrc-1:0]              host_ar;
  logic            [   NumHostRdSrc-1:0]              host_ar_ready;
  logic            [   NumHostRdSrc-1:0]              host_r_valid;
  hnv_host_r_t                                        host_r;
  logic            [   NumHostRdSrc-1:0]              host_r_ready;
  logic            [   NumHostWrSrc-1:0]              host_aw_valid;
  hnv_host_ax_t    [   NumHostWrSrc-1:0]              host_aw;
  logic            [   NumHostWrSrc-1:0]              host_aw_ready;
  logic            [   NumHostWrSrc-1:0]              host_w_valid;
  hnv_host_w_t     [   NumHostWrSrc-1:0]              host_w;
  logic            [   NumHostWrSrc-1:0]              host_w_ready;
  logic            [   NumHostWrSrc-1:0]              host_b_valid;
  hnv_host_b_t                                        host_b;
  logic            [   NumHostWrSrc-1:0]              host_b_ready;

  // Only transfer starts from the dispatcher are answered
  logic                                               unused_ev_rsp;
  assign unused_ev_rsp = ^{ev_rsp_valid[CtxSrcDesc], ev_rsp_valid[CtxSrcFirmware]};

  // REGISTERS AND RECOVERY

  hnv_regs #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          (ctrl),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .cc_o            (cc),
      .aqa_o           (aqa),
      .asq_o           (asq),
      .acq_o           (acq),
      .csts_rdy_i      (csts_rdy),
      .fw_status_i     (fw_status),
      .evt_lost_i      (db_evt_lost),
      .db_valid_o      (db_valid),
      .db_o            (db),
      .qcmd_valid_o    (qcmd_fw_valid),
      .qcmd_o          (qcmd_fw),
      .qcmd_ready_i    (qcmd_fw_ready),
      .ns_valid_o      (ns_valid),
      .ns_o            (ns_entry),
      .arb_cfg_o       (arb_cfg),
      .vec_valid_o     (vec_valid),
      .vec_o           (vec_cfg),
      .rcmd_valid_i    (rcmd_head_valid),
      .rcmd_i          (rcmd_head),
      .rcmd_count_i    (rcmd_count),
      .rcmd_pop_o      (rcmd_pop),
      .fw_cpl_valid_o  (fw_cpl_valid),
      .fw_cpl_o        (fw_cpl),
      .fw_cpl_ready_i  (fw_cpl_ready),
      .fw_xfer_valid_o (fw_xfer_valid),
      .fw_xfer_o       (fw_xfer),
      .fw_xfer_ready_i (fw_xfer_ready),
      .fw_fetch_valid_o(fw_fetch_valid),
      .fw_fetch_o      (fw_fetch),
      .fw_fetch_ready_i(fw_fetch_ready),
      .drain_ack_o     (drain_ack),
      .tags_clear_o    (tags_clear),
      .evt_valid_i     (evt_valid),
      .evt_i           (evt),
      .evt_ready_o     (evt_ready),
      .fw_irq_o        (fw_irq_o)
  );

  hnv_recovery #(
      .Cfg(Cfg)
  ) u_recovery (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cc_i        (cc),
      .aqa_i       (aqa),
      .asq_i       (asq),
      .acq_i       (acq),
      .drain_ack_i (drain_ack),
      .tags_clear_i(tags_clear),
      .unit_idle_i (unit_idle),
      .ctrl_o      (ctrl),
      .drain_o     (drain),
      .csts_rdy_o  (csts_rdy),
      .fw_status_o (fw_status),
      .qcmd_valid_o(qcmd_admin_valid),
      .qcmd_o      (qcmd_admin),
      .qcmd_ready_i(qcmd_admin_ready),
      .evt_valid_o (evt_valid[EvtSrcRecovery]),
      .evt_o       (evt[EvtSrcRecovery]),
      .evt_ready_i (evt_ready[EvtSrcRecovery])
  );

  // QUEUE STATE AND ARBITRATION

  hnv_queue_state #(
      .Cfg(Cfg)
  ) u_queue_state (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl),
      .db_valid_i        (db_valid),
      .db_i              (db),
      .qcmd_fw_valid_i   (qcmd_fw_valid),
      .qcmd_fw_i         (qcmd_fw),
      .qcmd_fw_ready_o   (qcmd_fw_ready),
      .qcmd_admin_valid_i(qcmd_admin_valid),
      .qcmd_admin_i      (qcmd_admin),
      .qcmd_admin_ready_o(qcmd_admin_ready),
      .sq_ready_o        (sq_ready),
      .sq_prio_o         (sq_prio),
      .sq_burst_o        (sq_burst),
      .sq_lookup_valid_i (sq_lookup_valid),
      .sq_lookup_qid_i   (sq_lookup_qid),
      .sq_info_valid_o   (sq_info_valid),
      .sq_info_o         (sq_info),
      .fetch_adv_valid_i (fetch_adv_valid),
      .fetch_adv_i       (fetch_adv),
      .head_adv_valid_i  (head_adv_valid),
      .head_adv_i        (head_adv),
      .sq_halt_valid_i   (sq_halt_valid),
      .sq_halt_i         (sq_halt),
      .sq_drop_busy_i    (sq_drop_busy | sq_grant_busy),
      .sq_deleting_o     (sq_deleting),
      .sq_idle_i         (sq_idle),
      .sq_create_valid_o (sq_create_valid),
      .sq_create_qid_o   (sq_create_qid),
      .sq_cqid_o         (sq_cqid),
      .cq_cfg_valid_o    (cq_cfg_valid),
      .cq_cfg_o          (cq_cfg),
      .cq_head_valid_o   (cq_head_valid),
      .cq_head_o         (cq_head),
      .cq_tail_rd_valid_o(cq_tail_rd_valid),
      .cq_tail_rd_qid_o  (cq_tail_rd_qid),
      .cq_tail_rd_i      (cq_tail_rd),
      .sq_head_rd_valid_i(sq_head_rd_valid),
      .sq_head_rd_qid_i  (sq_head_rd_qid),
      .sq_head_rd_o      (sq_head_rd),
      .cq_lookup_valid_i (cq_lookup_valid),
      .cq_lookup_qid_i   (cq_lookup_qid),
      .cq_info_valid_o   (cq_info_valid),
      .cq_info_o         (cq_info),
      .evt_valid_o       (evt_valid[EvtSrcQueue]),
      .evt_o             (evt[EvtSrcQueue]),
      .evt_ready_i       (evt_ready[EvtSrcQueue]),
      .evt_lost_o        (db_evt_lost)
  );

  hnv_sq_arbiter #(
      .Cfg(Cfg)
  ) u_sq_arbiter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl),
      .wrr_i            (cc.ams == AmsWrrUrgent),
      .arb_cfg_i        (arb_cfg),
      .sq_ready_i       (sq_ready),
      .sq_prio_i        (sq_prio),
      .sq_burst_i       (sq_burst),
      .sq_cqid_i        (sq_cqid),
      .sq_create_valid_i(sq_create_valid),
      .sq_create_qid_i  (sq_create_qid),
      .cq_cfg_valid_i   (cq_cfg_valid),
      .cq_cfg_i         (cq_cfg),
      .cq_head_valid_i  (cq_head_valid),
      .cq_head_i        (cq_head),
      .grant_valid_o    (grant_valid),
      .grant_o          (grant),
      .grant_ready_i    (grant_ready),
      .read_slot_ok_i   (read_slot_ok),
      .ctx_ret_i        (ctx_ret),
      .stage_ret_i      (stage_ret),
      .ctx_free_valid_i (ctx_free_valid),
      .ctx_free_pool_i  (ctx_free_pool),
      .size_ret_valid_i (size_ret_valid),
      .size_ret_i       (size_ret),
      .drop_ret_valid_i (sq_count_dec_valid),
      .drop_ret_i       (sq_count_dec)
  );

  // FETCH AND PARSE

  hnv_sq_fetch #(
      .Cfg(Cfg)
  ) u_sq_fetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_i              (ctrl),
      .grant_valid_i       (grant_valid),
      .grant_i             (grant),
      .grant_ready_o       (grant_ready),
      .read_slot_ok_o      (read_slot_ok),
      .sq_lookup_valid_o   (sq_lookup_valid),
      .sq_lookup_qid_o     (sq_lookup_qid),
      .sq_info_valid_i     (sq_info_valid),
      .sq_info_i           (sq_info),
      .fetch_adv_valid_o   (fetch_adv_valid),
      .fetch_adv_o         (fetch_adv),
      .head_adv_valid_o    (head_adv_valid),
      .head_adv_o          (head_adv),
      .sq_halt_valid_o     (sq_halt_valid),
      .sq_halt_o           (sq_halt),
      .sq_drop_busy_o      (sq_drop_busy),
      .sq_grant_busy_o     (sq_grant_busy),
      .ctx_ret_o           (ctx_ret),
      .stage_ret_o         (stage_ret),
      .size_ret_valid_o    (size_ret_valid),
      .size_ret_o          (size_ret),
      .sq_count_inc_valid_o(sq_count_inc_valid),
      .sq_count_inc_o      (sq_count_inc),
      .sq_count_dec_valid_o(sq_count_dec_valid),
      .sq_count_dec_o      (sq_count_dec),
      .ar_valid_o          (host_ar_valid[HostRdFetch]),
      .ar_o                (host_ar[HostRdFetch]),
      .ar_ready_i          (host_ar_ready[HostRdFetch]),
      .r_valid_i           (host_r_valid[HostRdFetch]),
      .r_i                 (host_r),
      .r_ready_o           (host_r_ready[HostRdFetch]),
      .sqe_valid_o         (sqe_valid),
      .sqe_o               (sqe),
      .sqe_ready_i         (sqe_ready),
      .evt_valid_o         (evt_valid[EvtSrcFetch]),
      .evt_o               (evt[EvtSrcFetch]),
      .evt_ready_i         (evt_ready[EvtSrcFetch]),
      .idle_o              (unit_idle[IdleFetch])
  );

  hnv_cmd_parser #(
      .Cfg(Cfg)
  ) u_cmd_parser (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl),
      .sqe_valid_i    (sqe_valid),
      .sqe_i          (sqe),
      .sqe_ready_o    (sqe_ready),
      .ns_valid_i     (ns_valid),
      .ns_i           (ns_entry),
      .sq_deleting_i  (sq_deleting),
      .tag_valid_i    (tag_valid),
      .tag_i          (tag),
      .tag_ready_o    (tag_ready),
      .ctx_new_valid_o(ctx_new_valid),
      .ctx_new_o      (ctx_new),
      .ctx_new_ready_i(ctx_new_ready),
      .rcmd_valid_o   (rcmd_valid),
      .rcmd_o         (rcmd),
      .rcmd_ready_i   (rcmd_ready),
      .idle_o         (unit_idle[IdleParser])
  );

  // CONTEXTS AND FIRMWARE

  hnv_ctx_table #(
      .Cfg(Cfg)
  ) u_ctx_table (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_i              (ctrl),
      .tag_valid_o         (tag_valid),
      .tag_o               (tag),
      .tag_ready_i         (tag_ready),
      .ctx_new_valid_i     (ctx_new_valid),
      .ctx_new_i           (ctx_new),
      .ctx_new_ready_o     (ctx_new_ready),
      .fld_req_valid_i     (fld_req_valid),
      .fld_req_tag_i       (fld_req_tag),
      .fld_req_ready_o     (fld_req_ready),
      .fld_rsp_valid_o     (fld_rsp_valid),
      .fld_rsp_o           (fld_rsp),
      .ev_valid_i          (ev_valid),
      .ev_i                (ev),
      .ev_ready_o          (ev_ready),
      .ev_rsp_valid_o      (ev_rsp_valid),
      .ev_rsp_o            (ev_rsp),
      .hw_cmd_valid_o      (hw_cmd_valid),
      .hw_cmd_tag_o        (hw_cmd_tag),
      .hw_cmd_ready_i      (hw_cmd_ready),
      .data_done_valid_o   (data_done_valid),
      .data_done_tag_o     (data_done_tag),
      .data_done_ready_i   (data_done_ready),
      .cpl_valid_o         (cpl_valid),
      .cpl_o               (cpl),
      .cpl_ready_i         (cpl_ready),
      .cqe_done_valid_i    (cqe_done_valid),
      .cqe_done_i          (cqe_done),
      .ctx_free_valid_o    (ctx_free_valid),
      .ctx_free_pool_o     (ctx_free_pool),
      .sq_count_inc_valid_i(sq_count_inc_valid),
      .sq_count_inc_i      (sq_count_inc),
      .sq_count_dec_valid_i(sq_count_dec_valid),
      .sq_count_dec_i      (sq_count_dec),
      .sq_idle_o           (sq_idle),
      .idle_o              (unit_idle[IdleCtx])
  );

  hnv_fw_queue #(
      .Cfg(Cfg)
  ) u_fw_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl),
      .rcmd_valid_i     (rcmd_valid),
      .rcmd_i           (rcmd),
      .rcmd_ready_o     (rcmd_ready),
      .rcmd_head_valid_o(rcmd_head_valid),
      .rcmd_head_o      (rcmd_head),
      .rcmd_count_o     (rcmd_count),
      .rcmd_pop_i       (rcmd_pop),
      .fw_cpl_valid_i   (fw_cpl_valid),
      .fw_cpl_i         (fw_cpl),
      .fw_cpl_ready_o   (fw_cpl_ready),
      .ev_valid_o       (ev_valid[CtxSrcFirmware]),
      .ev_o             (ev[CtxSrcFirmware]),
      .ev_ready_i       (ev_ready[CtxSrcFirmware]),
      .idle_o           (unit_idle[IdleFwQueue])
  );

  // DESCRIPTORS AND DISPATCH

  hnv_desc_fetch #(
      .Cfg(Cfg)
  ) u_desc_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl),
      .hw_cmd_valid_i   (hw_cmd_valid),
      .hw_cmd_tag_i     (hw_cmd_tag),
      .hw_cmd_ready_o   (hw_cmd_ready),
      .fw_fetch_valid_i (fw_fetch_valid),
      .fw_fetch_i       (fw_fetch),
      .fw_fetch_ready_o (fw_fetch_ready),
      .fld_req_valid_o  (fld_req_valid[FieldClientDesc]),
      .fld_req_tag_o    (fld_req_tag[FieldClientDesc]),
      .fld_req_ready_i  (fld_req_ready[FieldClientDesc]),
      .fld_rsp_valid_i  (fld_rsp_valid[FieldClientDesc]),
      .fld_rsp_i        (fld_rsp),
      .ar_valid_o       (host_ar_valid[HostRdDesc]),
      .ar_o             (host_ar[HostRdDesc]),
      .ar_ready_i       (host_ar_ready[HostRdDesc]),
      .r_valid_i        (host_r_valid[HostRdDesc]),
      .r_i              (host_r),
      .r_ready_o        (host_r_ready[HostRdDesc]),
      .ready_valid_o    (desc_ready_valid),
      .ready_tag_o      (desc_ready_tag),
      .ready_ready_i    (desc_ready_ready),
      .ev_valid_o       (ev_valid[CtxSrcDesc]),
      .ev_o             (ev[CtxSrcDesc]),
      .ev_ready_i       (ev_ready[CtxSrcDesc]),
      .data_done_valid_i(data_done_valid),
      .data_done_tag_i  (data_done_tag),
      .data_done_ready_o(data_done_ready),
      .desc_rd_valid_i  (desc_rd_valid),
      .desc_rd_i        (desc_rd),
      .desc_rd_ready_o  (desc_rd_ready),
      .desc_rsp_valid_o (desc_rsp_valid),
      .desc_rsp_o       (desc_rsp),
      .evt_valid_o      (evt_valid[EvtSrcDesc]),
      .evt_o            (evt[EvtSrcDesc]),
      .evt_ready_i      (evt_ready[EvtSrcDesc]),
      .idle_o           (unit_idle[IdleDesc])
  );

  hnv_dispatch #(
      .Cfg     (Cfg),
      .be_req_t(be_req_t),
      .be_rsp_t(be_rsp_t)
  ) u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl),
      .ready_valid_i  (desc_ready_valid),
      .ready_tag_i    (desc_ready_tag),
      .ready_ready_o  (desc_ready_ready),
      .fld_req_valid_o(fld_req_valid[FieldClientDispatch]),
      .fld_req_tag_o  (fld_req_tag[FieldClientDispatch]),
      .fld_req_ready_i(fld_req_ready[FieldClientDispatch]),
      .fld_rsp_valid_i(fld_rsp_valid[FieldClientDispatch]),
      .fld_rsp_i      (fld_rsp),
      .be_req_o       (be_req_o),
      .be_rsp_i       (be_rsp_i),
      .fw_xfer_valid_i(fw_xfer_valid),
      .fw_xfer_i      (fw_xfer),
      .fw_xfer_ready_o(fw_xfer_ready),
      .ev_valid_o     (ev_valid[CtxSrcDispatch]),
      .ev_o           (ev[CtxSrcDispatch]),
      .ev_ready_i     (ev_ready[CtxSrcDispatch]),
      .ev_rsp_valid_i (ev_rsp_valid[CtxSrcDispatch]),
      .ev_rsp_i       (ev_rsp),
      .xfer_valid_o   (xfer_valid),
      .xfer_o         (xfer),
      .xfer_ready_i   (xfer_ready),
      .c2h_rsp_valid_i(c2h_rsp_valid),
      .c2h_rsp_i      (c2h_rsp),
      .c2h_rsp_ready_o(c2h_rsp_ready),
      .h2c_rsp_valid_i(h2c_rsp_valid),
      .h2c_rsp_i      (h2c_rsp),
      .h2c_rsp_ready_o(h2c_rsp_ready),
      .evt_valid_o    (evt_valid[EvtSrcDispatch]),
      .evt_o          (evt[EvtSrcDispatch]),
      .evt_ready_i    (evt_ready[EvtSrcDispatch]),
      .idle_o         (unit_idle[IdleDispatch])
  );

  hnv_seg_walk #(
      .Cfg(Cfg)
  ) u_seg_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          (ctrl),
      .xfer_valid_i    (xfer_valid),
      .xfer_i          (xfer),
      .xfer_ready_o    (xfer_ready),
      .fld_req_valid_o (fld_req_valid[FieldClientWalk]),
      .fld_req_tag_o   (fld_req_tag[FieldClientWalk]),
      .fld_req_ready_i (fld_req_ready[FieldClientWalk]),
      .fld_rsp_valid_i (fld_rsp_valid[FieldClientWalk]),
      .fld_rsp_i       (fld_rsp),
      .desc_rd_valid_o (desc_rd_valid),
      .desc_rd_o       (desc_rd),
      .desc_rd_ready_i (desc_rd_ready),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_i      (desc_rsp),
      .c2h_seg_valid_o (c2h_seg_valid),
      .c2h_seg_o       (c2h_seg),
      .c2h_seg_ready_i (c2h_seg_ready),
      .h2c_seg_valid_o (h2c_seg_valid),
      .h2c_seg_o       (h2c_seg),
      .h2c_seg_ready_i (h2c_seg_ready),
      .idle_o          (unit_idle[IdleWalk])
  );

  // DMA

  hnv_dma_c2h #(
      .Cfg(Cfg)
  ) u_dma_c2h (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl),
      .seg_valid_i   (c2h_seg_valid),
      .seg_i         (c2h_seg),
      .seg_ready_o   (c2h_seg_ready),
      .buf_ar_valid_o(buf_req_o.ar_valid),
      .buf_ar_o      (buf_req_o.ar),
      .buf_ar_ready_i(buf_rsp_i.ar_ready),
      .buf_r_valid_i (buf_rsp_i.r_valid),
      .buf_r_i       (buf_rsp_i.r),
      .buf_r_ready_o (buf_req_o.r_ready),
      .aw_valid_o    (host_aw_valid[HostWrDma]),
      .aw_o          (host_aw[HostWrDma]),
      .aw_ready_i    (host_aw_ready[HostWrDma]),
      .w_valid_o     (host_w_valid[HostWrDma]),
      .w_o           (host_w[HostWrDma]),
      .w_ready_i     (host_w_ready[HostWrDma]),
      .b_valid_i     (host_b_valid[HostWrDma]),
      .b_i           (host_b),
      .b_ready_o     (host_b_ready[HostWrDma]),
      .rsp_valid_o   (c2h_rsp_valid),
      .rsp_o         (c2h_rsp),
      .rsp_ready_i   (c2h_rsp_ready),
      .idle_o        (unit_idle[IdleC2h])
  );

  hnv_dma_h2c #(
      .Cfg(Cfg)
  ) u_dma_h2c (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl),
      .seg_valid_i   (h2c_seg_valid),
      .seg_i         (h2c_seg),
      .seg_ready_o   (h2c_seg_ready),
      .ar_valid_o    (host_ar_valid[HostRdDma]),
      .ar_o          (host_ar[HostRdDma]),
      .ar_ready_i    (host_ar_ready[HostRdDma]),
      .r_valid_i     (host_r_valid[HostRdDma]),
      .r_i           (host_r),
      .r_ready_o     (host_r_ready[HostRdDma]),
      .buf_aw_valid_o(buf_req_o.aw_valid),
      .buf_aw_o      (buf_req_o.aw),
      .buf_aw_ready_i(buf_rsp_i.aw_ready),
      .buf_w_valid_o (buf_req_o.w_valid),
      .buf_w_o       (buf_req_o.w),
      .buf_w_ready_i (buf_rsp_i.w_ready),
      .buf_b_valid_i (buf_rsp_i.b_valid),
      .buf_b_i       (buf_rsp_i.b),
      .buf_b_ready_o (buf_req_o.b_ready),
      .rsp_valid_o   (h2c_rsp_valid),
      .rsp_o         (h2c_rsp),
      .rsp_ready_i   (h2c_rsp_ready),
      .idle_o        (unit_idle[IdleH2c])
  );

  hnv_host_port #(
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t)
  ) u_host_port (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .host_req_o(host_req_o),
      .host_rsp_i(host_rsp_i),
      .ar_valid_i(host_ar_valid),
      .ar_i      (host_ar),
      .ar_ready_o(host_ar_ready),
      .r_valid_o (host_r_valid),
      .r_o       (host_r),
      .r_ready_i (host_r_ready),
      .aw_valid_i(host_aw_valid),
      .aw_i      (host_aw),
      .aw_ready_o(host_aw_ready),
      .w_valid_i (host_w_valid),
      .w_i       (host_w),
      .w_ready_o (host_w_ready),
      .b_valid_o (host_b_valid),
      .b_o       (host_b),
      .b_ready_i (host_b_ready),
      .idle_o    (unit_idle[IdleHostPort])
  );

  // COMPLETION AND INTERRUPTS

  hnv_cpl_engine #(
      .Cfg(Cfg)
  ) u_cpl_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl),
      .cpl_valid_i       (cpl_valid),
      .cpl_i             (cpl),
      .cpl_ready_o       (cpl_ready),
      .sq_cqid_i         (sq_cqid),
      .cq_cfg_valid_i    (cq_cfg_valid),
      .cq_cfg_i          (cq_cfg),
      .cq_head_valid_i   (cq_head_valid),
      .cq_head_i         (cq_head),
      .cq_tail_rd_valid_i(cq_tail_rd_valid),
      .cq_tail_rd_qid_i  (cq_tail_rd_qid),
      .cq_tail_rd_o      (cq_tail_rd),
      .sq_head_rd_valid_o(sq_head_rd_valid),
      .sq_head_rd_qid_o  (sq_head_rd_qid),
      .sq_head_rd_i      (sq_head_rd),
      .cq_lookup_valid_o (cq_lookup_valid),
      .cq_lookup_qid_o   (cq_lookup_qid),
      .cq_info_valid_i   (cq_info_valid),
      .cq_info_i         (cq_info),
      .aw_valid_o        (host_aw_valid[HostWrCpl]),
      .aw_o              (host_aw[HostWrCpl]),
      .aw_ready_i        (host_aw_ready[HostWrCpl]),
      .w_valid_o         (host_w_valid[HostWrCpl]),
      .w_o               (host_w[HostWrCpl]),
      .w_ready_i         (host_w_ready[HostWrCpl]),
      .b_valid_i         (host_b_valid[HostWrCpl]),
      .b_i               (host_b),
      .b_ready_o         (host_b_ready[HostWrCpl]),
      .cqe_done_valid_o  (cqe_done_valid),
      .cqe_done_o        (cqe_done),
      .credit_valid_o    (credit_valid),
      .credit_vector_o   (credit_vector),
      .evt_valid_o       (evt_valid[EvtSrcCpl]),
      .evt_o             (evt[EvtSrcCpl]),
      .evt_ready_i       (evt_ready[EvtSrcCpl]),
      .idle_o            (unit_idle[IdleCpl])
  );

  hnv_irq_coalesce #(
      .Cfg(Cfg)
  ) u_irq_coalesce (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl),
      .credit_valid_i (credit_valid),
      .credit_vector_i(credit_vector),
      .vec_valid_i    (vec_valid),
      .vec_i          (vec_cfg),
      .msix_valid_o   (msix_valid_o),
      .msix_vector_o  (msix_vector_o),
      .msix_ready_i   (msix_ready_i),
      .idle_o         (unit_idle[IdleCoalesce])
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  // Responses are never held while a disable drains, whichever unit owns the ID
  a_drain_host_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain && host_rsp_i.r_valid |-> host_req_o.r_ready);
  a_drain_host_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain && host_rsp_i.b_valid |-> host_req_o.b_ready);
  a_drain_buf_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain && buf_rsp_i.r_valid |-> buf_req_o.r_ready);
  a_drain_buf_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain && buf_rsp_i.b_valid |-> buf_req_o.b_ready);

  // CQE after data B
  // A data write is open from its AW issue in the DMA until its B reaches the
  // host port, and a CQE issued by the completion engine must find no open
  // write of its tag. Each write ID keeps its tag until the DMA frees the ID,
  // which is after the B.
  localparam int unsigned DataWriteIds = Cfg.host_writes_out;
  localparam int unsigned DataIdW = $clog2(DataWriteIds);

  logic [DataWriteIds-1:0] data_open_q;
  logic [        TagW-1:0] data_tag_q     [DataWriteIds];
  logic                    host_b_fire;
  logic                    cqe_issue;
  logic [        TagW-1:0] cqe_issue_tag;
  logic                    cqe_data_open;
  logic [            31:0] cqe_b_total_q;
  logic [            31:0] credit_total_q;

  assign host_b_fire   = host_rsp_i.b_valid && host_req_o.b_ready;
  assign cqe_issue     = u_cpl_engine.out_load;
  assign cqe_issue_tag = u_cpl_engine.issue_head.ack.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_open_q    <= '0;
      cqe_b_total_q  <= '0;
      credit_total_q <= '0;
    end else begin
      if (host_b_fire && 32'(host_rsp_i.b.id) < DataWriteIds) begin
        data_open_q[host_rsp_i.b.id[DataIdW-1:0]] <= 1'b0;
      end
      if (u_dma_c2h.aw_take) begin
        data_open_q[u_dma_c2h.id_pick] <= 1'b1;
      end
      cqe_b_total_q  <= cqe_b_total_q + 32'(host_b_fire && host_rsp_i.b.id == HostIdCqe);
      credit_total_q <= credit_total_q + 32'(credit_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_dma_c2h.aw_take) begin
      data_tag_q[u_dma_c2h.id_pick] <= u_dma_c2h.u_front.u_xfer.tag_q[u_dma_c2h.staged.xfer];
    end
  end

  always_comb begin
    cqe_data_open = 1'b0;
    for (int unsigned id = 0; id < DataWriteIds; id++) begin
      if (data_open_q[id] && data_tag_q[id] == cqe_issue_tag) begin
        cqe_data_open = 1'b1;
      end
    end
  end

  a_cqe_after_data_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cqe_issue |-> !cqe_data_open);

  a_credit_after_cqe_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid |-> cqe_b_total_q > credit_total_q);
`endif

endmodule
