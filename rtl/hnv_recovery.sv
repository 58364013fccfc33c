// Controller enable, disable drain and reinitialization.
module hnv_recovery
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  hnv_cc_t                    cc_i,
    input  hnv_aqa_t                   aqa_i,
    input  logic       [HostAddrW-1:0] asq_i,
    input  logic       [HostAddrW-1:0] acq_i,
    input  logic                       drain_ack_i,
    input  logic       [NumIdleSrc-1:0] unit_idle_i,
    output hnv_ctrl_t                  ctrl_o,
    output logic                       csts_rdy_o,
    output logic       [7:0]           fw_status_o,
    // admin queue creation
    output logic                       qcmd_valid_o,
    output hnv_queue_cmd_t             qcmd_o,
    input  logic                       qcmd_ready_i,
    // firmware event
    output logic                       evt_valid_o,
    output hnv_event_t                 evt_o,
    input  logic                       evt_ready_i
);

endmodule
