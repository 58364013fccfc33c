// Gate-level test of the back-end dispatcher netlist.
`timescale 1ns / 1ps

module tb_gate_dispatch;

  localparam integer FieldBits = 274;
  localparam integer XferBits = 85;
  localparam integer BeReqBits = 149;
  localparam integer BeRspBits = 108;
  localparam integer EvBits = 105;
  localparam [3:0] CtxEvCmdIssued = 4'd3;
  localparam [3:0] CtxEvXferStart = 4'd4;
  localparam [3:0] CtxEvXferDone = 4'd5;
  localparam [3:0] CtxEvCmdRsp = 4'd6;
  localparam [1:0] XferOk = 2'd0;
  localparam [1:0] XferAborted = 2'd3;
  localparam [7:0] EvtBackendBreach = 8'h05;
  localparam [7:0] EvtDescNotReady = 8'h06;
  localparam [7:0] EvtXferDone = 8'h0c;
  localparam [7:0] OpRead = 8'h02;
  localparam [1:0] PsdtPrp = 2'b00;

  reg  [          2:0] ctrl;  // enabled, stop, reinit
  reg                  ready_valid;
  reg  [          9:0] ready_tag;
  wire                 ready_ready;
  wire                 fld_req_valid;
  wire [          9:0] fld_req_tag;
  reg                  fld_req_ready;
  reg                  fld_rsp_valid;
  reg  [FieldBits-1:0] fld_rsp;
  wire [BeReqBits-1:0] be_req;
  reg                  fw_xfer_valid;
  reg  [         83:0] fw_xfer;  // tag, offset, length, buffer address, to device
  wire                 fw_xfer_ready;
  wire                 ev_valid;
  wire [   EvBits-1:0] ev;
  reg                  ev_ready;
  reg                  ev_rsp_valid;
  reg  [         11:0] ev_rsp;  // tag, ok, descriptors ready
  wire                 xfer_valid;
  wire [ XferBits-1:0] xfer;
  reg                  xfer_ready;
  reg                  c2h_rsp_valid;
  reg  [         12:0] c2h_rsp;  // tag, status, firmware
  wire                 c2h_rsp_ready;
  reg                  h2c_rsp_valid;
  reg  [         12:0] h2c_rsp;
  wire                 h2c_rsp_ready;
  wire                 evt_valid;
  wire [         31:0] evt;
  reg                  evt_ready;
  wire                 idle;

  // Back-end port, most significant field first
  reg                  cmd_ready;
  reg                  xrsp_ready;
  reg                  xreq_valid;
  reg  [         82:0] xreq;  // tag, offset, length, buffer address
  reg                  crsp_valid;
  reg  [         20:0] crsp;  // tag, SCT, SC
  wire                 cmd_valid = be_req[148];
  wire [        131:0] cmd = be_req[147:16];
  wire                 xrsp_valid = be_req[15];
  wire [         11:0] xrsp = be_req[14:3];
  wire                 xreq_ready = be_req[2];
  wire                 crsp_ready = be_req[1];
  wire                 abort_all = be_req[0];

  reg  [FieldBits-1:0] command_fields;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_dispatch dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .ready_valid_i  (ready_valid),
      .ready_tag_i    (ready_tag),
      .ready_ready_o  (ready_ready),
      .fld_req_valid_o(fld_req_valid),
      .fld_req_tag_o  (fld_req_tag),
      .fld_req_ready_i(fld_req_ready),
      .fld_rsp_valid_i(fld_rsp_valid),
      .fld_rsp_i      (fld_rsp),
      .be_req_o       (be_req),
      .be_rsp_i       ({cmd_ready, xrsp_ready, xreq_valid, xreq, crsp_valid, crsp}),
      .fw_xfer_valid_i(fw_xfer_valid),
      .fw_xfer_i      (fw_xfer),
      .fw_xfer_ready_o(fw_xfer_ready),
      .ev_valid_o     (ev_valid),
      .ev_o           (ev),
      .ev_ready_i     (ev_ready),
      .ev_rsp_valid_i (ev_rsp_valid),
      .ev_rsp_i       (ev_rsp),
      .xfer_valid_o   (xfer_valid),
      .xfer_o         (xfer),
      .xfer_ready_i   (xfer_ready),
      .c2h_rsp_valid_i(c2h_rsp_valid),
      .c2h_rsp_i      (c2h_rsp),
      .c2h_rsp_ready_o(c2h_rsp_ready),
      .h2c_rsp_valid_i(h2c_rsp_valid),
      .h2c_rsp_i      (h2c_rsp),
      .h2c_rsp_ready_o(h2c_rsp_ready),
      .evt_valid_o    (evt_valid),
      .evt_o          (evt),
      .evt_ready_i    (evt_ready),
      .idle_o         (idle)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known({
                ready_ready,
                fld_req_valid,
                cmd_valid,
                xrsp_valid,
                xreq_ready,
                crsp_ready,
                abort_all,
                fw_xfer_ready,
                ev_valid,
                xfer_valid,
                c2h_rsp_ready,
                h2c_rsp_ready,
                evt_valid,
                idle
                });
    check_low_in_reset({cmd_valid, xrsp_valid, ev_valid, xfer_valid, evt_valid});
    check_low_until_running({xreq_ready, crsp_ready, fw_xfer_ready});
  end

  // Layout of hnv_ctx_ev_t, most significant field first
  function automatic [EvBits-1:0] context_event(input [9:0] tag, input [3:0] op,
                                                input [1:0] xfer_status, input [14:0] status);
    context_event = {tag, op, 20'd0, 21'd0, xfer_status, status, 32'd0, 1'b0};
  endfunction

  function automatic [EvBits-1:0] start_event(input [9:0] tag, input [19:0] offset,
                                              input [20:0] length, input firmware);
    start_event = {tag, CtxEvXferStart, offset, length, 2'd0, 15'd0, 32'd0, firmware};
  endfunction

  // CONTEXT SIDE
  task automatic expect_context_event(input [EvBits-1:0] expected);
    begin
      `GATE_TAKE(ev_valid, ev === expected, ev_ready, "context event differs")
    end
  endtask

  task automatic answer_start(input [9:0] tag, input ok, input desc_ready);
    begin
      ev_rsp_valid = 1'b1;
      ev_rsp       = {tag, ok, desc_ready};
      step;
      ev_rsp_valid = 1'b0;
    end
  endtask

  // The field read is answered two cycles after its handshake, and the tag is
  // taken in the same cycle as the read.
  task automatic issue_command(input [9:0] tag, input [FieldBits-1:0] fields);
    begin
      ready_tag   = tag;
      ready_valid = 1'b1;
      settle;
      repeat (HoldCycles) begin
        check(fld_req_valid === 1'b1 && fld_req_tag === tag, "field read tag differs");
        check(ready_ready === 1'b0, "tag taken before the field read");
        step;
      end
      fld_req_ready = 1'b1;
      settle;
      check(ready_ready === 1'b1, "tag not taken with the field read");
      step;
      fld_req_ready = 1'b0;
      ready_valid   = 1'b0;
      step;
      fld_rsp_valid = 1'b1;
      fld_rsp       = fields;
      step;
      fld_rsp_valid = 1'b0;
      expect_context_event(context_event(tag, CtxEvCmdIssued, XferOk, 15'd0));
    end
  endtask

  // SEQUENCE
  initial begin
    ctrl          = 3'b000;
    ready_valid   = 1'b0;
    ready_tag     = 10'd0;
    fld_req_ready = 1'b0;
    fld_rsp_valid = 1'b0;
    fld_rsp       = {FieldBits{1'b0}};
    fw_xfer_valid = 1'b0;
    fw_xfer       = 84'd0;
    ev_ready      = 1'b0;
    ev_rsp_valid  = 1'b0;
    ev_rsp        = 12'd0;
    xfer_ready    = 1'b0;
    c2h_rsp_valid = 1'b0;
    c2h_rsp       = 13'd0;
    h2c_rsp_valid = 1'b0;
    h2c_rsp       = 13'd0;
    evt_ready     = 1'b0;
    cmd_ready     = 1'b0;
    xrsp_ready    = 1'b0;
    xreq_valid    = 1'b0;
    xreq          = 83'd0;
    crsp_valid    = 1'b0;
    crsp          = 21'd0;

    // ZERO-LENGTH TRANSFER ACROSS RESET
    // The back end is not reset with the block, so its request is offered
    // in reset. It is taken only after the first cycle, then refused with a
    // breach event and no context event.
    xreq          = {10'd5, 20'd0, 21'd0, 32'h0000_1000};
    xreq_valid    = 1'b1;
    apply_reset;
    ctrl = 3'b100;
    check(idle === 1'b1 && abort_all === 1'b0, "not idle after reset");
    `GATE_OFFER(xreq_valid, xreq_ready, "zero-length transfer not taken")
    `GATE_TAKE(xrsp_valid, xrsp === {10'd5, XferAborted}, xrsp_ready, "transfer response differs")
    `GATE_TAKE(evt_valid, evt === {EvtBackendBreach, 24'd5}, evt_ready, "firmware event differs")
    `GATE_QUIET(ev_valid === 1'b0, 4, "context event not expected")

    // COMMAND REQUEST
    // NSID is the namespace index plus one.
    command_fields = fields_word(OpRead, 5'd4, 64'h1_2345_6789, 16'd7, PsdtPrp, 64'h2_0000_0000,
                                 64'd0, 21'd4096, 1'b0);
    issue_command(10'd77, command_fields);
    `GATE_TAKE(cmd_valid, cmd === {10'd77, OpRead, 32'd5, 64'h1_2345_6789, 16'd7, 2'b00}, cmd_ready,
               "command request differs")

    // BACK-END TRANSFER
    // The read goes to the walker once the context accepts its start, and
    // closes at the handshake of its response.
    xreq = {10'd77, 20'd0, 21'd4096, 32'h0010_0000};
    `GATE_OFFER(xreq_valid, xreq_ready, "transfer request not taken")
    expect_context_event(start_event(10'd77, 20'd0, 21'd4096, 1'b0));
    answer_start(10'd77, 1'b1, 1'b1);
    `GATE_TAKE(xfer_valid, xfer === xfer_word(10'd77, 20'd0, 21'd4096, 32'h0010_0000, 1'b0, 1'b0),
               xfer_ready, "transfer to the walker differs")
    c2h_rsp = {10'd77, XferOk, 1'b0};
    `GATE_OFFER(c2h_rsp_valid, c2h_rsp_ready, "DMA response not taken")
    `GATE_QUIET(ev_valid === 1'b0, 2, "context event not expected")
    `GATE_TAKE(xrsp_valid, xrsp === {10'd77, XferOk}, xrsp_ready, "transfer response differs")
    expect_context_event(context_event(10'd77, CtxEvXferDone, XferOk, 15'd0));

    // COMMAND RESPONSE
    // Unrecovered Read Error, SCT 2 and SC 81h
    crsp = {10'd77, 3'd2, 8'h81};
    `GATE_OFFER(crsp_valid, crsp_ready, "command response not taken")
    expect_context_event(context_event(10'd77, CtxEvCmdRsp, XferOk, {4'd0, 3'd2, 8'h81}));

    // DESCRIPTORS NOT READY
    xreq = {10'd79, 20'd0, 21'd512, 32'h0020_0000};
    `GATE_OFFER(xreq_valid, xreq_ready, "early transfer request not taken")
    expect_context_event(start_event(10'd79, 20'd0, 21'd512, 1'b0));
    answer_start(10'd79, 1'b0, 1'b0);
    `GATE_TAKE(xrsp_valid, xrsp === {10'd79, XferAborted}, xrsp_ready, "transfer response differs")
    `GATE_TAKE(evt_valid, evt === {EvtDescNotReady, 24'd79}, evt_ready, "firmware event differs")
    check(xfer_valid === 1'b0, "refused transfer sent to the walker");

    // FIRMWARE TRANSFER
    // It closes when the DMA answers, and firmware hears of it by an event.
    fw_xfer = {10'd200, 20'd0, 21'd512, 32'h0030_0000, 1'b1};
    `GATE_OFFER(fw_xfer_valid, fw_xfer_ready, "firmware transfer not taken")
    expect_context_event(start_event(10'd200, 20'd0, 21'd512, 1'b1));
    answer_start(10'd200, 1'b1, 1'b1);
    `GATE_TAKE(xfer_valid, xfer === xfer_word(10'd200, 20'd0, 21'd512, 32'h0030_0000, 1'b1, 1'b1),
               xfer_ready, "transfer to the walker differs")
    h2c_rsp = {10'd200, XferOk, 1'b1};
    `GATE_OFFER(h2c_rsp_valid, h2c_rsp_ready, "firmware DMA response not taken")
    expect_context_event(context_event(10'd200, CtxEvXferDone, XferOk, 15'd0));
    `GATE_TAKE(evt_valid, evt === {EvtXferDone, {6'd0, XferOk, 16'd200}}, evt_ready,
               "firmware event differs")
    check(xrsp_valid === 1'b0, "firmware transfer answered to the back end");

    // DISABLE
    // A command request already offered stays offered, and a transfer
    // request taken during the disable is answered as aborted without an
    // event.
    command_fields =
        fields_word(OpRead, 5'd0, 64'h40, 16'd0, PsdtPrp, 64'h2_0000_1000, 64'd0, 21'd512, 1'b0);
    issue_command(10'd90, command_fields);
    repeat (HandshakeWait) if (cmd_valid !== 1'b1) step;
    step;
    ctrl = 3'b010;
    settle;
    check(abort_all === 1'b1, "abort_all low in a disable");
    `GATE_TAKE(cmd_valid, cmd === {10'd90, OpRead, 32'd1, 64'h40, 16'd0, 2'b00}, cmd_ready,
               "offered command dropped in a disable")
    xreq = {10'd90, 20'd0, 21'd512, 32'h0040_0000};
    `GATE_OFFER(xreq_valid, xreq_ready, "transfer request in a disable not taken")
    `GATE_TAKE(xrsp_valid, xrsp === {10'd90, XferAborted}, xrsp_ready,
               "transfer response in a disable differs")
    `GATE_QUIET(ev_valid === 1'b0 && evt_valid === 1'b0, 4, "event raised in a disable")
    ctrl = 3'b001;
    step;
    ctrl = 3'b000;
    step;
    check(abort_all === 1'b0 && idle === 1'b1, "not idle at the end");

    finish_test;
  end

endmodule
