  // RECOVERY TESTS

  // Controller disable bounds, with the requests that may still start late
  // because they were already waiting inside the block
  localparam int unsigned DisableStopBound = 2;   // N_stop
  localparam int unsigned DisableDrainBound = 82; // T_drain
  localparam int unsigned LateHostReads = 4;
  localparam int unsigned LateHostWrites = 3;

  longint unsigned disable_rdy_low_ar;  // AR handshake of the CSTS poll that read RDY = 0

  localparam int unsigned NormalContexts = HnvDefaultCfg.num_ctx - HnvDefaultCfg.admin_ctx;
  localparam int unsigned StagingNormal =
      HnvDefaultCfg.sqe_stage_entries - HnvDefaultCfg.admin_stage;

  // HELPERS

  // Writes cut off by a disable, a reset or a halt leave the media as the
  // back end has it
  function automatic void media_follow_open_writes();
    foreach (cmd_live[k])
      if (cmd_live[k].is_write)
        mem_copy(SpExpMedia, media_addr(cmd_live[k].nsid,
                                        cmd_live[k].slba * lba_bytes(cmd_live[k].nsid)),
                 SpMedia, media_addr(cmd_live[k].nsid,
                                     cmd_live[k].slba * lba_bytes(cmd_live[k].nsid)),
                 cmd_live[k].data_len);
  endfunction

  function automatic void forget_all();
    media_follow_open_writes();
    queues_forget();
    extents_reset();
    active_cqs.delete();
    lba_busy.delete();
    foreach (host_cq_hold_one[q]) host_cq_hold_one[q] = 0;
  endfunction

  // Drop the commands of one SQ that never reached the block
  function automatic int unsigned forget_unfetched(input int unsigned q);
    int unsigned keys[$], dropped;
    foreach (cmd_live[k]) if (cmd_live[k].sqid == q) keys.push_back(k);
    dropped = 0;
    foreach (keys[i]) begin
      tb_cmd cmd;
      cmd = cmd_live[keys[i]];
      if (cmd.state != CmdSubmitted) continue;
      if (cmd.exp_backend && be_expect.exists(cmd.be_hash)) begin
        foreach (be_expect[cmd.be_hash].q[j])
          if (be_expect[cmd.be_hash].q[j] == cmd) begin
            be_expect[cmd.be_hash].q.delete(j);
            break;
          end
        if (be_expect[cmd.be_hash].q.size() == 0) be_expect.delete(cmd.be_hash);
      end
      cmd_live.delete(keys[i]);
      cmd_release(cmd);
      dropped++;
    end
    return dropped;
  endfunction

  task automatic wait_event(input hnv_evt_code_e code, input int unsigned count_before,
                            input int unsigned limit, output bit seen);
    int unsigned waited;
    waited = 0;
    while (fw_event_count(code) <= count_before && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    seen = fw_event_count(code) > count_before;
  endtask

  function automatic int last_event(input hnv_evt_code_e code);
    for (int i = fw_events.size() - 1; i >= 0; i--)
      if (fw_events[i].event_word.code == code) return i;
    return -1;
  endfunction

  function automatic int unsigned fw_status_state(input bit [31:0] value);
    return value[2:0];
  endfunction

  // Small reads on their own LBAs, so that no two share back-end fields
  task automatic place_reads(input int unsigned q, input int unsigned count,
                             input longint unsigned first_lba, input bit with_list,
                             input int unsigned batch = 8);
    for (int unsigned i = 0; i < count; i++) begin
      if (with_list)
        host_place(build_rw(q, OpcRead, Ns4k, first_lba + 4 * i, 3, layout_default()));
      else host_place(build_rw(q, OpcRead, Ns512, first_lba + i, 0, layout_default()));
      if (unrung[q].size() >= batch) host_ring(q);
    end
    host_ring(q);
  endtask

  // Peak of the commands the back end holds while it sits on them
  task automatic watch_backend_peak(input int unsigned limit, output int unsigned peak);
    int unsigned quiet;
    peak = 0;
    quiet = 0;
    for (int unsigned c = 0; c < limit && quiet < 3000; c++) begin
      @(posedge vif.clk);
      if (be_open_commands > peak) begin
        peak = be_open_commands;
        quiet = 0;
      end else quiet++;
    end
  endtask

  // CAPACITY AFTER RECOVERY
  // With the back end holding every command, all I/O contexts, then every
  // staging slot, then all pool chunks, then every slot of a CQ must be
  // usable.

  task automatic check_capacity(input int unsigned first_q);
    int unsigned peak, hold_q;
    longint unsigned lba;
    be_lat_min = 40000;
    be_lat_max = 40000;

    // contexts: 16 SQs of 64 commands
    for (int unsigned q = first_q; q < first_q + 16; q++) host_create_pair(q, 128, q);
    lba = 64'h10_0000;
    for (int unsigned q = first_q; q < first_q + 16; q++) begin
      place_reads(q, 64, lba, 0);
      lba += 64;
    end
    watch_backend_peak(60000, peak);
    $display("  contexts in use at the back end: %0d, expected %0d", peak, NormalContexts);
    if (peak < NormalContexts)
      tb_error($sformatf("only %0d of %0d I/O contexts reached the back end", peak,
                         NormalContexts));
    host_wait_idle();

    // staging: routed commands fill the held FIFO, then the staging slots
    // behind the stalled parser
    fw_rcmd_hold = 1;
    begin
      tb_cmd routed[$];
      hnv_sqe_t sqe;
      int unsigned fetched, last_fetched, quiet;
      for (int unsigned i = 0; i < 200; i++) begin
        sqe = '0;
        sqe.cdw0.opcode = 8'h08;
        sqe.nsid = Ns4k;
        routed.push_back(build_raw(first_q + i % 2, sqe));
        host_place(routed[$]);
        if (i % 16 == 15) for (int unsigned q = first_q; q < first_q + 2; q++) host_ring(q);
      end
      for (int unsigned q = first_q; q < first_q + 2; q++) host_ring(q);
      last_fetched = 0;
      quiet = 0;
      while (quiet < 3000) begin
        @(posedge vif.clk);
        fetched = 0;
        foreach (routed[i]) if (routed[i].state != CmdSubmitted) fetched++;
        if (fetched != last_fetched) quiet = 0;
        else quiet++;
        last_fetched = fetched;
      end
      $display("  routed SQEs fetched behind a held FIFO: %0d, FIFO %0d and staging %0d",
               fetched, HnvDefaultCfg.routed_fifo_entries, StagingNormal);
      if (fetched < HnvDefaultCfg.routed_fifo_entries + StagingNormal)
        tb_error($sformatf("only %0d SQEs fetched behind a held routed FIFO, expected %0d", fetched,
                           HnvDefaultCfg.routed_fifo_entries + StagingNormal));
    end
    fw_rcmd_hold = 0;
    host_wait_idle();

    // pool chunks: commands with a one-chunk PRP list
    for (int unsigned q = first_q; q < first_q + 4; q++) begin
      place_reads(q, 12, lba, 1);
      lba += 64;
    end
    watch_backend_peak(60000, peak);
    $display("  list commands at the back end: %0d, pool of %0d chunks", peak,
             HnvDefaultCfg.pool_chunks);
    if (peak < HnvDefaultCfg.pool_chunks)
      tb_error($sformatf("only %0d list commands reached the back end, pool holds %0d", peak,
                         HnvDefaultCfg.pool_chunks));
    host_wait_idle();

    // CQ slots: a CQ of 64 entries fills to 63 while the host holds it
    be_lat_min = 1;
    be_lat_max = 50;
    hold_q = first_q + 16;
    host_create_pair(hold_q, 128, hold_q, 0, 64);
    host_cq_hold_one[hold_q] = 1;
    place_reads(hold_q, 100, lba, 0);
    repeat (20000) @(posedge vif.clk);
    if (cqs[hold_q].arrived != 63)
      tb_error($sformatf("held CQ %0d holds %0d CQEs, expected 63", hold_q,
                         cqs[hold_q].arrived));
    host_cq_hold_one[hold_q] = 0;
    host_wait_idle();
  endtask

  // DISABLE MEASUREMENT
  // Cycle 0 is the B of the CC.EN = 0 write. CSTS is then polled back to
  // back, and the AR handshake of each poll is kept.

  task automatic check_stop_bound();
    int unsigned late_reads, late_writes;
    longint unsigned last_start;
    late_reads = 0;
    late_writes = 0;
    last_start = disable_stamp;
    foreach (disable_starts[i]) begin
      if (disable_starts[i].stamp > last_start) last_start = disable_starts[i].stamp;
      if (disable_starts[i].stamp <= disable_stamp + DisableStopBound) continue;
      if (disable_starts[i].port == "host AR" && disable_starts[i].after_take) late_reads++;
      else if (disable_starts[i].port == "host AW") late_writes++;
      else
        tb_error($sformatf("%s started in cycle %0d after the disable, N_stop is %0d",
                           disable_starts[i].port, disable_starts[i].stamp - disable_stamp,
                           DisableStopBound));
    end
    $display("METRIC disable_stop_cycles %0d (N_stop %0d, %0d host reads and %0d writes later)",
             last_start - disable_stamp, DisableStopBound, late_reads, late_writes);
    if (late_reads > LateHostReads)
      tb_error($sformatf("%0d host reads started after N_stop, at most %0d may", late_reads,
                         LateHostReads));
    if (late_writes > LateHostWrites)
      tb_error($sformatf("%0d host writes started after N_stop, at most %0d may", late_writes,
                         LateHostWrites));
  endtask

  function automatic longint unsigned last_owed_response();
    longint unsigned last;
    last = last_host_rsp;
    if (last_buf_rsp > last) last = last_buf_rsp;
    if (last_be_crsp > last) last = last_be_crsp;
    if (fw_ack_cycle > last) last = fw_ack_cycle;
    foreach (msix_last[v]) if (msix_last[v] > last) last = msix_last[v];
    return last;
  endfunction

  task automatic disable_and_measure();
    hnv_cc_t cc;
    bit [31:0] data;
    bit [1:0] resp;
    bit answered;
    longint unsigned stamp, last_ready_ar, last_rsp;
    int unsigned polls;
    cc = '0;
    cc.iosqes = 4'd6;
    cc.iocqes = 4'd4;
    if (request_starts == 0) tb_error("the request monitor saw no request before the disable");
    disable_last_rise = 0;
    disable_starts.delete();
    reg_write(32'(RegCc), cc);
    disable_stamp = lite_b_cycle;
    disable_pending = 1;
    polls = 0;
    last_ready_ar = 0;
    do begin
      lite_access(0, 32'(RegCsts), 0, data, resp, stamp, answered);
      if (data[0]) last_ready_ar = stamp;
      polls++;
    end while (data[0] && polls < 100000);
    disable_rdy_low_ar = stamp;
    if (data[0]) begin
      // nothing after a hung drain means anything, so the test stops here
      tb_error("CSTS.RDY did not fall after CC.EN = 0");
      $display("  abort_all %0d, back end holds %0d commands", be_abort_all, be_open_commands);
      dump_models();
      $display("TEST FAILED (disable drain, %0d errors)", errors);
      $finish;
    end

    check_stop_bound();
    last_rsp = last_owed_response();
    if (last_desc_rsp == last_rsp) $display("  the last response owed was a descriptor read");
    $display("METRIC disable_drain_cycles %0d (T_drain %0d, to the AR of the last poll with RDY = 1)",
             last_ready_ar > last_rsp ? last_ready_ar - last_rsp : 0, DisableDrainBound);
    if (last_ready_ar >= last_rsp + DisableDrainBound)
      tb_error($sformatf("CSTS read with its AR %0d cycles after the last response showed RDY = 1",
                         last_ready_ar - last_rsp));

    if (fw_event_count(EvtDisable) != 1) tb_error("no EvtDisable");
    repeat (100) @(posedge vif.clk);
    if (fw_event_count(EvtDrainDone) != 1) tb_error("no EvtDrainDone");
    if (be_open_commands != 0) tb_error("back end still holds commands after the drain");
    fw_read(FwRcmdCount, data);
    if (data != 0) tb_error($sformatf("routed-command FIFO holds %0d after the drain", data));
    fw_read(FwStatus, data);
    if (fw_status_state(data) != 0)
      tb_error($sformatf("recovery state %0d after the drain", fw_status_state(data)));
  endtask

  // CONTROLLER DISABLE
  // Disable with 64 host reads open, host writes mid-burst, transfers open,
  // CQE writes in flight, routed commands queued and a full CQ, then enable
  // and use every resource again

  task automatic apply_port_backpressure(input string port);
    case (port)
      "": ;
      "host": begin
        host_resp_gap_pct = 70;
        host_ready_pct = 30;
      end
      "buffer": begin
        buf_rd_lat_min = 100;
        buf_rd_lat_max = 400;
        buf_b_lat_min = 100;
        buf_b_lat_max = 400;
        buf_ready_pct = 20;
        buf_resp_gap_pct = 50;
      end
      "backend": begin
        be_cmd_ready_pct = 10;
        be_xrsp_ready_pct = 10;
        be_crsp_lat_min = 200;
        be_crsp_lat_max = 2000;
      end
      "msix": msix_ready_pct = 3;
      "desc": ;
      default: tb_error($sformatf("unknown port %s", port));
    endcase
  endtask

  task automatic test_disable_port(input string port);
    int unsigned waited, routed;
    bit [31:0] data;
    bit ready;
    knobs_fast();
    host_rd_lat_min = 900;
    host_rd_lat_max = 960;
    host_b_lat_min = 200;
    host_b_lat_max = 600;
    host_cqe_b_lat_min = 300;
    host_cqe_b_lat_max = 900;
    host_ready_pct = 60;
    be_lat_min = 100;
    be_lat_max = 800;
    be_xfer_min = 4096;
    be_xfer_max = 16384;
    bring_up();
    for (int unsigned q = 1; q <= 3; q++) host_create_pair(q, 64, q);
    host_create_pair(4, 64, 4, 0, 16);

    // A slow buffer keeps the host reads of Writes from ever reaching 64, so
    // it slows down only once the other conditions are met.
    if (port != "buffer") apply_port_backpressure(port);

    // routed commands stay in the FIFO
    fw_rcmd_hold = 1;
    for (int i = 0; i < 3; i++) host_submit(build_flush(1, NsidBroadcast));

    // CQ 4 fills and keeps completions pending
    host_cq_hold_one[4] = 1;
    place_reads(4, 30, 64'h8000, 0);

    // long transfers on SQs 1 to 3, small reads between them
    for (int i = 0; i < 24; i++) begin
      host_place(build_rw(1 + i % 3, (i % 3 != 0) ? OpcWrite : OpcRead, Ns4k, 64 * i, 15,
                          layout_random()));
      host_place(build_rw(1 + i % 3, OpcRead, Ns512, 64'h4000 + 8 * i, 0, layout_default()));
      if (i % 4 == 3) for (int q = 1; q <= 3; q++) host_ring(q);
    end

    waited = 0;
    ready = 0;
    while (!ready && waited < 60000) begin
      @(posedge vif.clk);
      waited++;
      ready = host_reads_open >= 64 && host_w_owed > 0 && be_open_xfers > 0 &&
          host_cqe_b_owed > 0 && cqs[4].arrived == 15;
    end
    if (port == "buffer") begin
      apply_port_backpressure(port);
      repeat (200) @(posedge vif.clk);
    end

    // list reads that answer last, the longest path to the idle state
    if (port == "desc") begin
      host_desc_rd_lat_extra = 1500;
      for (int unsigned q = 1; q <= 3; q++) place_reads(q, 6, 64'h2_0000 * q, 1);
      for (int unsigned c = 0; c < 2000 && desc_reads_open < 6; c++) @(posedge vif.clk);
      $display("  %0d descriptor reads open at the disable", desc_reads_open);
      if (desc_reads_open == 0) tb_error("no descriptor read open at the disable");
    end

    fw_read(FwRcmdCount, data);
    routed = data;
    $display("  at the disable: %0d host reads, %0d writes owing W, %0d transfers, %0d CQE B owed",
             host_reads_open, host_w_owed, be_open_xfers, host_cqe_b_owed);
    $display("  at the disable: CQ 4 holds %0d CQEs, %0d routed commands queued", cqs[4].arrived,
             routed);
    if (!ready) tb_error("the disable conditions were not all met at once");
    if (routed != 3) tb_error($sformatf("%0d routed commands queued, expected 3", routed));

    disable_and_measure();
    forget_all();
    disable_pending = 0;
    fw_rcmd_hold = 0;
    host_desc_rd_lat_extra = 0;

    // enable again with every port at full rate
    knobs_fast();
    host_enable();
    check_capacity(1);
  endtask

  task automatic test_disable();
    string port;
    if (!$value$plusargs("PORT=%s", port)) port = "";
    test_disable_port(port);
  endtask

  // Read data writes wait 2,000 cycles or more for their B, so the transfers
  // that the disable aborts still have host writes open
  task automatic test_disable_late_b();
    int unsigned waited;
    knobs_fast();
    host_b_lat_min = 2000;
    host_b_lat_max = 3000;
    be_xfer_min = 4096;
    be_xfer_max = 16384;
    bring_up();
    for (int unsigned q = 1; q <= 2; q++) host_create_pair(q, 64, q);
    for (int i = 0; i < 24; i++)
      host_place(build_rw(1 + i % 2, OpcRead, Ns4k, 64 * i, 15, layout_random()));
    for (int unsigned q = 1; q <= 2; q++) host_ring(q);

    waited = 0;
    while (!(host_writes_open >= 16 && be_open_xfers >= 2) && waited < 60000) begin
      @(posedge vif.clk);
      waited++;
    end
    $display("  at the disable: %0d host data writes without B, %0d transfers open",
             host_writes_open, be_open_xfers);
    if (host_writes_open < 16 || be_open_xfers < 2)
      tb_error("the disable found no transfers with host writes waiting for B");

    disable_and_measure();
    forget_all();
    disable_pending = 0;

    // reads run again after the enable
    knobs_fast();
    host_enable();
    host_create_pair(1, 64, 1);
    place_reads(1, 16, 64'h9000, 1);
  endtask

  // Routed commands in the FIFO at the disable are flushed by the block
  task automatic test_disable_routed_fifo();
    bit [31:0] data;
    tb_cmd cmd;
    hnv_sqe_t sqe;
    knobs_fast();
    bring_up();
    host_create_pair(1, 64, 1);
    fw_rcmd_hold = 1;
    for (int i = 0; i < 12; i++) begin
      if (i % 2 == 0) cmd = build_flush(1, NsidBroadcast);
      else begin
        sqe = '0;
        sqe.cdw0.opcode = 8'h08;
        sqe.nsid = Ns4k;
        cmd = build_raw(1, sqe);
      end
      host_submit(cmd);
    end
    repeat (3000) @(posedge vif.clk);
    fw_read(FwRcmdCount, data);
    if (data != 12) tb_error($sformatf("%0d routed commands queued, expected 12", data));
    disable_and_measure();
    fw_read(FwIrqStatus, data);
    if (data[FwIrqRcmdBit]) tb_error("FwIrqStatus still shows routed commands after the drain");
    forget_all();
    disable_pending = 0;
    fw_rcmd_hold = 0;

    // any routed command from before would be served here and complete with no command
    host_enable();
    host_create_pair(1, 64, 1);
    for (int i = 0; i < 8; i++) host_submit(build_flush(1, NsidBroadcast));
    host_wait_idle();
    fw_read(FwRcmdCount, data);
    if (data != 0) tb_error($sformatf("%0d routed commands left after the run", data));
    rw_one(1, OpcRead, Ns4k, 7, 0, layout_default());
  endtask

  // A full CQ holding PRP list commands at the disable, then list commands
  // with coalescing on every vector
  task automatic test_disable_full_cq();
    knobs_fast();
    be_lat_min = 50;
    be_lat_max = 400;
    host_cqe_b_lat_max = 200;
    bring_up();
    for (int unsigned v = 1; v <= 4; v++) fw_program_vector(v, urange(0, 3), 1, 0);
    host_create_pair(1, 64, 1, 0, 16);
    for (int unsigned q = 2; q <= 4; q++) host_create_pair(q, 64, q);
    host_cq_hold_one[1] = 1;
    place_reads(1, 40, 64'h1000, 1);
    for (int unsigned q = 2; q <= 4; q++) place_reads(q, 20, 64'h2000 * q, 1);
    for (int unsigned waited = 0; waited < 60000 && cqs[1].arrived < 15; waited++)
      @(posedge vif.clk);
    if (cqs[1].arrived != 15)
      tb_error($sformatf("CQ 1 holds %0d CQEs at the disable, expected 15", cqs[1].arrived));
    disable_and_measure();
    forget_all();
    disable_pending = 0;

    host_enable();
    for (int unsigned q = 1; q <= 4; q++) host_create_pair(q, 64, q);
    for (int unsigned round = 0; round < 4; round++)
      for (int unsigned q = 1; q <= 4; q++) place_reads(q, 16, 64'h10_0000 * q + 64 * round, 1);
    host_wait_idle();
  endtask

  // CC.EN = 1 written while the drain runs acts after CSTS.RDY falls: the
  // admin queues it names are created from scratch after the reinit
  task automatic test_disable_enable_during_drain();
    hnv_cc_t cc;
    longint unsigned asq, acq, bump;
    bit [31:0] csts, status;
    int unsigned polls;
    bit seen;
    knobs_fast();
    be_lat_min = 500;
    be_lat_max = 2000;
    bring_up();
    for (int unsigned q = 1; q <= 2; q++) host_create_pair(q, 64, q);
    for (int unsigned q = 1; q <= 2; q++) place_reads(q, 40, 64'h1000 * q, 0);
    repeat (300) @(posedge vif.clk);
    fw_drain_ack_delay = 3000;

    cc = '0;
    cc.iosqes = 4'd6;
    cc.iocqes = 4'd4;
    disable_last_rise = 0;
    reg_write(32'(RegCc), cc);
    disable_stamp = lite_b_cycle;
    disable_pending = 1;
    repeat (200) @(posedge vif.clk);
    fw_read(FwStatus, status);
    if (fw_status_state(status) != 4)
      tb_error($sformatf("recovery state %0d during the drain, expected 4",
                         fw_status_state(status)));

    // new admin queues and CC.EN = 1 while the drain still waits for firmware
    media_follow_open_writes();
    acq = queue_alloc(32 * CqeBytes);
    asq = queue_alloc(32 * SqeBytes);
    bump = queue_bump;
    reg_write(32'(RegAqa), {4'b0, 12'd31, 4'b0, 12'd31});
    reg_write(32'(RegAsq), asq[31:0]);
    reg_write(32'(RegAsq) + 4, asq[63:32]);
    reg_write(32'(RegAcq), acq[31:0]);
    reg_write(32'(RegAcq) + 4, acq[63:32]);
    cc.en = 1'b1;
    reg_write(32'(RegCc), cc);
    if (fw_event_count(EvtDrainDone) != 0) tb_error("drain ended before CC.EN = 1 was written");
    repeat (100) @(posedge vif.clk);
    fw_read(FwStatus, status);
    if (fw_status_state(status) != 4)
      tb_error($sformatf("recovery state %0d after CC.EN = 1 during the drain, expected 4",
                         fw_status_state(status)));

    wait_event(EvtDrainDone, 0, 20000, seen);
    if (!seen) tb_error("no EvtDrainDone after a CC.EN = 1 written during the drain");
    forget_all();
    queue_bump = bump;
    disable_pending = 0;
    fw_drain_ack_delay = 0;
    model_add_cq(0, acq, 32, 0, 1);
    model_add_sq(0, asq, 32, 0, 0);
    polls = 0;
    do begin
      repeat (8) @(posedge vif.clk);
      reg_read(32'(RegCsts), csts);
      polls++;
    end while (!csts[0] && polls < 2000);
    if (!csts[0]) tb_error("CSTS.RDY did not rise after the drain");

    host_create_pair(1, 64, 1);
    place_reads(1, 20, 64'h9000, 0);
    host_wait_idle();
  endtask

  // RESET WITH TAGS HELD OUTSIDE
  // The back end offers a transfer for a tag from before the reset, and
  // firmware enables only after its tags-clear write

  task automatic test_reset_stale_tag();
    bit [31:0] data;
    hnv_cc_t cc;
    longint unsigned asq, acq;
    int unsigned polls, events_at_reset, breaches_at_reset;
    bit done;
    knobs_fast();
    be_lat_min = 2000;
    be_lat_max = 6000;
    host_rd_lat_max = 400;
    bring_up();
    for (int unsigned q = 1; q <= 4; q++) host_create_pair(q, 64, q);
    fw_rcmd_hold = 1;
    for (int unsigned q = 1; q <= 4; q++) begin
      place_reads(q, 30, 64'h1000 * q, 0);
      host_submit(build_flush(q, NsidBroadcast));
    end
    repeat (4000) @(posedge vif.clk);
    if (be_open_commands == 0) tb_error("back end holds no tag at the reset");
    fw_read(FwRcmdCount, data);
    if (data == 0) tb_error("firmware holds no routed command at the reset");

    // reset alone, and a register read presented in the first cycle after it
    fw_tags_clear_hold = 1;
    be_stray_tag = 3;
    events_at_reset = fw_events.size();
    breaches_at_reset = fw_event_count(EvtBackendBreach);
    media_follow_open_writes();
    lite_manual = 1;
    apply_reset(10);
    vif.reg_req.ar_addr <= 32'(RegCsts);
    vif.reg_req.ar_valid <= 1'b1;
    vif.reg_req.r_ready <= 1'b1;
    polls = 0;
    done = 0;
    while (!done && polls < 50) begin
      @(posedge vif.clk);
      polls++;
      if (vif.reg_req.ar_valid && vif.reg_rsp.ar_ready) vif.reg_req.ar_valid <= 1'b0;
      if (vif.reg_rsp.r_valid && vif.reg_req.r_ready) begin
        done = 1;
        if (vif.reg_rsp.r_data[0]) tb_error("CSTS.RDY set after the reset");
      end
    end
    if (!done) tb_error("CSTS read presented at the reset end was never answered");
    vif.reg_req <= '0;
    lite_manual = 0;
    @(posedge vif.clk);
    forget_all();
    fw_rcmd_hold = 0;
    start_processes();

    // CC.EN = 1 before tags clear does nothing
    fw_program_namespaces();
    fw_program_arbitration(fw_hpw, fw_mpw, fw_lpw);
    acq = queue_alloc(32 * CqeBytes);
    asq = queue_alloc(32 * SqeBytes);
    reg_write(32'(RegAqa), {4'b0, 12'd31, 4'b0, 12'd31});
    reg_write(32'(RegAsq), asq[31:0]);
    reg_write(32'(RegAsq) + 4, asq[63:32]);
    reg_write(32'(RegAcq), acq[31:0]);
    reg_write(32'(RegAcq) + 4, acq[63:32]);
    cc = '0;
    cc.en = 1'b1;
    cc.iosqes = 4'd6;
    cc.iocqes = 4'd4;
    reg_write(32'(RegCc), cc);
    repeat (3000) @(posedge vif.clk);
    reg_read(32'(RegCsts), data);
    if (data[0]) tb_error("CSTS.RDY rose before the tags-clear bit was set");
    fw_read(FwStatus, data);
    if (fw_status_state(data) != 0)
      tb_error($sformatf("recovery state %0d before tags clear", fw_status_state(data)));
    fw_read(FwCtrl, data);
    if (data[FwCtrlTagsClearBit]) tb_error("tags-clear bit reads 1 before it was written");

    // tags clear lets the earlier CC.EN = 1 act
    model_add_cq(0, acq, 32, 0, 1);
    model_add_sq(0, asq, 32, 0, 0);
    fw_write(FwCtrl, 32'd1 << FwCtrlTagsClearBit);
    fw_read(FwCtrl, data);
    if (!data[FwCtrlTagsClearBit]) tb_error("tags-clear bit reads 0 after it was written");
    polls = 0;
    do begin
      repeat (8) @(posedge vif.clk);
      reg_read(32'(RegCsts), data);
      polls++;
    end while (!data[0] && polls < 2000);
    if (!data[0]) tb_error("CSTS.RDY did not rise after tags clear");
    fw_tags_clear_hold = 0;

    // tag 3 has no ready descriptors after the reset, so the stale request
    // is refused with EvtDescNotReady and never counts as a breach
    if (be_stray_tag >= 0) tb_error("the stale transfer request was never answered");
    if (fw_find_event(EvtDescNotReady, 3, events_at_reset) < 0)
      tb_error("no EvtDescNotReady for the stale transfer request on tag 3");
    if (fw_event_count(EvtBackendBreach) != breaches_at_reset)
      tb_error($sformatf("%0d EvtBackendBreach after the reset",
                         fw_event_count(EvtBackendBreach) - breaches_at_reset));
    be_lat_min = 1;
    be_lat_max = 400;
    for (int unsigned q = 1; q <= 4; q++) host_create_pair(q, 64, q);
    for (int unsigned q = 1; q <= 4; q++) place_reads(q, 40, 64'h1000 * q, 0);
  endtask

  // QUEUE DELETION
  // Delete SQ 1 with SQEs fetched but not returned, commands at the back end
  // and CQEs held back by a full CQ, then re-create it on the same CQ

  task automatic test_delete_sq_in_flight();
    tb_cmd group[$];
    int unsigned aborted, normal, dropped, events_before;
    int stamp_index;
    longint unsigned event_stamp, delete_stamp, last_b, stamp;
    bit seen;
    knobs_fast();
    host_rd_lat_max = 200;
    host_cqe_b_lat_min = 1000;
    host_cqe_b_lat_max = 2000;
    be_lat_min = 200;
    be_lat_max = 4000;
    bring_up();
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);
    host_sqe_rd_lat_extra = 3000;
    host_sqe_slow_sq = 1;
    place_reads(2, 10, 64'h8000, 0);

    // one read that reaches the back end, then seven reads of eight SQEs, one
    // more than the normal classes may have open
    for (int unsigned batch = 0; batch < 8; batch++) begin
      for (int unsigned i = 0; i < 8; i++) begin
        tb_cmd cmd;
        cmd = build_rw(1, (i % 2 == 1) ? OpcWrite : OpcRead, Ns4k, 64'(8 * batch + i) * 4, 3,
                       layout_default());
        cmd.abort_ok = 1;
        host_place(cmd);
        group.push_back(cmd);
      end
      host_ring(1);
      repeat (batch == 0 ? 3300 : 20) @(posedge vif.clk);
    end

    events_before = fw_event_count(EvtSqDeleted);
    // firmware deletes the SQ through its window, with no admin command
    // that would queue behind the slow SQE reads
    $display("  at the deletion: %0d SQE reads of SQ 1 open, %0d CQE B owed, back end holds %0d",
             sqe_reads_open_sq(1), host_cqe_b_owed, be_open_commands);
    fw_queue_cmd(QopDeleteSq, 1, 0, '0);
    fw_delete_stamp[1] = lite_b_cycle;
    wait_event(EvtSqDeleted, events_before, 400000, seen);
    if (!seen) tb_error("no EvtSqDeleted for SQ 1");
    stamp_index = last_event(EvtSqDeleted);
    event_stamp = stamp_index >= 0 ? fw_events[stamp_index].stamp : cycle;
    if (stamp_index >= 0 && fw_events[stamp_index].event_word.arg != 1)
      tb_error($sformatf("EvtSqDeleted argument %h", fw_events[stamp_index].event_word.arg));
    delete_stamp = fw_delete_stamp[1];

    // every fetched SQE has its CQE acknowledged before the event
    aborted = 0;
    normal = 0;
    last_b = 0;
    foreach (group[i]) begin
      tb_cmd cmd;
      cmd = group[i];
      if (cmd.state == CmdSubmitted) continue;
      if (cmd.state == CmdFetched) begin
        tb_error($sformatf("%s: fetched but without CQE after the deletion", cmd.describe()));
        continue;
      end

      // a CQE written before the event can still wait for its B
      host_cqe_b(cmd, stamp);
      if (cmd.cqe_b_seen() && stamp > last_b) last_b = stamp;
      if (cmd.cqe.status.sc == ScAbortSqDeletion) aborted++;
      else begin
        normal++;
        if (cmd.sqe_data_cycle > delete_stamp)
          tb_error($sformatf("%s: SQE arrived after the deletion began and completed with %s",
                             cmd.describe(), status_str(cmd.cqe.status)));
      end
    end
    if (last_b >= event_stamp)
      tb_error($sformatf("last CQE B of SQ 1 at %0d, EvtSqDeleted seen at %0d", last_b,
                         event_stamp));
    dropped = forget_unfetched(1);
    $display("  SQ 1 deletion: %0d completed, %0d aborted, %0d never fetched", normal, aborted,
             dropped);
    if (aborted == 0) tb_error("no SQE was aborted by the deletion");
    if (normal == 0) tb_error("no command of SQ 1 was past the parser at the deletion");
    if (dropped == 0) tb_error("every SQE of SQ 1 was fetched before the deletion");
    model_drop_sq(1);

    // the same ID again, on the same CQ
    host_sqe_rd_lat_extra = 0;
    host_sqe_slow_sq = -1;
    be_lat_min = 1;
    be_lat_max = 400;
    host_create_pair(1, 64, 1, 0, 0, 1);
    place_reads(1, 40, 64'h2_0000, 0);
    place_reads(2, 10, 64'h3_0000, 0);
    host_wait_idle();

    // SQs first, then their CQ
    for (int unsigned q = 1; q <= 2; q++) begin
      events_before = fw_event_count(EvtSqDeleted);
      host_admin(build_delete(0, q), $sformatf("Delete SQ %0d", q));
      if (fw_event_count(EvtSqDeleted) == events_before) tb_error($sformatf("no EvtSqDeleted for %0d", q));
      model_drop_sq(q);
    end
    events_before = fw_event_count(EvtCqDeleted);
    host_admin(build_delete(1, 1), "Delete CQ 1");
    if (fw_event_count(EvtCqDeleted) == events_before) tb_error("no EvtCqDeleted for CQ 1");
    model_drop_cq(1);
    host_create_pair(1, 64, 1);
    rw_one(1, OpcRead, Ns4k, 5, 0, layout_default());
  endtask

  // CQE WRITE ERROR
  // An SLVERR on one CQE write halts its CQ. Its SQ and CQ are then deleted,
  // and a full load shows that no context stayed behind.

  task automatic test_cqe_write_error_delete();
    int unsigned events_before, halted_tail, left, msix_before;
    int index;
    bit seen;
    longint unsigned slot_addr;
    knobs_fast();
    be_lat_min = 50;
    be_lat_max = 2000;
    bring_up();
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);
    fw_program_vector(1, 0, 0, 1);
    cqe_error_stamp[1] = 0;
    slot_addr = cqs[1].base + 5 * CqeBytes;
    host_errs.push_back('{lo: slot_addr, hi: slot_addr + CqeBytes, resp: AxiRespSlverr,
                          on_read: 0, on_write: 1});
    events_before = fw_event_count(EvtCqeWriteError);
    place_reads(1, 40, 64'h1000, 0, 1);
    place_reads(2, 40, 64'h2000, 0);
    wait_event(EvtCqeWriteError, events_before, 60000, seen);
    if (!seen) tb_error("no EvtCqeWriteError");
    index = last_event(EvtCqeWriteError);
    if (index >= 0 && fw_events[index].event_word.arg != 1)
      tb_error($sformatf("EvtCqeWriteError argument %h", fw_events[index].event_word.arg));
    // The tail is taken at the failed B, so that a CQE AW taken between that
    // B and the event read counts as a write after the halt.
    if (cqe_error_stamp[1] == 0) tb_error("no failed CQE B seen on CQ 1");
    halted_tail = cqe_error_tail[1];
    msix_before = msix_count[1];
    repeat (8000) @(posedge vif.clk);
    if (cqs[1].dut_tail != halted_tail)
      tb_error($sformatf("CQ 1 tail moved from %0d to %0d after its failed B at cycle %0d",
                         halted_tail, cqs[1].dut_tail, cqe_error_stamp[1]));
    if (msix_count[1] != msix_before) tb_error("MSI-X on vector 1 after CQ 1 halted");
    $display("METRIC halted_cqe_aw_cycles %s", halt_summary());

    // the failed CQE and the ones held back never complete at the host
    left = 0;
    foreach (cmd_live[k])
      if (cmd_live[k].sqid == 1 && cmd_live[k].state != CmdSubmitted) left++;
    $display("  CQ 1 halted at slot %0d with %0d commands of SQ 1 open", halted_tail, left);
    host_wait_idle_except(1);

    events_before = fw_event_count(EvtSqDeleted);
    host_admin(build_delete(0, 1), "Delete SQ 1");
    if (fw_event_count(EvtSqDeleted) == events_before) tb_error("no EvtSqDeleted for SQ 1");
    host_errs.delete();
    drop_sq_commands(1);
    model_drop_sq(1);
    events_before = fw_event_count(EvtCqDeleted);
    host_admin(build_delete(1, 1), "Delete CQ 1");
    if (fw_event_count(EvtCqDeleted) == events_before) tb_error("no EvtCqDeleted for CQ 1");
    model_drop_cq(1);
    host_admin(build_delete(0, 2), "Delete SQ 2");
    model_drop_sq(2);
    host_admin(build_delete(1, 2), "Delete CQ 2");
    model_drop_cq(2);

    check_capacity(1);
  endtask

  // LAST CQE WRITE OF A HALTED CQ
  // Flushes on CQ 1 and CQ 2 keep the CQE writes close together, and no data
  // write owes W beats at the port. Each round one CQE write of CQ 1 fails,
  // with the B latency and the slot moved so that the failed B meets later
  // CQEs of CQ 1 at every stage before their AW. CQ 1 is then deleted and
  // created again.

  task automatic test_cqe_error_last_aw();
    int unsigned rounds, events_before, checked_before, late_before;
    longint unsigned slot_addr;
    bit seen;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
    knobs_fast();
    bring_up();
    host_create_pair(2, 64, 2);
    fw_program_vector(1, 0, 0, 1);
    checked_before = halt_windows[HaltChecked];
    late_before = halt_aw_late[HaltChecked];

    for (int unsigned round = 0; round < rounds; round++) begin
      host_cqe_b_lat_min = 1 + round % 8;
      host_cqe_b_lat_max = host_cqe_b_lat_min;
      host_create_pair(1, 64, 1);
      cqe_error_stamp[1] = 0;
      slot_addr = cqs[1].base + (3 + round % 5) * CqeBytes;
      host_errs.push_back('{lo: slot_addr, hi: slot_addr + CqeBytes,
                            resp: (round % 2 == 1) ? AxiRespDecerr : AxiRespSlverr, on_read: 0,
                            on_write: 1});
      events_before = fw_event_count(EvtCqeWriteError);
      for (int unsigned i = 0; i < 24; i++) host_place(build_flush(1, Ns4k));
      for (int unsigned i = 0; i < 8; i++) host_place(build_flush(2, Ns4k));
      host_ring(1);
      host_ring(2);
      wait_event(EvtCqeWriteError, events_before, 20000, seen);
      if (!seen) begin
        tb_error($sformatf("round %0d: no EvtCqeWriteError", round));
        break;
      end
      host_wait_idle_except(1);

      events_before = fw_event_count(EvtSqDeleted);
      host_admin(build_delete(0, 1), "Delete SQ 1");
      if (fw_event_count(EvtSqDeleted) == events_before) tb_error("no EvtSqDeleted for SQ 1");
      host_errs.delete();
      drop_sq_commands(1);
      model_drop_sq(1);
      host_admin(build_delete(1, 1), "Delete CQ 1");
      model_drop_cq(1);
    end
    host_cqe_b_lat_min = 1;
    host_cqe_b_lat_max = 1;

    $display("METRIC halted_cqe_aw_cycles %s", halt_summary());
    if (halt_windows[HaltChecked] == checked_before)
      tb_error("no halt met every condition of the rule");
    else if (halt_aw_late[HaltChecked] == late_before)
      tb_error("no CQE AW of a halted CQ started after the failed B in a checked halt");
  endtask

  // Wait until only commands of one SQ are open
  task automatic host_wait_idle_except(input int unsigned q);
    int unsigned others, waited;
    waited = 0;
    do begin
      repeat (100) @(posedge vif.clk);
      waited += 100;
      others = 0;
      foreach (cmd_live[k]) if (cmd_live[k].sqid != q) others++;
    end while (others != 0 && waited < 200000);
    if (others != 0) tb_error($sformatf("%0d commands of other SQs never completed", others));
  endtask

  // Forget every command of an SQ, whatever its state
  function automatic void drop_sq_commands(input int unsigned q);
    int unsigned keys[$];
    foreach (cmd_live[k]) if (cmd_live[k].sqid == q) keys.push_back(k);
    foreach (keys[i]) begin
      tb_cmd cmd;
      cmd = cmd_live[keys[i]];
      if (cmd.exp_backend && be_expect.exists(cmd.be_hash)) begin
        foreach (be_expect[cmd.be_hash].q[j])
          if (be_expect[cmd.be_hash].q[j] == cmd) begin
            be_expect[cmd.be_hash].q.delete(j);
            break;
          end
        if (be_expect[cmd.be_hash].q.size() == 0) be_expect.delete(cmd.be_hash);
      end
      if (cmd.exp_backend && be_reached(cmd)) begin
        be_credit[cmd.be_hash]--;
        if (be_credit[cmd.be_hash] == 0) be_credit.delete(cmd.be_hash);
      end
      cmd_live.delete(keys[i]);
      cmd_release(cmd);
    end
  endfunction

  // SQE FETCH ERROR
  // An error on the second of several outstanding reads of one SQ, with SQE
  // data returning slowly and firmware resuming at once. Every SQE must
  // execute exactly once.

  task automatic test_sqe_fetch_error();
    longint unsigned base;
    int unsigned events_before, resumed_before, expected_slot, error_slot;
    int index;
    bit seen;
    bit [1:0] kinds[2] = '{AxiRespSlverr, AxiRespDecerr};
    knobs_fast();
    host_sqe_rd_lat_extra = 600;
    fw_auto_resume = 1;
    bring_up();
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);
    foreach (kinds[round]) begin
      // slot 10 lies in the second read of eight SQEs
      error_slot = (sqs[1].tail + 10) % 64;
      base = sqs[1].base + error_slot * SqeBytes;
      host_errs.push_back('{lo: base, hi: base + SqeBytes, resp: kinds[round], on_read: 1,
                            on_write: 0});
      events_before = fw_event_count(EvtSqeFetchError);
      resumed_before = fw_event_count(EvtSqResumed);
      for (int unsigned i = 0; i < 40; i++)
        host_place(build_rw(1, (i % 3 == 0) ? OpcWrite : OpcRead, Ns4k,
                            64'(round) * 1024 + 8 * i, 1, layout_default()));
      host_ring(1);
      place_reads(2, 16, 64'h4000 + 64'(round) * 64, 0);
      wait_event(EvtSqeFetchError, events_before, 20000, seen);
      if (!seen) begin
        tb_error("no EvtSqeFetchError");
        continue;
      end
      index = last_event(EvtSqeFetchError);
      expected_slot = error_slot;
      // the event names the first slot of the failed read
      if (sqs[1].slot_cmd.exists(error_slot))
        for (int unsigned s = (error_slot + 63) % 64; sqs[1].slot_cmd.exists(s) &&
             sqs[1].slot_cmd[s].fetch_cycle == sqs[1].slot_cmd[error_slot].fetch_cycle;
             s = (s + 63) % 64)
          expected_slot = s;
      if (fw_events[index].event_word.arg != {8'd1, 4'd0, 12'(expected_slot)})
        tb_error($sformatf("EvtSqeFetchError argument %h, expected SQ 1 slot %0d",
                           fw_events[index].event_word.arg, expected_slot));
      wait_event(EvtSqResumed, resumed_before, 20000, seen);
      if (!seen) tb_error("no EvtSqResumed after the resume");
      $display("  round %0d: failed read at slot %0d, %0d SQE reads of SQ 1 open at the resume",
               round, expected_slot, fw_resume_reads_open);
      if (fw_resume_reads_open == 0)
        tb_error("the resume was written with no SQE read of SQ 1 open");
      host_wait_idle();
    end
    fw_auto_resume = 0;
  endtask


  // FULL CQ WITH LIST COMMANDS
  // CQ 1 of ten entries fills with 1 MiB PRP-list reads, whose lists take
  // more chunks than the pool holds, while list commands of other CQs run

  task automatic test_full_cq_lists();
    int unsigned waited, others;
    knobs_fast();
    be_lat_min = 1;
    be_lat_max = 200;
    bring_up();
    host_create_pair(1, 64, 1, 0, 10);
    for (int unsigned q = 2; q <= 4; q++) host_create_pair(q, 64, q);
    host_cq_hold_one[1] = 1;
    for (int unsigned i = 0; i < 12; i++)
      host_place(build_rw(1, OpcRead, Ns4k, 64'(i) * 256, 255, layout_default()));
    host_ring(1);
    for (int unsigned round = 0; round < 3; round++)
      for (int unsigned q = 2; q <= 4; q++) place_reads(q, 20, 64'h10_0000 * q + 128 * round, 1);

    waited = 0;
    do begin
      repeat (100) @(posedge vif.clk);
      waited += 100;
      others = 0;
      foreach (cmd_live[k]) if (cmd_live[k].sqid != 1) others++;
    end while ((others != 0 || cqs[1].arrived < 9) && waited < 1_500_000);
    $display("  CQ 1 holds %0d CQEs, %0d commands of other CQs open", cqs[1].arrived, others);
    if (others != 0)
      tb_error($sformatf("%0d list commands of other CQs stalled behind the full CQ", others));
    if (cqs[1].arrived != 9) tb_error($sformatf("CQ 1 holds %0d CQEs, expected 9", cqs[1].arrived));
    host_cq_hold_one[1] = 0;
  endtask

  // HOST AND BUFFER ERRORS
  // Each error kind once per direction and descriptor type, then SQE reads

  task automatic run_with_error(input int unsigned q, input bit [7:0] opcode,
                                input longint unsigned slba, input int unsigned nlb,
                                input layout_t layout, input bit decerr);
    tb_cmd cmd;
    cmd = build_rw(q, opcode, Ns4k, slba, nlb, layout);
    // the list or segment read answers DECERR instead of SLVERR
    if (decerr && layout.inject == InjDescRead && host_errs.size() > 0)
      host_errs[host_errs.size()-1].resp = AxiRespDecerr;
    run_one(cmd);
  endtask

  task automatic test_errors_directed();
    layout_t layout;
    int unsigned events_before, index;
    longint unsigned base;
    bit seen;
    knobs_fast();
    bring_up();
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);

    // data reads and writes at the host
    for (int unsigned kind = 0; kind < 2; kind++)
      for (int unsigned sgl = 0; sgl < 2; sgl++) begin
        layout = layout_default();
        layout.sgl = (sgl == 1);
        layout.inject = (kind == 1) ? InjHostDecerr : InjHostData;
        run_with_error(1, OpcRead, 100 + 8 * (2 * kind + sgl), 3, layout, 0);
        run_with_error(1, OpcWrite, 200 + 8 * (2 * kind + sgl), 3, layout, 0);
      end

    // PRP list and SGL segment reads
    for (int unsigned kind = 0; kind < 2; kind++)
      for (int unsigned sgl = 0; sgl < 2; sgl++) begin
        layout = layout_default();
        layout.sgl = (sgl == 1);
        layout.sgl_blocks = 3;
        layout.inject = InjDescRead;
        run_with_error(1, OpcRead, 300 + 8 * (2 * kind + sgl), 7, layout, kind == 1);
        run_with_error(1, OpcWrite, 400 + 8 * (2 * kind + sgl), 7, layout, kind == 1);
      end

    // data buffer on both directions, SLVERR then DECERR
    for (int unsigned kind = 0; kind < 2; kind++)
      for (int unsigned sgl = 0; sgl < 2; sgl++) begin
        buf_err_resp = (kind == 1) ? AxiRespDecerr : AxiRespSlverr;
        layout = layout_default();
        layout.sgl = (sgl == 1);
        layout.inject = InjBuffer;
        run_with_error(1, OpcRead, 500 + 8 * (2 * kind + sgl), 3, layout, 0);
        run_with_error(1, OpcWrite, 600 + 8 * (2 * kind + sgl), 3, layout, 0);
      end
    buf_err_resp = AxiRespSlverr;

    // SQE reads of SQ 2, SLVERR then DECERR
    fw_auto_resume = 1;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      base = sqs[2].base + sqs[2].tail * SqeBytes;
      host_errs.push_back('{lo: base, hi: base + SqeBytes,
                            resp: (kind == 1) ? AxiRespDecerr : AxiRespSlverr, on_read: 1, on_write: 0});
      events_before = fw_event_count(EvtSqeFetchError);
      index = sqs[2].tail;
      place_reads(2, 4, 64'h1000 + 8 * kind, 0);
      wait_event(EvtSqeFetchError, events_before, 20000, seen);
      if (!seen) tb_error("no EvtSqeFetchError");
      else if (fw_events[last_event(EvtSqeFetchError)].event_word.arg != {8'd2, 4'd0, 12'(index)})
        tb_error($sformatf("EvtSqeFetchError argument %h, expected SQ 2 slot %0d",
                           fw_events[last_event(EvtSqeFetchError)].event_word.arg, index));
      host_wait_idle();
    end
    fw_auto_resume = 0;

    // clean commands still pass
    rw_one(1, OpcWrite, Ns4k, 700, 3, layout_default());
    rw_one(1, OpcRead, Ns4k, 700, 3, layout_default());
  endtask

  // Random traffic in which about one command in four meets a host or
  // buffer error, and SQE reads fail now and then
  task automatic test_errors_random();
    int unsigned count, queues, issued, q;
    tb_cmd cmd;
    layout_t layout;
    inject_e kinds[5] = '{InjHostData, InjHostDecerr, InjDescRead, InjBuffer, InjBackend};
    longint unsigned slba, base;
    int unsigned nlb;
    if (!$value$plusargs("COUNT=%d", count)) count = 600;
    knobs_stress();
    fw_auto_resume = 1;
    bring_up();
    queues = 4;
    random_queues(queues, 64, 0, 0);
    issued = 0;
    while (issued < count) begin
      q = urange(1, queues);
      if (sqs[q].outstanding >= 24 || sq_free(q) == 0) begin
        host_ring(q);
        @(posedge vif.clk);
        continue;
      end
      if (chance(25)) begin
        layout = layout_random();
        layout.sgl = chance(30);
        layout.inject = kinds[urange(0, 4)];
        nlb = urange(0, 15);
        do slba = 64'(urange(0, 1 << 14)) * 16;
        while (!lba_free(Ns4k, slba, slba + nlb + 1, 1));
        cmd = build_rw(q, chance(50) ? OpcRead : OpcWrite, Ns4k, slba, nlb, layout);
        if (layout.inject == InjDescRead && chance(50) && host_errs.size() > 0)
          host_errs[host_errs.size()-1].resp = AxiRespDecerr;
        if (cmd.exp_backend)
          lba_busy.push_back('{nsid: Ns4k, lo: slba, hi: slba + nlb + 1, is_write: cmd.is_write,
                               cmd: cmd});
      end else cmd = random_cmd(q, 0, 0);
      if (chance(2)) begin
        base = sqs[q].base + sqs[q].tail * SqeBytes;
        host_errs.push_back('{lo: base, hi: base + SqeBytes,
                              resp: chance(50) ? AxiRespDecerr : AxiRespSlverr, on_read: 1,
                              on_write: 0});
      end
      host_place(cmd);
      issued++;
      if (unrung[q].size() >= 4 || chance(30)) host_ring(q);
    end
    for (int unsigned i = 1; i <= queues; i++) host_ring(i);
    host_wait_idle();
    $display("  %0d SQE fetch errors, %0d resumes", fw_event_count(EvtSqeFetchError),
             fw_event_count(EvtSqResumed));
    fw_auto_resume = 0;
  endtask

  // COMMAND RESPONSE AHEAD OF ITS TRANSFERS
  // The back end breaks its rule and sends each command response 1 to a few
  // hundred cycles after the block has taken the command's last transfer
  // request, before the responses of its transfers. The block keeps the
  // response, and the CQE waits for the data and the transfer responses.

  function automatic longint unsigned last_xfer_answer(tb_cmd cmd);
    longint unsigned last;
    last = 0;
    foreach (xfer_log[i]) if (xfer_log[i].cmd == cmd && xfer_log[i].answered > last)
      last = xfer_log[i].answered;
    return last;
  endfunction

  task automatic run_rw_mix(input int unsigned queues, input int unsigned count,
                            input bit with_writes, output tb_cmd cmds[$]);
    cmds.delete();
    for (int unsigned i = 0; i < count; i++) begin
      cmds.push_back(build_rw(1 + i % queues,
                              (with_writes && i % 2 == 1) ? OpcWrite : OpcRead, Ns512,
                              64'(i) * 64, urange(0, 63), layout_default()));
      host_place(cmds[i]);
    end
    for (int unsigned q = 1; q <= queues; q++) host_ring(q);
    foreach (cmds[i]) host_wait(cmds[i]);
  endtask

  function automatic void check_no_breach(input int unsigned breaches_before);
    if (fw_event_count(EvtBackendBreach) != breaches_before)
      tb_error($sformatf("%0d EvtBackendBreach for early command responses",
                         fw_event_count(EvtBackendBreach) - breaches_before));
  endfunction

  // Reads whose host B comes 1,500 cycles or more after the data
  task automatic test_cpl_early_cmd_response_waits_data_b();
    tb_cmd cmds[$];
    int unsigned early, breaches_before;
    knobs_fast();
    host_b_lat_min = 1500;
    host_b_lat_max = 3000;
    host_reorder = 1;
    be_xfer_min = 1024;
    be_xfer_max = 4096;
    be_crsp_early = 1;
    be_crsp_lat_min = 1;
    be_crsp_lat_max = 300;
    bring_up();
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);
    breaches_before = fw_event_count(EvtBackendBreach);
    run_rw_mix(2, 24, 0, cmds);

    early = 0;
    foreach (cmds[i]) begin
      if (cmds[i].state != CmdDone) continue;
      if (cmds[i].be_crsp_cycle != 0 && cmds[i].be_crsp_cycle < cmds[i].last_data_b) early++;
      if (cmds[i].cqe_aw_cycle <= cmds[i].last_data_b)
        tb_error($sformatf("%s: CQE AW at %0d, last data B at %0d", cmds[i].describe(),
                           cmds[i].cqe_aw_cycle, cmds[i].last_data_b));
    end
    $display("  %0d of %0d command responses before the last data B", early, cmds.size());
    if (early != cmds.size())
      tb_error($sformatf("only %0d of %0d command responses came before the last data B", early,
                         cmds.size()));
    check_no_breach(breaches_before);
  endtask

  // Reads and Writes, with the back end taking a transfer response in one
  // cycle of ten, so the last one is taken long after the command response
  task automatic test_cpl_cmd_response_before_last_transfer_response();
    tb_cmd cmds[$];
    int unsigned early, breaches_before;
    longint unsigned last;
    knobs_fast();
    host_b_lat_min = 200;
    host_b_lat_max = 800;
    buf_b_lat_min = 200;
    buf_b_lat_max = 800;
    be_xrsp_ready_pct = 10;
    be_xfer_min = 512;
    be_xfer_max = 4096;
    be_crsp_early = 1;
    be_crsp_lat_min = 1;
    be_crsp_lat_max = 100;
    xfer_log_on = 1;
    bring_up();
    for (int unsigned q = 1; q <= 3; q++) host_create_pair(q, 64, q);
    breaches_before = fw_event_count(EvtBackendBreach);
    run_rw_mix(3, 36, 1, cmds);

    early = 0;
    foreach (cmds[i]) begin
      if (cmds[i].state != CmdDone) continue;
      last = last_xfer_answer(cmds[i]);
      if (last == 0) begin
        tb_error($sformatf("%s: no transfer response taken", cmds[i].describe()));
        continue;
      end
      if (cmds[i].be_crsp_cycle != 0 && cmds[i].be_crsp_cycle < last) early++;
      if (cmds[i].cqe_aw_cycle <= last)
        tb_error($sformatf("%s: CQE AW at %0d, last transfer response at %0d",
                           cmds[i].describe(), cmds[i].cqe_aw_cycle, last));
    end
    $display("  %0d of %0d command responses before the last transfer response, %0d in all",
             early, cmds.size(), be_crsp_early_count);
    if (early != cmds.size())
      tb_error($sformatf("only %0d of %0d command responses came before the last transfer response",
                         early, cmds.size()));
    check_no_breach(breaches_before);
  endtask

  // TEST ENDS IN A DISABLE OR A RESET
  // Read data writes wait 2,000 cycles or more for their B, so the host port
  // still owes answers when the test ends

  task automatic writes_left_open();
    int unsigned waited;
    knobs_fast();
    host_b_lat_min = 2000;
    host_b_lat_max = 3000;
    bring_up();
    host_create_pair(1, 64, 1);
    for (int i = 0; i < 8; i++)
      host_place(build_rw(1, OpcRead, Ns4k, 64 * i, 15, layout_random()));
    host_ring(1);
    waited = 0;
    while (host_writes_open < 8 && waited < 60000) begin
      @(posedge vif.clk);
      waited++;
    end
    $display("  at the end: %0d host data writes without B", host_writes_open);
    if (host_writes_open < 8) tb_error("the test end found fewer than 8 host writes open");
  endtask

  // The drain still waits for those B when the test ends, with RDY = 1
  task automatic test_end_in_disable();
    hnv_cc_t cc;
    writes_left_open();
    cc = '0;
    cc.iosqes = 4'd6;
    cc.iocqes = 4'd4;
    reg_write(32'(RegCc), cc);
    disable_stamp = lite_b_cycle;
    disable_pending = 1;

    // the late requests that may still start are past before the commands go
    repeat (100) @(posedge vif.clk);
    forget_all();
  endtask

  task automatic test_end_in_reset();
    writes_left_open();
    epoch++;
    vif.rst_n <= 1'b0;
    if (!lite_manual) vif.reg_req <= '0;
    forget_all();
    repeat (16) @(posedge vif.clk);
  endtask

  // DELETION WITH A DESCRIPTOR READ HELD
  // Each round submits one list command, holds its first descriptor read at
  // the host and deletes SQ 1 through the firmware window while the read is
  // open. The read was issued before the Delete SQ write, so the command was
  // past the parser, must complete with its own status and must have its CQE
  // acknowledged before EvtSqDeleted. The commands behind it may go either way.
  // In odd rounds a second list command waits behind the held one. In even
  // rounds only direct commands follow, so the held command can be the last
  // one of the SQ while its read is open.

  localparam int unsigned DescHeldCycles = 6000;

  task automatic test_delete_sq_desc_held();
    layout_t layout;
    tb_cmd listed, cmd;
    tb_cmd group[$];
    int unsigned events_before, aborted, normal, held_done;
    int index;
    longint unsigned start, return_cycle, delete_taken, event_stamp, last_b, stamp;
    bit seen;
    knobs_fast();
    bring_up();
    host_create_pair(1, 64, 1);
    held_done = 0;

    for (int unsigned round = 0; round < 4; round++) begin
      if (round > 0) host_create_pair(1, 64, 1, 0, 0, 1);
      layout = layout_default();
      unique case (round)
        0: listed = build_rw(1, OpcRead, Ns4k, 64'h1_0000, 15, layout);
        1: begin
          layout.sgl = 1;
          layout.sgl_blocks = 4;
          listed = build_rw(1, OpcWrite, Ns4k, 64'h1_1000, 7, layout);
        end
        2: begin
          layout.list_off = 4096 - 8 * 4;
          listed = build_rw(1, OpcWrite, Ns4k, 64'h1_2000, 15, layout);
        end
        default: begin
          layout.sgl = 1;
          layout.sgl_blocks = 3;
          layout.sgl_buckets = 1;
          listed = build_rw(1, OpcRead, Ns4k, 64'h1_3000, 11, layout);
        end
      endcase
      listed.abort_ok = 1;
      return_cycle = cycle + DescHeldCycles;
      host_desc_rd_release = return_cycle;
      group.delete();
      group.push_back(listed);
      host_place(listed);

      // commands behind it
      for (int unsigned i = 0; i < 4; i++) begin
        bit second;
        second = i == 3 && round % 2 == 1;
        cmd = build_rw(1, (i % 2 == 1) ? OpcWrite : OpcRead, second ? Ns4k : Ns512,
                       64'h2_0000 + 64'(round) * 64 + 8 * i, second ? 7 : 0, layout_default());
        cmd.abort_ok = 1;
        host_place(cmd);
        group.push_back(cmd);
      end
      host_ring(1);

      start = cycle;
      while (listed.desc_cycle == 0 && cycle - start < DescHeldCycles / 2) @(posedge vif.clk);
      if (listed.desc_cycle == 0) begin
        tb_error($sformatf("round %0d: %s issued no descriptor read", round, listed.describe()));
        return;
      end
      repeat (40) @(posedge vif.clk);

      // Delete SQ while the read is held
      events_before = fw_event_count(EvtSqDeleted);
      fw_queue_cmd(QopDeleteSq, 1, 0, '0);
      fw_delete_stamp[1] = lite_b_cycle;
      delete_taken = sq_delete_taken[1];
      if (listed.desc_cycle >= delete_taken)
        tb_error($sformatf("round %0d: descriptor read at %0d, Delete SQ taken at %0d", round,
                           listed.desc_cycle, delete_taken));
      if (cycle + 100 > return_cycle)
        tb_error($sformatf("round %0d: Delete SQ written %0d cycles before the read returns",
                           round, return_cycle - cycle));
      wait_event(EvtSqDeleted, events_before,
                 return_cycle > cycle ? int'(return_cycle - cycle) : 0, seen);
      if (seen)
        tb_error($sformatf({"round %0d: EvtSqDeleted at %0d while the descriptor read of %s ",
                            "was held"}, round, cycle, listed.describe()));
      wait_event(EvtSqDeleted, events_before, 400000, seen);
      if (!seen) tb_error($sformatf("round %0d: no EvtSqDeleted for SQ 1", round));
      index = last_event(EvtSqDeleted);
      event_stamp = index >= 0 ? fw_events[index].stamp : cycle;
      wait_sq_gone(1);

      foreach (group[i]) begin
        if (group[i].state == CmdSubmitted) continue;
        host_wait(group[i], MeetLimit);
        if (group[i].state == CmdDone) host_cqe_b(group[i], stamp);
      end

      // outcome of every fetched command
      aborted = 0;
      normal = 0;
      last_b = 0;
      foreach (group[i]) begin
        if (group[i].state == CmdSubmitted) continue;
        if (group[i].state != CmdDone) begin
          tb_error($sformatf("%s: no CQE after the deletion (state %s)", group[i].describe(),
                             group[i].state.name()));
          continue;
        end
        if (group[i].cqe_b_seen() && group[i].cqe_b_cycle() > last_b)
          last_b = group[i].cqe_b_cycle();
        if (group[i].cqe.status.sct == SctGeneric && group[i].cqe.status.sc == ScAbortSqDeletion)
          aborted++;
        else normal++;
      end
      if (listed.state == CmdDone) begin
        if (listed.cqe.status.sct == SctGeneric && listed.cqe.status.sc == ScAbortSqDeletion)
          tb_error($sformatf("%s: aborted by the deletion, its descriptor read came at %0d",
                             listed.describe(), listed.desc_cycle));
        else if (listed.cqe.status.sct == listed.exp_status.sct &&
                 listed.cqe.status.sc == listed.exp_status.sc)
          held_done++;
      end
      if (last_b >= event_stamp)
        tb_error($sformatf("round %0d: last CQE B of SQ 1 at %0d, EvtSqDeleted seen at %0d", round,
                           last_b, event_stamp));
      $display("%s", $sformatf({"  round %0d: descriptor read at %0d, Delete SQ at %0d, read ",
                                "returned at %0d, last CQE B at %0d, EvtSqDeleted at %0d, ",
                                "%0d completed, %0d aborted"}, round, listed.desc_cycle,
                               delete_taken, return_cycle, last_b, event_stamp, normal, aborted));
      void'(forget_unfetched(1));
      model_drop_sq(1);
      host_desc_rd_release = 0;
    end
    $display("  %0d of 4 list commands held at the deletion completed with their own status",
             held_done);
    if (held_done != 4)
      tb_error("a list command held at the deletion did not complete as predicted");

    host_create_pair(1, 64, 1, 0, 0, 1);
    place_reads(1, 8, 64'h3_0000, 1);
    host_wait_idle();
  endtask

  // DISPATCH

  task automatic run_test_recovery(input string name, output bit found);
    found = 1;
    case (name)
      "disable": test_disable();
      "disable_late_b": test_disable_late_b();
      "disable_routed_fifo": test_disable_routed_fifo();
      "disable_full_cq": test_disable_full_cq();
      "disable_enable_during_drain": test_disable_enable_during_drain();
      "reset_stale_tag": test_reset_stale_tag();
      "delete_sq_in_flight": test_delete_sq_in_flight();
      "end_in_disable": test_end_in_disable();
      "end_in_reset": test_end_in_reset();
      "delete_sq_desc_held": test_delete_sq_desc_held();
      "cqe_write_error_delete": test_cqe_write_error_delete();
      "cqe_error_last_aw": test_cqe_error_last_aw();
      "sqe_fetch_error": test_sqe_fetch_error();
      "full_cq_lists": test_full_cq_lists();
      "errors_directed": test_errors_directed();
      "errors_random": test_errors_random();
      "cpl_early_cmd_response_waits_data_b": test_cpl_early_cmd_response_waits_data_b();
      "cpl_cmd_response_before_last_transfer_response":
      test_cpl_cmd_response_before_last_transfer_response();
      default: found = 0;
    endcase
  endtask
