// Gate-level test of the register target netlist.
`timescale 1ns / 1ps

module tb_gate_regs;

  localparam integer EventSources = 6;
  localparam integer Wait = 8;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] RespSlverr = 2'b10;
  localparam [31:0] FwBase = 32'h0001_0000;
  localparam integer SourceQueue = 0;
  localparam integer SourceCpl = 4;
  localparam integer HandoffQueue = 0;
  localparam integer HandoffCpl = 1;
  localparam integer HandoffXfer = 2;
  localparam integer HandoffFetch = 3;

  // Register target, AXI4-Lite
  reg                           aw_valid;
  reg     [               31:0] aw_addr;
  reg                           w_valid;
  reg     [               31:0] w_data;
  reg                           b_ready;
  reg                           ar_valid;
  reg     [               31:0] ar_addr;
  reg                           r_ready;
  wire    [               40:0] reg_rsp;
  wire                          aw_ready = reg_rsp[40];
  wire                          w_ready = reg_rsp[39];
  wire    [                1:0] b_resp = reg_rsp[38:37];
  wire                          b_valid = reg_rsp[36];
  wire                          ar_ready = reg_rsp[35];
  wire    [               31:0] r_data = reg_rsp[34:3];
  wire    [                1:0] r_resp = reg_rsp[2:1];
  wire                          r_valid = reg_rsp[0];

  // Unit side
  reg     [                2:0] ctrl;
  wire    [               31:0] cc;
  wire    [               31:0] aqa;
  wire    [               63:0] asq;
  wire    [               63:0] acq;
  reg                           csts_rdy;
  reg     [                7:0] fw_status;
  reg                           evt_lost;
  wire                          db_valid;
  wire    [               24:0] db;  // QID, is CQ, value
  wire                          qcmd_valid;
  wire    [              109:0] qcmd;
  reg                           qcmd_ready;
  wire                          ns_valid;
  wire    [               71:0] ns;
  wire    [               23:0] arb_cfg;
  wire                          vec_valid;
  wire    [               24:0] vec;
  reg                           rcmd_valid;
  reg     [              529:0] rcmd;  // tag, SQID, SQE
  reg     [                5:0] rcmd_count;
  wire                          rcmd_pop;
  wire                          fw_cpl_valid;
  wire    [               56:0] fw_cpl;  // tag, status, DW0
  reg                           fw_cpl_ready;
  wire                          fw_xfer_valid;
  wire    [               83:0] fw_xfer;
  reg                           fw_xfer_ready;
  wire                          fw_fetch_valid;
  wire    [               31:0] fw_fetch;
  reg                           fw_fetch_ready;
  wire                          drain_ack;
  wire                          tags_clear;
  reg     [   EventSources-1:0] evt_valid;
  reg     [EventSources*32-1:0] evt;
  wire    [   EventSources-1:0] evt_ready;
  wire                          fw_irq;

  integer                       doorbells;
  integer                       pops;
  integer                       events_taken;
  reg     [               24:0] last_doorbell;
  reg     [               31:0] first_event;
  integer                       waited;
  reg                           write_behind;  // AW and W dropped by the monitor
  integer                       doorbells_before;
  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_regs dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ctrl_i(ctrl),
      .reg_req_i({aw_addr, aw_valid, w_data, 4'hf, w_valid, b_ready, ar_addr, ar_valid, r_ready}),
      .reg_rsp_o(reg_rsp),
      .cc_o(cc),
      .aqa_o(aqa),
      .asq_o(asq),
      .acq_o(acq),
      .csts_rdy_i(csts_rdy),
      .fw_status_i(fw_status),
      .evt_lost_i(evt_lost),
      .db_valid_o(db_valid),
      .db_o(db),
      .qcmd_valid_o(qcmd_valid),
      .qcmd_o(qcmd),
      .qcmd_ready_i(qcmd_ready),
      .ns_valid_o(ns_valid),
      .ns_o(ns),
      .arb_cfg_o(arb_cfg),
      .vec_valid_o(vec_valid),
      .vec_o(vec),
      .rcmd_valid_i(rcmd_valid),
      .rcmd_i(rcmd),
      .rcmd_count_i(rcmd_count),
      .rcmd_pop_o(rcmd_pop),
      .fw_cpl_valid_o(fw_cpl_valid),
      .fw_cpl_o(fw_cpl),
      .fw_cpl_ready_i(fw_cpl_ready),
      .fw_xfer_valid_o(fw_xfer_valid),
      .fw_xfer_o(fw_xfer),
      .fw_xfer_ready_i(fw_xfer_ready),
      .fw_fetch_valid_o(fw_fetch_valid),
      .fw_fetch_o(fw_fetch),
      .fw_fetch_ready_i(fw_fetch_ready),
      .drain_ack_o(drain_ack),
      .tags_clear_o(tags_clear),
      .evt_valid_i(evt_valid),
      .evt_i(evt),
      .evt_ready_o(evt_ready),
      .fw_irq_o(fw_irq)
  );

  // OUTPUTS IN AND AFTER RESET
  // Every register of the unit is reset, so the payloads are checked too.
  always @(posedge clk) begin
    check_known({
                reg_rsp,
                cc,
                aqa,
                asq,
                acq,
                db_valid,
                db,
                qcmd_valid,
                qcmd,
                ns_valid,
                ns,
                arb_cfg,
                vec_valid,
                vec,
                rcmd_pop,
                fw_cpl_valid,
                fw_cpl,
                fw_xfer_valid,
                fw_xfer,
                fw_fetch_valid,
                fw_fetch,
                drain_ack,
                tags_clear,
                evt_ready,
                fw_irq
                });
    check_low_in_reset({aw_ready, w_ready, b_valid, ar_ready, r_valid});
  end

  // MONITORS
  // The target keeps its ready outputs low in reset and in the first cycle
  // after it.
  always @(posedge clk) begin
    check_low_until_running({aw_ready, w_ready, ar_ready});
    if (db_valid === 1'b1) begin
      doorbells = doorbells + 1;
      last_doorbell <= db;
    end
    if (rcmd_pop === 1'b1) pops = pops + 1;
    if ((evt_valid & evt_ready) != 0) begin
      if (events_taken == 0)
        first_event <= evt[32*SourceQueue+:32] & {32{evt_ready[SourceQueue]}} |
          evt[32*SourceCpl+:32] & {32{evt_ready[SourceCpl]}};
      events_taken = events_taken + 1;
      evt_valid <= evt_valid & ~evt_ready;
    end
    if (write_behind) begin
      if (aw_valid && aw_ready === 1'b1) aw_valid <= 1'b0;
      if (w_valid && w_ready === 1'b1) w_valid <= 1'b0;
    end
  end

  // STIMULUS TASKS
  task automatic write_request(input [31:0] address, input [31:0] data);
    reg aw_done;
    reg w_done;
    begin
      aw_addr  = address;
      w_data   = data;
      aw_valid = 1'b1;
      w_valid  = 1'b1;
      waited   = 0;
      while ((aw_valid || w_valid) && waited < Wait) begin
        aw_done = aw_valid && aw_ready === 1'b1;
        w_done  = w_valid && w_ready === 1'b1;
        step;
        if (aw_done) aw_valid = 1'b0;
        if (w_done) w_valid = 1'b0;
        waited = waited + 1;
      end
      check(!aw_valid && !w_valid, "write address or data not taken");
      aw_valid = 1'b0;
      w_valid  = 1'b0;
    end
  endtask

  task automatic write_response(input [1:0] resp);
    begin
      b_ready = 1'b1;
      repeat (Wait) if (b_valid !== 1'b1) step;
      check(b_valid === 1'b1 && b_resp === resp, "write response missing or differs");
      step;
      b_ready = 1'b0;
    end
  endtask

  task automatic write(input [31:0] address, input [31:0] data, input [1:0] resp);
    begin
      write_request(address, data);
      write_response(resp);
    end
  endtask

  `include "gate_lite_read.svh"

  task automatic read(input [31:0] address, input [31:0] data, input [1:0] resp);
    begin
      ar_addr = address;
      read_response(data, resp);
    end
  endtask

  function automatic [31:0] sqe_dword(input integer number);
    sqe_dword = 32'h5a00_0000 + number * 32'h0001_0203;
  endfunction

  task automatic raise_event(input integer source, input [31:0] value);
    begin
      evt[32*source+:32] = value;
      evt_valid[source]  = 1'b1;
      repeat (Wait) if (evt_valid[source]) step;
      check(!evt_valid[source], "event not taken");
    end
  endtask

  // HANDOFF UNITS
  function automatic handoff_valid(input integer unit);
    case (unit)
      HandoffQueue: handoff_valid = qcmd_valid;
      HandoffCpl: handoff_valid = fw_cpl_valid;
      HandoffXfer: handoff_valid = fw_xfer_valid;
      default: handoff_valid = fw_fetch_valid;
    endcase
  endfunction

  task automatic handoff_ready(input integer unit, input ready);
    case (unit)
      HandoffQueue: qcmd_ready = ready;
      HandoffCpl: fw_cpl_ready = ready;
      HandoffXfer: fw_xfer_ready = ready;
      default: fw_fetch_ready = ready;
    endcase
  endtask

  // A handoff write is held by its unit while a doorbell write of SQ qid
  // waits behind it, firmware takes an event and the host reads CAP.
  task automatic hold_handoff(input integer unit, input [31:0] address, input [31:0] data,
                              input [7:0] qid);
    begin
      raise_event(SourceQueue, {8'h0d, 16'd0, qid});
      write_request(address, data);
      repeat (Wait) if (handoff_valid(unit) !== 1'b1) step;
      check(handoff_valid(unit) === 1'b1, "handoff request not offered");

      doorbells_before = doorbells;
      aw_addr          = 32'h0000_1000 + 8 * qid;
      w_data           = {16'hffff, 8'h40, qid};
      aw_valid         = 1'b1;
      w_valid          = 1'b1;
      write_behind     = 1'b1;
      `GATE_QUIET(b_valid === 1'b0 && doorbells == doorbells_before, 4, "write taken in a handoff")

      read(FwBase + 32'h01c, {8'h0d, 16'd0, qid}, RespOkay);
      read(FwBase + 32'h000, 32'd0, RespOkay);
      read(32'h0000_0000, 32'h1403_0fff, RespOkay);
      read(address, data, RespOkay);
      check(handoff_valid(unit) === 1'b1 && b_valid === 1'b0, "handoff not held or B early");
      check(doorbells == doorbells_before, "doorbell taken during a handoff");
    end
  endtask

  // The doorbell is taken only after the handoff's B handshake.
  task automatic release_handoff(input integer unit, input [7:0] qid);
    begin
      handoff_ready(unit, 1'b1);
      write_response(RespOkay);
      handoff_ready(unit, 1'b0);
      check(handoff_valid(unit) === 1'b0, "handoff still offered");
      check(b_valid === 1'b0 && db_valid === 1'b0 && doorbells == doorbells_before,
            "write taken before the handoff B");
      write_response(RespOkay);
      check(!aw_valid && !w_valid, "doorbell behind a handoff not taken");
      check(doorbells == doorbells_before + 1 && last_doorbell === {qid, 1'b0, 8'h40, qid},
            "doorbell behind a handoff differs");
      write_behind = 1'b0;
      aw_valid     = 1'b0;
      w_valid      = 1'b0;
    end
  endtask

  // SEQUENCE
  initial begin
    {aw_valid, w_valid, b_ready, ar_valid, r_ready} = 5'b00000;
    {aw_addr, w_data}                               = 64'd0;
    ctrl                                            = 3'b000;
    csts_rdy                                        = 1'b0;
    fw_status                                       = 8'h00;
    evt_lost                                        = 1'b0;
    qcmd_ready                                      = 1'b0;
    rcmd_valid                                      = 1'b0;
    rcmd                                            = {530{1'bx}};
    rcmd_count                                      = 6'd0;
    {fw_cpl_ready, fw_xfer_ready, fw_fetch_ready}   = 3'b000;
    evt_valid                                       = 0;
    evt                                             = 0;
    doorbells                                       = 0;
    pops                                            = 0;
    events_taken                                    = 0;
    write_behind                                    = 1'b0;

    // READ OFFERED ACROSS THE RESET RELEASE
    ar_addr                                         = 32'h0000_0000;
    ar_valid                                        = 1'b1;
    apply_reset;
    check(cc === 32'd0 && aqa === 32'd0 && tags_clear === 1'b0, "registers not reset");
    check(qcmd_valid === 1'b0 && fw_irq === 1'b0 && db_valid === 1'b0, "request after reset");
    read_response(32'h1403_0fff, RespOkay);

    // EMPTY QUEUES AFTER RESET
    // The routed-command FIFO RAM is not reset, so its head on rcmd_i is X
    // until the first command is written.
    read(FwBase + 32'h010, 32'd0, RespOkay);
    read(FwBase + 32'h014, 32'd0, RespOkay);
    read(FwBase + 32'h040, 32'd0, RespOkay);
    read(FwBase + 32'h07c, 32'd0, RespOkay);
    read(FwBase + 32'h01c, 32'd0, RespOkay);
    read(FwBase + 32'h000, 32'd0, RespOkay);

    // IDENTIFICATION
    read(32'h0000_0004, 32'h0000_0020, RespOkay);
    read(32'h0000_0008, 32'h0001_0400, RespOkay);
    read(32'h0000_0020, 32'h0000_0000, RespOkay);

    // ADMIN QUEUE REGISTERS
    write(32'h0000_0024, 32'h003f_001f, RespOkay);
    write(32'h0000_0028, 32'h3456_7abc, RespOkay);
    write(32'h0000_002c, 32'h0000_0012, RespOkay);
    write(32'h0000_0030, 32'hcdef_1fff, RespOkay);
    write(32'h0000_0034, 32'h0000_00ab, RespOkay);
    check(aqa === 32'h003f_001f, "AQA output differs");
    check(asq === 64'h0000_0012_3456_7000 && acq === 64'h0000_00ab_cdef_1000,
          "ASQ or ACQ output differs");
    read(32'h0000_0028, 32'h3456_7000, RespOkay);
    read(32'h0000_0034, 32'h0000_00ab, RespOkay);

    // CONTROLLER CONFIGURATION
    // AMS = 001b with EN, then a write of AMS = 0 while enabled, which must not
    // change AMS.
    write(32'h0000_0014, 32'h0046_0801, RespOkay);
    check(cc === 32'h0046_0801, "CC output differs");
    write(32'h0000_0014, 32'h0046_0001, RespOkay);
    check(cc === 32'h0046_0801, "AMS changed while enabled");
    read(32'h0000_0014, 32'h0046_0801, RespOkay);

    // FIRMWARE CONTROL AND CSTS
    csts_rdy = 1'b1;
    write(FwBase + 32'h0f0, 32'h0000_0209, RespOkay);
    check(tags_clear === 1'b1, "tags clear not set");
    read(32'h0000_001c, 32'h0000_000b, RespOkay);
    read(FwBase + 32'h0f0, 32'h0000_0209, RespOkay);

    // DOORBELLS
    write(32'h0000_102c, 32'h0001_0123, RespOkay);
    check(doorbells == 1 && last_doorbell === {8'd5, 1'b1, 16'h0123}, "CQ 5 head doorbell");
    write(32'h0000_1400, 32'h0000_0007, RespOkay);
    check(doorbells == 2 && last_doorbell === {8'd128, 1'b0, 16'h0007}, "SQ 128 tail doorbell");
    write(32'h0000_1408, 32'h0000_0001, RespOkay);
    read(32'h0000_1000, 32'h0000_0000, RespOkay);
    check(doorbells == 2, "doorbell past queue 128 or on a read");

    // QUEUE COMMAND HELD UNTIL TAKEN
    write(FwBase + 32'h0b0, 32'h89ab_c123, RespOkay);
    write(FwBase + 32'h0b4, 32'h0000_0001, RespOkay);
    write(FwBase + 32'h0b8, 32'h090b_203f, RespOkay);
    write_request(FwBase + 32'h0bc, 32'h0000_0902);
    repeat (Wait) if (qcmd_valid !== 1'b1) step;
    repeat (Wait) begin
      check(qcmd_valid === 1'b1 && b_valid === 1'b0, "queue command not held or B early");
      step;
    end
    check(qcmd[109:106] === 4'd2 && qcmd[105:98] === 8'd9, "queue command op or QID");
    check(qcmd[97:34] === 64'h0000_0001_89ab_c000 && qcmd[33:22] === 12'd63,
          "queue command base or size");
    check(qcmd[21:20] === 2'd2 && qcmd[19:17] === 3'd3 && qcmd[16] === 1'b1,
          "queue command class, burst or IEN");
    check(qcmd[15:8] === 8'd9 && qcmd[7:0] === 8'd9, "queue command CQID or vector");
    qcmd_ready = 1'b1;
    write_response(RespOkay);
    qcmd_ready = 1'b0;
    check(qcmd_valid === 1'b0, "queue command still offered");
    read(FwBase + 32'h0b0, 32'h89ab_c000, RespOkay);

    // FIRMWARE COMPLETION
    fw_cpl_ready = 1'b1;
    write(FwBase + 32'h080, 32'hcafe_f00d, RespOkay);
    write(FwBase + 32'h084, 32'h8302_0205, RespOkay);
    fw_cpl_ready = 1'b0;
    check(fw_cpl_valid === 1'b0, "completion still offered");
    check(fw_cpl === {10'd517, 15'b1_0_00_001_1000_0001, 32'hcafe_f00d}, "completion differs");

    // EVENT QUEUE
    evt[32*SourceQueue+:32] = {8'h09, 24'd3};
    evt[32*SourceCpl+:32]   = {8'h04, 24'd9};
    evt_valid               = (1 << SourceQueue) | (1 << SourceCpl);
    repeat (Wait) step;
    check(events_taken == 2 && evt_valid == 0, "events not taken once each");
    check(fw_irq === 1'b1, "no firmware interrupt with events queued");
    read(FwBase + 32'h000, 32'd2, RespOkay);
    read(FwBase + 32'h00c, 32'd1, RespOkay);
    read(FwBase + 32'h004, first_event, RespOkay);
    write(FwBase + 32'h008, 32'd0, RespOkay);
    read(FwBase + 32'h004, first_event == {8'h09, 24'd3} ? {8'h04, 24'd9} : {8'h09, 24'd3},
         RespOkay);
    write(FwBase + 32'h008, 32'd0, RespOkay);
    read(FwBase + 32'h000, 32'd0, RespOkay);
    read(FwBase + 32'h004, 32'd0, RespOkay);
    check(fw_irq === 1'b0, "firmware interrupt with nothing queued");

    // EVENT TAKE
    // A take of the empty queue must not move its pointers, so the next event
    // raised is the head.
    read(FwBase + 32'h01c, 32'd0, RespOkay);
    read(FwBase + 32'h000, 32'd0, RespOkay);
    raise_event(SourceQueue, {8'h0e, 24'd7});
    raise_event(SourceCpl, {8'h04, 24'd12});
    raise_event(SourceQueue, {8'h09, 24'd7});
    read(FwBase + 32'h000, 32'd3, RespOkay);
    read(FwBase + 32'h004, {8'h0e, 24'd7}, RespOkay);
    read(FwBase + 32'h01c, {8'h0e, 24'd7}, RespOkay);
    read(FwBase + 32'h000, 32'd2, RespOkay);
    read(FwBase + 32'h004, {8'h04, 24'd12}, RespOkay);
    read(FwBase + 32'h01c, {8'h04, 24'd12}, RespOkay);
    read(FwBase + 32'h01c, {8'h09, 24'd7}, RespOkay);
    check(fw_irq === 1'b0, "firmware interrupt after the last take");
    read(FwBase + 32'h00c, 32'd0, RespOkay);
    read(FwBase + 32'h000, 32'd0, RespOkay);
    read(FwBase + 32'h01c, 32'd0, RespOkay);
    read(FwBase + 32'h004, 32'd0, RespOkay);

    // ROUTED COMMAND HEAD
    rcmd = {
      10'd33,
      8'd0,
      sqe_dword(15),
      sqe_dword(14),
      sqe_dword(13),
      sqe_dword(12),
      sqe_dword(11),
      sqe_dword(10),
      sqe_dword(9),
      sqe_dword(8),
      sqe_dword(7),
      sqe_dword(6),
      sqe_dword(5),
      sqe_dword(4),
      sqe_dword(3),
      sqe_dword(2),
      sqe_dword(1),
      sqe_dword(0)
    };
    rcmd_valid = 1'b1;
    rcmd_count = 6'd1;
    step;
    check(fw_irq === 1'b1, "no firmware interrupt with a routed command");
    read(FwBase + 32'h010, 32'd1, RespOkay);
    read(FwBase + 32'h014, 32'h8000_0021, RespOkay);
    read(FwBase + 32'h00c, 32'd2, RespOkay);
    read(FwBase + 32'h04c, sqe_dword(3), RespOkay);
    read(FwBase + 32'h07c, sqe_dword(15), RespOkay);
    write(FwBase + 32'h018, 32'd0, RespOkay);
    check(pops == 1, "routed command not popped once");
    rcmd_valid = 1'b0;
    rcmd_count = 6'd0;

    // The popped command stays on rcmd_i, as the FIFO RAM leaves it.
    read(FwBase + 32'h010, 32'd0, RespOkay);
    read(FwBase + 32'h014, 32'd0, RespOkay);
    read(FwBase + 32'h04c, 32'd0, RespOkay);
    read(FwBase + 32'h07c, 32'd0, RespOkay);

    // LOST DOORBELL EVENTS
    fw_status = 8'h1b;
    evt_lost  = 1'b1;
    step;
    evt_lost = 1'b0;
    read(FwBase + 32'h0f4, 32'h0000_003b, RespOkay);
    write(FwBase + 32'h0f4, 32'h0000_0020, RespOkay);
    read(FwBase + 32'h0f4, 32'h0000_001b, RespOkay);

    // ERRORS
    read(FwBase + 32'hffc, 32'd0, RespSlverr);
    write(FwBase + 32'hffc, 32'h1234_5678, RespSlverr);
    write(32'h0002_0000, 32'h1234_5678, RespSlverr);
    read(32'h0000_4000, 32'd0, RespSlverr);
    check(doorbells == 2 && pops == 1, "pulse on a refused access");

    // READS DURING HANDOFFS
    hold_handoff(HandoffQueue, FwBase + 32'h0bc, 32'h0000_0904, 8'd20);
    check(qcmd[109:106] === 4'd4 && qcmd[105:98] === 8'd9, "delete CQ 9 differs");
    release_handoff(HandoffQueue, 8'd20);

    write(FwBase + 32'h080, 32'h0bad_beef, RespOkay);
    hold_handoff(HandoffCpl, FwBase + 32'h084, 32'h0004_002a, 8'd21);
    check(fw_cpl === {10'd42, 15'd2, 32'h0bad_beef}, "completion of tag 42 differs");
    release_handoff(HandoffCpl, 8'd21);

    write(FwBase + 32'h090, 32'h0000_0200, RespOkay);
    write(FwBase + 32'h094, 32'h0000_1000, RespOkay);
    write(FwBase + 32'h098, 32'h0004_0000, RespOkay);
    hold_handoff(HandoffXfer, FwBase + 32'h09c, 32'h0001_0015, 8'd22);
    release_handoff(HandoffXfer, 8'd22);

    write(FwBase + 32'h0a0, 32'h0000_2000, RespOkay);
    hold_handoff(HandoffFetch, FwBase + 32'h0a4, 32'h0000_0016, 8'd23);
    release_handoff(HandoffFetch, 8'd23);
    check(fw_irq === 1'b0, "firmware interrupt after the handoff takes");

    repeat (4) step;
    check(!qcmd_valid && !fw_cpl_valid && !fw_xfer_valid && !fw_fetch_valid, "request at the end");
    finish_test;
  end

endmodule
