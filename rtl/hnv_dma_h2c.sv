// Host-to-device DMA: host reads, reassembly and buffer writes.
module hnv_dma_h2c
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
    // host reads
    output logic          ar_valid_o,
    output hnv_host_ax_t  ar_o,
    input  logic          ar_ready_i,
    input  logic          r_valid_i,
    input  hnv_host_r_t   r_i,
    output logic          r_ready_o,
    // data buffer writes
    output logic          buf_aw_valid_o,
    output hnv_buf_ax_t   buf_aw_o,
    input  logic          buf_aw_ready_i,
    output logic          buf_w_valid_o,
    output hnv_buf_w_t    buf_w_o,
    input  logic          buf_w_ready_i,
    input  logic          buf_b_valid_i,
    input  hnv_buf_b_t    buf_b_i,
    output logic          buf_b_ready_o,
    // transfer responses
    output logic          rsp_valid_o,
    output hnv_xfer_rsp_t rsp_o,
    input  logic          rsp_ready_i,
    output logic          idle_o
);

endmodule
