// Gate-level reset test of the whole-block netlist.
`timescale 1ns / 1ps

module tb_gate_top;

  localparam integer Wait = 8;
  localparam integer QuietCycles = 32;
  localparam [1:0] RespOkay = 2'b00;

  // Port words
  reg     [104:0] reg_req;
  wire    [ 40:0] reg_rsp;
  wire    [477:0] host_req;
  reg     [281:0] host_rsp;
  wire    [387:0] buf_req;
  reg     [269:0] buf_rsp;
  wire            msix_valid;
  wire    [  7:0] msix_vector;
  reg             msix_ready;
  wire    [148:0] be_req;
  reg     [107:0] be_rsp;
  wire            fw_irq;

  // Register target fields
  reg     [ 31:0] aw_addr;
  reg             aw_valid;
  reg     [ 31:0] w_data;
  reg             w_valid;
  reg             b_ready;
  reg     [ 31:0] ar_addr;
  reg             ar_valid;
  reg             r_ready;
  wire            aw_ready = reg_rsp[40];
  wire            w_ready = reg_rsp[39];
  wire            b_valid = reg_rsp[36];
  wire            ar_ready = reg_rsp[35];
  wire    [ 31:0] r_data = reg_rsp[34:3];
  wire    [  1:0] r_resp = reg_rsp[2:1];
  wire            r_valid = reg_rsp[0];

  // Valid and ready outputs of the other ports
  wire    [  4:0] host_handshakes = {host_req[385], host_req[95:94], host_req[1:0]};
  wire    [  4:0] buf_handshakes = {buf_req[340], buf_req[50:49], buf_req[1:0]};
  wire    [  3:0] be_handshakes = {be_req[148], be_req[15], be_req[2:1]};
  wire            abort_all = be_req[0];
  wire    [  2:0] host_requests = {host_req[385], host_req[95], host_req[1]};  // AW, W, AR
  wire    [  2:0] buf_requests = {buf_req[340], buf_req[50], buf_req[1]};
  wire    [  1:0] be_requests = {be_req[148], be_req[15]};  // command, transfer response

  `include "gate_common.svh"

  always @* begin
    reg_req = {aw_addr, aw_valid, w_data, 4'hf, w_valid, b_ready, ar_addr, ar_valid, r_ready};
  end

  // UNIT UNDER TEST
  hnv_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp),
      .host_req_o   (host_req),
      .host_rsp_i   (host_rsp),
      .buf_req_o    (buf_req),
      .buf_rsp_i    (buf_rsp),
      .msix_valid_o (msix_valid),
      .msix_vector_o(msix_vector),
      .msix_ready_i (msix_ready),
      .be_req_o     (be_req),
      .be_rsp_i     (be_rsp),
      .fw_irq_o     (fw_irq)
  );

  // OUTPUTS IN AND AFTER RESET
  always @(posedge clk) begin
    check_known({
                aw_ready,
                w_ready,
                b_valid,
                ar_ready,
                r_valid,
                host_handshakes,
                buf_handshakes,
                msix_valid,
                be_handshakes,
                abort_all,
                fw_irq
                });
    check_low_in_reset({
                       aw_ready,
                       w_ready,
                       b_valid,
                       ar_ready,
                       r_valid,
                       host_handshakes,
                       buf_handshakes,
                       msix_valid,
                       be_handshakes
                       });
  end

  // STIMULUS TASKS
  `include "gate_lite_read.svh"

  task automatic read(input [31:0] address, input [31:0] data);
    begin
      ar_addr = address;
      read_response(data, RespOkay);
    end
  endtask

  // SEQUENCE
  // Sinks are ready and sources idle, so that any request the block makes
  // is seen at once.
  initial begin
    {aw_valid, w_valid, b_ready, ar_valid, r_ready} = 5'b00000;
    {aw_addr, w_data}                               = 64'd0;
    host_rsp                                        = 282'd0;
    host_rsp[281:280]                               = 2'b11;
    host_rsp[268]                                   = 1'b1;
    buf_rsp                                         = 270'd0;
    buf_rsp[269:268]                                = 2'b11;
    buf_rsp[262]                                    = 1'b1;
    be_rsp                                          = 108'd0;
    be_rsp[107:106]                                 = 2'b11;
    msix_ready                                      = 1'b1;

    // CAP READ OFFERED ACROSS THE RESET RELEASE
    ar_addr                                         = 32'h0000_0000;
    ar_valid                                        = 1'b1;
    apply_reset;
    read_response(32'h1403_0fff, RespOkay);

    // IDENTIFICATION AND STATUS
    read(32'h0000_0008, 32'h0001_0400);
    read(32'h0000_001c, 32'h0000_0000);

    // DISABLED BLOCK STAYS QUIET
    `GATE_QUIET({host_requests, buf_requests, msix_valid, be_requests, fw_irq} === 10'd0,
                QuietCycles, "request from a disabled block")
    finish_test;
  end

endmodule
