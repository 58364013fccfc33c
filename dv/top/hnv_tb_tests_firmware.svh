  // FIRMWARE, ARBITRATION AND INTERRUPT TESTS

  localparam bit [7:0] AdmGetLogPage = 8'h02;
  localparam bit [7:0] AdmSetFeatures = 8'h09;
  localparam bit [7:0] AdmGetFeatures = 8'h0a;
  localparam bit [7:0] VendorRead = 8'h82;   // vendor specific, data to the host
  localparam bit [7:0] VendorWrite = 8'h81;  // vendor specific, data from the host
  localparam bit [7:0] ScFusedFailed = 8'h09;

  // FIRMWARE PLAN HELPERS

  function automatic longint unsigned fw_buf_alloc(longint unsigned length, bit unaligned);
    longint unsigned addr;
    if (fw_buf_next + length + 64 > 64'hf000_0000) fw_buf_next = 64'h9000_0000;
    addr = fw_buf_next + (unaligned ? 4 * urange(1, 7) : 0);
    fw_buf_next = (addr + length + 63) & ~64'd31;
    return addr;
  endfunction

  function automatic tb_fw_xfer fw_xfer_make(longint unsigned offset, longint unsigned length,
                                            int unsigned exp_status, bit unaligned = 0);
    tb_fw_xfer xfer;
    xfer = new();
    xfer.offset = offset;
    xfer.length = length;
    xfer.buf_addr = fw_buf_alloc(length, unaligned);
    xfer.exp_status = exp_status;
    xfer.buf_error = 0;
    return xfer;
  endfunction

  // Fetch, then move the whole data in transfers of chunk bytes
  function automatic tb_fw_plan fw_plan_data(tb_cmd cmd, int unsigned chunk, bit unaligned);
    tb_fw_plan plan;
    longint unsigned length;
    plan = new();
    plan.cmd = cmd;
    plan.fetch_len = cmd.data_len;
    plan.to_device = cmd.is_write;
    plan.status = status_of(SctGeneric, ScSuccess);
    plan.dw0 = mix32({32'hf1f0, 32'(cmd.id)});
    for (longint unsigned offset = 0; offset < cmd.data_len; offset += chunk) begin
      length = (cmd.data_len - offset < chunk) ? cmd.data_len - offset : chunk;
      plan.xfers.push_back(fw_xfer_make(offset, length, XferOk, unaligned));
    end
    return plan;
  endfunction

  // Completion only, with the given status and DW0
  function automatic tb_fw_plan fw_plan_status(tb_cmd cmd, hnv_status_t status, bit [31:0] dw0);
    tb_fw_plan plan;
    plan = new();
    plan.cmd = cmd;
    plan.status = status;
    plan.dw0 = dw0;
    return plan;
  endfunction

  // Places the command, hands its plan to the firmware model, then rings
  task automatic fw_submit(input tb_cmd cmd, input tb_fw_plan plan, input hnv_status_t expected,
                           input bit ring = 1);
    host_place(cmd);
    fw_plans[cmd_key(cmd.sqid, cmd.cid)] = plan;
    cmd.exp_dw0 = plan.dw0;
    cmd.exp_status = expected;
    if (ring) host_ring(cmd.sqid);
  endtask

  task automatic fw_check_done(input tb_cmd cmd, input tb_fw_plan plan);
    host_wait(cmd);
    for (int i = 0; i < 2000 && !plan.done; i++) @(posedge vif.clk);
    if (!plan.done) tb_error($sformatf("%s: firmware plan did not finish", cmd.describe()));
    if (cmd.state == CmdDone && cmd.cqe.status.dnr != plan.status.dnr &&
        cmd.exp_status == plan.status)
      tb_error($sformatf("%s: CQE DNR %0d, firmware wrote %0d", cmd.describe(),
                         cmd.cqe.status.dnr, plan.status.dnr));
  endtask

  task automatic fw_run_data(input tb_cmd cmd, input int unsigned chunk, input bit unaligned);
    tb_fw_plan plan;
    plan = fw_plan_data(cmd, chunk, unaligned);
    fw_submit(cmd, plan, status_of(SctGeneric, ScSuccess));
    fw_check_done(cmd, plan);
  endtask

  // ROUTED COMMANDS WITH DATA

  task automatic test_fw_routed_list();
    layout_t layout;
    int unsigned done_before;
    bring_up();
    host_create_pair(1, 64, 1);
    done_before = fw_event_count(EvtFetchDone);

    // Get Log Page of 16 KiB with a PRP list
    fw_run_data(build_routed_data(0, AdmGetLogPage, 16384, 1, layout_default()), 4096, 0);

    // the same with PRP1 at an offset and a list that chains at its page end
    layout = layout_default();
    layout.prp1_off = 'h204;
    layout.list_off = 4096 - 16;
    fw_run_data(build_routed_data(0, AdmGetLogPage, 16384, 1, layout), 3000, 1);

    // vendor Read and Write on an I/O queue, SGL segments and PRP lists
    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 4;
    layout.sgl_chain = 1;
    fw_run_data(build_routed_data(1, VendorRead, 16384, 1, layout), 4096, 0);
    layout.sgl_buckets = 1;
    layout.sgl_chain = 0;
    fw_run_data(build_routed_data(1, VendorRead, 16384, 1, layout), 6000, 1);
    fw_run_data(build_routed_data(1, VendorWrite, 16384, 0, layout_default()), 4096, 0);
    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 3;
    layout.sgl_chain = 1;
    fw_run_data(build_routed_data(1, VendorWrite, 16384, 0, layout), 8192, 1);

    // a larger list beside hardware reads on the same queue
    layout = layout_default();
    layout.prp1_off = 'h80;
    begin
      tb_cmd cmd, reads[$];
      tb_fw_plan plan;
      cmd = build_routed_data(1, VendorRead, 262144, 1, layout);
      plan = fw_plan_data(cmd, 16384, 0);
      fw_submit(cmd, plan, status_of(SctGeneric, ScSuccess), 0);
      for (int i = 0; i < 8; i++) begin
        reads.push_back(build_rw(1, OpcRead, Ns4k, 500 + 8 * i, 3, layout_random()));
        host_place(reads[i]);
      end
      host_ring(1);
      fw_check_done(cmd, plan);
      foreach (reads[i]) host_wait(reads[i]);
    end

    if (fw_event_count(EvtFetchDone) != done_before + 7)
      tb_error($sformatf("%0d EvtFetchDone events, expected 7",
                         fw_event_count(EvtFetchDone) - done_before));
  endtask

  // FIRMWARE TRANSFER AND FETCH ERRORS

  task automatic test_fw_xfer_errors();
    tb_cmd cmd;
    tb_fw_plan plan;
    layout_t layout;
    int unsigned not_ready;
    bring_up();
    host_create_pair(1, 64, 1);
    not_ready = fw_event_count(EvtDescNotReady);

    // refused transfers leave the command as it was
    cmd = build_routed_data(1, VendorRead, 8192, 1, layout_default());
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScSuccess), 32'h5a5a_0001);
    plan.fetch_len = 8192;
    plan.early.push_back(fw_xfer_make(0, 4096, XferAborted));
    plan.xfers.push_back(fw_xfer_make(0, 0, XferAborted));       // zero length
    plan.xfers.push_back(fw_xfer_make(0, 6, XferAborted));       // length not dwords
    plan.xfers.push_back(fw_xfer_make(4096, 4096, XferAborted)); // gap
    plan.xfers.push_back(fw_xfer_make(0, 4096, XferOk));
    plan.xfers.push_back(fw_xfer_make(0, 4096, XferAborted));    // overlap
    plan.xfers.push_back(fw_xfer_make(4098, 4092, XferAborted)); // offset not dwords
    plan.xfers.push_back(fw_xfer_make(4096, 4096, XferOk));
    fw_submit(cmd, plan, status_of(SctGeneric, ScSuccess));
    fw_check_done(cmd, plan);

    // a buffer address that is not a dword multiple
    cmd = build_routed_data(1, VendorWrite, 4096, 0, layout_default());
    plan = fw_plan_data(cmd, 4096, 0);
    plan.xfers.push_front(fw_xfer_make(0, 4096, XferAborted));
    plan.xfers[0].buf_addr += 2;
    fw_submit(cmd, plan, status_of(SctGeneric, ScSuccess));
    fw_check_done(cmd, plan);

    // descriptor fetch errors, each followed by a refused transfer
    layout = layout_default();
    layout.inject = InjDescRead;
    cmd = build_routed_data(1, VendorRead, 16384, 1, layout);
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScDataTransferError), 32'h5a5a_0002);
    plan.fetch_len = 16384;
    plan.fetch_sc = ScDataTransferError;
    plan.xfers.push_back(fw_xfer_make(0, 4096, XferAborted));
    fw_submit(cmd, plan, plan.status);
    fw_check_done(cmd, plan);

    layout = layout_default();
    layout.inject = InjListOffset;
    layout.bad_entry = 1;
    cmd = build_routed_data(1, VendorWrite, 16384, 0, layout);
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScPrpOffsetInvalid), 32'h5a5a_0003);
    plan.fetch_len = 16384;
    plan.to_device = 1;
    plan.fetch_sc = ScPrpOffsetInvalid;
    plan.xfers.push_back(fw_xfer_make(0, 4096, XferAborted));
    fw_submit(cmd, plan, plan.status);
    fw_check_done(cmd, plan);

    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 1;
    cmd = build_routed_data(1, VendorRead, 4096, 1, layout);
    cmd.sqe.dptr[127:124] = 4'h9;  // no such descriptor type
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScSglTypeInvalid), 32'h5a5a_0004);
    plan.fetch_len = 4096;
    plan.fetch_sc = ScSglTypeInvalid;
    fw_submit(cmd, plan, plan.status);
    fw_check_done(cmd, plan);

    // 258 pages need 257 list entries, one more than a fetch may take
    cmd = build_routed_data(1, VendorRead, 258 * 4096, 1, layout_default());
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScInvalidField), 32'h5a5a_0005);
    plan.fetch_len = 258 * 4096;
    plan.fetch_sc = ScInvalidField;
    fw_submit(cmd, plan, plan.status);
    fw_check_done(cmd, plan);

    // host and buffer errors on a transfer are recorded ahead of the firmware status
    cmd = build_routed_data(1, VendorRead, 8192, 1, layout_default());
    plan = fw_plan_data(cmd, 4096, 0);
    plan.xfers[0].exp_status = XferHostErr;
    host_errs.push_back('{lo: cmd.segs[0].addr, hi: cmd.segs[0].addr + cmd.segs[0].len,
                          resp: AxiRespSlverr, on_read: 0, on_write: 1});
    fw_submit(cmd, plan, status_of(SctGeneric, ScDataTransferError));
    fw_check_done(cmd, plan);

    cmd = build_routed_data(1, VendorRead, 8192, 1, layout_default());
    plan = fw_plan_data(cmd, 4096, 0);
    plan.xfers[1].exp_status = XferBufErr;
    plan.xfers[1].buf_error = 1;
    fw_submit(cmd, plan, status_of(SctGeneric, ScInternalError));
    fw_check_done(cmd, plan);

    // the queue still works
    rw_one(1, OpcRead, Ns4k, 40, 3, layout_default());
    fw_run_data(build_routed_data(1, VendorRead, 8192, 1, layout_default()), 8192, 0);
    if (fw_event_count(EvtDescNotReady) != not_ready)
      $display("  firmware transfers before a fetch raised %0d EvtDescNotReady events",
               fw_event_count(EvtDescNotReady) - not_ready);
  endtask

  // EVENTS FROM THE BACK END AND THE HOST

  task automatic wait_stray(input int unsigned tag);
    for (int i = 0; i < 5000 && be_stray_tag >= 0; i++) @(posedge vif.clk);
    if (be_stray_tag >= 0) tb_error($sformatf("request for tag %0d was never answered", tag));
  endtask

  task automatic test_fw_events();
    string rules[5] = '{"zero length", "length not dwords", "buffer address not dwords",
                        "offset gap", "past the data length"};
    int unsigned breaches, shutdowns;
    bit [31:0] csts;
    hnv_cc_t cc;
    knobs_fast();
    bring_up();
    host_create_pair(1, 64, 1);

    // each refused transfer leaves its command to finish with good data
    be_xfer_min = 2048;
    be_xfer_max = 2048;
    foreach (rules[kind]) begin
      breaches = fw_event_count(EvtBackendBreach);
      be_breach_kind = kind;
      rw_one(1, (kind % 2 != 0) ? OpcWrite : OpcRead, Ns4k, 600 + 8 * kind, 1, layout_default());
      expect_event(EvtBackendBreach, 24'(be_breach_tag), breaches);
      rw_one(1, OpcRead, Ns4k, 600 + 8 * kind, 1, layout_default());
      if (be_breach_kind >= 0) tb_error($sformatf("breach %s was never offered", rules[kind]));
    end
    be_xfer_min = 0;
    be_xfer_max = 0;

    // shutdown notification, with SHST and CFS written back by firmware
    for (int shn = 1; shn <= 2; shn++) begin
      shutdowns = fw_event_count(EvtShutdown);
      cc = '0;
      cc.en = 1'b1;
      cc.iosqes = 4'd6;
      cc.iocqes = 4'd4;
      cc.shn = 2'(shn);
      reg_write(32'(RegCc), cc);
      expect_event(EvtShutdown, 24'(shn), shutdowns);
      fw_write(FwCtrl, (32'd2 << FwCtrlShstLsb) | (32'(shn - 1) << FwCtrlCfsBit));
      reg_read(32'(RegCsts), csts);
      if (csts[3:2] != 2'd2 || csts[1] != 1'(shn - 1) || !csts[0])
        tb_error($sformatf("CSTS %h after SHST 2 and CFS %0d", csts, shn - 1));
    end
    shutdowns = fw_event_count(EvtShutdown);
    cc.shn = 2'd0;
    reg_write(32'(RegCc), cc);
    fw_write(FwCtrl, 0);
    repeat (200) @(posedge vif.clk);
    if (fw_event_count(EvtShutdown) != shutdowns) tb_error("CC.SHN = 0 raised EvtShutdown");
    reg_read(32'(RegCsts), csts);
    if (csts[3:0] != 4'b0001) tb_error($sformatf("CSTS %h after FwCtrl was cleared", csts));
    rw_one(1, OpcRead, Ns4k, 700, 0, layout_default());
  endtask

  // A back-end request for the tag of a routed command, which never reaches
  // the back end, before and after its descriptor fetch
  task automatic test_fw_backend_tag();
    tb_cmd cmd;
    hnv_sqe_t sqe;
    bit found;
    int unsigned tag, sqid, events, breaches;
    int index;
    bring_up();
    host_create_pair(1, 64, 1);

    sqe = '0;
    sqe.cdw0.opcode = 8'h80;
    sqe.dptr.prp1 = 64'h7000_0000;
    cmd = build_raw(1, sqe);

    // firmware holds the command without a fetch
    fw_rcmd_hold = 1;
    host_submit(cmd);
    found = 0;
    for (int i = 0; i < 200 && !found; i++) begin
      repeat (20) @(posedge vif.clk);
      fw_pop_rcmd(found, tag, sqid, sqe);
    end
    fw_rcmd_hold = 0;
    if (!found) tb_error("vendor command never reached the routed-command FIFO");

    // descriptors not ready
    events = fw_event_count(EvtDescNotReady);
    breaches = fw_event_count(EvtBackendBreach);
    be_stray_tag = tag;
    be_stray_now = 1;
    expect_event(EvtDescNotReady, tag, events);
    if (fw_event_count(EvtBackendBreach) != breaches)
      tb_error("request for a tag without descriptors raised EvtBackendBreach");
    wait_stray(tag);

    // descriptors ready, command never sent to the back end
    events = fw_events.size();
    fw_fetch(tag, 512, 0);
    fw_wait_event(EvtFetchDone, EvtFetchError, tag, events, index);
    if (index < 0 || fw_events[index].event_word.code != EvtFetchDone)
      tb_error($sformatf("descriptor fetch of tag %0d did not succeed", tag));
    events = fw_event_count(EvtDescNotReady);
    be_stray_tag = tag;
    be_stray_now = 1;
    expect_event(EvtBackendBreach, tag, breaches);
    if (fw_event_count(EvtDescNotReady) != events)
      tb_error("request for a tag with ready descriptors raised EvtDescNotReady");
    wait_stray(tag);

    fw_complete(tag, cmd.exp_status, cmd.exp_dw0);
    host_wait(cmd);

    rw_one(1, OpcRead, Ns4k, 40, 3, layout_default());
  endtask

  // FIRMWARE COMPLETION AHEAD OF THE FETCH ANSWER
  // Firmware completes each routed Read right after asking for its
  // descriptor fetch. The list read is answered before the CQE is written,
  // and the fetch answer reaches the context after the completion. More such
  // commands run than the pool has chunks, one at a time, each with a list
  // of one chunk, and a hardware Read with a PRP list must then still
  // complete.

  task automatic test_fw_cpl_before_fetch();
    localparam int unsigned Rounds = 34;
    tb_cmd cmd;
    tb_fw_plan plan;
    int unsigned done_before;
    bring_up();
    host_create_pair(1, 64, 1);

    done_before = fw_event_count(EvtFetchDone);
    for (int unsigned i = 0; i < Rounds; i++) begin
      cmd = build_routed_data(1, VendorRead, 16384, 1, layout_default());
      plan = fw_plan_status(cmd, status_of(SctGeneric, ScInternalError), 32'h5a5a_0100 + i);
      plan.fetch_len = 16384;
      plan.cpl_early = 1;
      fw_submit(cmd, plan, plan.status);
      fw_check_done(cmd, plan);
      repeat (200) @(posedge vif.clk);
    end
    $display("  %0d of %0d fetches answered EvtFetchDone",
             fw_event_count(EvtFetchDone) - done_before, Rounds);

    cmd = build_rw(1, OpcRead, Ns4k, 40, 3, layout_default());
    host_submit(cmd);
    host_wait(cmd, 20000);
  endtask

  // FIRMWARE TRANSFERS UNDER HOST REORDERING
  // Routed Reads and Writes on three queues, their data moved by firmware
  // transfers of random size, some sent back to back on one tag, beside
  // hardware Reads. The host answers writes out of order after up to 960
  // cycles, so EvtXferDone can be read while writes of its transfer still
  // wait for B. Some Reads take SLVERR on one page of their data.

  function automatic layout_t fw_layout_random(bit to_host);
    layout_t layout;
    layout = layout_random();
    if (chance(35)) begin
      layout = layout_default();
      layout.sgl = 1;
      layout.sgl_blocks = urange(1, 6);
      layout.sgl_buckets = to_host && chance(40);
      layout.sgl_chain = chance(50);
    end
    return layout;
  endfunction

  // Transfers of chunk bytes, at most 48 per command
  function automatic tb_fw_plan fw_plan_random(tb_cmd cmd, int unsigned align);
    int unsigned chunk, least;
    least = int'((cmd.data_len / 48 + align - 1) / align) * align;
    chunk = align * urange(1, 8192 / align);
    if (chunk < least) chunk = least;
    return fw_plan_data(cmd, chunk, chance(30));
  endfunction

  // SLVERR on one data page, and host error status on every transfer that
  // writes into it. The command's pages and transfers are 32-byte aligned,
  // so no other transfer's write touches the page.
  function automatic tb_fw_plan fw_plan_host_error(tb_cmd cmd);
    tb_fw_plan plan;
    seg_t seg;
    plan = fw_plan_random(cmd, 32);
    seg = cmd.segs[urange(0, cmd.segs.size() - 1)];
    host_errs.push_back('{lo: seg.addr, hi: seg.addr + seg.len, resp: AxiRespSlverr, on_read: 0,
                          on_write: 1});
    foreach (plan.xfers[i])
      if (plan.xfers[i].offset < seg.offset + seg.len &&
          seg.offset < plan.xfers[i].offset + plan.xfers[i].length)
        plan.xfers[i].exp_status = XferHostErr;
    cmd.exp_status = status_of(SctGeneric, ScDataTransferError);
    return plan;
  endfunction

  task automatic test_fw_xfer_reorder();
    tb_cmd cmds[$], cmd;
    tb_fw_plan plans[$], plan;
    host_err_t injected[$];
    int unsigned count, routed, q, length;
    bit to_host;
    if (!$value$plusargs("COUNT=%d", count)) count = 60;
    knobs_stress();
    host_b_lat_max = urange(400, 960);
    host_reorder = 1;
    bring_up();
    for (int unsigned i = 1; i <= 3; i++) host_create_pair(i, 64, i);

    routed = 0;
    while (routed < count) begin
      for (int unsigned n = urange(2, 6); n > 0 && routed < count; n--) begin
        q = urange(1, 3);
        to_host = chance(80);
        length = chance(70) ? 512 * urange(1, 64) : 4 * urange(1, 4096);
        if (to_host && chance(15)) begin
          cmd = build_routed_data(q, VendorRead, 4096 * urange(2, 8), 1, layout_default());
          plan = fw_plan_host_error(cmd);
          injected.push_back(host_errs[$]);
        end else begin
          cmd = build_routed_data(q, to_host ? VendorRead : VendorWrite, length, to_host,
                                  fw_layout_random(to_host));
          plan = fw_plan_random(cmd, 4);
        end
        plan.pipelined = chance(50);
        fw_submit(cmd, plan, cmd.exp_status, 0);
        cmds.push_back(cmd);
        plans.push_back(plan);
        routed++;
      end
      for (int unsigned n = urange(0, 3); n > 0; n--)
        route_hw(build_rw(urange(1, 3), OpcRead, Ns4k, 8 * urange(0, 4000), urange(0, 7),
                          layout_random()), cmds, plans);
      for (int unsigned i = 1; i <= 3; i++) host_ring(i);
      route_wait(cmds, plans);
      foreach (injected[k])
        foreach (host_errs[i])
          if (host_errs[i].lo == injected[k].lo) begin
            host_errs.delete(i);
            break;
          end
      injected.delete();
    end
  endtask

  // ROUTING

  task automatic test_fw_routing();
    bit [7:0] io_opcodes[] = '{8'h04, 8'h05, 8'h08, 8'h09, 8'h0c, 8'h0d, 8'h0e, 8'h11, 8'h15,
                               8'h19, 8'h7f, 8'h80, 8'h83, 8'hc0, 8'hff};
    bit [7:0] admin_opcodes[] = '{AdmIdentify, AdmGetLogPage, AdmSetFeatures, AdmGetFeatures,
                                  8'h08, 8'h0c, 8'h10, 8'h80, 8'hc1};
    tb_cmd cmds[$];
    tb_fw_plan plans[$];
    tb_cmd cmd;
    tb_fw_plan plan;
    hnv_sqe_t sqe;
    hnv_status_t status;
    int unsigned seen;

    bring_up();
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);

    // firmware status and DW0 of every kind: success, generic, command
    // specific with DNR, media
    for (int i = 0; i < io_opcodes.size() + admin_opcodes.size(); i++) begin
      sqe = '0;
      if (i < io_opcodes.size()) begin
        sqe.cdw0.opcode = io_opcodes[i];
        sqe.nsid = Ns4k;
      end else begin
        sqe.cdw0.opcode = admin_opcodes[i-io_opcodes.size()];
      end
      sqe.cdw10 = mix32(i);
      sqe.cdw15 = mix32(i + 100);
      cmd = build_raw(i < io_opcodes.size() ? 1 + i % 2 : 0, sqe);
      status = '0;
      case (i % 4)
        1: status = status_of(SctGeneric, ScInvalidField);
        2: begin
          status = status_of(SctCmdSpecific, 8'h85);
          status.dnr = 1;
        end
        3: status = status_of(SctMedia, 8'h81);
        default: ;
      endcase
      plan = fw_plan_status(cmd, status, mix32({32'hd0, 32'(i)}));
      fw_submit(cmd, plan, status);
      cmds.push_back(cmd);
      plans.push_back(plan);
    end

    // fused pairs, including hardware opcodes, and a broadcast Flush
    for (int i = 0; i < 3; i++) begin
      for (int part = 1; part <= 2; part++) begin
        sqe = '0;
        sqe.cdw0.opcode = (i == 0) ? (part == 1 ? 8'h05 : OpcWrite) : OpcRead;
        sqe.cdw0.fuse = 2'(part);
        sqe.nsid = Ns4k;
        sqe.cdw10 = 32'(8 * i);
        cmd = build_raw(1, sqe);
        plan = fw_plan_status(cmd, (part == 2 && i == 0) ?
                              status_of(SctGeneric, ScFusedFailed) :
                              status_of(SctGeneric, ScSuccess), mix32({32'hf5, 32'(2 * i + part)}));
        fw_submit(cmd, plan, plan.status, part == 2);
        cmds.push_back(cmd);
        plans.push_back(plan);
      end
    end
    cmd = build_flush(2, NsidBroadcast);
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScSuccess), 32'h0bad_f1a5);
    fw_submit(cmd, plan, plan.status);
    cmds.push_back(cmd);
    plans.push_back(plan);
    foreach (cmds[i]) fw_check_done(cmds[i], plans[i]);

    // more routed commands than the FIFO holds, beside hardware commands
    cmds.delete();
    plans.delete();
    for (int i = 0; i < 48; i++) begin
      if (i % 6 == 5) begin
        cmd = build_rw(2, OpcRead, Ns512, 64 * i, 7, layout_default());
        host_place(cmd);
        cmds.push_back(cmd);
        plans.push_back(null);
        continue;
      end
      sqe = '0;
      sqe.cdw0.opcode = 8'h08;
      sqe.nsid = Ns512;
      sqe.cdw10 = 32'(i);
      cmd = build_raw(2, sqe);
      plan = fw_plan_status(cmd, status_of(SctGeneric, ScSuccess), mix32({32'hee, 32'(i)}));
      fw_submit(cmd, plan, plan.status, 0);
      cmds.push_back(cmd);
      plans.push_back(plan);
    end
    host_ring(2);
    foreach (cmds[i])
      if (plans[i] != null) fw_check_done(cmds[i], plans[i]);
      else host_wait(cmds[i]);

    // a second completion and one for an unused tag are ignored
    sqe = '0;
    sqe.cdw0.opcode = 8'h80;
    cmd = build_raw(1, sqe);
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScSuccess), 32'h1234_5678);
    plan.second_cpl = 1;
    fw_submit(cmd, plan, plan.status);
    fw_check_done(cmd, plan);
    host_wait_idle();
    seen = cqs[1].dut_tail;
    fw_complete(1000, status_of(SctGeneric, ScSuccess), 32'hdead_0001);
    fw_complete(3, status_of(SctGeneric, ScSuccess), 32'hdead_0002);
    repeat (2000) @(posedge vif.clk);
    if (cqs[1].dut_tail != seen || cqs[0].arrived != 0)
      tb_error("a firmware completion for a free tag wrote a CQE");
    rw_one(1, OpcRead, Ns4k, 80, 1, layout_default());
  endtask

  // NAMESPACE ROUTING

  // Read or Write on a marked namespace, with its data moved by firmware
  function automatic tb_cmd route_rw(int unsigned sqid, bit [7:0] opcode, int unsigned nsid,
                                     longint unsigned slba, int unsigned nlb, layout_t layout);
    tb_cmd cmd;
    cmd = build_rw(sqid, opcode, nsid, slba, nlb, layout);
    if (!cmd.routed) tb_error($sformatf("%s: model does not route it", cmd.describe()));
    cmd.exp_data = 1;
    if (cmd.is_write)
      foreach (cmd.segs[i])
        if (!cmd.segs[i].bit_bucket)
          mem_fill_random(SpHost, cmd.segs[i].addr, cmd.segs[i].len, mix32({cmd.id, 32'(i)}));
    return cmd;
  endfunction

  task automatic route_submit(input tb_cmd cmd, input tb_fw_plan plan, input bit ring,
                              inout tb_cmd cmds[$], inout tb_fw_plan plans[$]);
    fw_submit(cmd, plan, plan.status, ring);
    cmds.push_back(cmd);
    plans.push_back(plan);
  endtask

  task automatic route_hw(input tb_cmd cmd, inout tb_cmd cmds[$], inout tb_fw_plan plans[$]);
    if (cmd.routed) tb_error($sformatf("%s: model routes it", cmd.describe()));
    host_place(cmd);
    cmds.push_back(cmd);
    plans.push_back(null);
  endtask

  task automatic route_wait(inout tb_cmd cmds[$], inout tb_fw_plan plans[$]);
    foreach (cmds[i])
      if (plans[i] != null) fw_check_done(cmds[i], plans[i]);
      else host_wait(cmds[i]);
    cmds.delete();
    plans.delete();
  endtask

  task automatic test_fw_ns_route();
    tb_cmd cmds[$];
    tb_fw_plan plans[$];
    tb_cmd cmd;
    tb_fw_plan plan;
    hnv_sqe_t sqe;
    hnv_status_t status;
    layout_t layout;
    bit [31:0] data;
    int unsigned routed_before;

    bring_up();
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);

    // mark the 512-byte namespace and read the entry back
    fw_route_namespace(Ns512, 1);
    fw_read(FwNsCtrl, data);
    if (data[FwNsRouteBit] != 1'b1 || data[4:0] != 5'(Ns512 - 1) || data[8] != 1'b1)
      tb_error($sformatf("FwNsCtrl reads %h after marking namespace %0d", data, Ns512));

    // data moved by firmware, beside hardware commands on other namespaces
    cmd = route_rw(1, OpcWrite, Ns512, 4096, 15, layout_default());
    route_submit(cmd, fw_plan_data(cmd, 4096, 0), 0, cmds, plans);
    route_hw(build_rw(1, OpcRead, Ns4k, 300, 3, layout_random()), cmds, plans);
    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 3;
    cmd = route_rw(1, OpcRead, Ns512, 8192, 23, layout);
    route_submit(cmd, fw_plan_data(cmd, 3000, 1), 0, cmds, plans);
    route_hw(build_rw(1, OpcWrite, 32, 77, 7, layout_random()), cmds, plans);
    route_hw(build_flush(1, Ns4k), cmds, plans);
    host_ring(1);
    cmd = build_flush(2, Ns512);
    route_submit(cmd, fw_plan_status(cmd, status_of(SctGeneric, ScSuccess), 32'h00f1_5a5e), 0,
                 cmds, plans);
    cmd = build_rw(2, OpcRead, Ns512, 64, 0, layout_default());
    status = status_of(SctMedia, ScReadError);
    status.dnr = 1;
    route_submit(cmd, fw_plan_status(cmd, status, 32'hbad0_0001), 0, cmds, plans);
    route_hw(build_rw(2, OpcRead, Ns4k, 900, 0, layout_default()), cmds, plans);
    host_ring(2);
    route_wait(cmds, plans);

    // the hardware checks none of the fields of a routed command
    cmd = build_rw(2, OpcRead, Ns512, ns_table[Ns512-1].nsze, 7, layout_default());
    route_submit(cmd, fw_plan_status(cmd, status_of(SctGeneric, ScSuccess), 32'h0000_0e0a), 0,
                 cmds, plans);
    sqe = '0;
    sqe.cdw0.opcode = OpcWrite;
    sqe.cdw0.psdt = PsdtReserved;
    sqe.nsid = Ns512;
    cmd = build_raw(2, sqe);
    route_submit(cmd, fw_plan_status(cmd, status_of(SctGeneric, ScInvalidField), 32'h0000_0e0b),
                 1, cmds, plans);
    route_wait(cmds, plans);

    // the mark has no effect on an inactive namespace
    fw_route_namespace(NsInactive, 1);
    run_status(build_rw(1, OpcRead, NsInactive, 0, 0, layout_default()),
               status_of(SctGeneric, ScInvalidNamespace), "read of a marked inactive namespace");
    fw_route_namespace(NsInactive, 0);

    // commands routed while the mark was set stay with firmware after it is cleared
    fw_rcmd_hold = 1;
    fw_read(FwRcmdCount, data);
    routed_before = data;
    for (int i = 0; i < 3; i++) begin
      cmd = route_rw(1, OpcRead, Ns512, 4096 + 8 * i, 7, layout_default());
      route_submit(cmd, fw_plan_data(cmd, 4096, 0), 0, cmds, plans);
    end
    host_ring(1);
    for (int i = 0; i < 20000 && data < routed_before + 3; i++) begin
      repeat (10) @(posedge vif.clk);
      fw_read(FwRcmdCount, data);
    end
    if (data != routed_before + 3)
      tb_error($sformatf("%0d routed commands queued, expected %0d", data, routed_before + 3));
    fw_route_namespace(Ns512, 0);
    fw_rcmd_hold = 0;
    route_wait(cmds, plans);

    // cleared, the namespace runs in hardware and reads what firmware wrote
    route_hw(build_rw(1, OpcRead, Ns512, 4096, 15, layout_default()), cmds, plans);
    route_hw(build_rw(1, OpcWrite, Ns512, 20000, 3, layout_random()), cmds, plans);
    route_hw(build_flush(1, Ns512), cmds, plans);
    route_hw(build_rw(1, OpcRead, Ns512, ns_table[Ns512-1].nsze, 0, layout_default()), cmds,
             plans);
    host_ring(1);
    route_wait(cmds, plans);
  endtask

  // INTERRUPT COALESCING
  // Commands run one at a time, so each CQE is counted before the next one
  // and the model predicts the request count after every CQE.

  localparam int unsigned MsixSettle = 2000;  // cycles allowed for a due request
  localparam int unsigned TimerSlack = 64;    // past TIME units from the first CQE B

  int unsigned credited[NumQueuesMax];  // CQEs of interrupt-enabled CQs, per vector

  task automatic expect_msix(input int unsigned vector, input int unsigned expected,
                             input string what);
    for (int i = 0; i < MsixSettle && msix_count[vector] < expected; i++) @(posedge vif.clk);
    repeat (200) @(posedge vif.clk);
    if (msix_count[vector] != expected)
      tb_error($sformatf("%s: vector %0d raised %0d MSI-X, model predicts %0d", what, vector,
                         msix_count[vector], expected));
  endtask

  // One command on q, then the request count of its vector against the model
  task automatic coalesce_step(input int unsigned q, input int unsigned base,
                               input string what);
    int unsigned vector;
    tb_cmd cmd;
    longint unsigned stamp;
    vector = cqs[sqs[q].cqid].vector;
    cmd = build_rw(q, OpcRead, Ns512, 64'(q) * 4096 + 64'(credited[vector] % 64) * 8, 0,
                   layout_default());
    run_one(cmd);
    host_cqe_b(cmd, stamp);
    if (cqs[sqs[q].cqid].ien) credited[vector]++;
    expect_msix(vector, base + coalesce_requests(vector, credited[vector]), what);
  endtask

  // A request on the vector with CD set, which leaves its count at 0
  task automatic coalesce_rearm(input int unsigned q, input int unsigned threshold,
                                input int unsigned time_100us);
    int unsigned vector, count_was;
    vector = cqs[sqs[q].cqid].vector;
    fw_program_vector(vector, threshold, time_100us, 1);
    count_was = msix_count[vector];
    rw_one(q, OpcWrite, Ns512, 64'(q) * 4096 + 512, 0, layout_default());
    expect_msix(vector, count_was + 1, "re-arm with CD");
    fw_program_vector(vector, threshold, time_100us, 0);
    credited[vector] = 0;
  endtask

  // The timer starts at the first CQE credited after the previous request.
  // The commands wait a full TIME past that request, so a timer started at
  // the request would fire on the first CQE.
  task automatic coalesce_timer(input int unsigned q, input int unsigned time_100us,
                                input int unsigned count);
    int unsigned vector, count_was, covered;
    longint unsigned first_b, low, high, stamp;
    tb_cmd cmds[$];
    vector = cqs[sqs[q].cqid].vector;
    coalesce_rearm(q, 7, time_100us);
    count_was = msix_count[vector];
    covered = msix_covered[vector];
    repeat ((time_100us + 1) * CyclesPer100us) @(posedge vif.clk);
    for (int i = 0; i < count; i++) begin
      cmds.push_back(build_rw(q, OpcRead, Ns512, 64'(q) * 4096 + 64'(i) * 8, 0,
                              layout_default()));
      host_place(cmds[i]);
    end
    host_ring(q);
    foreach (cmds[i]) host_wait(cmds[i]);

    first_b = '1;
    foreach (cmds[i]) begin
      host_cqe_b(cmds[i], stamp);
      if (!cmds[i].cqe_b_seen()) return;
      if (stamp < first_b) first_b = stamp;
    end
    low = first_b + longint'(time_100us - 1) * CyclesPer100us;
    high = first_b + longint'(time_100us) * CyclesPer100us + TimerSlack;
    while (msix_count[vector] == count_was && cycle < high) @(posedge vif.clk);
    if (msix_count[vector] == count_was) begin
      tb_error($sformatf("timer of %0d units raised no MSI-X on vector %0d", time_100us, vector));
      return;
    end
    $display("  timer %0d units: MSI-X %0d cycles after the first CQE B", time_100us,
             msix_last[vector] - first_b);
    if (msix_last[vector] < low)
      tb_error($sformatf("timer of %0d units fired %0d cycles after the first CQE B",
                         time_100us, msix_last[vector] - first_b));
    repeat (500) @(posedge vif.clk);
    if (msix_count[vector] != count_was + 1 || msix_covered[vector] != covered + count)
      tb_error($sformatf("timer on vector %0d: %0d requests covering %0d CQEs, expected 1 and %0d",
                         vector, msix_count[vector] - count_was, msix_covered[vector] - covered,
                         count));
  endtask

  task automatic test_coalesce();
    tb_cmd cmds[$];
    int unsigned base;
    longint unsigned stamp;
    knobs_fast();
    bring_up();
    for (int v = 0; v < NumQueuesMax; v++) credited[v] = 0;
    host_create_pair(1, 64, 1);
    host_create_pair(2, 64, 2);
    host_create_pair(3, 64, 3);
    host_create_pair(4, 64, 4);
    host_create_pair(5, 64, 5, 0, 64, 0, 0);

    // threshold, one request per four CQEs
    fw_program_vector(1, 3, 255, 0);
    base = msix_count[1];
    for (int i = 0; i < 14; i++) coalesce_step(1, base, $sformatf("threshold 3, CQE %0d", i));

    // a new setting is used at the next decision, so CD sends the two left over
    fw_program_vector(1, 3, 255, 1);
    expect_msix(1, base + 4, "CD set with two CQEs counted");

    // a burst, after which no more than THR CQEs may wait
    fw_program_vector(1, 3, 255, 0);
    for (int i = 0; i < 24; i++) begin
      cmds.push_back(build_rw(1, OpcRead, Ns512, 8192 + 8 * i, 0, layout_default()));
      host_place(cmds[i]);
    end
    host_ring(1);
    foreach (cmds[i]) begin
      host_wait(cmds[i]);
      host_cqe_b(cmds[i], stamp);
    end
    repeat (MsixSettle) @(posedge vif.clk);
    if (vec_credit[1].size() > 3)
      tb_error($sformatf("%0d CQEs on vector 1 wait with THR 3", vec_credit[1].size()));
    $display("  burst of 24 CQEs on THR 3: %0d requests", msix_count[1] - base - 4);
    fw_program_vector(1, 3, 255, 1);
    repeat (MsixSettle) @(posedge vif.clk);

    // timer below the threshold
    coalesce_timer(2, 1, 1);
    coalesce_timer(2, 2, 3);

    // CD on a vector with a high threshold
    fw_program_vector(3, 7, 255, 1);
    base = msix_count[3];
    for (int i = 0; i < 6; i++) coalesce_step(3, base, $sformatf("CD, CQE %0d", i));

    // TIME = 0 lets every CQE raise a request
    fw_program_vector(4, 7, 0, 0);
    base = msix_count[4];
    for (int i = 0; i < 6; i++) coalesce_step(4, base, $sformatf("TIME 0, CQE %0d", i));

    // interrupts disabled on CQ 5, on a vector that would raise one per CQE
    fw_program_vector(5, 0, 0, 1);
    base = msix_count[5];
    for (int i = 0; i < 6; i++) coalesce_step(5, base, $sformatf("interrupts off, CQE %0d", i));
    if (msix_count[5] != 0) tb_error($sformatf("CQ without interrupts raised %0d", msix_count[5]));

    $display("METRIC coalesce_msix v1 %0d v2 %0d v3 %0d v4 %0d v5 %0d", msix_count[1],
             msix_count[2], msix_count[3], msix_count[4], msix_count[5]);
  endtask

  // Several CQs on one vector, one of them without interrupts, and the admin
  // CQ on vector 0, which ignores its THR and TIME
  task automatic test_shared_vectors();
    int unsigned admin_cmds, base;
    int unsigned order[] = '{1, 2, 3, 1, 4, 4, 4, 4, 4, 2, 3, 4, 1, 2};
    knobs_fast();
    bring_up();
    for (int v = 0; v < NumQueuesMax; v++) credited[v] = 0;
    fw_program_vector(0, 7, 255, 0);
    admin_cmds = 0;
    for (int unsigned q = 1; q <= 4; q++) begin
      host_create_pair(q, 64, 5, 0, 64, 0, q != 4);
      admin_cmds += 2;
      expect_msix(0, admin_cmds, $sformatf("admin commands for queue %0d", q));
    end
    host_create_pair(6, 64, 5, 0, 64, 1);
    admin_cmds++;
    expect_msix(0, admin_cmds, "Create SQ 6 on CQ 1");

    fw_program_vector(5, 3, 255, 0);
    base = msix_count[5];
    foreach (order[i]) coalesce_step(order[i], base, $sformatf("shared vector, step %0d", i));
    for (int i = 0; i < 2; i++) coalesce_step(6, base, $sformatf("SQ 6 on CQ 1, step %0d", i));
    if (credited[5] % 4 != 0) begin
      fw_program_vector(5, 3, 255, 1);
      expect_msix(5, base + credited[5] / 4 + 1, "CD flush");
    end
    $display("METRIC shared_vector_msix admin %0d vector5 %0d for %0d CQEs", msix_count[0],
             msix_count[5] - base, credited[5]);
  endtask

  // ARBITRATION
  // Flushes keep the queues busy. With every host read answered after
  // ArbReadLatency cycles, the eight SQE reads in flight are the only limit,
  // so no grant is cut short by contexts or staging and each class gets
  // exactly its share of grants per turn.

  localparam int unsigned ArbReadLatency = 1000;

  bit          load_stop;
  bit          load_off[NumQueuesMax];
  int unsigned load_depth = 48;

  task automatic load_flushes(input int unsigned queues[$]);
    while (!load_stop) begin
      foreach (queues[k]) begin
        int unsigned q;
        q = queues[k];
        if (load_off[q]) continue;
        while (sqs[q].outstanding < load_depth && sq_free(q) > 0) begin
          host_place(build_flush(q, Ns4k));
          if (unrung[q].size() >= 8) host_ring(q);
        end
        if (unrung[q].size() > 0) host_ring(q);
      end
      @(posedge vif.clk);
    end
  endtask

  typedef struct {
    int unsigned sqes[NumQueuesMax];
    int unsigned reads[NumQueuesMax];
  } fetch_snap_t;

  function automatic fetch_snap_t fetch_snap();
    fetch_snap_t snap;
    for (int q = 0; q < NumQueuesMax; q++) begin
      snap.sqes[q] = sqe_fetched[q];
      snap.reads[q] = sqe_reads[q];
    end
    return snap;
  endfunction

  // Shares of SQE reads over a window. Over N reads of the weighted classes,
  // class c gets N x (W_c + 1) / P reads with an error below W_c + 1. Round
  // robin is the case of one class per SQ with weight 1, where each SQ gets
  // the floor or the ceiling of N / K. No read is cut in these tests, so SQEs
  // are reads times 2^burst exactly.
  function automatic void check_shares(string what, fetch_snap_t start, fetch_snap_t stop,
                                       int unsigned class_of[int unsigned],
                                       int unsigned grants[$], int unsigned burst[$]);
    int unsigned reads[$], sqes[$];
    int unsigned total, weights;
    real expected, error;
    foreach (grants[c]) begin
      reads.push_back(0);
      sqes.push_back(0);
    end
    foreach (class_of[q]) begin
      reads[class_of[q]] += stop.reads[q] - start.reads[q];
      sqes[class_of[q]] += stop.sqes[q] - start.sqes[q];
    end
    total = 0;
    weights = 0;
    foreach (grants[c]) begin
      total += reads[c];
      weights += grants[c];
    end
    foreach (grants[c]) begin
      expected = real'(total) * real'(grants[c]) / real'(weights);
      error = real'(reads[c]) - expected;
      $display("METRIC %s class %0d reads %0d expected %0.2f sqes %0d", what, c, reads[c],
               expected, sqes[c]);
      if (error >= real'(grants[c]) || -error >= real'(grants[c]))
        tb_error($sformatf("%s: class %0d has %0d of %0d reads, expected %0.2f within %0d", what,
                           c, reads[c], total, expected, grants[c]));
      if (sqes[c] != reads[c] * (1 << burst[c]))
        tb_error($sformatf("%s: class %0d fetched %0d SQEs in %0d reads of burst %0d", what, c,
                           sqes[c], reads[c], 1 << burst[c]));
    end
  endfunction

  task automatic arb_knobs();
    knobs_fast();
    host_rd_lat_min = ArbReadLatency;
    host_rd_lat_max = ArbReadLatency;
  endtask

  task automatic wait_loaded(input int unsigned queues[$], input int unsigned depth);
    bit loaded;
    longint unsigned start;
    start = cycle;
    do begin
      repeat (100) @(posedge vif.clk);
      loaded = 1;
      foreach (queues[k]) if (sqs[queues[k]].outstanding < depth) loaded = 0;
    end while (!loaded && cycle - start < 200000);
    if (!loaded) tb_error("queues not loaded within 200,000 cycles");
  endtask

  task automatic test_wrr_weights();
    int unsigned all[$], loaded[$], grants[$], burst[$];
    int unsigned class_of[int unsigned];
    int unsigned window, between;
    fetch_snap_t start, stop;
    tb_cmd urgent[$], admin[$];
    hnv_sqe_t sqe;

    if (!$value$plusargs("WINDOW=%d", window)) window = 150000;
    arb_knobs();
    fw_hpw = 3;
    fw_mpw = 1;
    fw_lpw = 0;
    bring_up(1);

    // queues 1 and 2 high, 3 and 4 medium, 5 and 6 low, 7 urgent
    for (int unsigned q = 1; q <= 6; q++) begin
      fw_sq_burst = 1 + (q - 1) / 2;
      host_create_pair(q, 64, 1, QprioHigh + (q - 1) / 2);
      class_of[q] = (q - 1) / 2;
      all.push_back(q);
      loaded.push_back(q);
    end
    fw_sq_burst = 3;
    host_create_pair(7, 64, 1, QprioUrgent);
    all.push_back(7);
    load_off[7] = 1;
    load_stop = 0;
    fork
      load_flushes(all);
    join_none
    wait_loaded(loaded, 40);
    repeat (20000) @(posedge vif.clk);

    // every class busy: 4, 2 and 1 grants of 2, 4 and 8 SQEs
    grants = '{4, 2, 1};
    burst = '{1, 2, 3};
    start = fetch_snap();
    repeat (window) @(posedge vif.clk);
    stop = fetch_snap();
    check_shares("wrr_all_busy", start, stop, class_of, grants, burst);

    // medium empty and skipped
    load_off[3] = 1;
    load_off[4] = 1;
    while (sqs[3].outstanding + sqs[4].outstanding > 0) @(posedge vif.clk);
    repeat (5000) @(posedge vif.clk);
    start = fetch_snap();
    repeat (window) @(posedge vif.clk);
    stop = fetch_snap();
    class_of.delete(3);
    class_of.delete(4);
    class_of[5] = 1;
    class_of[6] = 1;
    grants = '{4, 1};
    burst = '{1, 3};
    check_shares("wrr_medium_empty", start, stop, class_of, grants, burst);
    if (stop.reads[3] + stop.reads[4] != start.reads[3] + start.reads[4])
      tb_error("an empty medium queue was fetched");

    // urgent and admin SQEs rung under that load are fetched before any read
    // of the loaded classes, except the three grants the arbiter may already
    // have picked
    load_off[3] = 0;
    load_off[4] = 0;
    repeat (20000) @(posedge vif.clk);
    for (int round = 0; round < 4; round++) begin
      urgent.delete();
      admin.delete();
      for (int i = 0; i < 8; i++) begin
        urgent.push_back(build_flush(7, Ns4k));
        host_place(urgent[i]);
      end
      for (int i = 0; i < 2; i++) begin
        sqe = '0;
        sqe.cdw0.opcode = AdmIdentify;
        admin.push_back(build_raw(0, sqe));
        host_place(admin[i]);
      end
      start = fetch_snap();
      if (round % 2 == 0) begin
        host_ring(7);
        host_ring(0);
      end else begin
        host_ring(0);
        host_ring(7);
      end
      while (urgent[0].state == CmdSubmitted || admin[0].state == CmdSubmitted)
        @(posedge vif.clk);
      stop = fetch_snap();
      between = 0;
      foreach (loaded[k]) between += stop.reads[loaded[k]] - start.reads[loaded[k]];
      $display("METRIC wrr_strict round %0d urgent %0d cycles admin %0d cycles normal reads %0d",
               round, urgent[0].fetch_cycle - urgent[0].db_cycle,
               admin[0].fetch_cycle - admin[0].db_cycle, between);
      if (between > 3)
        tb_error($sformatf("round %0d: %0d normal SQE reads before the urgent and admin fetches",
                           round, between));
      foreach (urgent[i]) host_wait(urgent[i]);
      foreach (admin[i]) host_wait(admin[i]);
    end
    load_stop = 1;
    $display("METRIC strict_reads_ahead %s", strict_summary());
  endtask

  // Round robin: every queue, whatever its priority, gets one grant per round
  task automatic test_rr_shares();
    int unsigned queues[$], grants[$], burst[$];
    int unsigned class_of[int unsigned];
    int unsigned window;
    fetch_snap_t start, stop;
    if (!$value$plusargs("WINDOW=%d", window)) window = 150000;
    arb_knobs();
    bring_up(0);
    for (int unsigned q = 1; q <= 6; q++) begin
      fw_sq_burst = 1 + q % 3;
      host_create_pair(q, 64, 1, q % 4);
      queues.push_back(q);
      class_of[q] = q - 1;
      grants.push_back(1);
      burst.push_back(1 + q % 3);
    end
    load_stop = 0;
    fork
      load_flushes(queues);
    join_none
    wait_loaded(queues, 40);
    repeat (20000) @(posedge vif.clk);
    start = fetch_snap();
    repeat (window) @(posedge vif.clk);
    stop = fetch_snap();
    check_shares("rr_shares", start, stop, class_of, grants, burst);
    load_stop = 1;
  endtask

  // Burst 8 with enough SQEs gives reads of 8, and fewer SQEs one read of
  // what is posted
  task automatic arb_burst_case(input int unsigned q, input int unsigned count,
                                input int unsigned exp_reads, input string what);
    tb_cmd cmds[$];
    int unsigned reads, sqes;
    reads = sqe_reads[q];
    sqes = sqe_fetched[q];
    for (int i = 0; i < count; i++) begin
      cmds.push_back(build_flush(q, Ns4k));
      host_place(cmds[i]);
    end
    host_ring(q);
    foreach (cmds[i]) host_wait(cmds[i]);
    $display("METRIC arb_burst %s sqes %0d reads %0d", what, sqe_fetched[q] - sqes,
             sqe_reads[q] - reads);
    if (sqe_fetched[q] - sqes != count || sqe_reads[q] - reads != exp_reads)
      tb_error($sformatf("%s: %0d SQEs in %0d reads, expected %0d in %0d", what,
                         sqe_fetched[q] - sqes, sqe_reads[q] - reads, count, exp_reads));
  endtask

  task automatic test_arb_burst();
    knobs_fast();
    host_rd_lat_min = 200;
    host_rd_lat_max = 200;
    bring_up(1);
    fw_sq_burst = 3;
    host_create_pair(1, 64, 1, QprioHigh);
    fw_sq_burst = 1;
    host_create_pair(2, 64, 1, QprioHigh);
    fw_sq_burst = 3;
    host_create_pair(3, 128, 1, QprioMedium);
    arb_burst_case(1, 56, 7, "burst 8, 56 SQEs");
    arb_burst_case(1, 5, 1, "burst 8, 5 SQEs");
    arb_burst_case(2, 10, 5, "burst 2, 10 SQEs");
    arb_burst_case(2, 1, 1, "burst 2, 1 SQE");
    arb_burst_case(3, 60, 8, "burst 8 up to slot 60");
    arb_burst_case(3, 8, 2, "burst 8 across the page at slot 64");
  endtask

  // HEAD-OF-LINE BLOCKING
  // A 1 MiB Read cut by the back end into 512-byte transfers on SQ 1, while
  // SQs 2 to 5 keep 4 KiB Reads at depth 4. W_hol of each 4 KiB Read transfer
  // offered during the 1 MiB Read is its offer-to-response time less the same
  // time at idle, and must stay within 16 x C + 148 + 16 cycles, C being the
  // larger of S / 32 and 12 for transfers of S bytes.

  task automatic test_hol_blocking();
    localparam int unsigned Slice = 512;
    tb_cmd big, short_reads[$];
    longint unsigned idle_low, idle, took, first_big, last_big, wait_hol, worst;
    int unsigned counted, cycle_per_xfer, bound;
    knobs_fast();
    be_xfer_min = Slice;
    be_xfer_max = Slice;
    be_xfer_open_max = 1;
    bring_up();
    for (int unsigned q = 1; q <= 5; q++) host_create_pair(q, 64, q);

    // one 512-byte Read transfer with the block otherwise idle
    xfer_log.delete();
    xfer_log_on = 1;
    rw_one(2, OpcRead, Ns4k, 64, 0, layout_default());
    idle = 0;
    idle_low = '1;
    foreach (xfer_log[i]) begin
      took = xfer_log[i].answered - xfer_log[i].offered;
      if (took > idle) idle = took;
      if (took < idle_low) idle_low = took;
    end
    xfer_log.delete();

    // the 1 MiB Read beside the 4 KiB Reads
    be_xfer_open_max = 4;
    big = build_rw(1, OpcRead, Ns4k, 64'h10_0000, 255, layout_default());
    host_submit(big);
    while (big.state != CmdCqeWritten && big.state != CmdDone) begin
      for (int unsigned q = 2; q <= 5; q++)
        while (sqs[q].outstanding < 4) begin
          short_reads.push_back(build_rw(q, OpcRead, Ns4k, 64'(urange(0, 1 << 16)) * 8, 0,
                                         layout_default()));
          host_submit(short_reads[$]);
        end
      @(posedge vif.clk);
      if (!vif.rst_n) return;
    end
    foreach (short_reads[i]) host_wait(short_reads[i]);
    xfer_log_on = 0;

    first_big = '1;
    last_big = 0;
    foreach (xfer_log[i])
      if (xfer_log[i].cmd == big) begin
        if (xfer_log[i].offered < first_big) first_big = xfer_log[i].offered;
        if (xfer_log[i].answered > last_big) last_big = xfer_log[i].answered;
      end
    worst = 0;
    counted = 0;
    foreach (xfer_log[i])
      if (xfer_log[i].cmd != big && xfer_log[i].offered >= first_big &&
          xfer_log[i].offered <= last_big) begin
        took = xfer_log[i].answered - xfer_log[i].offered;
        wait_hol = (took > idle) ? took - idle : 0;
        if (wait_hol > worst) worst = wait_hol;
        counted++;
      end
    cycle_per_xfer = (Slice / 32 > 12) ? Slice / 32 : 12;
    bound = 16 * cycle_per_xfer + 148 + 16;
    $display("METRIC hol_wait_cycles %0d over %0d transfers, idle %0d to %0d, bound %0d", worst,
             counted, idle_low, idle, bound);
    if (counted == 0) tb_error("no 4 KiB Read transfer was offered during the 1 MiB Read");
    else if (worst > bound)
      tb_error($sformatf("a 4 KiB Read transfer waited %0d cycles beside a 1 MiB Read, bound %0d",
                         worst, bound));
  endtask

  // LATENCY
  // Each seed is its own test line. SEED_INDEX moves the LBAs, the idle gaps
  // and the queue priorities, and the runner gives each line its own seed.

  function automatic int unsigned seed_index();
    int unsigned index;
    if (!$value$plusargs("SEED_INDEX=%d", index)) index = 1;
    return index;
  endfunction

  // QD1 4 KiB Read: doorbell handshake to MSI-X handshake, less the 128
  // beats on host W, at idle with every model answering in the next cycle
  task automatic test_latency();
    tb_cmd cmd;
    int unsigned msix_seen, worst, cycles, index;
    index = seed_index();
    knobs_fast();
    bring_up();
    host_create_pair(1, 64, 1);
    rw_one(1, OpcRead, Ns4k, 10, 0, layout_default());  // warm-up
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      repeat (200 + urange(0, 50 * index)) @(posedge vif.clk);
      msix_seen = msix_count[1];
      cmd = build_rw(1, OpcRead, Ns4k, 1000 + 4096 * index + urange(0, 4000), 0,
                     layout_default());
      host_submit(cmd);
      while (msix_count[1] == msix_seen && cycle - cmd.db_cycle < 100000) @(posedge vif.clk);
      host_wait(cmd);
      if (msix_count[1] != msix_seen + 1) begin
        tb_error($sformatf("read %0d raised %0d interrupts", i, msix_count[1] - msix_seen));
        continue;
      end
      cycles = int'(msix_last[1] - cmd.db_cycle) - 128;
      $display("  QD1 read %0d: %0d cycles", i, cycles);
      if (cycles > worst) worst = cycles;
    end
    $display("METRIC qd1_read_cycles %0d seed_index %0d", worst, index);
    if (worst > 120) tb_error($sformatf("QD1 4 KiB read takes %0d cycles, target 120", worst));
  endtask

  // Urgent SQE in WRR mode: doorbell handshake to the AR handshake of its
  // fetch, measured only once the normal classes hold every context. The
  // load is Flushes, which hold their contexts at the back end like Reads but
  // leave no data to drain at the end.
  task automatic test_urgent_latency();
    tb_cmd cmd;
    int unsigned worst, cycles, index, held;
    int unsigned normal[$];
    longint unsigned start;
    localparam int unsigned NormalContexts = 1024 - 8 - 16;
    index = seed_index();
    knobs_fast();
    be_lat_min = 20000;
    be_lat_max = 20000;
    bring_up(1);
    for (int unsigned q = 1; q <= 127; q++) begin
      host_create_pair(q, 32, q, 1 + (q + index) % 3);
      normal.push_back(q);
    end
    host_create_pair(128, 32, 128, QprioUrgent);
    load_stop = 0;
    load_depth = 24;
    fork
      load_flushes(normal);
    join_none

    // the window opens when the fetched normal commands cover the pool, less
    // at most one SQE read granted and not yet issued
    start = cycle;
    do begin
      repeat (100) @(posedge vif.clk);
      held = 0;
      foreach (cmd_live[k])
        if (cmd_live[k].sqid != 0 && cmd_live[k].sqid != 128 && cmd_live[k].state == CmdFetched)
          held++;
    end while (held + 8 < NormalContexts && cycle - start < 200000);
    $display("  %0d normal commands fetched after %0d cycles", held, cycle - start);
    if (held + 8 < NormalContexts)
      tb_error($sformatf("the normal classes hold only %0d of %0d contexts", held, NormalContexts));

    worst = 0;
    for (int i = 0; i < 8; i++) begin
      cmd = build_rw(128, OpcRead, Ns4k, 64'(i) * 8 + 64'(index) * 1024, 0, layout_default());
      host_submit(cmd);
      while (cmd.state == CmdSubmitted && cycle - cmd.db_cycle < 20000) @(posedge vif.clk);
      if (cmd.state == CmdSubmitted) begin
        tb_error("urgent SQE not fetched within 20,000 cycles");
        break;
      end
      cycles = int'(cmd.fetch_cycle - cmd.db_cycle);
      $display("  urgent SQE %0d fetched after %0d cycles", i, cycles);
      if (cycles > worst) worst = cycles;
      repeat (urange(100, 2000)) @(posedge vif.clk);
    end
    load_stop = 1;
    be_lat_min = 1;
    be_lat_max = 1;
    $display("METRIC urgent_fetch_cycles %0d seed_index %0d", worst, index);
    $display("METRIC strict_reads_ahead %s, seed_index %0d", strict_summary(), index);
    if (worst > 256) tb_error($sformatf("urgent SQE waits %0d cycles, target 256", worst));
  endtask

  // Admin and urgent SQEs rung one at a time while normal grants stream
  // through the fetcher. The register port is left quiet from a few cycles
  // before each doorbell to its SQE read, and the gap before the doorbell
  // moves by one cycle a round to meet the grant stream at every phase. In
  // the second half the host ports are ready 60 % of the time, so that
  // reads wait in the fetcher and the AR register slice.
  task automatic test_strict_reads_ahead();
    tb_cmd cmd;
    hnv_sqe_t sqe;
    int unsigned rounds, admin_before, urgent_before;
    int unsigned normal[$];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 96;
    knobs_fast();
    bring_up(1);

    // queues 1 and 2 high, 3 and 4 medium, 5 and 6 low, 7 urgent
    for (int unsigned q = 1; q <= 6; q++) begin
      fw_sq_burst = (q - 1) % 2;
      host_create_pair(q, 256, 1, QprioHigh + (q - 1) / 2);
      normal.push_back(q);
    end
    fw_sq_burst = 0;
    host_create_pair(7, 64, 2, QprioUrgent);
    admin_before = strict_admin_checked;
    urgent_before = strict_urgent_checked;

    for (int unsigned round = 0; round < rounds; round++) begin
      host_ready_pct = (round < rounds / 2) ? 100 : 60;
      foreach (normal[k]) begin
        while (sq_free(normal[k]) > 0 && sqs[normal[k]].outstanding < 160)
          host_place(build_flush(normal[k], Ns4k));
        host_ring(normal[k]);
      end
      repeat (200) @(posedge vif.clk);
      host_cq_hold = 1;
      repeat (48 + round % 16) @(posedge vif.clk);
      if (round % 2 == 0) cmd = build_flush(7, Ns4k);
      else begin
        sqe = '0;
        sqe.cdw0.opcode = AdmIdentify;
        cmd = build_raw(0, sqe);
      end
      host_submit(cmd);
      while (cmd.state == CmdSubmitted && cycle - cmd.db_cycle < 20000) @(posedge vif.clk);
      host_cq_hold = 0;
      if (cmd.state == CmdSubmitted) begin
        tb_error($sformatf("round %0d: %s not fetched within 20,000 cycles", round,
                           cmd.describe()));
        break;
      end
      host_wait(cmd);
    end
    host_ready_pct = 100;

    $display("METRIC strict_reads_ahead %s", strict_summary());
    $display("  checked doorbells by reads of other SQs ahead, 0 to 4: %0d %0d %0d %0d %0d, more %0d",
             strict_ahead_checked[0], strict_ahead_checked[1], strict_ahead_checked[2],
             strict_ahead_checked[3], strict_ahead_checked[4], strict_ahead_checked[5]);
    if (strict_admin_checked == admin_before || strict_urgent_checked == urgent_before)
      tb_error($sformatf("only %0d admin and %0d urgent doorbells met every condition",
                         strict_admin_checked - admin_before,
                         strict_urgent_checked - urgent_before));
    if (strict_worst[StrictChecked] < 1)
      tb_error("no SQE read of another SQ started ahead of a checked admin or urgent read");
  endtask

  // DISPATCH

  task automatic run_test_firmware(input string name, output bit found);
    found = 1;
    case (name)
      "fw_routed_list": test_fw_routed_list();
      "fw_xfer_errors": test_fw_xfer_errors();
      "fw_routing": test_fw_routing();
      "fw_ns_route": test_fw_ns_route();
      "fw_events": test_fw_events();
      "fw_backend_tag": test_fw_backend_tag();
      "fw_cpl_before_fetch": test_fw_cpl_before_fetch();
      "fw_xfer_reorder": test_fw_xfer_reorder();
      "coalesce": test_coalesce();
      "shared_vectors": test_shared_vectors();
      "wrr_weights": test_wrr_weights();
      "rr_shares": test_rr_shares();
      "arb_burst": test_arb_burst();
      "hol_blocking": test_hol_blocking();
      "latency": test_latency();
      "urgent_latency": test_urgent_latency();
      "strict_reads_ahead": test_strict_reads_ahead();
      default: found = 0;
    endcase
  endtask
