// Gate-level test of the controller enable and disable sequencing netlist.
`timescale 1ns / 1ps

module tb_gate_recovery;

  localparam integer IdleSources = 12;
  localparam integer EventWait = 8;
  localparam integer DrainWait = 24;  // covers the eight-cycle settle
  localparam [3:0] QopCreateSq = 4'h1;
  localparam [3:0] QopCreateCq = 4'h2;
  localparam [7:0] EvtDisable = 8'h07;
  localparam [7:0] EvtShutdown = 8'h08;
  localparam [7:0] EvtDrainDone = 8'h0f;
  localparam [2:0] StateDisabled = 3'd0;
  localparam [2:0] StateEnabled = 3'd3;
  localparam [2:0] StateDrain = 3'd4;
  localparam [63:0] AsqBase = 64'h0000_0012_3456_7000;
  localparam [63:0] AcqBase = 64'h0000_00ab_cdef_1000;
  localparam [11:0] Asqs = 12'd31;
  localparam [11:0] Acqs = 12'd63;

  reg  [           31:0] cc;  // EN at bit 0, SHN at 15:14
  reg  [           31:0] aqa;
  reg  [           63:0] asq;
  reg  [           63:0] acq;
  reg                    drain_ack;
  reg                    tags_clear;
  reg  [IdleSources-1:0] unit_idle;
  wire [            2:0] ctrl;  // enabled, stop, reinit
  wire                   drain;
  wire                   csts_rdy;
  wire [            7:0] fw_status;
  wire                   qcmd_valid;
  wire [          109:0] qcmd;
  reg                    qcmd_ready;
  wire                   evt_valid;
  wire [           31:0] evt;
  reg                    evt_ready;

  // Queue command fields, most significant first
  wire [            3:0] qcmd_op = qcmd[109:106];
  wire [            7:0] qcmd_qid = qcmd[105:98];
  wire [           63:0] qcmd_base = qcmd[97:34];
  wire [           11:0] qcmd_size = qcmd[33:22];
  wire [            1:0] qcmd_prio = qcmd[21:20];
  wire [            2:0] qcmd_burst = qcmd[19:17];
  wire                   qcmd_ien = qcmd[16];
  wire [            7:0] qcmd_cqid = qcmd[15:8];
  wire [            7:0] qcmd_vector = qcmd[7:0];
  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_recovery dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cc_i        (cc),
      .aqa_i       (aqa),
      .asq_i       (asq),
      .acq_i       (acq),
      .drain_ack_i (drain_ack),
      .tags_clear_i(tags_clear),
      .unit_idle_i (unit_idle),
      .ctrl_o      (ctrl),
      .drain_o     (drain),
      .csts_rdy_o  (csts_rdy),
      .fw_status_o (fw_status),
      .qcmd_valid_o(qcmd_valid),
      .qcmd_o      (qcmd),
      .qcmd_ready_i(qcmd_ready),
      .evt_valid_o (evt_valid),
      .evt_o       (evt),
      .evt_ready_i (evt_ready)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) check_known({ctrl, drain, csts_rdy, fw_status, qcmd_valid, evt_valid});

  // Holds the event for a few cycles before it is taken.
  task automatic expect_event(input [7:0] code, input [23:0] argument);
    integer waited;
    begin
      waited = 0;
      while (evt_valid !== 1'b1 && waited < EventWait) begin
        step;
        waited = waited + 1;
      end
      check(evt_valid === 1'b1, "no firmware event");
      repeat (3) begin
        check(evt_valid === 1'b1 && evt === {code, argument}, "event code or argument differs");
        step;
      end
      evt_ready = 1'b1;
      step;
      evt_ready = 1'b0;
    end
  endtask

  task automatic expect_no_event(input integer cycles);
    repeat (cycles) begin
      check(evt_valid === 1'b0, "firmware event not expected");
      step;
    end
  endtask

  // SEQUENCE
  initial begin
    cc         = 32'd0;
    aqa        = {4'd0, Acqs, 4'd0, Asqs};
    asq        = AsqBase;
    acq        = AcqBase;
    drain_ack  = 1'b0;
    tags_clear = 1'b0;
    unit_idle  = {IdleSources{1'b1}};
    qcmd_ready = 1'b0;
    evt_ready  = 1'b0;
    apply_reset;
    check(ctrl === 3'b000 && csts_rdy === 1'b0 && drain === 1'b0, "enabled after reset");
    check(qcmd_valid === 1'b0 && evt_valid === 1'b0, "request after reset");
    check(fw_status[2:0] === StateDisabled, "state is not disabled after reset");

    // ENABLE WAITS FOR TAGS CLEAR
    cc[0] = 1'b1;
    repeat (16) begin
      check(qcmd_valid === 1'b0 && csts_rdy === 1'b0, "enabled before tags clear");
      step;
    end

    // ADMIN CQ
    tags_clear = 1'b1;
    repeat (EventWait) if (qcmd_valid !== 1'b1) step;
    check(qcmd_valid === 1'b1, "no admin CQ command");
    repeat (3) begin
      check(qcmd_op === QopCreateCq && qcmd_qid === 8'd0 && qcmd_base === AcqBase,
            "admin CQ op or base");
      check(qcmd_size === Acqs && qcmd_ien === 1'b1 && qcmd_vector === 8'd0,
            "admin CQ size or vector");
      check(csts_rdy === 1'b0, "ready during queue creation");
      step;
    end
    qcmd_ready = 1'b1;
    step;
    qcmd_ready = 1'b0;

    // ADMIN SQ
    repeat (EventWait) if (qcmd_valid !== 1'b1) step;
    check(qcmd_valid === 1'b1, "no admin SQ command");
    repeat (3) begin
      check(qcmd_op === QopCreateSq && qcmd_qid === 8'd0 && qcmd_base === AsqBase,
            "admin SQ op or base");
      check(qcmd_size === Asqs && qcmd_cqid === 8'd0, "admin SQ size or CQ");
      check(qcmd_prio === 2'b00 && qcmd_burst === 3'd3, "admin SQ class or burst");
      step;
    end
    qcmd_ready = 1'b1;
    step;
    qcmd_ready = 1'b0;
    repeat (EventWait) if (csts_rdy !== 1'b1) step;
    check(csts_rdy === 1'b1 && ctrl === 3'b100, "not enabled after the admin queues");
    check(qcmd_valid === 1'b0, "queue command after the admin queues");
    check(fw_status[2:0] === StateEnabled, "state is not enabled");
    expect_no_event(EventWait);

    // SHUTDOWN REQUEST
    cc[15:14] = 2'b01;
    expect_event(EvtShutdown, 24'd1);
    expect_no_event(EventWait);

    // DISABLE WITH ONE UNIT BUSY
    unit_idle[5] = 1'b0;
    cc[0]        = 1'b0;
    expect_event(EvtDisable, 24'd0);
    check(ctrl === 3'b110 && csts_rdy === 1'b1, "stop not raised or ready fell early");
    check(drain === 1'b1, "drain window not open");
    check(fw_status[2:0] === StateDrain, "state is not draining");
    drain_ack = 1'b1;
    step;
    drain_ack = 1'b0;
    repeat (DrainWait) begin
      check(csts_rdy === 1'b1 && ctrl[0] === 1'b0, "drain ended with a unit busy");
      step;
    end
    check(fw_status[4:3] === 2'b01, "acknowledge not seen or busy unit not shown");

    // DRAIN ENDS
    unit_idle[5] = 1'b1;
    repeat (DrainWait) if (ctrl[0] !== 1'b1) step;
    check(ctrl === 3'b111, "no reinitialization pulse");
    step;
    check(ctrl[0] === 1'b0, "reinitialization longer than one cycle");
    expect_event(EvtDrainDone, 24'd0);
    check(csts_rdy === 1'b0 && ctrl === 3'b000 && drain === 1'b0,
          "ready still set after the drain");
    check(fw_status[2:0] === StateDisabled, "state is not disabled after the drain");
    expect_no_event(EventWait);
    check(qcmd_valid === 1'b0, "queue command while disabled");

    finish_test;
  end

endmodule
