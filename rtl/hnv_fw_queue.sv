// Routed-command FIFO and firmware completions.
module hnv_fw_queue
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  hnv_ctrl_t                   ctrl_i,
    // routed commands from the parser
    input  logic                        rcmd_valid_i,
    input  hnv_rcmd_t                   rcmd_i,
    output logic                        rcmd_ready_o,
    // FIFO head seen through the firmware window
    output logic                        rcmd_head_valid_o,
    output hnv_rcmd_t                   rcmd_head_o,
    output logic       [RcmdCountW-1:0] rcmd_count_o,
    input  logic                        rcmd_pop_i,
    // firmware completions
    input  logic                        fw_cpl_valid_i,
    input  hnv_fw_cpl_t                 fw_cpl_i,
    output logic                        fw_cpl_ready_o,
    output logic                        ev_valid_o,
    output hnv_ctx_ev_t                 ev_o,
    input  logic                        ev_ready_i,
    output logic                        idle_o
);

endmodule
