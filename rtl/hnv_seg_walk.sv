// Transfer to host segment conversion.
module hnv_seg_walk
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  hnv_ctrl_t               ctrl_i,
    // transfers
    input  logic                    xfer_valid_i,
    input  hnv_xfer_t               xfer_i,
    output logic                    xfer_ready_o,
    // context fields
    output logic                    fld_req_valid_o,
    output logic     [TagW-1:0]     fld_req_tag_o,
    input  logic                    fld_req_ready_i,
    input  logic                    fld_rsp_valid_i,
    input  hnv_ctx_fields_t         fld_rsp_i,
    // descriptor pool
    output logic                    desc_rd_valid_o,
    output hnv_desc_rd_t            desc_rd_o,
    input  logic                    desc_rd_ready_i,
    input  logic                    desc_rsp_valid_i,
    input  logic     [DescW-1:0]    desc_rsp_i,
    // segments
    output logic                    c2h_seg_valid_o,
    output hnv_seg_t                c2h_seg_o,
    input  logic                    c2h_seg_ready_i,
    output logic                    h2c_seg_valid_o,
    output hnv_seg_t                h2c_seg_o,
    input  logic                    h2c_seg_ready_i,
    output logic                    idle_o
);

endmodule
