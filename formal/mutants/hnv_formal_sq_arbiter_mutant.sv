// Formal miter of the SQ arbiter against a copy that carries one mutant row.
module hnv_formal_sq_arbiter_mutant
  import hnv_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input hnv_ctrl_t                                    ctrl_i,
    input logic                                         wrr_i,
    input hnv_arb_cfg_t                                 arb_cfg_i,
    input logic         [NumQueuesMax-1:0]              sq_ready_i,
    input hnv_qprio_e   [NumQueuesMax-1:0]              sq_prio_i,
    input logic         [NumQueuesMax-1:0][        2:0] sq_burst_i,
    input logic         [NumQueuesMax-1:0][   QidW-1:0] sq_cqid_i,
    input logic                                         sq_create_valid_i,
    input logic         [        QidW-1:0]              sq_create_qid_i,
    input logic                                         cq_cfg_valid_i,
    input hnv_cq_cfg_t                                  cq_cfg_i,
    input logic                                         cq_head_valid_i,
    input hnv_cq_head_t                                 cq_head_i,
    input logic                                         grant_ready_i,
    input logic         [    NumPools-1:0][CreditW-1:0] ctx_ret_i,
    input logic         [    NumPools-1:0][CreditW-1:0] stage_ret_i,
    input logic         [    NumPools-1:0]              read_slot_ok_i,
    input logic                                         ctx_free_valid_i,
    input hnv_pool_e                                    ctx_free_pool_i,
    input logic                                         size_ret_valid_i,
    input hnv_sq_adv_t                                  size_ret_i,
    input logic                                         drop_ret_valid_i,
    input hnv_sq_adv_t                                  drop_ret_i
);

  logic       reset_n;
  logic       started;
  logic       after_grant_q;
  logic       fetch_ready;
  logic       good_valid;
  hnv_grant_t good_grant;
  logic       mutant_valid;
  hnv_grant_t mutant_grant;

  // FORMAL RESET
  // The solver starts from any state, so the first cycle is held in reset.
  initial started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  assign reset_n = rst_ni && started;

  // FETCHER GRANT RULE
  // hnv_sq_fetch takes one grant at a time and leaves FsIdle on every grant
  // handshake, so its ready is low in the next cycle unless a reinit came
  // with the handshake. The rule gates the ready input instead of being an
  // assumption. A ready sequence that keeps the rule passes unchanged, so the
  // proof covers every one of them.
  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      after_grant_q <= 1'b0;
    end else begin
      after_grant_q <= good_valid && fetch_ready && !ctrl_i.reinit;
    end
  end

  assign fetch_ready = grant_ready_i && !after_grant_q;

  // ORIGINAL AND FAULTY COPY
  hnv_sq_arbiter u_good (
      .clk_i            (clk_i),
      .rst_ni           (reset_n),
      .ctrl_i           (ctrl_i),
      .wrr_i            (wrr_i),
      .arb_cfg_i        (arb_cfg_i),
      .sq_ready_i       (sq_ready_i),
      .sq_prio_i        (sq_prio_i),
      .sq_burst_i       (sq_burst_i),
      .sq_cqid_i        (sq_cqid_i),
      .sq_create_valid_i(sq_create_valid_i),
      .sq_create_qid_i  (sq_create_qid_i),
      .cq_cfg_valid_i   (cq_cfg_valid_i),
      .cq_cfg_i         (cq_cfg_i),
      .cq_head_valid_i  (cq_head_valid_i),
      .cq_head_i        (cq_head_i),
      .grant_valid_o    (good_valid),
      .grant_o          (good_grant),
      .grant_ready_i    (fetch_ready),
      .ctx_ret_i        (ctx_ret_i),
      .stage_ret_i      (stage_ret_i),
      .read_slot_ok_i   (read_slot_ok_i),
      .ctx_free_valid_i (ctx_free_valid_i),
      .ctx_free_pool_i  (ctx_free_pool_i),
      .size_ret_valid_i (size_ret_valid_i),
      .size_ret_i       (size_ret_i),
      .drop_ret_valid_i (drop_ret_valid_i),
      .drop_ret_i       (drop_ret_i)
  );

  hnv_sq_arbiter_mutant u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (reset_n),
      .ctrl_i           (ctrl_i),
      .wrr_i            (wrr_i),
      .arb_cfg_i        (arb_cfg_i),
      .sq_ready_i       (sq_ready_i),
      .sq_prio_i        (sq_prio_i),
      .sq_burst_i       (sq_burst_i),
      .sq_cqid_i        (sq_cqid_i),
      .sq_create_valid_i(sq_create_valid_i),
      .sq_create_qid_i  (sq_create_qid_i),
      .cq_cfg_valid_i   (cq_cfg_valid_i),
      .cq_cfg_i         (cq_cfg_i),
      .cq_head_valid_i  (cq_head_valid_i),
      .cq_head_i        (cq_head_i),
      .grant_valid_o    (mutant_valid),
      .grant_o          (mutant_grant),
      .grant_ready_i    (fetch_ready),
      .ctx_ret_i        (ctx_ret_i),
      .stage_ret_i      (stage_ret_i),
      .read_slot_ok_i   (read_slot_ok_i),
      .ctx_free_valid_i (ctx_free_valid_i),
      .ctx_free_pool_i  (ctx_free_pool_i),
      .size_ret_valid_i (size_ret_valid_i),
      .size_ret_i       (size_ret_i),
      .drop_ret_valid_i (drop_ret_valid_i),
      .drop_ret_i       (drop_ret_i)
  );

  // PROPERTIES
  always_comb begin
    assert (mutant_valid == good_valid);
    assert (mutant_grant == good_grant);
  end

endmodule
