// Signals that the host driver and the firmware model reach through the bench.
interface hnv_tb_if (
    input bit clk
);
  import hnv_pkg::*;

  bit            rst_n = 1'b1;  // falls at time 0 so that the reset edge is seen
  hnv_lite_req_t reg_req;
  hnv_lite_rsp_t reg_rsp;
  logic          fw_irq;
endinterface
