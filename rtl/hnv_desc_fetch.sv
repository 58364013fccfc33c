// PRP list and SGL prefetch into the descriptor pool.
module hnv_desc_fetch
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  hnv_ctrl_t               ctrl_i,
    // commands
    input  logic                    hw_cmd_valid_i,
    input  logic     [TagW-1:0]     hw_cmd_tag_i,
    output logic                    hw_cmd_ready_o,
    input  logic                    fw_fetch_valid_i,
    input  hnv_fw_fetch_t           fw_fetch_i,
    output logic                    fw_fetch_ready_o,
    // context fields
    output logic                    fld_req_valid_o,
    output logic     [TagW-1:0]     fld_req_tag_o,
    input  logic                    fld_req_ready_i,
    input  logic                    fld_rsp_valid_i,
    input  hnv_ctx_fields_t         fld_rsp_i,
    // host reads on the descriptor ID
    output logic                    ar_valid_o,
    output hnv_host_ax_t            ar_o,
    input  logic                    ar_ready_i,
    input  logic                    r_valid_i,
    input  hnv_host_r_t             r_i,
    output logic                    r_ready_o,
    // commands with descriptors ready, to the dispatcher
    output logic                    ready_valid_o,
    output logic     [TagW-1:0]     ready_tag_o,
    input  logic                    ready_ready_i,
    // context events
    output logic                    ev_valid_o,
    output hnv_ctx_ev_t             ev_o,
    input  logic                    ev_ready_i,
    // pool release
    input  logic                    data_done_valid_i,
    input  logic     [TagW-1:0]     data_done_tag_i,
    output logic                    data_done_ready_o,
    // descriptor reads from the walker
    input  logic                    desc_rd_valid_i,
    input  hnv_desc_rd_t            desc_rd_i,
    output logic                    desc_rd_ready_o,
    output logic                    desc_rsp_valid_o,
    output logic     [DescW-1:0]    desc_rsp_o,
    // firmware event
    output logic                    evt_valid_o,
    output hnv_event_t              evt_o,
    input  logic                    evt_ready_i,
    output logic                    idle_o
);

endmodule
