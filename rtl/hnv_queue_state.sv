// Queue pointers, configuration and doorbell checks for every SQ and CQ.
module hnv_queue_state
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  hnv_ctrl_t                                  ctrl_i,
    // doorbells
    input  logic                                       db_valid_i,
    input  hnv_doorbell_t                              db_i,
    // queue commands from firmware and from the enable sequence
    input  logic                                       qcmd_fw_valid_i,
    input  hnv_queue_cmd_t                             qcmd_fw_i,
    output logic                                       qcmd_fw_ready_o,
    input  logic                                       qcmd_admin_valid_i,
    input  hnv_queue_cmd_t                             qcmd_admin_i,
    output logic                                       qcmd_admin_ready_o,
    // arbiter
    output logic           [NumQueuesMax-1:0]          sq_ready_o,
    output hnv_qprio_e     [NumQueuesMax-1:0]          sq_prio_o,
    output logic           [NumQueuesMax-1:0][2:0]     sq_burst_o,
    // fetcher
    input  logic                                       sq_lookup_valid_i,
    input  logic           [QidW-1:0]                  sq_lookup_qid_i,
    output logic                                       sq_info_valid_o,
    output hnv_sq_info_t                               sq_info_o,
    input  logic                                       fetch_adv_valid_i,
    input  hnv_sq_adv_t                                fetch_adv_i,
    input  logic                                       head_adv_valid_i,
    input  hnv_sq_adv_t                                head_adv_i,
    input  logic                                       sq_halt_valid_i,
    input  hnv_sq_halt_t                               sq_halt_i,
    input  logic           [NumQueuesMax-1:0]          sq_drop_busy_i,
    // parser and context table
    output logic           [NumQueuesMax-1:0]          sq_deleting_o,
    input  logic           [NumQueuesMax-1:0]          sq_idle_i,
    // completion engine
    output logic           [NumQueuesMax-1:0][QidW-1:0]  sq_cqid_o,
    output logic           [NumQueuesMax-1:0][QPtrW-1:0] sq_head_o,
    output logic           [NumQueuesMax-1:0]          cq_valid_o,
    output logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_size_o,
    output logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_head_o,
    input  logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_tail_i,
    input  logic                                       cq_lookup_valid_i,
    input  logic           [QidW-1:0]                  cq_lookup_qid_i,
    output logic                                       cq_info_valid_o,
    output hnv_cq_info_t                               cq_info_o,
    // firmware event
    output logic                                       evt_valid_o,
    output hnv_event_t                                 evt_o,
    input  logic                                       evt_ready_i
);

endmodule
