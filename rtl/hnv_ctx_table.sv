// Context RAMs, tag allocation and the context update pipeline.
module hnv_ctx_table
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  hnv_ctrl_t                                        ctrl_i,
    // tag allocation
    output logic                                             tag_valid_o,
    output logic             [TagW-1:0]                      tag_o,
    input  logic                                             tag_ready_i,
    // new contexts from the parser
    input  logic                                             ctx_new_valid_i,
    input  hnv_ctx_new_t                                     ctx_new_i,
    output logic                                             ctx_new_ready_o,
    // field reads
    input  logic             [NumFieldClients-1:0]           fld_req_valid_i,
    input  logic             [NumFieldClients-1:0][TagW-1:0] fld_req_tag_i,
    output logic             [NumFieldClients-1:0]           fld_req_ready_o,
    output logic             [NumFieldClients-1:0]           fld_rsp_valid_o,
    output hnv_ctx_fields_t                                  fld_rsp_o,
    // state events
    input  logic             [NumCtxSrc-1:0]                 ev_valid_i,
    input  hnv_ctx_ev_t      [NumCtxSrc-1:0]                 ev_i,
    output logic             [NumCtxSrc-1:0]                 ev_ready_o,
    output logic             [NumCtxSrc-1:0]                 ev_rsp_valid_o,
    output hnv_ctx_ev_rsp_t                                  ev_rsp_o,
    // hardware commands to the descriptor prefetch
    output logic                                             hw_cmd_valid_o,
    output logic             [TagW-1:0]                      hw_cmd_tag_o,
    input  logic                                             hw_cmd_ready_i,
    // data phase ends
    output logic                                             data_done_valid_o,
    output logic             [TagW-1:0]                      data_done_tag_o,
    input  logic                                             data_done_ready_i,
    // completions
    output logic                                             cpl_valid_o,
    output hnv_cpl_req_t                                     cpl_o,
    input  logic                                             cpl_ready_i,
    input  logic                                             cqe_done_valid_i,
    input  hnv_cqe_done_t                                    cqe_done_i,
    output logic                                             ctx_free_valid_o,
    output hnv_pool_e                                        ctx_free_pool_o,
    // per-SQ command counts
    input  logic                                             sq_count_inc_valid_i,
    input  hnv_sq_adv_t                                      sq_count_inc_i,
    input  logic                                             sq_count_dec_valid_i,
    input  hnv_sq_adv_t                                      sq_count_dec_i,
    output logic             [NumQueuesMax-1:0]              sq_idle_o,
    output logic                                             idle_o
);

endmodule
