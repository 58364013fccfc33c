// Controller enable, disable drain and reinitialization.
module hnv_recovery
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hnv_cc_t                         cc_i,
    input  hnv_aqa_t                        aqa_i,
    input  logic           [ HostAddrW-1:0] asq_i,
    input  logic           [ HostAddrW-1:0] acq_i,
    input  logic                            drain_ack_i,
    input  logic                            tags_clear_i,
    input  logic           [NumIdleSrc-1:0] unit_idle_i,
    output hnv_ctrl_t                       ctrl_o,
    output logic                            drain_o,
    output logic                            csts_rdy_o,
    output logic           [           7:0] fw_status_o,
    // admin queue creation
    output logic                            qcmd_valid_o,
    output hnv_queue_cmd_t                  qcmd_o,
    input  logic                            qcmd_ready_i,
    // firmware event
    output logic                            evt_valid_o,
    output hnv_event_t                      evt_o,
    input  logic                            evt_ready_i
);

  // Idle reports are trusted only after stop has reached every unit and
  // their pipelines have emptied.
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam logic [2:0] AdminBurst = 3'($clog2(Cfg.sqe_per_fetch));

  // Encoding shown in FwStatus bits 2:0
  typedef enum logic [2:0] {
    RecDisabled = 3'd0,
    RecCreateCq = 3'd1,
    RecCreateSq = 3'd2,
    RecEnabled  = 3'd3,
    RecDrain    = 3'd4,
    RecReinit   = 3'd5
  } rec_state_e;

  rec_state_e                  state_q;
  rec_state_e                  state_next;
  logic          [SettleW-1:0] settle_q;
  logic                        all_idle_q;
  logic                        drain_ack_seen_q;
  logic                        drain_done;
  logic                        life_pending_q;  // EvtDisable or EvtDrainDone waiting
  hnv_evt_code_e               life_code_q;
  logic                        life_busy;
  logic                        shutdown_pending_q;
  logic          [        1:0] shutdown_shn_q;
  logic          [        1:0] shn_seen_q;
  logic                        unused_cc;
  logic                        stop_seen_q;

  assign unused_cc = ^{cc_i.reserved_high, cc_i.iocqes, cc_i.iosqes, cc_i.ams, cc_i.mps, cc_i.css,
                       cc_i.reserved_low, aqa_i.reserved_high, aqa_i.reserved_low};

  // SEQUENCE

  assign life_busy = life_pending_q || (evt_valid_o && evt_o.code inside {EvtDisable, EvtDrainDone});
  assign drain_done = settle_q == '0 && all_idle_q && drain_ack_seen_q && !life_busy;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      RecDisabled: begin
        // After a reset the block waits for firmware to confirm that no tag
        // from before it is still held by the back end or by firmware.
        if (cc_i.en && !life_busy && tags_clear_i) begin
          state_next = RecCreateCq;
        end
      end
      RecCreateCq: begin
        if (qcmd_ready_i) begin
          state_next = RecCreateSq;
        end
      end
      RecCreateSq: begin
        if (qcmd_ready_i) begin
          state_next = RecEnabled;
        end
      end
      RecEnabled: begin
        if (!cc_i.en) begin
          state_next = RecDrain;
        end
      end
      RecDrain: begin
        if (drain_done) begin
          state_next = RecReinit;
        end
      end
      default: begin
        state_next = RecDisabled;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= RecDisabled;
      ctrl_o           <= '0;
      settle_q         <= '0;
      all_idle_q       <= 1'b0;
      drain_ack_seen_q <= 1'b0;
    end else begin
      state_q        <= state_next;
      ctrl_o.enabled <= state_next inside {RecEnabled, RecDrain, RecReinit};
      ctrl_o.stop    <= state_next inside {RecDrain, RecReinit};
      ctrl_o.reinit  <= state_next == RecReinit;
      all_idle_q     <= &unit_idle_i;

      if (state_q != RecDrain) begin
        settle_q         <= SettleW'(SettleCycles);
        drain_ack_seen_q <= 1'b0;
      end else begin
        if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end
        if (drain_ack_i) begin
          drain_ack_seen_q <= 1'b1;
        end
      end
    end
  end

  assign csts_rdy_o = ctrl_o.enabled;

  // DRAIN WINDOW
  // Port ready flops follow the units one cycle after they see the stop, so
  // the window in which every response must be taken opens one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_seen_q <= 1'b0;
    end else begin
      stop_seen_q <= ctrl_o.stop;
    end
  end

  assign drain_o = ctrl_o.stop && stop_seen_q;

  // The state, the idle summary and the seen acknowledge are shown to firmware:
  //   bits 2:0  state (0 disabled, 1 and 2 admin queue creation, 3 enabled,
  //             4 draining, 5 reinitializing)
  //   bit 3     drain acknowledge seen
  //   bit 4     every unit idle
  assign fw_status_o = {3'd0, all_idle_q, drain_ack_seen_q, state_q};

  // ADMIN QUEUE COMMANDS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qcmd_valid_o <= 1'b0;
      qcmd_o       <= '0;
    end else begin
      qcmd_valid_o <= state_next inside {RecCreateCq, RecCreateSq};
      if (state_q == RecDisabled && state_next == RecCreateCq) begin
        qcmd_o        <= '0;
        qcmd_o.op     <= QopCreateCq;
        qcmd_o.base   <= acq_i;
        qcmd_o.size   <= aqa_i.acqs;
        qcmd_o.ien    <= 1'b1;
        qcmd_o.vector <= '0;
      end else if (state_q == RecCreateCq && state_next == RecCreateSq) begin
        qcmd_o       <= '0;
        qcmd_o.op    <= QopCreateSq;
        qcmd_o.base  <= asq_i;
        qcmd_o.size  <= aqa_i.asqs;
        qcmd_o.prio  <= QprioUrgent;
        qcmd_o.burst <= AdminBurst;
        qcmd_o.cqid  <= '0;
      end
    end
  end

  // FIRMWARE EVENTS
  // Lifecycle events wait for each other, so at most one is pending. A
  // shutdown request keeps only the latest CC.SHN value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_pending_q     <= 1'b0;
      life_code_q        <= EvtNone;
      shutdown_pending_q <= 1'b0;
      shutdown_shn_q     <= '0;
      shn_seen_q         <= '0;
      evt_valid_o        <= 1'b0;
      evt_o              <= '0;
    end else begin
      shn_seen_q <= cc_i.shn;

      if (!evt_valid_o || evt_ready_i) begin
        evt_valid_o <= life_pending_q || shutdown_pending_q;
        evt_o       <= '0;
        if (life_pending_q) begin
          evt_o.code     <= life_code_q;
          life_pending_q <= 1'b0;
        end else if (shutdown_pending_q) begin
          evt_o.code         <= EvtShutdown;
          evt_o.arg          <= 24'(shutdown_shn_q);
          shutdown_pending_q <= 1'b0;
        end
      end

      if (state_q == RecEnabled && state_next == RecDrain) begin
        life_pending_q <= 1'b1;
        life_code_q    <= EvtDisable;
      end else if (state_q == RecReinit) begin
        life_pending_q <= 1'b1;
        life_code_q    <= EvtDrainDone;
      end

      if (cc_i.shn != shn_seen_q && cc_i.shn != 2'b00) begin
        shutdown_pending_q <= 1'b1;
        shutdown_shn_q     <= cc_i.shn;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_qcmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qcmd_valid_o && !qcmd_ready_i |=> qcmd_valid_o && $stable(
      qcmd_o
  ));

  a_evt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));

  a_reinit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_o.reinit |=> !ctrl_o.reinit);

  a_reinit_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_o.reinit |-> ctrl_o.stop);

  a_rdy_falls_after_reinit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      ctrl_o.enabled
  ) |-> $past(
      ctrl_o.reinit
  ));

  a_stop_needs_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_o.stop |-> ctrl_o.enabled);

  a_no_queue_commands_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qcmd_valid_o |-> !ctrl_o.enabled);
`endif

endmodule
