// SQE decode, field checks and routing.
module hnv_cmd_parser
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  hnv_ctrl_t                     ctrl_i,
    // staged SQEs
    input  logic                          sqe_valid_i,
    input  hnv_staged_sqe_t               sqe_i,
    output logic                          sqe_ready_o,
    // namespace table
    input  logic                          ns_valid_i,
    input  hnv_ns_entry_t                 ns_i,
    input  logic       [NumQueuesMax-1:0] sq_deleting_i,
    // tag allocation
    input  logic                          tag_valid_i,
    input  logic       [TagW-1:0]         tag_i,
    output logic                          tag_ready_o,
    // new contexts
    output logic                          ctx_new_valid_o,
    output hnv_ctx_new_t                  ctx_new_o,
    input  logic                          ctx_new_ready_i,
    // routed commands
    output logic                          rcmd_valid_o,
    output hnv_rcmd_t                     rcmd_o,
    input  logic                          rcmd_ready_i,
    output logic                          idle_o
);

endmodule
