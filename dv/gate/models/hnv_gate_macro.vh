`ifndef HNV_GATE_MACRO_VH
`define HNV_GATE_MACRO_VH

// Port lists as in the macro Liberty and LEF of the ASAP7 platform.
`define HNV_GATE_FAKERAM7(name, depth, width) \
module name ( \
    input                      clk, \
    input                      ce_in, \
    input                      we_in, \
    input  [$clog2(depth)-1:0] addr_in, \
    input  [        width-1:0] wd_in, \
    output [        width-1:0] rd_out \
); \
  hnv_gate_ram_sp #( \
      .Depth(depth), \
      .Width(width) \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define HNV_GATE_FAKEREGFILE(name, depth, width) \
module name ( \
    input                      rclk, \
    input                      ren_in, \
    input  [$clog2(depth)-1:0] raddr_in, \
    output [        width-1:0] rdata_out, \
    input                      wclk, \
    input                      wen_in, \
    input  [$clog2(depth)-1:0] waddr_in, \
    input  [        width-1:0] wdata_in, \
    input  [        width-1:0] wmask_in \
); \
  hnv_gate_ram_1r1w #( \
      .Depth(depth), \
      .Width(width) \
  ) u_model ( \
      .rclk     (rclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out), \
      .wclk     (wclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in) \
  ); \
endmodule

`endif
