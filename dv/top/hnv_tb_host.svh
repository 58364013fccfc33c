  // REGISTER PORT MASTER
  // Host and firmware share the one AXI4-Lite target, one access at a time.

  localparam int unsigned LiteTimeout = 20000;

  semaphore        lite_lock = new(1);
  tb_random        lite_stream = new("register port");
  bit              lite_manual;  // a test drives reg_req by hand
  longint unsigned lite_b_cycle;
  longint unsigned lite_r_cycle;

  task automatic lite_access(input bit is_write, input bit [31:0] addr, input bit [31:0] wdata,
                             output bit [31:0] rdata, output bit [1:0] resp,
                             output longint unsigned stamp, output bit answered);
    int unsigned my_epoch, waited;
    bit addr_done, data_done;
    my_epoch = epoch;
    lite_lock.get();
    rdata = '0;
    resp = AxiRespSlverr;
    stamp = 0;
    answered = 0;
    while (!vif.rst_n && epoch == my_epoch) @(posedge vif.clk);

    // A reset raises the epoch before rst_n falls, and a test that drives
    // reg_req by hand owns the port, so either cuts the access unsent.
    if (epoch != my_epoch || lite_manual) begin
      lite_lock.put();
      return;
    end
    addr_done = 0;
    data_done = !is_write;
    if (is_write) begin
      vif.reg_req.aw_addr <= addr;
      vif.reg_req.aw_valid <= 1'b1;
      vif.reg_req.w_data <= wdata;
      vif.reg_req.w_strb <= 4'hf;
      vif.reg_req.w_valid <= 1'b1;
    end else begin
      vif.reg_req.ar_addr <= addr;
      vif.reg_req.ar_valid <= 1'b1;
    end
    waited = 0;
    while (!(addr_done && data_done)) begin
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != my_epoch || ++waited > LiteTimeout) begin
        if (waited > LiteTimeout) tb_error($sformatf("register access to %h not accepted", addr));
        vif.reg_req.aw_valid <= 1'b0;
        vif.reg_req.w_valid <= 1'b0;
        vif.reg_req.ar_valid <= 1'b0;
        lite_lock.put();
        return;
      end
      if (is_write) begin
        if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) begin
          addr_done = 1;
          vif.reg_req.aw_valid <= 1'b0;
        end
        if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) begin
          data_done = 1;
          vif.reg_req.w_valid <= 1'b0;
        end
      end else if (vif.reg_req.ar_valid && vif.reg_rsp.ar_ready) begin
        addr_done = 1;
        vif.reg_req.ar_valid <= 1'b0;
      end
    end
    stamp = cycle;
    waited = 0;
    forever begin
      if (is_write) vif.reg_req.b_ready <= lite_stream.chance(lite_ready_pct);
      else vif.reg_req.r_ready <= lite_stream.chance(lite_ready_pct);
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != my_epoch || ++waited > LiteTimeout) begin
        if (waited > LiteTimeout) tb_error($sformatf("register access to %h not answered", addr));
        vif.reg_req.b_ready <= 1'b0;
        vif.reg_req.r_ready <= 1'b0;
        lite_lock.put();
        return;
      end
      if (is_write && vif.reg_rsp.b_valid && vif.reg_req.b_ready) begin
        lite_b_cycle = cycle;
        resp = vif.reg_rsp.b_resp;
        answered = 1;
        break;
      end
      if (!is_write && vif.reg_rsp.r_valid && vif.reg_req.r_ready) begin
        lite_r_cycle = cycle;
        resp = vif.reg_rsp.r_resp;
        rdata = vif.reg_rsp.r_data;
        answered = 1;
        break;
      end
    end
    vif.reg_req.b_ready <= 1'b0;
    vif.reg_req.r_ready <= 1'b0;
    tb_info($sformatf("register %s %h = %h, response %0d", is_write ? "write" : "read", addr,
                      is_write ? wdata : rdata, resp));
    lite_lock.put();
  endtask

  task automatic reg_write(input bit [31:0] addr, input bit [31:0] data,
                           input bit [1:0] exp_resp = AxiRespOkay);
    bit [31:0] unused;
    bit [1:0] resp;
    longint unsigned stamp;
    bit answered;
    lite_access(1, addr, data, unused, resp, stamp, answered);
    if (answered && resp != exp_resp)
      tb_error($sformatf("register write %h: response %0d, expected %0d", addr, resp, exp_resp));
  endtask

  task automatic reg_read(input bit [31:0] addr, output bit [31:0] data,
                          input bit [1:0] exp_resp = AxiRespOkay);
    bit [1:0] resp;
    longint unsigned stamp;
    bit answered;
    lite_access(0, addr, 0, data, resp, stamp, answered);
    if (answered && resp != exp_resp)
      tb_error($sformatf("register read %h: response %0d, expected %0d", addr, resp, exp_resp));
  endtask

  // A write cut off by a reset sends no transfer
  task automatic fw_write(input bit [11:0] offset, input bit [31:0] data);
    int unsigned my_epoch;
    my_epoch = epoch;
    reg_write(32'(RegFwBase) + offset, data);
    if (offset == FwXferCtrl && epoch == my_epoch) fw_xfers_sent++;
  endtask

  task automatic fw_read(input bit [11:0] offset, output bit [31:0] data);
    reg_read(32'(RegFwBase) + offset, data);
  endtask

  // DOORBELLS
  // A doorbell the block must take updates the model with its handshake
  // cycle. One that it must ignore leaves the model alone.

  task automatic ring_sq(input int unsigned q, input int unsigned value, input bit legal = 1,
                         output longint unsigned stamp);
    bit [31:0] unused;
    bit [1:0] resp;
    bit answered;
    lite_access(1, 32'(RegDoorbellBase) + 8 * q, value, unused, resp, stamp, answered);
    if (answered && resp != AxiRespOkay) tb_error($sformatf("SQ %0d doorbell response %0d", q, resp));
    if (legal && stamp != 0 && value < sqs[q].db_tail) cover_hit(CovSqTailWrap);
    if (legal && stamp != 0) begin
      sqs[q].db_seq_prev = sqs[q].db_seq;
      sqs[q].db_seq += ring_dist(sqs[q].db_tail, value, sqs[q].entries);
      sqs[q].db_tail_prev = sqs[q].db_tail;
      sqs[q].db_tail = value;
      sqs[q].db_stamp = stamp;
      sqs[q].rung = value;
    end
  endtask

  task automatic ring_cq(input int unsigned q, input int unsigned value, input bit legal = 1);
    bit [31:0] unused;
    bit [1:0] resp;
    longint unsigned stamp;
    bit answered;
    lite_access(1, 32'(RegDoorbellBase) + 8 * q + 4, value, unused, resp, stamp, answered);
    if (answered && resp != AxiRespOkay) tb_error($sformatf("CQ %0d doorbell response %0d", q, resp));
    if (legal && stamp != 0 && value < cqs[q].db_head) cover_hit(CovCqHeadWrap);
    if (legal && stamp != 0) begin
      cqs[q].db_head_prev = cqs[q].db_head;
      cqs[q].db_head = value;
      cqs[q].db_stamp = stamp;
    end
  endtask

  // QUEUE MODEL SET-UP

  int unsigned active_cqs[$];
  int unsigned next_cid[NumQueuesMax];
  tb_cmd       unrung[NumQueuesMax][$];  // placed, doorbell not yet written

  function automatic void model_add_cq(int unsigned q, longint unsigned base, int unsigned entries,
                                       int unsigned vector, bit ien);
    cqs[q].valid = 1;
    cqs[q].base = base;
    cqs[q].entries = entries;
    cqs[q].vector = vector;
    cqs[q].ien = ien;
    cqs[q].head = 0;
    cqs[q].phase = 1;
    cqs[q].db_head_prev = 0;
    cqs[q].db_head = 0;
    cqs[q].db_stamp = 0;
    cqs[q].dut_tail = 0;
    cqs[q].dut_phase = 1;
    cqs[q].arrived = 0;
    cqe_error_stamp[q] = 0;
    // a CQ starts with every phase bit clear
    for (int unsigned i = 0; i < entries * CqeBytes; i += 32) wr_bytes(SpHost, base + i, '0, 32);
    queue_register(1, q, base, entries * CqeBytes);
    active_cqs.push_back(q);
  endfunction

  function automatic void model_add_sq(int unsigned q, longint unsigned base, int unsigned entries,
                                       int unsigned cqid, int unsigned prio);
    sqs[q].valid = 1;
    sqs[q].base = base;
    sqs[q].entries = entries;
    sqs[q].cqid = cqid;
    sqs[q].prio = prio;
    sqs[q].tail = 0;
    sqs[q].db_tail_prev = 0;
    sqs[q].db_tail = 0;
    sqs[q].db_stamp = 0;
    sqs[q].rung = 0;
    sqs[q].sqhd = 0;
    sqs[q].next_fetch = 0;
    sqs[q].outstanding = 0;
    sqs[q].db_seq = 0;
    sqs[q].db_seq_prev = 0;
    sqs[q].placed_seq = 0;
    sqs[q].head_seq = 0;
    sqs[q].slot_cmd.delete();
    unrung[q].delete();
    next_cid[q] = urange(0, 16'hffff);
    sq_stop_clear(q);
    queue_register(0, q, base, entries * SqeBytes);
  endfunction

  function automatic void model_drop_cq(int unsigned q);
    queue_unregister(1, q);
    cqs[q].valid = 0;
    foreach (active_cqs[i]) if (active_cqs[i] == q) begin
      active_cqs.delete(i);
      break;
    end
  endfunction

  function automatic void model_drop_sq(int unsigned q);
    queue_unregister(0, q);
    sqs[q].valid = 0;
  endfunction

  // SUBMISSION

  function automatic int unsigned sq_free(int unsigned q);
    return sqs[q].entries - 1 - ring_dist(sqs[q].sqhd, sqs[q].tail, sqs[q].entries);
  endfunction

  // Write the SQE into the next SQ slot and hand the command to the model.
  // With past_head the host writes into a slot that only the block's own
  // head, not yet reported in a CQE, has released.
  task automatic host_place(tb_cmd cmd, input bit past_head = 0);
    int unsigned q, key;
    longint unsigned addr;
    q = cmd.sqid;
    while (!past_head && sq_free(q) == 0) begin
      if (unrung[q].size() > 0) host_ring(q);
      @(posedge vif.clk);
      if (!vif.rst_n) return;
    end
    do begin
      next_cid[q] = (next_cid[q] + 1) & 16'hffff;
      key = cmd_key(q, next_cid[q]);
    end while (cmd_live.exists(key));
    cmd.cid = next_cid[q];
    cmd.sqe.cdw0.cid = cmd.cid[15:0];
    if (cmd.routed) cmd.exp_dw0 = fw_policy_dw0(q, cmd.sqe);
    cmd.slot = sqs[q].tail;
    cmd.seq = sqs[q].placed_seq++;
    addr = sqs[q].base + cmd.slot * SqeBytes;
    wr_bytes(SpHost, addr, cmd.sqe[255:0], 32);
    wr_bytes(SpHost, addr + 32, cmd.sqe[511:256], 32);
    sqs[q].slot_cmd[cmd.slot] = cmd;
    unrung[q].push_back(cmd);
    sqs[q].tail = (sqs[q].tail + 1) % sqs[q].entries;
    sqs[q].outstanding++;
    cmd_live[key] = cmd;
    if (cmd.exp_backend) begin
      cmd.be_hash = be_key(cmd.opcode, cmd.nsid, cmd.slba, cmd.nlb);
      if (!be_expect.exists(cmd.be_hash)) be_expect[cmd.be_hash] = new();
      be_expect[cmd.be_hash].q.push_back(cmd);
    end
    tb_info($sformatf("placed %s in slot %0d", cmd.describe(), cmd.slot));
    cmd.state = CmdSubmitted;
    cmd.submit_cycle = cycle;
    cmds_submitted++;
  endtask

  // Ring the SQ doorbell with the host tail
  task automatic host_ring(input int unsigned q);
    longint unsigned stamp;
    int unsigned tail;
    tail = sqs[q].tail;
    if (tail == sqs[q].rung) return;
    ring_sq(q, tail, 1, stamp);
    foreach (unrung[q][i]) unrung[q][i].db_cycle = stamp;
    unrung[q].delete();
  endtask

  task automatic host_submit(tb_cmd cmd, input bit ring = 1);
    host_place(cmd);
    if (ring) host_ring(cmd.sqid);
  endtask

  task automatic host_wait(tb_cmd cmd, input int unsigned limit = 200000);
    longint unsigned start;
    start = cycle;
    while (cmd.state != CmdDone) begin
      @(posedge vif.clk);
      if (!vif.rst_n) return;
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: no completion within %0d cycles (state %s)", cmd.describe(), limit,
                           cmd.state.name()));
        return;
      end
    end
  endtask

  // The B of a CQE that the host has taken is owed at the host port, so it
  // must come within the drain bound
  task automatic host_cqe_b(input tb_cmd cmd, output longint unsigned stamp);
    longint unsigned start;
    start = cycle;
    while (!cmd.cqe_b_seen() && vif.rst_n && cycle - start < HostDrainBound) @(posedge vif.clk);
    stamp = cmd.cqe_b_cycle();
  endtask

  task automatic host_wait_idle(input int unsigned limit = 400000);
    longint unsigned start, last_done;
    int unsigned done_seen;
    start = cycle;
    last_done = cycle;
    done_seen = cmds_done;
    while (cmd_live.num() > 0) begin
      @(posedge vif.clk);
      if (!vif.rst_n) return;
      if (cmds_done != done_seen) begin
        done_seen = cmds_done;
        last_done = cycle;
      end
      if (cycle - last_done > limit) begin
        tb_error($sformatf("%0d commands without completion for %0d cycles", cmd_live.num(),
                           limit));
        foreach (cmd_live[k]) begin
          $display("  open: %s state %s", cmd_live[k].describe(), cmd_live[k].state.name());
        end
        return;
      end
    end
  endtask

  // CQE CONSUMER
  // Polls the CQs that the host memory saw written, takes entries while
  // their phase matches and writes the head doorbell after each batch.

  task automatic host_consume(input int unsigned q, output int unsigned taken);
    hnv_cqe_t cqe;
    tb_cmd cmd;
    int unsigned key;
    bit [255:0] line;
    taken = 0;
    forever begin
      line = rd32(SpHost, cqs[q].base + cqs[q].head * CqeBytes);
      cqe = line[127:0];
      if (cqe.phase != cqs[q].phase) break;
      key = cmd_key(cqe.sqid, cqe.cid);
      if (!cmd_live.exists(key)) begin
        tb_error($sformatf("host found a CQE in CQ %0d slot %0d for no command", q, cqs[q].head));
        break;
      end
      cmd = cmd_live[key];
      if (cmd.state != CmdCqeWritten) begin
        tb_error($sformatf("%s: host found its CQE in state %s", cmd.describe(), cmd.state.name()));
        break;
      end
      if (cycle < cmd.cqe_cycle + host_consume_delay) break;
      sqs[cmd.sqid].sqhd = cqe.sqhd;
      sqs[cmd.sqid].outstanding--;
      cmd.state = CmdDone;
      cmd_live.delete(key);
      cmd_release(cmd);
      if (done_log_on) done_log.push_back(cmd);
      cmds_done++;
      if (cqs[q].arrived > 0) cqs[q].arrived--;
      cqs[q].head = (cqs[q].head + 1) % cqs[q].entries;
      if (cqs[q].head == 0) cqs[q].phase = !cqs[q].phase;
      taken++;
    end
  endtask

  task automatic cq_consumer(input int unsigned my_epoch);
    int unsigned taken;
    int unsigned list[$];
    forever begin
      @(posedge vif.clk);
      if (epoch != my_epoch) return;
      if (!vif.rst_n || host_cq_hold) continue;
      list = active_cqs;
      foreach (list[i]) begin
        if (!cqs[list[i]].valid || cqs[list[i]].arrived == 0 || host_cq_hold_one[list[i]])
          continue;
        host_consume(list[i], taken);
        if (taken > 0) ring_cq(list[i], cqs[list[i]].head);
        if (epoch != my_epoch) return;
      end
    end
  endtask

  // CONTROLLER BRING-UP

  task automatic host_enable(input int unsigned asq_entries = 32, input int unsigned acq_entries = 32,
                             input bit wrr = 0);
    longint unsigned asq, acq;
    bit [31:0] csts;
    hnv_cc_t cc;
    int unsigned polls;
    acq = queue_alloc(acq_entries * CqeBytes);
    asq = queue_alloc(asq_entries * SqeBytes);
    model_add_cq(0, acq, acq_entries, 0, 1);
    model_add_sq(0, asq, asq_entries, 0, 0);
    reg_write(32'(RegAqa), {4'b0, 12'(acq_entries - 1), 4'b0, 12'(asq_entries - 1)});
    reg_write(32'(RegAsq), asq[31:0]);
    reg_write(32'(RegAsq) + 4, asq[63:32]);
    reg_write(32'(RegAcq), acq[31:0]);
    reg_write(32'(RegAcq) + 4, acq[63:32]);
    cc = '0;
    cc.en = 1'b1;
    cc.iosqes = 4'd6;
    cc.iocqes = 4'd4;
    cc.ams = wrr ? AmsWrrUrgent : AmsRoundRobin;
    reg_write(32'(RegCc), cc);
    polls = 0;
    do begin
      repeat (8) @(posedge vif.clk);
      reg_read(32'(RegCsts), csts);
      polls++;
    end while (!csts[0] && polls < 2000 && vif.rst_n);
    if (!csts[0]) begin
      bit [31:0] cc_now, fw_status;
      reg_read(32'(RegCc), cc_now);
      fw_read(FwStatus, fw_status);
      tb_error($sformatf("CSTS.RDY did not rise after CC.EN (CC %h, CSTS %h, FwStatus %h)",
                         cc_now, csts, fw_status));
    end
  endtask

  // CC.EN = 0, then poll CSTS back to back until RDY falls
  task automatic host_disable(output longint unsigned rdy_low);
    hnv_cc_t cc;
    bit [31:0] csts;
    int unsigned polls;
    cc = '0;
    cc.iosqes = 4'd6;
    cc.iocqes = 4'd4;
    disable_last_rise = 0;
    reg_write(32'(RegCc), cc);
    disable_stamp = lite_b_cycle;
    disable_pending = 1;
    polls = 0;
    do begin
      reg_read(32'(RegCsts), csts);
      polls++;
    end while (csts[0] && polls < 100000 && vif.rst_n);
    rdy_low = lite_r_cycle;
    if (csts[0]) begin
      tb_error("CSTS.RDY did not fall after CC.EN = 0");
      rdy_low = 0;
    end
  endtask

  task automatic host_admin(tb_cmd cmd, input string what);
    host_submit(cmd);
    host_wait(cmd);
    if (cmd.state == CmdDone && cmd.cqe.status.sc != ScSuccess)
      tb_error($sformatf("%s failed with %s", what, status_str(cmd.cqe.status)));
  endtask

  task automatic host_create_pair(input int unsigned q, input int unsigned entries = 64,
                                  input int unsigned vector = 1, input int unsigned prio = 0,
                                  input int unsigned cq_entries = 0, input int unsigned cqid = 0,
                                  input bit ien = 1);
    longint unsigned base;
    if (cq_entries == 0) cq_entries = entries;
    if (cqid == 0) begin
      cqid = q;
      base = queue_alloc(cq_entries * CqeBytes);
      model_add_cq(q, base, cq_entries, vector, ien);
      host_admin(build_create_cq(q, base, cq_entries, vector, ien), $sformatf("Create CQ %0d", q));
    end
    base = queue_alloc(entries * SqeBytes);
    model_add_sq(q, base, entries, cqid, prio);
    host_admin(build_create_sq(q, base, entries, cqid, prio), $sformatf("Create SQ %0d", q));
  endtask
