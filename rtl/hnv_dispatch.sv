// Back-end command requests, transfer intake and command responses.
module hnv_dispatch
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    parameter type be_req_t = hnv_be_req_t,
    parameter type be_rsp_t = hnv_be_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  hnv_ctrl_t               ctrl_i,
    // commands with descriptors ready
    input  logic                    ready_valid_i,
    input  logic     [TagW-1:0]     ready_tag_i,
    output logic                    ready_ready_o,
    // context fields
    output logic                    fld_req_valid_o,
    output logic     [TagW-1:0]     fld_req_tag_o,
    input  logic                    fld_req_ready_i,
    input  logic                    fld_rsp_valid_i,
    input  hnv_ctx_fields_t         fld_rsp_i,
    // back end
    output be_req_t                 be_req_o,
    input  be_rsp_t                 be_rsp_i,
    // firmware transfers
    input  logic                    fw_xfer_valid_i,
    input  hnv_fw_xfer_t            fw_xfer_i,
    output logic                    fw_xfer_ready_o,
    // context events
    output logic                    ev_valid_o,
    output hnv_ctx_ev_t             ev_o,
    input  logic                    ev_ready_i,
    input  logic                    ev_rsp_valid_i,
    input  hnv_ctx_ev_rsp_t         ev_rsp_i,
    // transfers to the walker
    output logic                    xfer_valid_o,
    output hnv_xfer_t               xfer_o,
    input  logic                    xfer_ready_i,
    // transfer responses from the DMA
    input  logic                    c2h_rsp_valid_i,
    input  hnv_xfer_rsp_t           c2h_rsp_i,
    output logic                    c2h_rsp_ready_o,
    input  logic                    h2c_rsp_valid_i,
    input  hnv_xfer_rsp_t           h2c_rsp_i,
    output logic                    h2c_rsp_ready_o,
    // firmware event
    output logic                    evt_valid_o,
    output hnv_event_t              evt_o,
    input  logic                    evt_ready_i,
    output logic                    idle_o
);

endmodule
