// hnv_cpl_engine with fewer queues, for its layout.
module hnv_cpl_engine_reduced
  import hnv_pkg::*;
#(
    parameter int unsigned NumQueues = 33  // admin pair and 32 I/O pairs
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  hnv_ctrl_t                                  ctrl_i,
    // completion requests
    input  logic                                       cpl_valid_i,
    input  hnv_cpl_req_t                               cpl_i,
    output logic                                       cpl_ready_o,
    // queue state
    input  logic          [NumQueuesMax-1:0][QidW-1:0] sq_cqid_i,
    input  logic                                       cq_cfg_valid_i,
    input  hnv_cq_cfg_t                                cq_cfg_i,
    input  logic                                       cq_head_valid_i,
    input  hnv_cq_head_t                               cq_head_i,
    input  logic                                       cq_tail_rd_valid_i,
    input  logic          [        QidW-1:0]           cq_tail_rd_qid_i,
    output logic          [       QPtrW-1:0]           cq_tail_rd_o,
    output logic                                       sq_head_rd_valid_o,
    output logic          [        QidW-1:0]           sq_head_rd_qid_o,
    input  logic          [       QPtrW-1:0]           sq_head_rd_i,
    output logic                                       cq_lookup_valid_o,
    output logic          [        QidW-1:0]           cq_lookup_qid_o,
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
    output logic          [        VecW-1:0]           credit_vector_o,
    // firmware event
    output logic                                       evt_valid_o,
    output hnv_event_t                                 evt_o,
    input  logic                                       evt_ready_i,
    output logic                                       idle_o
);

  function automatic hnv_cfg_t reduced_cfg();
    hnv_cfg_t cfg = HnvDefaultCfg;
    cfg.num_queues = NumQueues;
    return cfg;
  endfunction

  hnv_cpl_engine #(
      .Cfg(reduced_cfg())
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctrl_i(ctrl_i),
      .cpl_valid_i(cpl_valid_i),
      .cpl_i(cpl_i),
      .cpl_ready_o(cpl_ready_o),
      .sq_cqid_i(sq_cqid_i),
      .cq_cfg_valid_i(cq_cfg_valid_i),
      .cq_cfg_i(cq_cfg_i),
      .cq_head_valid_i(cq_head_valid_i),
      .cq_head_i(cq_head_i),
      .cq_tail_rd_valid_i(cq_tail_rd_valid_i),
      .cq_tail_rd_qid_i(cq_tail_rd_qid_i),
      .cq_tail_rd_o(cq_tail_rd_o),
      .sq_head_rd_valid_o(sq_head_rd_valid_o),
      .sq_head_rd_qid_o(sq_head_rd_qid_o),
      .sq_head_rd_i(sq_head_rd_i),
      .cq_lookup_valid_o(cq_lookup_valid_o),
      .cq_lookup_qid_o(cq_lookup_qid_o),
      .cq_info_valid_i(cq_info_valid_i),
      .cq_info_i(cq_info_i),
      .aw_valid_o(aw_valid_o),
      .aw_o(aw_o),
      .aw_ready_i(aw_ready_i),
      .w_valid_o(w_valid_o),
      .w_o(w_o),
      .w_ready_i(w_ready_i),
      .b_valid_i(b_valid_i),
      .b_i(b_i),
      .b_ready_o(b_ready_o),
      .cqe_done_valid_o(cqe_done_valid_o),
      .cqe_done_o(cqe_done_o),
      .credit_valid_o(credit_valid_o),
      .credit_vector_o(credit_vector_o),
      .evt_valid_o(evt_valid_o),
      .evt_o(evt_o),
      .evt_ready_i(evt_ready_i),
      .idle_o(idle_o)
  );

endmodule
