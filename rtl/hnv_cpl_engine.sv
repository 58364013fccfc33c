// Pending completions, CQE writes and CQE acknowledgement order.
module hnv_cpl_engine
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  hnv_ctrl_t                                  ctrl_i,
    // completion requests
    input  logic                                       cpl_valid_i,
    input  hnv_cpl_req_t                               cpl_i,
    output logic                                       cpl_ready_o,
    // queue state
    input  logic           [NumQueuesMax-1:0][QidW-1:0]  sq_cqid_i,
    input  logic           [NumQueuesMax-1:0][QPtrW-1:0] sq_head_i,
    input  logic           [NumQueuesMax-1:0]          cq_valid_i,
    input  logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_size_i,
    input  logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_head_i,
    output logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_tail_o,
    output logic                                       cq_lookup_valid_o,
    output logic           [QidW-1:0]                  cq_lookup_qid_o,
    input  logic                                       cq_info_valid_i,
    input  hnv_cq_info_t                               cq_info_i,
    // host writes on the CQE ID
    output logic                                       aw_valid_o,
    output hnv_host_ax_t                               aw_o,
    input  logic                                       aw_ready_i,
    output logic                                       w_valid_o,
    output hnv_host_w_t                                w_o,
    input  logic                                       w_ready_i,
    input  logic                                       b_valid_i,
    input  hnv_host_b_t                                b_i,
    output logic                                       b_ready_o,
    // acknowledged CQEs
    output logic                                       cqe_done_valid_o,
    output hnv_cqe_done_t                              cqe_done_o,
    output logic                                       credit_valid_o,
    output logic           [VecW-1:0]                  credit_vector_o,
    // firmware event
    output logic                                       evt_valid_o,
    output hnv_event_t                                 evt_o,
    input  logic                                       evt_ready_i,
    output logic                                       idle_o
);

endmodule
