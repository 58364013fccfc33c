  // ACCEPTANCE TESTS

  localparam int unsigned AcceptQueuesMax = 24;

  localparam int unsigned AcceptSampleCycles = 256;
  localparam int unsigned AcceptSlowAdmin = 20000;   // doorbell to CQE, for the notes
  localparam int unsigned AcceptSlowNotes = 40;
  localparam int unsigned AcceptProgressCycles = 500000;

  int unsigned accept_queues;
  int unsigned accept_admin;   // admin commands issued after bring-up
  bit          accept_running;

  // Latency figures of one job
  longint unsigned accept_worst_io;       // SQE read AR to CQE, I/O commands
  tb_cmd           accept_worst_io_cmd;
  longint unsigned accept_worst_admin;    // doorbell to CQE, admin commands
  tb_cmd           accept_worst_admin_cmd;
  int unsigned     accept_admin_done;
  int unsigned     accept_slow_notes;
  bit              accept_steps;          // one line per command, for tracing
  longint unsigned accept_round_wait;     // SQE data to first step, worst of the round
  tb_cmd           accept_round_wait_cmd;
  int unsigned     accept_in_block[$];    // commands fetched and without CQE, one per sample
  int unsigned     accept_listed[$];      // those of them whose list reads have started

  // Corner layouts that the random sizes reach only rarely
  function automatic tb_cmd accept_corner_cmd(int unsigned q);
    layout_t layout;
    int unsigned pick, nsid, nlb, slots;
    bit [7:0] opcode;

    layout = layout_default();
    opcode = chance(50) ? OpcRead : OpcWrite;
    pick = urange(0, 2);
    case (pick)
      // PRP list placed so that its last slot in the page chains
      0: begin
        nsid = Ns4k;
        slots = urange(1, 3);
        nlb = urange(slots + 1, slots + 4);
        layout.list_off = 4096 - 8 * slots;
        layout.chain_off = chance(50) ? 0 : 4096 - 8 * urange(2, 4);
      end
      // PRP1 at an offset, data over exactly two pages
      1: begin
        nsid = Ns512;
        nlb = urange(0, 7);
        layout.prp1_off = 4096 - 4 * urange(1, 128 * (nlb + 1) - 1);
      end
      // SGL Read with bit buckets
      default: begin
        nsid = Ns512;
        opcode = OpcRead;
        nlb = urange(1, 31);
        layout.sgl = 1;
        layout.sgl_buckets = 1;
        layout.sgl_blocks = urange(2, 8);
        layout.sgl_chain = chance(40);
      end
    endcase
    return accept_track(build_rw(q, opcode, nsid, accept_slba(nsid, nlb, opcode == OpcWrite), nlb,
                                 layout));
  endfunction

  function automatic longint unsigned accept_slba(int unsigned nsid, int unsigned nlb,
                                                  bit is_write);
    longint unsigned slba;
    int unsigned tries;
    tries = 0;
    do begin
      slba = urange(0, 1 << 16) * 8;
      tries++;
    end while (!lba_free(nsid, slba, slba + nlb + 1, is_write) && tries < 50);
    return slba;
  endfunction

  // Sizes are mostly a few KiB, so that the host port moves many commands
  // per simulated second. One command in a thousand is up to 1 MiB.
  function automatic int unsigned accept_nlb(int unsigned nsid);
    int unsigned pick;
    pick = urange(0, 999);
    if (nsid == Ns4k) begin
      if (pick < 800) return 0;
      if (pick < 960) return urange(1, 3);
      if (pick < 999) return urange(4, 15);
      return urange(16, 255);
    end
    if (pick < 750) return urange(0, 7);
    if (pick < 950) return urange(8, 15);
    if (pick < 999) return urange(16, 63);
    return urange(64, 2047);
  endfunction

  // The error kinds of the random tests, one per command
  function automatic tb_cmd accept_random_cmd(int unsigned q);
    layout_t layout;
    int unsigned nsid, nlb;
    longint unsigned slba;
    bit [7:0] opcode;
    hnv_sqe_t sqe;

    if (chance(8)) return build_flush(q, chance(50) ? Ns4k : Ns512);
    opcode = chance(54) ? OpcRead : OpcWrite;
    nsid = chance(50) ? Ns4k : Ns512;
    layout = layout_random();
    layout.sgl = chance(15);
    layout.sgl_chain = layout.sgl && chance(30);
    layout.sgl_buckets = layout.sgl && chance(30);
    nlb = accept_nlb(nsid);
    slba = accept_slba(nsid, nlb, opcode == OpcWrite);

    if (chance(8)) begin
      case (urange(0, 12))
        0: nsid = chance(50) ? 0 : NsInactive;
        1: begin
          nsid = NsSmall;
          slba = (nlb == 0) ? 1024 : 1024 - urange(0, nlb);
        end
        2: nlb = (nsid == Ns4k) ? 256 : 2048;
        3: layout.inject = InjPrp1Byte;
        4: begin
          layout.inject = InjPrp2Offset;
          layout.sgl = 0;
        end
        5: begin
          layout.inject = InjListPtr;
          layout.sgl = 0;
        end
        6: begin
          layout.inject = chance(50) ? InjListOffset : InjChainPtr;
          layout.sgl = 0;
        end
        7: layout.inject = InjHostData;
        8: layout.inject = InjHostDecerr;
        9: layout.inject = InjDescRead;
        10: layout.inject = InjBuffer;
        11: layout.inject = InjBackend;
        default: begin
          sqe = '0;
          sqe.cdw0.opcode = 8'h08;
          sqe.nsid = nsid;
          return build_raw(q, sqe);
        end
      endcase
    end
    if (layout.sgl && layout.inject == InjPrp1Byte) layout.inject = InjNone;
    return accept_track(build_rw(q, opcode, nsid, slba, nlb, layout));
  endfunction

  function automatic tb_cmd accept_track(tb_cmd cmd);
    if (cmd.exp_backend)
      lba_busy.push_back('{nsid: cmd.nsid, lo: cmd.slba, hi: cmd.slba + cmd.nlb + 1,
                           is_write: cmd.is_write, cmd: cmd});
    return cmd;
  endfunction

  // SGL faults in the SQE descriptor of a one-block command. The descriptor
  // prefetch rejects them, so no data moves and the back end never sees them.
  function automatic tb_cmd accept_sgl_fault(int unsigned q);
    layout_t layout;
    tb_cmd cmd;
    hnv_sgl_desc_t desc;
    longint unsigned page;
    bit [7:0] opcode;
    int unsigned pick;

    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 1;
    pick = urange(0, 3);
    opcode = (pick == 0 || chance(50)) ? OpcWrite : OpcRead;
    cmd = build_rw(q, opcode, Ns512, urange(0, 1 << 16) * 8, urange(0, 7), layout);
    if (cmd.segs.size() != 1 || !cmd.exp_data) return accept_track(cmd);

    desc = hnv_sgl_desc_t'(cmd.sqe.dptr);
    case (pick)
      0: begin
        desc.sgl_type = SglBitBucket;
        cmd.exp_status = status_of(SctGeneric, ScSglTypeInvalid);
      end
      1: begin
        desc.length = desc.length - 4;
        cmd.exp_status = status_of(SctGeneric, ScDataSglLength);
      end
      2: begin
        desc.length = desc.length + 2;
        cmd.exp_status = status_of(SctGeneric, ScSglGranularity);
      end
      default: begin
        // The segment holds the good data block, so its length of 24 is the only fault
        page = page_alloc();
        own_list_page(cmd, page);
        host_wr_desc(page + 256, desc);
        desc.sgl_type = SglLastSegment;
        desc.address = page + 256;
        desc.length = 24;
        cmd.exp_status = status_of(SctGeneric, ScInvalidSglSegment);
      end
    endcase
    cmd.sqe.dptr = hnv_dptr_t'(desc);
    cmd.exp_backend = 0;
    cmd.exp_data = 0;
    return cmd;
  endfunction

  function automatic tb_cmd accept_cmd(int unsigned q);
    int unsigned pick;
    pick = urange(0, 99);
    if (pick < 10) return accept_corner_cmd(q);
    if (pick < 12) return accept_sgl_fault(q);
    return accept_random_cmd(q);
  endfunction

  // The host stops taking CQEs now and then, so that CQs fill and stay full
  task automatic accept_cq_full_phases(input int unsigned my_epoch);
    while (accept_running && epoch == my_epoch) begin
      repeat (urange(20000, 100000)) @(posedge vif.clk);
      if (!accept_running || epoch != my_epoch) break;
      host_cq_hold = 1;
      repeat (urange(1000, 8000)) @(posedge vif.clk);
      host_cq_hold = 0;
    end
    host_cq_hold = 0;
  endtask

  // LATENCY FIGURES

  // First sign at the ports that a fetched command left the parser
  function automatic longint unsigned accept_first_step(tb_cmd cmd);
    longint unsigned first;
    first = cmd.cqe_cycle;
    if (cmd.desc_cycle != 0 && cmd.desc_cycle < first) first = cmd.desc_cycle;
    if (cmd.be_cycle != 0 && cmd.be_cycle < first) first = cmd.be_cycle;
    if (cmd.fw_pop_cycle != 0 && cmd.fw_pop_cycle < first) first = cmd.fw_pop_cycle;
    return first;
  endfunction

  function automatic string accept_timeline(tb_cmd cmd);
    string pointers;
    pointers = cmd.uses_sgl ? "SGL" : "PRP";
    return {$sformatf("%s %s, %0d list pages, doorbell %0d fetch %0d SQE data %0d", cmd.describe(),
                      pointers, cmd.list_pages.size(), cmd.db_cycle, cmd.fetch_cycle,
                      cmd.sqe_data_cycle),
            $sformatf(" descriptors %0d back end %0d firmware %0d CQE %0d", cmd.desc_cycle,
                      cmd.be_cycle, cmd.fw_pop_cycle, cmd.cqe_cycle)};
  endfunction

  // Lowest and highest sampled counts of commands in the block between two cycles
  function automatic string accept_in_block_range(longint unsigned from, longint unsigned to);
    int unsigned low, high, listed_low, listed_high, first, last;
    first = int'(from / AcceptSampleCycles);
    last = int'(to / AcceptSampleCycles);
    if (last >= accept_in_block.size()) last = accept_in_block.size() - 1;
    if (first > last) return "not sampled";
    low = accept_in_block[first];
    high = low;
    listed_low = accept_listed[first];
    listed_high = listed_low;
    for (int unsigned i = first; i <= last; i++) begin
      if (accept_in_block[i] < low) low = accept_in_block[i];
      if (accept_in_block[i] > high) high = accept_in_block[i];
      if (accept_listed[i] < listed_low) listed_low = accept_listed[i];
      if (accept_listed[i] > listed_high) listed_high = accept_listed[i];
    end
    return $sformatf("%0d to %0d commands in the block, %0d to %0d of them with list reads started",
                     low, high, listed_low, listed_high);
  endfunction

  function automatic void accept_note_done(tb_cmd cmd, int unsigned job);
    longint unsigned took, first;
    if (cmd.is_admin) begin
      took = cmd.cqe_cycle - cmd.db_cycle;
      accept_admin_done++;
      if (took > accept_worst_admin) begin
        accept_worst_admin = took;
        accept_worst_admin_cmd = cmd;
      end
      if (took > AcceptSlowAdmin && accept_slow_notes < AcceptSlowNotes) begin
        accept_slow_notes++;
        $display("ACCEPT job %0d slow admin: %s, %s", job, accept_timeline(cmd),
                 accept_in_block_range(cmd.sqe_data_cycle, cmd.cqe_cycle));
      end
      return;
    end
    took = cmd.cqe_cycle - cmd.fetch_cycle;
    if (took > accept_worst_io) begin
      accept_worst_io = took;
      accept_worst_io_cmd = cmd;
    end
    first = accept_first_step(cmd);
    if (accept_steps)
      $display("ACCEPT job %0d step %0d %0d %0d %0d %0d %0d: %s", job, cmd.sqe_data_cycle, first,
               cmd.desc_cycle, cmd.be_cycle, cmd.fw_pop_cycle, cmd.cqe_cycle, cmd.describe());
    if (first - cmd.sqe_data_cycle > accept_round_wait) begin
      accept_round_wait = first - cmd.sqe_data_cycle;
      accept_round_wait_cmd = cmd;
    end
  endfunction

  function automatic void accept_round_note(int unsigned job);
    tb_cmd cmd;
    cmd = accept_round_wait_cmd;
    if (cmd != null)
      $display("ACCEPT job %0d round worst SQE data to first step %0d cycles: %s, %s", job,
               accept_round_wait, accept_timeline(cmd),
               accept_in_block_range(cmd.sqe_data_cycle, accept_first_step(cmd)));
    accept_round_wait = 0;
    accept_round_wait_cmd = null;
  endfunction

  task automatic accept_watch(input int unsigned my_epoch, input int unsigned job);
    int unsigned count, listed;
    while (epoch == my_epoch) begin
      repeat (AcceptSampleCycles) @(posedge vif.clk);
      count = 0;
      listed = 0;
      foreach (cmd_live[k])
        if (cmd_live[k].state == CmdFetched) begin
          count++;
          if (cmd_live[k].desc_cycle != 0) listed++;
        end
      accept_in_block.push_back(count);
      accept_listed.push_back(listed);
      while (done_log.size() > 0) accept_note_done(done_log.pop_front(), job);
    end
  endtask

  // Host, buffer and back-end settings of one round, host latency up to 2 us
  function automatic void accept_knobs();
    knobs_stress();
    if (chance(50)) begin
      host_rd_lat_max = 960;
      host_b_lat_max = 960;
    end
    host_reorder = 1;
    host_db_batch = urange(1, 8);
    host_consume_delay = chance(20) ? urange(1, 400) : 0;
  endfunction

  task automatic accept_round(input int unsigned count, input int unsigned depth);
    int unsigned issued, q, tries;
    tb_cmd cmd;
    issued = 0;
    while (issued < count) begin
      q = urange(1, accept_queues);
      tries = 0;
      while ((sqs[q].outstanding >= depth || sq_free(q) == 0) && tries < accept_queues) begin
        q = (q % accept_queues) + 1;
        tries++;
      end
      if (tries == accept_queues) begin
        for (int unsigned i = 1; i <= accept_queues; i++) host_ring(i);
        @(posedge vif.clk);
        continue;
      end
      cmd = accept_cmd(q);
      host_place(cmd);
      issued++;
      if (unrung[q].size() >= host_db_batch || chance(30)) host_ring(q);
      if (chance(1)) repeat (urange(1, 200)) @(posedge vif.clk);
    end
    for (int unsigned i = 1; i <= accept_queues; i++) host_ring(i);
  endtask

  function automatic string accept_backend_knobs();
    return $sformatf("back-end transfers of 4 to %0d bytes, %0d open per tag, latency up to %0d",
                     be_xfer_max, be_xfer_open_max, be_lat_max);
  endfunction

  // A new pair between rounds. An admin command past the host driver's limit
  // ends the job at once, because the I/O commands of the other queues keep
  // the stall watch quiet and no SQE of the pair may be rung before the block
  // has created its queues.
  task automatic accept_admin_wait(tb_cmd cmd, input string what);
    host_submit(cmd);
    host_wait(cmd);
    if (cmd.state != CmdDone && vif.rst_n) abort_with_state(what);
    if (cmd.state == CmdDone && cmd.cqe.status.sc != ScSuccess)
      tb_error($sformatf("%s failed with %s", what, status_str(cmd.cqe.status)));
  endtask

  // A round with small back-end transfers can run for millions of cycles, so
  // the count is printed and flushed during the round as well.
  task automatic accept_progress(input int unsigned my_epoch, input int unsigned job,
                                 input int unsigned done_before);
    while (accept_running && epoch == my_epoch) begin
      repeat (AcceptProgressCycles) @(posedge vif.clk);
      if (!accept_running || epoch != my_epoch) break;
      $display("ACCEPT job %0d running: %0d commands completed, %0d open, cycle %0d", job,
               cmds_done - done_before - accept_admin, cmd_live.num(), cycle);
      $fflush();
    end
  endtask

  task automatic accept_create_pair(input int unsigned q, input int unsigned entries,
                                    input int unsigned vector, input int unsigned prio,
                                    input int unsigned cq_entries, input int unsigned cqid,
                                    input bit ien);
    longint unsigned base;
    if (cqid == 0) begin
      cqid = q;
      base = queue_alloc(cq_entries * CqeBytes);
      model_add_cq(q, base, cq_entries, vector, ien);
      accept_admin_wait(build_create_cq(q, base, cq_entries, vector, ien),
                        $sformatf("Create CQ %0d", q));
    end
    base = queue_alloc(entries * SqeBytes);
    model_add_sq(q, base, entries, cqid, prio);
    accept_admin_wait(build_create_sq(q, base, entries, cqid, prio),
                      $sformatf("Create SQ %0d", q));
  endtask

  // +COUNT commands in rounds, with new queue pairs created through firmware
  // between rounds while the earlier queues still have commands open
  task automatic test_acceptance();
    int unsigned count, job, issued, round, done_before, depth, size;
    bit wrr;
    if (!$value$plusargs("COUNT=%d", count)) count = 2000;
    if (!$value$plusargs("JOB=%d", job)) job = 0;

    accept_knobs();
    wrr = chance(50);
    fw_hpw = urange(0, 7);
    fw_mpw = urange(0, 3);
    fw_lpw = urange(0, 1);
    fw_sq_burst = urange(0, 3);
    bring_up(wrr);
    accept_worst_io = 0;
    accept_worst_admin = 0;
    accept_admin_done = 0;
    accept_slow_notes = 0;
    accept_steps = $test$plusargs("ACCEPT_STEPS");
    accept_round_wait = 0;
    accept_round_wait_cmd = null;
    accept_in_block.delete();
    accept_listed.delete();
    done_log.delete();
    done_log_on = 1;
    fork
      accept_watch(epoch, job);
    join_none
    accept_queues = urange(4, 12);
    for (int unsigned v = 1; v <= accept_queues; v++)
      if (chance(40)) fw_program_vector(v, urange(0, 7), 1, 0);
    random_queues(accept_queues, urange(16, 256), 1, wrr);
    done_before = cmds_done;
    accept_admin = 0;

    accept_running = 1;
    fork
      accept_cq_full_phases(epoch);
      accept_progress(epoch, job, done_before);
    join_none

    issued = 0;
    round = 0;
    while (issued < count) begin
      round++;
      accept_knobs();
      depth = urange(8, 64);
      size = urange(400, 1500);
      if (size > count - issued) size = count - issued;
      $display("ACCEPT job %0d round %0d: %0d commands at depth %0d, host latency up to %0d (%s)",
               job, round, size, depth, host_rd_lat_max > host_b_lat_max ? host_rd_lat_max :
               host_b_lat_max, accept_backend_knobs());
      $fflush();
      accept_round(size, depth);
      issued += size;
      $display("ACCEPT job %0d progress: %0d commands completed, cycle %0d", job,
               cmds_done - done_before - accept_admin, cycle);
      accept_round_note(job);
      $fflush();
      if (issued < count && accept_queues < AcceptQueuesMax && chance(60)) begin
        int unsigned entries, cqid;
        accept_queues++;
        entries = urange(16, 256);
        cqid = chance(30) ? urange(1, 2) : 0;
        accept_create_pair(accept_queues, entries, accept_queues % HnvDefaultCfg.num_vectors,
                           wrr ? urange(0, 3) : 0, urange(entries / 2 + 1, entries), cqid,
                           !chance(10));
        accept_admin += (cqid == 0) ? 2 : 1;
      end
    end
    accept_running = 0;
    host_cq_hold = 0;
    host_wait_idle();

    // Admin commands of the rounds count in cmds_done but not in the mix
    $display("ACCEPT job %0d: %0d of %0d commands completed in %0d rounds on %0d queues", job,
             cmds_done - done_before - accept_admin, count, round, accept_queues);

    done_log_on = 0;
    while (done_log.size() > 0) accept_note_done(done_log.pop_front(), job);
    $display("ACCEPT job %0d worst SQE read to CQE: %0d cycles, %s", job, accept_worst_io,
             accept_worst_io_cmd == null ? "none" : accept_timeline(accept_worst_io_cmd));
    $display("ACCEPT job %0d admin: %0d commands, worst doorbell to CQE %0d cycles, %s", job,
             accept_admin_done, accept_worst_admin,
             accept_worst_admin_cmd == null ? "none" : accept_timeline(accept_worst_admin_cmd));
  endtask

  // DISPATCH

  task automatic run_test_acceptance(input string name, output bit found);
    found = 1;
    case (name)
      "acceptance": test_acceptance();
      default: found = 0;
    endcase
  endtask
