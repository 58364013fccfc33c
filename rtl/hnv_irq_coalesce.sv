// Per-vector interrupt coalescing and MSI-X requests.
module hnv_irq_coalesce
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  hnv_ctrl_t              ctrl_i,
    // credits on CQE acknowledgement
    input  logic                   credit_valid_i,
    input  logic    [VecW-1:0]     credit_vector_i,
    // vector configuration
    input  logic                   vec_valid_i,
    input  hnv_vec_cfg_t           vec_i,
    // MSI-X requests
    output logic                   msix_valid_o,
    output logic    [VecW-1:0]     msix_vector_o,
    input  logic                   msix_ready_i,
    output logic                   idle_o
);

endmodule
