// Queue pointers, configuration and doorbell checks for every SQ and CQ.
module hnv_queue_state
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  hnv_ctrl_t                                   ctrl_i,
    // doorbells
    input  logic                                        db_valid_i,
    input  hnv_doorbell_t                               db_i,
    // queue commands from firmware and from the enable sequence
    input  logic                                        qcmd_fw_valid_i,
    input  hnv_queue_cmd_t                              qcmd_fw_i,
    output logic                                        qcmd_fw_ready_o,
    input  logic                                        qcmd_admin_valid_i,
    input  hnv_queue_cmd_t                              qcmd_admin_i,
    output logic                                        qcmd_admin_ready_o,
    // arbiter
    output logic           [NumQueuesMax-1:0]           sq_ready_o,
    output hnv_qprio_e     [NumQueuesMax-1:0]           sq_prio_o,
    output logic           [NumQueuesMax-1:0][     2:0] sq_burst_o,
    // fetcher
    input  logic                                        sq_lookup_valid_i,
    input  logic           [        QidW-1:0]           sq_lookup_qid_i,
    output logic                                        sq_info_valid_o,
    output hnv_sq_info_t                                sq_info_o,
    input  logic                                        fetch_adv_valid_i,
    input  hnv_sq_adv_t                                 fetch_adv_i,
    input  logic                                        head_adv_valid_i,
    input  hnv_sq_adv_t                                 head_adv_i,
    input  logic                                        sq_halt_valid_i,
    input  hnv_sq_halt_t                                sq_halt_i,
    input  logic           [NumQueuesMax-1:0]           sq_drop_busy_i,
    // parser and context table
    output logic           [NumQueuesMax-1:0]           sq_deleting_o,
    input  logic           [NumQueuesMax-1:0]           sq_idle_i,
    output logic                                        sq_create_valid_o,
    output logic           [        QidW-1:0]           sq_create_qid_o,
    // completion engine and CQ credit
    output logic           [NumQueuesMax-1:0][QidW-1:0] sq_cqid_o,
    output logic                                        cq_cfg_valid_o,
    output hnv_cq_cfg_t                                 cq_cfg_o,
    output logic                                        cq_head_valid_o,
    output hnv_cq_head_t                                cq_head_o,
    output logic                                        cq_tail_rd_valid_o,
    output logic           [        QidW-1:0]           cq_tail_rd_qid_o,
    input  logic           [       QPtrW-1:0]           cq_tail_rd_i,
    input  logic                                        sq_head_rd_valid_i,
    input  logic           [        QidW-1:0]           sq_head_rd_qid_i,
    output logic           [       QPtrW-1:0]           sq_head_rd_o,
    input  logic                                        cq_lookup_valid_i,
    input  logic           [        QidW-1:0]           cq_lookup_qid_i,
    output logic                                        cq_info_valid_o,
    output hnv_cq_info_t                                cq_info_o,
    // firmware event
    output logic                                        evt_valid_o,
    output hnv_event_t                                  evt_o,
    input  logic                                        evt_ready_i,
    output logic                                        evt_lost_o
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned RamAddrW = $clog2(NumQueues);
  localparam int unsigned BaseW = HostAddrW - PageOffW;
  localparam int unsigned CqRamW = BaseW + VecW + 1;
  localparam int unsigned EvtDepth = 4;

  // Deletion-done is a level test of the SQ count, taken only once no grant,
  // lookup or SQE read issued before the delete can still raise the count.
  localparam int unsigned DeleteSettleCycles = 32;
  localparam int unsigned SettleW = $clog2(DeleteSettleCycles + 1);

  typedef struct packed {
    logic [BaseW-1:0] base;
    logic [VecW-1:0]  vector;
    logic             ien;
  } cq_ram_t;

  typedef struct packed {
    logic [BaseW-1:0] base;
    logic [QPtrW-1:0] size;
  } sq_ram_t;

  localparam int unsigned SqRamW = $bits(sq_ram_t);

  function automatic logic [RamAddrW-1:0] index(input logic [QidW-1:0] qid);
    return RamAddrW'(hnv_queue_index(qid, NumQueues));
  endfunction

  // PER-QUEUE STATE
  // The ring pointers and sizes are kept in hnv_queue_ptrs.

  typedef struct packed {
    logic            valid;
    logic            halted;
    logic            deleting;
    logic            resume_pending;
    logic            delete_pending;
    logic            candidate;       // deletion or resume can finish
    hnv_qprio_e      prio;
    logic [2:0]      burst;
    logic [QidW-1:0] cqid;
  } sq_state_t;

  sq_state_t sq_q[NumQueues];
  logic [NumQueuesMax-1:0] sq_valid;
  logic [NumQueuesMax-1:0] sq_halted;
  logic [NumQueuesMax-1:0] sq_posted;
  logic cq_valid_q[NumQueues];
  logic [NumQueuesMax-1:0] cq_valid;

  // DOORBELL RESULT

  logic db_bad_queue;
  logic db_bad_value;
  logic [QidW-1:0] db_qid;
  logic db_is_cq;

  // HALT AND LOOKUPS

  logic halt_valid;
  logic [QidW-1:0] halt_qid;

  logic sq_look1_valid_q;
  logic sq_look2_valid_q;
  logic sq_look1_live_q;
  logic sq_look2_live_q;
  logic [QidW-1:0] sq_look1_qid_q;
  logic [QidW-1:0] sq_look2_qid_q;
  sq_ram_t sq_ram_rdata;
  logic [QPtrW-1:0] sq_info_tail;
  logic [QPtrW-1:0] sq_info_fetch;

  logic cq_look1_valid_q;
  logic cq_look2_valid_q;
  logic [CqRamW-1:0] cq_ram_rdata;
  cq_ram_t cq_ram_word;

  // QUEUE COMMANDS

  logic active_q;  // low in reset and the cycle after
  logic cmd_valid_q;
  hnv_queue_cmd_t cmd_q;
  logic cmd_apply;
  logic cmd_accept;
  logic cmd_needs_event;
  logic create_sq;
  logic create_cq;
  logic [SettleW-1:0] settle_q;
  logic [QidW-1:0] settle_qid_q;
  logic settle_done;

  logic sq_lookup_live;
  logic cq_lookup_live;
  logic sq_ram_req;
  logic sq_ram_we;
  logic [RamAddrW-1:0] sq_ram_addr;
  sq_ram_t sq_ram_wdata;
  logic cq_ram_req;
  logic cq_ram_we;
  logic [RamAddrW-1:0] cq_ram_addr;
  cq_ram_t cq_ram_wdata;

  // DELETE AND RESUME COMPLETION

  logic pick_valid_q;
  logic [QidW-1:0] pick_qid_q;
  logic pick_found;
  logic [QidW-1:0] pick_qid;
  logic finish;
  logic finish_delete;
  logic finish_resume;
  logic resume;

  // CONFIGURATION EVENTS

  logic cq_cfg_valid_q;
  logic sq_create_valid_q;

  // EVENTS

  logic evt_for_cmd;
  logic evt_for_finish;
  logic cq_delete_wait;
  logic cq_delete_room;
  logic cq_delete_push;
  logic finish_room;
  logic finish_delete_push;
  logic finish_resume_push;

  // QUEUE COMMAND INTAKE
  // The enable sequence goes first. A command is applied from a holding
  // register, and a create waits there for a cycle without a lookup, because
  // lookups share the single RAM port and have no ready.

  assign qcmd_admin_ready_o = active_q && !cmd_valid_q && settle_q == '0;
  assign qcmd_fw_ready_o = qcmd_admin_ready_o && !qcmd_admin_valid_i;
  assign cmd_accept = qcmd_admin_ready_o && (qcmd_admin_valid_i || qcmd_fw_valid_i);

  assign cmd_needs_event = cmd_q.op == QopDeleteCq;

  always_comb begin
    cmd_apply = cmd_valid_q && !ctrl_i.reinit;
    unique case (cmd_q.op)
      QopCreateSq: cmd_apply = cmd_apply && !sq_lookup_valid_i;
      QopCreateCq: cmd_apply = cmd_apply && !cq_lookup_valid_i;
      QopDeleteCq: cmd_apply = cmd_apply && evt_for_cmd;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      cmd_valid_q  <= 1'b0;
      cmd_q        <= '0;
      settle_q     <= '0;
      settle_qid_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (cmd_accept) begin
        cmd_valid_q <= 1'b1;
        cmd_q       <= qcmd_admin_valid_i ? qcmd_admin_i : qcmd_fw_i;
      end else if (cmd_apply) begin
        cmd_valid_q <= 1'b0;
      end

      if (ctrl_i.reinit) begin
        settle_q <= '0;
      end else if (cmd_apply && cmd_q.op == QopDeleteSq) begin
        settle_q     <= SettleW'(DeleteSettleCycles);
        settle_qid_q <= cmd_q.qid;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign settle_done = settle_q == SettleW'(1) && !ctrl_i.reinit;

  // CONFIGURATION RAMS

  assign sq_ram_we = cmd_apply && cmd_q.op == QopCreateSq && hnv_queue_in_range(
      cmd_q.qid, NumQueues
  );
  assign sq_lookup_live = sq_lookup_valid_i && hnv_queue_exists(
      sq_valid, sq_lookup_qid_i, NumQueues
  );
  assign sq_ram_req = sq_ram_we || sq_lookup_live;
  assign sq_ram_wdata = '{base: cmd_q.base[HostAddrW-1:PageOffW], size: cmd_q.size};
  assign sq_ram_addr = sq_ram_we ? index(cmd_q.qid) : index(sq_lookup_qid_i);

  hnv_ram_sp #(
      .Depth(NumQueues),
      .Width(SqRamW)
  ) u_sq_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sq_ram_req),
      .we_i   (sq_ram_we),
      .addr_i (sq_ram_addr),
      .wdata_i(sq_ram_wdata),
      .rdata_o(sq_ram_rdata)
  );

  assign cq_ram_we = cmd_apply && cmd_q.op == QopCreateCq && hnv_queue_in_range(
      cmd_q.qid, NumQueues
  );
  assign cq_lookup_live = cq_lookup_valid_i && hnv_queue_exists(
      cq_valid, cq_lookup_qid_i, NumQueues
  );
  assign cq_ram_req = cq_ram_we || cq_lookup_live;
  assign cq_ram_addr = cq_ram_we ? index(cmd_q.qid) : index(cq_lookup_qid_i);
  assign cq_ram_wdata = '{
          base: cmd_q.base[HostAddrW-1:PageOffW],
          vector: cmd_q.vector,
          ien: cmd_q.ien
      };

  hnv_ram_sp #(
      .Depth(NumQueues),
      .Width(CqRamW)
  ) u_cq_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cq_ram_req),
      .we_i   (cq_ram_we),
      .addr_i (cq_ram_addr),
      .wdata_i(cq_ram_wdata),
      .rdata_o(cq_ram_rdata)
  );

  // RING POINTERS

  assign create_sq = cmd_apply && cmd_q.op == QopCreateSq;
  assign create_cq = cmd_apply && cmd_q.op == QopCreateCq;
  assign resume    = finish && finish_resume && sq_q[index(pick_qid_q)].halted;

  hnv_queue_ptrs #(
      .Cfg(Cfg)
  ) u_ptrs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl_i),
      .sq_valid_i        (sq_valid),
      .sq_halted_i       (sq_halted),
      .sq_deleting_i     (sq_deleting_o),
      .cq_valid_i        (cq_valid),
      .create_sq_i       (create_sq),
      .create_cq_i       (create_cq),
      .create_qid_i      (cmd_q.qid),
      .create_size_i     (cmd_q.size),
      .resume_i          (resume),
      .resume_qid_i      (pick_qid_q),
      .db_valid_i        (db_valid_i),
      .db_i              (db_i),
      .db_bad_queue_o    (db_bad_queue),
      .db_bad_value_o    (db_bad_value),
      .db_qid_o          (db_qid),
      .db_is_cq_o        (db_is_cq),
      .cq_tail_rd_valid_o(cq_tail_rd_valid_o),
      .cq_tail_rd_qid_o  (cq_tail_rd_qid_o),
      .cq_tail_rd_i      (cq_tail_rd_i),
      .cq_head_valid_o   (cq_head_valid_o),
      .cq_head_o         (cq_head_o),
      .sq_head_rd_valid_i(sq_head_rd_valid_i),
      .sq_head_rd_qid_i  (sq_head_rd_qid_i),
      .sq_head_rd_o      (sq_head_rd_o),
      .sq_lookup_qid_i   (sq_lookup_qid_i),
      .sq_info_tail_o    (sq_info_tail),
      .sq_info_fetch_o   (sq_info_fetch),
      .fetch_adv_valid_i (fetch_adv_valid_i),
      .fetch_adv_i       (fetch_adv_i),
      .head_adv_valid_i  (head_adv_valid_i),
      .head_adv_i        (head_adv_i),
      .sq_halt_valid_i   (sq_halt_valid_i),
      .sq_halt_i         (sq_halt_i),
      .halt_valid_o      (halt_valid),
      .halt_qid_o        (halt_qid),
      .sq_posted_o       (sq_posted)
  );

  // PER-QUEUE UPDATE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        sq_q[q]       <= '0;
        cq_valid_q[q] <= 1'b0;
      end
    end else if (ctrl_i.reinit) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        sq_q[q]       <= '0;
        cq_valid_q[q] <= 1'b0;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        logic command;
        logic finished;
        command  = cmd_apply && 32'(cmd_q.qid) == q;
        finished = finish && 32'(pick_qid_q) == q;

        sq_q[q].candidate <= !sq_drop_busy_i[q] &&
            (sq_q[q].resume_pending || (sq_q[q].delete_pending && sq_idle_i[q]));

        if (halt_valid && 32'(halt_qid) == q) begin
          sq_q[q].halted <= 1'b1;
        end
        if (finished && finish_resume) begin
          sq_q[q].halted         <= 1'b0;
          sq_q[q].resume_pending <= 1'b0;
        end
        if (finished && finish_delete) begin
          sq_q[q].valid          <= 1'b0;
          sq_q[q].deleting       <= 1'b0;
          sq_q[q].halted         <= 1'b0;
          sq_q[q].delete_pending <= 1'b0;
          sq_q[q].resume_pending <= 1'b0;
        end
        if (settle_done && 32'(settle_qid_q) == q) begin
          sq_q[q].delete_pending <= 1'b1;
        end

        if (command) begin
          unique case (cmd_q.op)
            QopCreateSq: begin
              sq_q[q].valid          <= 1'b1;
              sq_q[q].halted         <= 1'b0;
              sq_q[q].deleting       <= 1'b0;
              sq_q[q].resume_pending <= 1'b0;
              sq_q[q].delete_pending <= 1'b0;
              sq_q[q].prio           <= cmd_q.prio;
              sq_q[q].burst          <= cmd_q.burst;
              sq_q[q].cqid           <= cmd_q.cqid;
            end
            QopCreateCq: begin
              cq_valid_q[q] <= 1'b1;
            end
            QopDeleteSq: begin
              sq_q[q].deleting <= 1'b1;
            end
            QopDeleteCq: begin
              cq_valid_q[q] <= 1'b0;
            end
            QopResumeSq: begin
              sq_q[q].resume_pending <= !sq_q[q].deleting;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // SQ LOOKUP

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_look1_valid_q <= 1'b0;
      sq_look1_qid_q   <= '0;
      sq_look1_live_q  <= 1'b0;
      sq_look2_valid_q <= 1'b0;
      sq_look2_live_q  <= 1'b0;
      sq_look2_qid_q   <= '0;
      cq_look1_valid_q <= 1'b0;
      cq_look2_valid_q <= 1'b0;
    end else begin
      sq_look1_valid_q <= sq_lookup_valid_i && !ctrl_i.reinit;
      sq_look1_qid_q   <= sq_lookup_qid_i;
      sq_look1_live_q  <= sq_lookup_live;
      sq_look2_valid_q <= sq_look1_valid_q && !ctrl_i.reinit;
      sq_look2_live_q  <= sq_look1_live_q;
      sq_look2_qid_q   <= sq_look1_qid_q;
      cq_look1_valid_q <= cq_lookup_valid_i && !ctrl_i.reinit;
      cq_look2_valid_q <= cq_look1_valid_q && !ctrl_i.reinit;
    end
  end

  assign sq_info_valid_o     = sq_look2_valid_q;
  assign sq_info_o.qid       = sq_look2_qid_q;
  // A lookup of an SQ that does not exist reads no RAM word, and the read
  // register can hold one that was never loaded since reset.
  assign sq_info_o.base      = sq_look2_live_q ? {sq_ram_rdata.base, PageOffW'(0)} : '0;
  assign sq_info_o.size      = sq_look2_live_q ? sq_ram_rdata.size : '0;
  assign sq_info_o.tail      = sq_info_tail;
  assign sq_info_o.fetch_ptr = sq_info_fetch;

  // CQ LOOKUP

  assign cq_ram_word         = cq_ram_t'(cq_ram_rdata);
  assign cq_info_valid_o     = cq_look2_valid_q;
  assign cq_info_o.base      = {cq_ram_word.base, PageOffW'(0)};
  assign cq_info_o.vector    = cq_ram_word.vector;
  assign cq_info_o.ien       = cq_ram_word.ien;

  // DELETE AND RESUME COMPLETION
  // Queues whose deletion or resume can finish are picked one at a time from
  // a registered candidate vector. A pick that has gone stale by the time it
  // finishes is dropped without an event.

  always_comb begin
    pick_found = 1'b0;
    pick_qid   = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (sq_q[q].candidate && !pick_found) begin
        pick_found = 1'b1;
        pick_qid   = QidW'(q);
      end
    end
  end

  assign finish_delete = pick_valid_q && sq_q[index(pick_qid_q)].delete_pending;
  assign finish_resume = pick_valid_q && !finish_delete && sq_q[index(pick_qid_q)].resume_pending;
  assign finish = pick_valid_q && (!(finish_delete || finish_resume) || evt_for_finish) &&
      !ctrl_i.reinit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_qid_q   <= '0;
    end else if (ctrl_i.reinit) begin
      pick_valid_q <= 1'b0;
    end else if (!pick_valid_q || finish) begin
      pick_valid_q <= pick_found && !(pick_valid_q && pick_qid == pick_qid_q);
      pick_qid_q   <= pick_qid;
    end
  end

  // EVENTS

  assign cq_delete_wait     = cmd_valid_q && cmd_needs_event;
  assign cq_delete_push     = cmd_apply && cmd_needs_event;
  assign evt_for_cmd        = cq_delete_wait && cq_delete_room;
  assign evt_for_finish     = finish_room;
  assign finish_delete_push = finish && finish_delete;
  assign finish_resume_push = finish && finish_resume;

  hnv_queue_events #(
      .Depth(EvtDepth)
  ) u_events (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .db_bad_queue_i      (db_bad_queue),
      .db_bad_value_i      (db_bad_value),
      .db_qid_i            (db_qid),
      .db_is_cq_i          (db_is_cq),
      .cq_delete_wait_i    (cq_delete_wait),
      .cq_delete_room_o    (cq_delete_room),
      .cq_delete_push_i    (cq_delete_push),
      .cq_delete_qid_i     (cmd_q.qid),
      .finish_room_o       (finish_room),
      .finish_delete_push_i(finish_delete_push),
      .finish_resume_push_i(finish_resume_push),
      .finish_qid_i        (pick_qid_q),
      .evt_valid_o         (evt_valid_o),
      .evt_o               (evt_o),
      .evt_ready_i         (evt_ready_i),
      .evt_lost_o          (evt_lost_o)
  );

  // CONFIGURATION EVENTS
  // The CQ credit and the completion engine keep their own copies of each
  // CQ, loaded by these events. Reinit clears the copies without an event.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_cfg_valid_q    <= 1'b0;
      cq_cfg_o          <= '0;
      sq_create_valid_q <= 1'b0;
      sq_create_qid_o   <= '0;
    end else begin
      cq_cfg_valid_q <= cmd_apply && hnv_queue_in_range(
          cmd_q.qid, NumQueues
      ) && cmd_q.op inside {QopCreateCq, QopDeleteCq};
      cq_cfg_o <= '{qid: cmd_q.qid, create: cmd_q.op == QopCreateCq, size: cmd_q.size};
      sq_create_valid_q <= create_sq && hnv_queue_in_range(cmd_q.qid, NumQueues);
      sq_create_qid_o <= cmd_q.qid;
    end
  end

  // An event of the cycle before a reinit is dropped with it.
  assign cq_cfg_valid_o    = cq_cfg_valid_q && !ctrl_i.reinit;
  assign sq_create_valid_o = sq_create_valid_q && !ctrl_i.reinit;

  // OUTPUTS

  always_comb begin
    sq_ready_o    = '0;
    sq_prio_o     = '{default: QprioUrgent};
    sq_burst_o    = '0;
    sq_deleting_o = '0;
    sq_cqid_o     = '0;
    sq_valid      = '0;
    sq_halted     = '0;
    cq_valid      = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      sq_ready_o[q]    = sq_q[q].valid && !sq_q[q].halted && !sq_q[q].deleting &&
          ctrl_i.enabled && !ctrl_i.stop && sq_posted[q];
      sq_prio_o[q] = sq_q[q].prio;
      sq_burst_o[q] = sq_q[q].burst;
      sq_deleting_o[q] = sq_q[q].deleting;
      sq_cqid_o[q] = sq_q[q].cqid;
      sq_valid[q] = sq_q[q].valid;
      sq_halted[q] = sq_q[q].halted;
      cq_valid[q] = cq_valid_q[q];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(qcmd_admin_valid_i && qcmd_admin_ready_o && qcmd_fw_valid_i && qcmd_fw_ready_o));

  a_create_sq_no_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_ram_we |-> !sq_lookup_valid_i);

  a_create_cq_no_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_ram_we |-> !cq_lookup_valid_i);

  a_sq_lookup_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_lookup_valid_i |-> hnv_queue_in_range(
      sq_lookup_qid_i, NumQueues
  ));

  a_cq_lookup_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_lookup_valid_i |-> hnv_queue_in_range(
      cq_lookup_qid_i, NumQueues
  ));
`endif

endmodule
