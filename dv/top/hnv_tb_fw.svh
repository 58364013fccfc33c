  // FIRMWARE MODEL
  // Serves the routed-command FIFO and the event queue when fw_irq is high.

  localparam int unsigned FwCtrlTagsClearBit = 9;
  localparam int unsigned FwNsRouteBit = 10;

  int unsigned     fw_sq_burst = 3;  // log2 of SQEs per grant for created SQs
  longint unsigned fw_ack_cycle;     // B of the latest drain acknowledge
  int unsigned     fw_xfers_sent;    // FwXferCtrl writes since the last reset
  int unsigned     fw_xfers_done;    // EvtXferDone events taken since then
  int unsigned     fw_hpw = 3;       // arbitration weights, 0's based
  int unsigned     fw_mpw = 1;
  int unsigned     fw_lpw = 0;

  typedef struct {
    int unsigned tag;
    int unsigned qid;
    bit          is_cq;
  } fw_delete_t;

  fw_delete_t fw_deletes[$];

  // Admin commands of this opcode are held, as an Asynchronous Event
  // Request is, until the test completes them or a disable drops them
  typedef struct {
    int unsigned tag;
    hnv_sqe_t    sqe;
  } fw_held_t;

  int       fw_hold_opcode = -1;
  fw_held_t fw_held[$];

  localparam int unsigned FwDrainXferLimit = 200000;  // cycles to wait for EvtXferDone at a drain

  // Plans run in their own processes, so each register group takes a lock
  semaphore fw_cpl_lock = new(1);
  semaphore fw_xfer_lock = new(1);

  task automatic fw_complete(input int unsigned tag, input hnv_status_t status,
                             input bit [31:0] dw0);
    hnv_fw_cpl_reg_t cpl;
    fw_cpl_lock.get();
    fw_write(FwCplDw0, dw0);
    cpl = '0;
    cpl.status = status;
    cpl.tag = tag[9:0];
    fw_write(FwCplCtrl, cpl);
    fw_cpl_lock.put();
  endtask

  task automatic fw_queue_cmd(input hnv_qop_e op, input int unsigned qid,
                              input longint unsigned base, input hnv_fw_queue_cfg_reg_t cfg);
    hnv_fw_queue_cmd_reg_t qcmd;
    fw_write(FwQueueBaseLo, base[31:0]);
    fw_write(FwQueueBaseHi, base[63:32]);
    fw_write(FwQueueCfg, cfg);
    qcmd = '0;
    qcmd.qid = qid[7:0];
    qcmd.op = op;
    fw_write(FwQueueCmd, qcmd);
    if (op == QopResumeSq) sq_halted[qid] = 0;
    if (op == QopDeleteSq) begin
      sq_deleting[qid] = 1;
      sq_delete_b[qid] = lite_b_cycle;
      stop_deletes++;
    end
  endtask

  task automatic fw_program_namespaces();
    hnv_fw_ns_ctrl_reg_t ctrl;
    for (int unsigned i = 0; i < HnvDefaultCfg.num_ns; i++) begin
      fw_write(FwNsSizeLo, ns_table[i].nsze[31:0]);
      fw_write(FwNsSizeHi, ns_table[i].nsze[63:32]);
      ctrl = '0;
      ctrl.index = i[4:0];
      ctrl.active = ns_table[i].active;
      ctrl.lba_4k = ns_table[i].lba_4k;
      fw_write(FwNsCtrl, 32'(ctrl) | (32'(ns_route[i]) << FwNsRouteBit));
    end
  endtask

  // Commands built after this call are predicted with the new mark
  task automatic fw_route_namespace(input int unsigned nsid, input bit route);
    hnv_fw_ns_ctrl_reg_t ctrl;
    ns_route[nsid-1] = route;
    fw_write(FwNsSizeLo, ns_table[nsid-1].nsze[31:0]);
    fw_write(FwNsSizeHi, ns_table[nsid-1].nsze[63:32]);
    ctrl = '0;
    ctrl.index = 5'(nsid - 1);
    ctrl.active = ns_table[nsid-1].active;
    ctrl.lba_4k = ns_table[nsid-1].lba_4k;
    fw_write(FwNsCtrl, 32'(ctrl) | (32'(route) << FwNsRouteBit));
  endtask

  task automatic fw_program_arbitration(input int unsigned hpw, input int unsigned mpw,
                                        input int unsigned lpw);
    hnv_fw_arb_reg_t weights;
    weights = '0;
    weights.hpw = hpw[7:0];
    weights.mpw = mpw[7:0];
    weights.lpw = lpw[7:0];
    fw_write(FwArbWeights, weights);
  endtask

  // After a reset the back end model has dropped its tags with the block
  task automatic fw_bring_up();
    fw_program_namespaces();
    fw_program_arbitration(fw_hpw, fw_mpw, fw_lpw);
    fw_write(FwCtrl, 32'd1 << FwCtrlTagsClearBit);
  endtask

  task automatic fw_program_vector(input int unsigned vector, input int unsigned threshold,
                                   input int unsigned time_100us, input bit disable_coalescing);
    hnv_fw_vector_reg_t vec;
    vec = '0;
    vec.vector = vector[7:0];
    vec.threshold = threshold[7:0];
    vec.time_100us = time_100us[7:0];
    vec.disable_coalescing = disable_coalescing;
    fw_write(FwVectorCtrl, vec);
    vec_write_log.push_back(lite_b_cycle);
    vec_thr[vector] = threshold;
    vec_time[vector] = time_100us;
    vec_cd[vector] = disable_coalescing;
    if (threshold > vec_thr_loose[vector]) vec_thr_loose[vector] = threshold;
    if (time_100us < vec_time_loose[vector]) vec_time_loose[vector] = time_100us;
    vec_cd_loose[vector] |= disable_coalescing;
  endtask

  // ROUTED COMMANDS WITH A PLAN

  // Index of the first event of this code and tag at or after from, or -1
  function automatic int fw_find_event(hnv_evt_code_e code, int unsigned tag, int unsigned from);
    for (int i = from; i < fw_events.size(); i++)
      if (fw_events[i].event_word.code == code && fw_events[i].event_word.arg[9:0] == tag[9:0])
        return i;
    return -1;
  endfunction

  // Waits for either of two event codes on the tag and returns its index
  task automatic fw_wait_event(input hnv_evt_code_e code, input hnv_evt_code_e other,
                               input int unsigned tag, input int unsigned from,
                               output int index);
    int first, second;
    longint unsigned start;
    start = cycle;
    forever begin
      first = fw_find_event(code, tag, from);
      second = fw_find_event(other, tag, from);
      if (first >= 0 && (second < 0 || first < second)) begin
        index = first;
        return;
      end
      if (second >= 0) begin
        index = second;
        return;
      end
      if (cycle - start > 200000 || !vif.rst_n) begin
        tb_error($sformatf("tag %0d: no %s event within %0d cycles", tag, code.name(),
                           cycle - start));
        index = -1;
        return;
      end
      @(posedge vif.clk);
    end
  endtask

  task automatic fw_fetch(input int unsigned tag, input longint unsigned length,
                          input bit to_device);
    hnv_fw_tag_dir_reg_t ctrl;
    fw_xfer_lock.get();
    fw_write(FwFetchLength, 32'(length));
    ctrl = '0;
    ctrl.tag = tag[9:0];
    ctrl.to_device = to_device;
    fw_write(FwFetchCtrl, ctrl);
    fw_xfer_lock.put();
  endtask

  // Data for the host is taken from the media at the command's model
  // address, and data from the host is written there once its transfer is
  // answered OK, so the usual CQE and media checks see it.
  task automatic fw_xfer_send(input tb_fw_plan plan, input tb_fw_xfer xfer);
    hnv_fw_tag_dir_reg_t ctrl;
    longint unsigned media;
    media = media_addr(plan.cmd.nsid, plan.cmd.slba * lba_bytes(plan.cmd.nsid) + xfer.offset);
    xfer.region = fw_region_next++;
    if (!plan.to_device) mem_copy(SpBuffer, xfer.buf_addr, SpMedia, media, xfer.length);
    if (xfer.length != 0)
      buf_regions[xfer.region] = '{lo: xfer.buf_addr, hi: xfer.buf_addr + xfer.length,
                                   to_device: plan.to_device, tag: plan.tag};
    if (xfer.buf_error)
      buf_errs.push_back('{lo: xfer.buf_addr & ~64'd3, hi: (xfer.buf_addr & ~64'd3) + 4,
                           resp: AxiRespSlverr, on_read: 1, on_write: 1});
    fw_xfer_lock.get();
    fw_write(FwXferOffset, 32'(xfer.offset));
    fw_write(FwXferLength, 32'(xfer.length));
    fw_write(FwXferBuffer, 32'(xfer.buf_addr));
    ctrl = '0;
    ctrl.tag = plan.tag[9:0];
    ctrl.to_device = plan.to_device;
    fw_write(FwXferCtrl, ctrl);
    fw_xfer_lock.put();
  endtask

  // Waits for the EvtXferDone of the transfer, the first of its tag from
  // event index from on, and returns the index after it
  task automatic fw_xfer_finish(input tb_fw_plan plan, input tb_fw_xfer xfer,
                                inout int unsigned from);
    longint unsigned media;
    int unsigned status;
    int index;
    media = media_addr(plan.cmd.nsid, plan.cmd.slba * lba_bytes(plan.cmd.nsid) + xfer.offset);
    fw_wait_event(EvtXferDone, EvtXferDone, plan.tag, from, index);
    if (index >= 0) begin
      from = index + 1;
      status = fw_events[index].event_word.arg[17:16];
      if (status != xfer.exp_status)
        tb_error($sformatf("%s: firmware transfer offset %0d length %0d answered status %0d, expected %0d",
                           plan.cmd.describe(), xfer.offset, xfer.length, status,
                           xfer.exp_status));
      if (plan.to_device && status == XferOk)
        mem_copy(SpMedia, media, SpBuffer, xfer.buf_addr, xfer.length);
    end
    buf_regions.delete(xfer.region);
    if (xfer.length != 0) mem_free(SpBuffer, xfer.buf_addr, xfer.length);
    if (xfer.buf_error)
      foreach (buf_errs[i])
        if (buf_errs[i].lo == (xfer.buf_addr & ~64'd3)) begin
          buf_errs.delete(i);
          break;
        end
  endtask

  // One transfer, answered before it returns
  task automatic fw_xfer(input tb_fw_plan plan, input tb_fw_xfer xfer);
    int unsigned from;
    from = fw_events.size();
    fw_xfer_send(plan, xfer);
    fw_xfer_finish(plan, xfer, from);
  endtask

  task automatic fw_run_plan(input tb_fw_plan plan);
    int index;
    int unsigned from;
    bit fetched;
    hnv_status_t second;

    foreach (plan.early[i]) fw_xfer(plan, plan.early[i]);

    fetched = 1;
    if (plan.fetch_len != 0 && plan.cpl_early) begin
      fw_fetch(plan.tag, plan.fetch_len, plan.to_device);
      fetched = 0;
    end else if (plan.fetch_len != 0) begin
      from = fw_events.size();
      fw_fetch(plan.tag, plan.fetch_len, plan.to_device);
      fw_wait_event(EvtFetchDone, EvtFetchError, plan.tag, from, index);
      fetched = index >= 0 && fw_events[index].event_word.code == EvtFetchDone;
      if (index >= 0 && plan.fetch_sc < 0 && !fetched)
        tb_error($sformatf("%s: descriptor fetch failed with SC %02h", plan.cmd.describe(),
                           fw_events[index].event_word.arg[23:16]));
      if (index >= 0 && plan.fetch_sc >= 0 && fetched)
        tb_error($sformatf("%s: descriptor fetch done, expected SC %02h", plan.cmd.describe(),
                           plan.fetch_sc));
      if (index >= 0 && plan.fetch_sc >= 0 && !fetched &&
          fw_events[index].event_word.arg[23:16] != plan.fetch_sc[7:0])
        tb_error($sformatf("%s: descriptor fetch error SC %02h, expected %02h",
                           plan.cmd.describe(), fw_events[index].event_word.arg[23:16],
                           plan.fetch_sc));
    end
    if (fetched && plan.fetch_len != 0) plan.cmd.fw_moves_data = 1;

    if (plan.pipelined) begin
      from = fw_events.size();
      foreach (plan.xfers[i]) fw_xfer_send(plan, plan.xfers[i]);
      foreach (plan.xfers[i]) fw_xfer_finish(plan, plan.xfers[i], from);
    end else begin
      foreach (plan.xfers[i]) fw_xfer(plan, plan.xfers[i]);
    end

    if (plan.dropped) begin
      plan.done = 1;
      return;
    end
    fw_complete(plan.tag, plan.status, plan.dw0);
    if (plan.second_cpl) begin
      repeat (100) @(posedge vif.clk);
      second = status_of(SctGeneric, ScInternalError);
      fw_complete(plan.tag, second, ~plan.dw0);
    end
    plan.done = 1;
  endtask

  task automatic fw_start_plan(input tb_fw_plan plan, input int unsigned tag,
                               input int unsigned sqid, input hnv_sqe_t sqe);
    plan.tag = tag;
    plan.seen_sqid = sqid;
    plan.seen_sqe = sqe;
    if (sqid != plan.cmd.sqid)
      tb_error($sformatf("%s: routed with SQID %0d", plan.cmd.describe(), sqid));
    if (sqe != plan.cmd.sqe)
      tb_error($sformatf("%s: routed SQE differs from the one placed", plan.cmd.describe()));
    fork
      fw_run_plan(plan);
    join_none
  endtask

  task automatic fw_handle_rcmd(input int unsigned tag, input int unsigned sqid,
                                input hnv_sqe_t sqe);
    hnv_fw_queue_cfg_reg_t cfg;
    int unsigned qid;
    qid = sqe.cdw10[15:0];
    cfg = '0;
    if (cmd_live.exists(cmd_key(sqid, sqe.cdw0.cid)))
      cmd_live[cmd_key(sqid, sqe.cdw0.cid)].fw_pop_cycle = cycle;
    tb_info($sformatf("firmware took routed tag %0d, SQ %0d CID %0d opcode %02h", tag, sqid,
                      sqe.cdw0.cid, sqe.cdw0.opcode));
    cfg.size = sqe.cdw10[27:16];
    if (fw_plans.exists(cmd_key(sqid, sqe.cdw0.cid))) begin
      tb_fw_plan plan;
      plan = fw_plans[cmd_key(sqid, sqe.cdw0.cid)];
      fw_plans.delete(cmd_key(sqid, sqe.cdw0.cid));
      fw_start_plan(plan, tag, sqid, sqe);
      return;
    end
    if (sqid != 0) begin
      fw_complete(tag, fw_policy_status(sqid, sqe), fw_policy_dw0(sqid, sqe));
      return;
    end
    if (fw_hold_opcode >= 0 && sqe.cdw0.opcode == fw_hold_opcode[7:0]) begin
      fw_held.push_back('{tag: tag, sqe: sqe});
      return;
    end
    case (sqe.cdw0.opcode)
      AdmCreateCq: begin
        cfg.id = sqe.cdw11[23:16];
        cfg.ien = sqe.cdw11[1];
        fw_queue_cmd(QopCreateCq, qid, sqe.dptr.prp1, cfg);
        fw_complete(tag, status_of(SctGeneric, ScSuccess), 0);
      end
      AdmCreateSq: begin
        cfg.id = sqe.cdw11[23:16];
        cfg.prio = sqe.cdw11[2:1];
        cfg.burst = fw_sq_burst[2:0];
        fw_queue_cmd(QopCreateSq, qid, sqe.dptr.prp1, cfg);
        fw_complete(tag, status_of(SctGeneric, ScSuccess), 0);
      end
      AdmDeleteSq, AdmDeleteCq: begin
        fw_deletes.push_back('{tag: tag, qid: qid, is_cq: sqe.cdw0.opcode == AdmDeleteCq});
        fw_queue_cmd(sqe.cdw0.opcode == AdmDeleteCq ? QopDeleteCq : QopDeleteSq, qid, 0, cfg);
        fw_delete_stamp[qid] = lite_b_cycle;
      end
      default: fw_complete(tag, fw_policy_status(sqid, sqe), fw_policy_dw0(sqid, sqe));
    endcase
  endtask

  // Returns 0 when the FIFO was empty
  task automatic fw_pop_rcmd(output bit found, output int unsigned tag, output int unsigned sqid,
                             output hnv_sqe_t sqe);
    hnv_fw_rcmd_header_reg_t header;
    bit [31:0] dword;
    fw_read(FwRcmdHeader, header);
    found = header.valid;
    tag = header.tag;
    sqid = header.sqid;
    sqe = '0;
    if (!found) return;
    for (int i = 0; i < 16; i++) begin
      fw_read(FwRcmdSqe + 12'(4 * i), dword);
      sqe[32*i+:32] = dword;
    end
    fw_write(FwRcmdPop, 0);
  endtask

  // SQE FETCH ERROR
  // The failed read and every later read of the SQ are dropped, so their
  // SQEs go back to waiting at the host. The injected error is taken away
  // so that the refetch succeeds.

  function automatic void sqe_fetch_rewind(input int unsigned q, input int unsigned slot);
    int unsigned s;
    longint unsigned lo, hi;
    if (!sqs[q].valid) return;
    s = slot;
    while (s != sqs[q].next_fetch) begin
      if (sqs[q].slot_cmd.exists(s) && sqs[q].slot_cmd[s].state == CmdFetched)
        sqs[q].slot_cmd[s].state = CmdSubmitted;
      s = (s + 1) % sqs[q].entries;
    end
    sqs[q].next_fetch = slot;
    lo = sqs[q].base;
    hi = sqs[q].base + sqs[q].entries * SqeBytes;
    for (int i = host_errs.size() - 1; i >= 0; i--)
      if (host_errs[i].lo < hi && lo < host_errs[i].hi) host_errs.delete(i);
  endfunction

  task automatic fw_resume_sq(input int unsigned q);
    hnv_fw_queue_cfg_reg_t cfg;
    cfg = '0;
    fw_resume_reads_open = sqe_reads_open_sq(q);
    sqe_resume_armed[q] = 1;
    fw_queue_cmd(QopResumeSq, q, 0, cfg);
    fw_resume_stamp[q] = lite_b_cycle;
  endtask

  function automatic void fw_note_event(input hnv_event_t event_word);
    fw_events.push_back('{event_word: event_word, stamp: cycle});
    if (event_word.code == EvtXferDone) fw_xfers_done++;
    tb_info($sformatf("firmware event %s arg %h", event_word.code.name(), event_word.arg));
  endfunction

  // The drain acknowledge waits for the EvtXferDone of every transfer sent.
  // Events taken meanwhile are only recorded, because the commands they
  // would act on are dropped by the drain.
  task automatic fw_drain_xfers();
    bit [31:0] data;
    longint unsigned start;
    start = cycle;
    while (fw_xfers_done < fw_xfers_sent && vif.rst_n) begin
      if (cycle - start > FwDrainXferLimit) begin
        tb_error($sformatf("drain: %0d of %0d firmware transfers without EvtXferDone after %0d %s",
                           fw_xfers_sent - fw_xfers_done, fw_xfers_sent, cycle - start,
                           "cycles"));
        return;
      end
      fw_read(FwEvtTake, data);
      if (data[31:24] != 0) fw_note_event(data);
      else @(posedge vif.clk);
    end
  endtask

  task automatic fw_handle_event(input hnv_event_t event_word);
    bit found;
    int unsigned tag, sqid;
    hnv_sqe_t sqe;
    fw_note_event(event_word);
    case (event_word.code)
      EvtSqDeleted, EvtCqDeleted: begin
        if (event_word.code == EvtSqDeleted) begin
          sq_gone[event_word.arg[7:0]] = 1;
          sq_gone_stamp[event_word.arg[7:0]] = cycle;
        end
        foreach (fw_deletes[i]) begin
          if (fw_deletes[i].qid == event_word.arg[7:0] &&
              fw_deletes[i].is_cq == (event_word.code == EvtCqDeleted)) begin
            fw_complete(fw_deletes[i].tag, status_of(SctGeneric, ScSuccess), 0);
            fw_deletes.delete(i);
            break;
          end
        end
      end
      EvtSqeFetchError: begin
        if (fw_auto_resume) begin
          sqe_fetch_rewind(event_word.arg[23:16], event_word.arg[11:0]);
          fw_resume_sq(event_word.arg[23:16]);
        end
      end
      EvtDisable: begin
        // the back end answers every command it took, then no tag is held here
        while (be_open_commands != 0 && vif.rst_n) @(posedge vif.clk);
        fw_drain_xfers();
        repeat (fw_drain_ack_delay) @(posedge vif.clk);
        // a held FIFO is left for the block to flush
        if (!fw_rcmd_hold) do fw_pop_rcmd(found, tag, sqid, sqe); while (found && vif.rst_n);
        fw_deletes.delete();
        fw_held.delete();
        fw_write(FwCtrl, (32'd1 << FwCtrlDrainAckBit) |
                         (32'(fw_ack_tags_clear) << FwCtrlTagsClearBit));
        fw_ack_cycle = lite_b_cycle;
      end
      default: ;
    endcase
  endtask

  task automatic fw_run(input int unsigned my_epoch);
    bit [31:0] status, data;
    bit found;
    int unsigned tag, sqid;
    hnv_sqe_t sqe;
    fw_deletes.delete();
    fw_held.delete();
    fw_xfers_sent = 0;
    fw_xfers_done = 0;

    // Nothing from before the reset is held here or in the back-end model
    wait (vif.rst_n);
    @(posedge vif.clk);
    if (epoch != my_epoch) return;
    if (!fw_tags_clear_hold) fw_write(FwCtrl, 32'd1 << FwCtrlTagsClearBit);

    forever begin
      @(posedge vif.clk);
      if (epoch != my_epoch) return;
      if (!vif.rst_n) continue;

      if (!vif.fw_irq) continue;
      fw_read(FwIrqStatus, status);
      if (status[FwIrqEventBit] && !fw_event_hold) begin
        fw_read(FwEvtData, data);
        if (data[31:24] != 0) begin
          fw_write(FwEvtPop, 0);
          fw_handle_event(data);
        end
      end
      if (status[FwIrqRcmdBit] && !fw_rcmd_hold) begin
        fw_pop_rcmd(found, tag, sqid, sqe);
        if (found) fw_handle_rcmd(tag, sqid, sqe);
      end
      if (!status[FwIrqEventBit] && fw_rcmd_hold ||
          fw_event_hold && !(status[FwIrqRcmdBit] && !fw_rcmd_hold))
        repeat (16) @(posedge vif.clk);
    end
  endtask
