// Host AXI4 master: channel arbitration and ID routing.
module hnv_host_port
  import hnv_pkg::*;
#(
    parameter type host_req_t = hnv_host_req_t,
    parameter type host_rsp_t = hnv_host_rsp_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    output host_req_t                           host_req_o,
    input  host_rsp_t                           host_rsp_i,
    // reads
    input  logic         [NumHostRdSrc-1:0]     ar_valid_i,
    input  hnv_host_ax_t [NumHostRdSrc-1:0]     ar_i,
    output logic         [NumHostRdSrc-1:0]     ar_ready_o,
    output logic         [NumHostRdSrc-1:0]     r_valid_o,
    output hnv_host_r_t                         r_o,
    input  logic         [NumHostRdSrc-1:0]     r_ready_i,
    // writes
    input  logic         [NumHostWrSrc-1:0]     aw_valid_i,
    input  hnv_host_ax_t [NumHostWrSrc-1:0]     aw_i,
    output logic         [NumHostWrSrc-1:0]     aw_ready_o,
    input  logic         [NumHostWrSrc-1:0]     w_valid_i,
    input  hnv_host_w_t  [NumHostWrSrc-1:0]     w_i,
    output logic         [NumHostWrSrc-1:0]     w_ready_o,
    output logic         [NumHostWrSrc-1:0]     b_valid_o,
    output hnv_host_b_t                         b_o,
    input  logic         [NumHostWrSrc-1:0]     b_ready_i,
    output logic                                idle_o
);

endmodule
