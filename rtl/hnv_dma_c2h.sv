// Device-to-host DMA: buffer reads, staging and host writes.
module hnv_dma_c2h
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hnv_ctrl_t     ctrl_i,
    // segments
    input  logic          seg_valid_i,
    input  hnv_seg_t      seg_i,
    output logic          seg_ready_o,
    // data buffer reads
    output logic          buf_ar_valid_o,
    output hnv_buf_ax_t   buf_ar_o,
    input  logic          buf_ar_ready_i,
    input  logic          buf_r_valid_i,
    input  hnv_buf_r_t    buf_r_i,
    output logic          buf_r_ready_o,
    // host writes
    output logic          aw_valid_o,
    output hnv_host_ax_t  aw_o,
    input  logic          aw_ready_i,
    output logic          w_valid_o,
    output hnv_host_w_t   w_o,
    input  logic          w_ready_i,
    input  logic          b_valid_i,
    input  hnv_host_b_t   b_i,
    output logic          b_ready_o,
    // transfer responses
    output logic          rsp_valid_o,
    output hnv_xfer_rsp_t rsp_o,
    input  logic          rsp_ready_i,
    output logic          idle_o
);

endmodule
