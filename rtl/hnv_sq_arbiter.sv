// SQ arbitration with class reservations for contexts and staging.
module hnv_sq_arbiter
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  hnv_ctrl_t                              ctrl_i,
    input  logic                                   wrr_i,
    input  hnv_arb_cfg_t                           arb_cfg_i,
    // queue state
    input  logic         [NumQueuesMax-1:0]        sq_ready_i,
    input  hnv_qprio_e   [NumQueuesMax-1:0]        sq_prio_i,
    input  logic         [NumQueuesMax-1:0][2:0]   sq_burst_i,
    // grant to the fetcher
    output logic                                   grant_valid_o,
    output hnv_grant_t                             grant_o,
    input  logic                                   grant_ready_i,
    // reservations returned
    input  logic         [NumPools-1:0][CreditW-1:0] ctx_ret_i,
    input  logic         [NumPools-1:0][CreditW-1:0] stage_ret_i,
    input  logic                                   ctx_free_valid_i,
    input  hnv_pool_e                              ctx_free_pool_i
);

endmodule
