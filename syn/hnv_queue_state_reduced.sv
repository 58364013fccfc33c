// hnv_queue_state with fewer queues, for its layout.
module hnv_queue_state_reduced
  import hnv_pkg::*;
#(
    parameter int unsigned NumQueues = 33  // admin pair and 32 I/O pairs
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  hnv_ctrl_t                                   ctrl_i,
    // doorbells
    input  logic                                        db_valid_i,
    input  hnv_doorbell_t                               db_i,
    // queue commands from firmware and from the enable sequence
    input  logic                                        qcmd_fw_valid_i,
    input  hnv_queue_cmd_t                              qcmd_fw_i,
    output logic                                        qcmd_fw_ready_o,
    input  logic                                        qcmd_admin_valid_i,
    input  hnv_queue_cmd_t                              qcmd_admin_i,
    output logic                                        qcmd_admin_ready_o,
    // arbiter
    output logic           [NumQueuesMax-1:0]           sq_ready_o,
    output hnv_qprio_e     [NumQueuesMax-1:0]           sq_prio_o,
    output logic           [NumQueuesMax-1:0][     2:0] sq_burst_o,
    // fetcher
    input  logic                                        sq_lookup_valid_i,
    input  logic           [        QidW-1:0]           sq_lookup_qid_i,
    output logic                                        sq_info_valid_o,
    output hnv_sq_info_t                                sq_info_o,
    input  logic                                        fetch_adv_valid_i,
    input  hnv_sq_adv_t                                 fetch_adv_i,
    input  logic                                        head_adv_valid_i,
    input  hnv_sq_adv_t                                 head_adv_i,
    input  logic                                        sq_halt_valid_i,
    input  hnv_sq_halt_t                                sq_halt_i,
    input  logic           [NumQueuesMax-1:0]           sq_drop_busy_i,
    // parser and context table
    output logic           [NumQueuesMax-1:0]           sq_deleting_o,
    input  logic           [NumQueuesMax-1:0]           sq_idle_i,
    output logic                                        sq_create_valid_o,
    output logic           [        QidW-1:0]           sq_create_qid_o,
    // completion engine and CQ credit
    output logic           [NumQueuesMax-1:0][QidW-1:0] sq_cqid_o,
    output logic                                        cq_cfg_valid_o,
    output hnv_cq_cfg_t                                 cq_cfg_o,
    output logic                                        cq_head_valid_o,
    output hnv_cq_head_t                                cq_head_o,
    output logic                                        cq_tail_rd_valid_o,
    output logic           [        QidW-1:0]           cq_tail_rd_qid_o,
    input  logic           [       QPtrW-1:0]           cq_tail_rd_i,
    input  logic                                        sq_head_rd_valid_i,
    input  logic           [        QidW-1:0]           sq_head_rd_qid_i,
    output logic           [       QPtrW-1:0]           sq_head_rd_o,
    input  logic                                        cq_lookup_valid_i,
    input  logic           [        QidW-1:0]           cq_lookup_qid_i,
    output logic                                        cq_info_valid_o,
    output hnv_cq_info_t                                cq_info_o,
    // firmware event
    output logic                                        evt_valid_o,
    output hnv_event_t                                  evt_o,
    input  logic                                        evt_ready_i,
    output logic                                        evt_lost_o
);

  function automatic hnv_cfg_t reduced_cfg();
    hnv_cfg_t cfg = HnvDefaultCfg;
    cfg.num_queues = NumQueues;
    return cfg;
  endfunction

  hnv_queue_state #(
      .Cfg(reduced_cfg())
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctrl_i(ctrl_i),
      .db_valid_i(db_valid_i),
      .db_i(db_i),
      .qcmd_fw_valid_i(qcmd_fw_valid_i),
      .qcmd_fw_i(qcmd_fw_i),
      .qcmd_fw_ready_o(qcmd_fw_ready_o),
      .qcmd_admin_valid_i(qcmd_admin_valid_i),
      .qcmd_admin_i(qcmd_admin_i),
      .qcmd_admin_ready_o(qcmd_admin_ready_o),
      .sq_ready_o(sq_ready_o),
      .sq_prio_o(sq_prio_o),
      .sq_burst_o(sq_burst_o),
      .sq_lookup_valid_i(sq_lookup_valid_i),
      .sq_lookup_qid_i(sq_lookup_qid_i),
      .sq_info_valid_o(sq_info_valid_o),
      .sq_info_o(sq_info_o),
      .fetch_adv_valid_i(fetch_adv_valid_i),
      .fetch_adv_i(fetch_adv_i),
      .head_adv_valid_i(head_adv_valid_i),
      .head_adv_i(head_adv_i),
      .sq_halt_valid_i(sq_halt_valid_i),
      .sq_halt_i(sq_halt_i),
      .sq_drop_busy_i(sq_drop_busy_i),
      .sq_deleting_o(sq_deleting_o),
      .sq_idle_i(sq_idle_i),
      .sq_create_valid_o(sq_create_valid_o),
      .sq_create_qid_o(sq_create_qid_o),
      .sq_cqid_o(sq_cqid_o),
      .cq_cfg_valid_o(cq_cfg_valid_o),
      .cq_cfg_o(cq_cfg_o),
      .cq_head_valid_o(cq_head_valid_o),
      .cq_head_o(cq_head_o),
      .cq_tail_rd_valid_o(cq_tail_rd_valid_o),
      .cq_tail_rd_qid_o(cq_tail_rd_qid_o),
      .cq_tail_rd_i(cq_tail_rd_i),
      .sq_head_rd_valid_i(sq_head_rd_valid_i),
      .sq_head_rd_qid_i(sq_head_rd_qid_i),
      .sq_head_rd_o(sq_head_rd_o),
      .cq_lookup_valid_i(cq_lookup_valid_i),
      .cq_lookup_qid_i(cq_lookup_qid_i),
      .cq_info_valid_o(cq_info_valid_o),
      .cq_info_o(cq_info_o),
      .evt_valid_o(evt_valid_o),
      .evt_o(evt_o),
      .evt_ready_i(evt_ready_i),
      .evt_lost_o(evt_lost_o)
  );

endmodule
