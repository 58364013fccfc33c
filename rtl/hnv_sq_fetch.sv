// SQE reads, SQE staging and SQ head advance.
module hnv_sq_fetch
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  hnv_ctrl_t                                ctrl_i,
    // grant
    input  logic                                     grant_valid_i,
    input  hnv_grant_t                               grant_i,
    output logic                                     grant_ready_o,
    // queue state
    output logic                                     sq_lookup_valid_o,
    output logic         [QidW-1:0]                  sq_lookup_qid_o,
    input  logic                                     sq_info_valid_i,
    input  hnv_sq_info_t                             sq_info_i,
    output logic                                     fetch_adv_valid_o,
    output hnv_sq_adv_t                              fetch_adv_o,
    output logic                                     head_adv_valid_o,
    output hnv_sq_adv_t                              head_adv_o,
    output logic                                     sq_halt_valid_o,
    output hnv_sq_halt_t                             sq_halt_o,
    output logic         [NumQueuesMax-1:0]          sq_drop_busy_o,
    // reservations returned to the arbiter
    output logic         [NumPools-1:0][CreditW-1:0] ctx_ret_o,
    output logic         [NumPools-1:0][CreditW-1:0] stage_ret_o,
    // per-SQ command counts
    output logic                                     sq_count_inc_valid_o,
    output hnv_sq_adv_t                              sq_count_inc_o,
    output logic                                     sq_count_dec_valid_o,
    output hnv_sq_adv_t                              sq_count_dec_o,
    // host reads on the SQE ID
    output logic                                     ar_valid_o,
    output hnv_host_ax_t                             ar_o,
    input  logic                                     ar_ready_i,
    input  logic                                     r_valid_i,
    input  hnv_host_r_t                              r_i,
    output logic                                     r_ready_o,
    // staged SQEs to the parser
    output logic                                     sqe_valid_o,
    output hnv_staged_sqe_t                          sqe_o,
    input  logic                                     sqe_ready_i,
    // firmware event
    output logic                                     evt_valid_o,
    output hnv_event_t                               evt_o,
    input  logic                                     evt_ready_i,
    output logic                                     idle_o
);

endmodule
