// Register target for BAR0, doorbells and the firmware window.
module hnv_regs
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    parameter type lite_req_t = hnv_lite_req_t,
    parameter type lite_rsp_t = hnv_lite_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hnv_ctrl_t                       ctrl_i,
    // register target
    input  lite_req_t                       reg_req_i,
    output lite_rsp_t                       reg_rsp_o,
    // controller registers
    output hnv_cc_t                         cc_o,
    output hnv_aqa_t                        aqa_o,
    output logic      [HostAddrW-1:0]       asq_o,
    output logic      [HostAddrW-1:0]       acq_o,
    input  logic                            csts_rdy_i,
    input  logic      [7:0]                 fw_status_i,
    // doorbells
    output logic                            db_valid_o,
    output hnv_doorbell_t                   db_o,
    // queue commands
    output logic                            qcmd_valid_o,
    output hnv_queue_cmd_t                  qcmd_o,
    input  logic                            qcmd_ready_i,
    // tables
    output logic                            ns_valid_o,
    output hnv_ns_entry_t                   ns_o,
    output hnv_arb_cfg_t                    arb_cfg_o,
    output logic                            vec_valid_o,
    output hnv_vec_cfg_t                    vec_o,
    // routed commands
    input  logic                            rcmd_valid_i,
    input  hnv_rcmd_t                       rcmd_i,
    input  logic      [RcmdCountW-1:0]      rcmd_count_i,
    output logic                            rcmd_pop_o,
    // firmware requests
    output logic                            fw_cpl_valid_o,
    output hnv_fw_cpl_t                     fw_cpl_o,
    input  logic                            fw_cpl_ready_i,
    output logic                            fw_xfer_valid_o,
    output hnv_fw_xfer_t                    fw_xfer_o,
    input  logic                            fw_xfer_ready_i,
    output logic                            fw_fetch_valid_o,
    output hnv_fw_fetch_t                   fw_fetch_o,
    input  logic                            fw_fetch_ready_i,
    output logic                            drain_ack_o,
    // firmware events
    input  logic      [NumEvtSrc-1:0]       evt_valid_i,
    input  hnv_event_t [NumEvtSrc-1:0]      evt_i,
    output logic      [NumEvtSrc-1:0]       evt_ready_o,
    output logic                            fw_irq_o
);

endmodule
