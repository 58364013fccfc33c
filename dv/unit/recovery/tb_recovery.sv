// Enable, disable drain and shutdown sequencing of hnv_recovery.
module tb_recovery;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int EnableBound = 64;  // cycles from CC.EN to RDY with an eager consumer
  localparam int ReinitBound = 32;  // cycles from the last drain condition to reinit
  localparam int WatchdogCycles = 200_000;

  logic                            clk;
  logic                            rst_n;
  hnv_cc_t                         cc;
  hnv_aqa_t                        aqa;
  logic           [ HostAddrW-1:0] asq;
  logic           [ HostAddrW-1:0] acq;
  logic                            drain_ack;
  logic           [NumIdleSrc-1:0] unit_idle;
  hnv_ctrl_t                       ctrl;
  logic                            csts_rdy;
  logic           [           7:0] fw_status;
  logic                            qcmd_valid;
  hnv_queue_cmd_t                  qcmd;
  logic                            qcmd_ready;
  logic                            evt_valid;
  hnv_event_t                      evt;
  logic                            evt_ready;

  int                              errors;
  int                              cycle;
  hnv_queue_cmd_t                  commands                                         [$];
  hnv_event_t                      events                                           [$];
  int                              reinit_pulses;
  bit                              drain_ready;  // idle and acknowledged, as driven
  int                              drain_ready_cycle;
  bit                              ack_given;
  logic                            drain;

  hnv_recovery #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cc_i        (cc),
      .aqa_i       (aqa),
      .asq_i       (asq),
      .acq_i       (acq),
      .drain_ack_i (drain_ack),
      .tags_clear_i(1'b1),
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

  `include "tb_watchdog.svh"

  // MONITOR
  // Outputs are sampled just before the rising edge.

  hnv_ctrl_t ctrl_before;
  logic [2:0] state_before;
  logic [7:0] status_expected;
  bit idle_before;  // every unit idle at the last edge
  bit ack_seen;  // drain acknowledge taken in the current drain
  bit qcmd_taken;
  bit en_before;

  // Recovery state as shown by the control and admin queue outputs
  function automatic logic [2:0] shown_state();
    if (ctrl.reinit) return 3'd5;
    if (ctrl.stop) return 3'd4;
    if (ctrl.enabled) return 3'd3;
    if (qcmd_valid) return (qcmd.op == QopCreateCq) ? 3'd1 : 3'd2;
    return 3'd0;
  endfunction

  function automatic bit legal_step(input logic [2:0] from, input logic [2:0] to);
    case (from)
      3'd0: return to == 3'd0 || (to == 3'd1 && en_before);
      3'd1: return to == (qcmd_taken ? 3'd2 : 3'd1);
      3'd2: return to == (qcmd_taken ? 3'd3 : 3'd2);
      3'd3: return to == (en_before ? 3'd3 : 3'd4);
      3'd4: return to == 3'd4 || to == 3'd5;
      3'd5: return to == 3'd0;
      default: return 1'b0;
    endcase
  endfunction

  always begin
    @(negedge clk);
    #4;
    if (rst_n) begin
      if (qcmd_valid && qcmd_ready) commands.push_back(qcmd);
      if (evt_valid && evt_ready) events.push_back(evt);
      if (ctrl.reinit) begin
        reinit_pulses++;
        if (ctrl_before.reinit) fail("reinit longer than one cycle");
        if (!drain_ready) fail("reinit before every unit was idle and the drain acknowledged");
        if (!ctrl.stop) fail("reinit without stop");
      end
      if (ctrl_before.enabled && !ctrl.enabled && !ctrl_before.reinit) begin
        fail("RDY fell without a reinit in the cycle before");
      end
      if (csts_rdy !== ctrl.enabled) fail("CSTS.RDY differs from ctrl.enabled");
      if (drain !== (ctrl.stop && ctrl_before.stop)) fail("drain window differs from stop");
      if (ctrl.stop && !ctrl.enabled) fail("stop without enabled");
      if (qcmd_valid && ctrl.enabled) fail("admin queue command while enabled");
      if (32'(fw_status[2:0]) > 5) fail("status encoding out of range");

      // FwStatus
      status_expected = {3'b000, idle_before, ack_seen, shown_state()};
      if (fw_status !== status_expected) begin
        fail($sformatf("FwStatus %h, expected %h", fw_status, status_expected));
      end
      if (!legal_step(state_before, shown_state())) begin
        fail($sformatf("recovery state %0d after %0d", shown_state(), state_before));
      end
      ack_seen = shown_state() == 3'd4 && (ack_seen || drain_ack);
      idle_before = &unit_idle;
      state_before = shown_state();
      qcmd_taken = qcmd_valid && qcmd_ready;
      en_before = cc.en;
      ctrl_before = ctrl;
    end else begin
      if (cycle > 1 && (qcmd_valid || evt_valid || ctrl != '0 || csts_rdy || fw_status != '0)) begin
        fail("output high in reset");
      end
      ack_seen = 1'b0;
      idle_before = 1'b0;
      state_before = 3'd0;
      qcmd_taken = 1'b0;
      en_before = 1'b0;
      ctrl_before = '0;
    end
  end

  // Random consumers
  always @(negedge clk) begin
    qcmd_ready <= $urandom_range(0, 2) == 0;
    evt_ready  <= $urandom_range(0, 2) == 0;
  end

  // CHECKS

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic enable_and_check();
    int start;
    hnv_aqa_t aqa_value;
    aqa_value = '0;
    aqa_value.asqs = 12'($urandom_range(1, 4095));
    aqa_value.acqs = 12'($urandom_range(1, 4095));
    aqa = aqa_value;
    asq = {$urandom, 20'($urandom), 12'd0};
    acq = {$urandom, 20'($urandom), 12'd0};
    commands.delete();
    @(negedge clk);
    cc.en = 1'b1;
    start = cycle;
    while (!csts_rdy && cycle < start + EnableBound) @(negedge clk);
    if (!csts_rdy) fail("RDY did not rise after CC.EN");
    if (commands.size() != 2) begin
      fail($sformatf("%0d admin queue commands, expected 2", commands.size()));
    end else begin
      if (commands[0].op != QopCreateCq || commands[0].qid != 0 || commands[0].base != acq ||
          commands[0].size != aqa_value.acqs || commands[0].ien != 1'b1 ||
          commands[0].vector != '0) begin
        fail("admin CQ command fields");
      end
      if (commands[1].op != QopCreateSq || commands[1].qid != 0 || commands[1].base != asq ||
          commands[1].size != aqa_value.asqs || commands[1].cqid != '0) begin
        fail("admin SQ command fields");
      end
    end
    if (!ctrl.enabled || ctrl.stop) fail("ctrl after enable");
  endtask

  // Disable with the units busy for a while and the acknowledge at a random
  // point. A CC.EN = 1 may be written again before RDY falls.
  task automatic disable_and_check(input bit early_enable);
    int pulses;
    int idle_at;
    int ack_at;
    int start;
    events.delete();
    pulses = reinit_pulses;
    @(negedge clk);
    cc.en = 1'b0;
    unit_idle = NumIdleSrc'($urandom);
    idle_at = cycle + $urandom_range(0, 300);
    ack_at = cycle + $urandom_range(0, 300);
    drain_ready = 1'b0;
    ack_given = 1'b0;
    start = cycle;
    while (csts_rdy && cycle < start + 2000) begin
      @(negedge clk);
      drain_ack = 1'b0;
      if (cycle >= idle_at) unit_idle = '1;
      else if ($urandom_range(0, 3) == 0) unit_idle = NumIdleSrc'($urandom);
      if (cycle >= ack_at && !ack_given && ctrl.stop) begin
        drain_ack = 1'b1;
        ack_given = 1'b1;
      end
      if (early_enable && cycle > start + 5) cc.en = 1'b1;
      if (cycle > start + 2 && !ctrl.stop && ctrl.enabled) fail("stop not raised after CC.EN = 0");
      // Drain conditions as seen by the design one cycle later
      if (!drain_ready && ack_given && unit_idle == '1) begin
        drain_ready = 1'b1;
        drain_ready_cycle = cycle;
      end
      if (drain_ready && cycle > drain_ready_cycle + ReinitBound && csts_rdy) begin
        fail("no reinit within the bound after the drain finished");
        break;
      end
    end
    drain_ack = 1'b0;
    if (reinit_pulses != pulses + 1) fail("not exactly one reinit pulse");
    start = cycle;
    while (events.size() < 2 && cycle < start + 200) @(negedge clk);
    if (events.size() < 2 || events[0].code != EvtDisable || events[1].code != EvtDrainDone) begin
      fail($sformatf(
           "EvtDisable then EvtDrainDone expected, %0d events, first code %0d",
           events.size(),
           events.size() != 0 ? events[0].code : EvtNone
           ));
    end
  endtask

  task automatic shutdown_and_check();
    logic [1:0] shn;
    events.delete();
    shn = 2'($urandom_range(1, 2));
    @(negedge clk);
    cc.shn = shn;
    wait_cycles(20);
    if (events.size() != 1 || events[0].code != EvtShutdown || events[0].arg != 24'(shn)) begin
      fail("EvtShutdown with CC.SHN expected");
    end
    @(negedge clk);
    cc.shn = 2'b00;
    wait_cycles(10);
    if (events.size() != 1) fail("event on CC.SHN cleared");
  endtask

  // SEQUENCE

  initial begin
    errors = 0;
    cycle = 0;
    reinit_pulses = 0;
    rst_n = 1'b0;
    cc = '0;
    aqa = '0;
    asq = '0;
    acq = '0;
    drain_ack = 1'b0;
    unit_idle = '1;
    drain_ready = 1'b0;
    ack_given = 1'b0;
    drain_ready_cycle = 0;
    ctrl_before = '0;
    wait_cycles(5);
    rst_n = 1'b1;

    for (int round = 0; round < 40; round++) begin
      bit early;
      enable_and_check();
      wait_cycles($urandom_range(0, 50));
      if ($urandom_range(0, 3) == 0) shutdown_and_check();
      early = 1'($urandom_range(0, 1));
      disable_and_check(early);
      if (early) begin
        // The early CC.EN = 1 acts once RDY has fallen.
        int start;
        start = cycle;
        while (!csts_rdy && cycle < start + EnableBound) @(negedge clk);
        if (!csts_rdy) fail("early CC.EN = 1 not taken after RDY fell");
        disable_and_check(1'b0);
      end
      wait_cycles($urandom_range(0, 20));
    end

    // Reset in the middle of a drain, then an enable right after reset
    enable_and_check();
    @(negedge clk);
    cc.en = 1'b0;
    unit_idle = '0;
    wait_cycles(10);
    rst_n = 1'b0;
    cc = '0;
    unit_idle = '1;
    wait_cycles(3);
    rst_n = 1'b1;
    if (csts_rdy) fail("RDY after reset");
    enable_and_check();
    disable_and_check(1'b0);

    finish_test();
  end

endmodule
