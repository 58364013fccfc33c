// hnv_sq_arbiter with fewer queues, for its layout.
module hnv_sq_arbiter_reduced
  import hnv_pkg::*;
#(
    parameter int unsigned NumQueues = 33  // admin pair and 32 I/O pairs
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  hnv_ctrl_t                                    ctrl_i,
    input  logic                                         wrr_i,
    input  hnv_arb_cfg_t                                 arb_cfg_i,
    // queue state
    input  logic         [NumQueuesMax-1:0]              sq_ready_i,
    input  hnv_qprio_e   [NumQueuesMax-1:0]              sq_prio_i,
    input  logic         [NumQueuesMax-1:0][        2:0] sq_burst_i,
    input  logic         [NumQueuesMax-1:0][   QidW-1:0] sq_cqid_i,
    input  logic                                         sq_create_valid_i,
    input  logic         [        QidW-1:0]              sq_create_qid_i,
    input  logic                                         cq_cfg_valid_i,
    input  hnv_cq_cfg_t                                  cq_cfg_i,
    input  logic                                         cq_head_valid_i,
    input  hnv_cq_head_t                                 cq_head_i,
    // grant to the fetcher
    output logic                                         grant_valid_o,
    output hnv_grant_t                                   grant_o,
    input  logic                                         grant_ready_i,
    // reservations returned
    input  logic         [    NumPools-1:0][CreditW-1:0] ctx_ret_i,
    input  logic         [    NumPools-1:0][CreditW-1:0] stage_ret_i,
    input  logic         [    NumPools-1:0]              read_slot_ok_i,
    input  logic                                         ctx_free_valid_i,
    input  hnv_pool_e                                    ctx_free_pool_i,
    // CQ slots returned by the fetcher
    input  logic                                         size_ret_valid_i,
    input  hnv_sq_adv_t                                  size_ret_i,
    input  logic                                         drop_ret_valid_i,
    input  hnv_sq_adv_t                                  drop_ret_i
);

  function automatic hnv_cfg_t reduced_cfg();
    hnv_cfg_t cfg = HnvDefaultCfg;
    cfg.num_queues = NumQueues;
    return cfg;
  endfunction

  hnv_sq_arbiter #(
      .Cfg(reduced_cfg())
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctrl_i(ctrl_i),
      .wrr_i(wrr_i),
      .arb_cfg_i(arb_cfg_i),
      .sq_ready_i(sq_ready_i),
      .sq_prio_i(sq_prio_i),
      .sq_burst_i(sq_burst_i),
      .sq_cqid_i(sq_cqid_i),
      .sq_create_valid_i(sq_create_valid_i),
      .sq_create_qid_i(sq_create_qid_i),
      .cq_cfg_valid_i(cq_cfg_valid_i),
      .cq_cfg_i(cq_cfg_i),
      .cq_head_valid_i(cq_head_valid_i),
      .cq_head_i(cq_head_i),
      .grant_valid_o(grant_valid_o),
      .grant_o(grant_o),
      .grant_ready_i(grant_ready_i),
      .ctx_ret_i(ctx_ret_i),
      .stage_ret_i(stage_ret_i),
      .read_slot_ok_i(read_slot_ok_i),
      .ctx_free_valid_i(ctx_free_valid_i),
      .ctx_free_pool_i(ctx_free_pool_i),
      .size_ret_valid_i(size_ret_valid_i),
      .size_ret_i(size_ret_i),
      .drop_ret_valid_i(drop_ret_valid_i),
      .drop_ret_i(drop_ret_i)
  );

endmodule
