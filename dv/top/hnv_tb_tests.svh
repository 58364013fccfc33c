  // HELPERS

  localparam int unsigned Ns4k = 1;
  localparam int unsigned Ns512 = 2;
  localparam int unsigned NsInactive = 3;
  localparam int unsigned NsSmall = 4;

  // In-flight LBA ranges, so that no two commands race on one LBA unless
  // both only read it
  typedef struct {
    int unsigned     nsid;
    longint unsigned lo;
    longint unsigned hi;
    bit              is_write;
    tb_cmd           cmd;
  } lba_range_t;

  lba_range_t lba_busy[$];

  function automatic bit lba_free(int unsigned nsid, longint unsigned lo, longint unsigned hi,
                                  bit is_write);
    for (int i = lba_busy.size() - 1; i >= 0; i--) begin
      if (lba_busy[i].cmd.state == CmdDone || lba_busy[i].cmd.state == CmdCqeWritten) begin
        lba_busy.delete(i);
        continue;
      end
      if (lba_busy[i].nsid == nsid && lo < lba_busy[i].hi && lba_busy[i].lo < hi &&
          (is_write || lba_busy[i].is_write))
        return 0;
    end
    return 1;
  endfunction

  task automatic run_one(tb_cmd cmd);
    host_submit(cmd);
    host_wait(cmd);
  endtask

  task automatic rw_one(input int unsigned q, input bit [7:0] opcode, input int unsigned nsid,
                        input longint unsigned slba, input int unsigned nlb, input layout_t layout);
    run_one(build_rw(q, opcode, nsid, slba, nlb, layout));
  endtask

  // Host, buffer and back end answer in the next cycle at full rate
  function automatic void knobs_fast();
    host_rd_lat_min = 1;
    host_rd_lat_max = 1;
    host_b_lat_min = 1;
    host_b_lat_max = 1;
    host_cqe_b_lat_min = 1;
    host_cqe_b_lat_max = 1;
    host_ready_pct = 100;
    host_resp_gap_pct = 0;
    host_reorder = 0;
    host_interleave = 0;
    host_w_before_aw = 0;
    buf_rd_lat_min = 1;
    buf_rd_lat_max = 1;
    buf_b_lat_min = 1;
    buf_b_lat_max = 1;
    buf_ready_pct = 100;
    buf_resp_gap_pct = 0;
    buf_reorder = 0;
    be_cmd_ready_pct = 100;
    be_xrsp_ready_pct = 100;
    be_lat_min = 1;
    be_lat_max = 1;
    be_crsp_lat_min = 1;
    be_crsp_lat_max = 1;
    be_xfer_min = 0;
    be_xfer_max = 0;
    be_buf_unaligned = 0;
    msix_ready_pct = 100;
    lite_ready_pct = 100;
  endfunction

  // Reordering host up to 2 us, backpressure on every port
  function automatic void knobs_stress();
    host_rd_lat_min = 1;
    host_rd_lat_max = urange(40, 960);
    host_b_lat_min = 1;
    host_b_lat_max = urange(40, 960);
    host_cqe_b_lat_min = 1;
    host_cqe_b_lat_max = urange(1, 960);
    host_ready_pct = urange(60, 100);
    host_resp_gap_pct = urange(0, 20);
    host_reorder = 1;
    host_interleave = chance(50);
    host_w_before_aw = chance(50);
    buf_rd_lat_min = 1;
    buf_rd_lat_max = urange(1, 64);
    buf_b_lat_min = 1;
    buf_b_lat_max = urange(1, 64);
    buf_ready_pct = urange(60, 100);
    buf_resp_gap_pct = urange(0, 20);
    buf_reorder = 1;
    be_cmd_ready_pct = urange(50, 100);
    be_xrsp_ready_pct = urange(50, 100);
    be_lat_min = 1;
    be_lat_max = urange(1, 400);
    be_crsp_lat_min = 1;
    be_crsp_lat_max = urange(1, 100);
    be_xfer_min = 4;
    be_xfer_max = 4 * urange(1, 2048);
    be_buf_unaligned = chance(50);
    be_xfer_open_max = urange(1, 8);
    void'($value$plusargs("BE_OPEN_MAX=%d", be_xfer_open_max));
    msix_ready_pct = urange(30, 100);
    lite_ready_pct = urange(50, 100);
  endfunction

  // DIRECTED: QD1 READ, WRITE AND FLUSH

  task automatic test_qd1();
    bring_up();
    host_create_pair(1, 64, 1);
    rw_one(1, OpcRead, Ns4k, 100, 0, layout_default());
    rw_one(1, OpcWrite, Ns4k, 200, 0, layout_default());
    rw_one(1, OpcRead, Ns4k, 200, 0, layout_default());
    run_one(build_flush(1, Ns4k));
    rw_one(1, OpcWrite, Ns512, 64, 7, layout_default());
    rw_one(1, OpcRead, Ns512, 64, 7, layout_default());
  endtask

  task automatic test_qd1_read();
    bring_up();
    host_create_pair(1, 64, 1);
    rw_one(1, OpcRead, Ns4k, 100, 0, layout_default());
  endtask

  task automatic test_qd1_write();
    bring_up();
    host_create_pair(1, 64, 1);
    rw_one(1, OpcWrite, Ns4k, 300, 0, layout_default());
    rw_one(1, OpcRead, Ns4k, 300, 0, layout_default());
  endtask

  task automatic test_qd1_flush();
    bring_up();
    host_create_pair(1, 64, 1);
    run_one(build_flush(1, Ns4k));
    run_one(build_flush(1, Ns512));
  endtask

  // 16 KiB over a PRP list of three entries that chains after its first
  // entry, short enough for the whole-block netlist
  task automatic test_qd1_prp_list();
    layout_t layout;
    bring_up();
    host_create_pair(1, 64, 1);
    layout = layout_default();
    layout.list_off = 4096 - 8 * 2;
    rw_one(1, OpcWrite, Ns4k, 400, 3, layout);
    rw_one(1, OpcRead, Ns4k, 400, 3, layout);
  endtask

  // DIRECTED: PRP LAYOUTS

  task automatic test_prp_two_pages();
    layout_t layout;
    int unsigned offsets[6] = '{4, 8, 64, 512, 2048, 4092};
    bring_up();
    host_create_pair(1, 64, 1);
    foreach (offsets[i]) begin
      layout = layout_default();
      layout.prp1_off = offsets[i];
      rw_one(1, OpcWrite, Ns4k, 500 + i, 0, layout);
      rw_one(1, OpcRead, Ns4k, 500 + i, 0, layout);
      // 512-byte LBAs, 4 KiB of data over two pages
      rw_one(1, OpcWrite, Ns512, 800 + 8 * i, 7, layout);
      rw_one(1, OpcRead, Ns512, 800 + 8 * i, 7, layout);
      // two pages with less than a page of data
      layout.prp1_off = 4096 - 512 * (i + 1) + 4 * i;
      rw_one(1, OpcWrite, Ns512, 900 + 8 * i, i + 1, layout);
      rw_one(1, OpcRead, Ns512, 900 + 8 * i, i + 1, layout);
    end
  endtask

  task automatic test_prp_list_chain();
    layout_t layout;
    bring_up();
    host_create_pair(1, 64, 1);

    // 16 pages, 15 entries: the list page holds 7 and chains at its end
    layout = layout_default();
    layout.list_off = 4096 - 8 * 8;
    rw_one(1, OpcWrite, Ns4k, 2000, 15, layout);
    rw_one(1, OpcRead, Ns4k, 2000, 15, layout);

    // exactly filling the list page, no chain
    layout.list_off = 4096 - 8 * 15;
    rw_one(1, OpcWrite, Ns4k, 2100, 15, layout);
    rw_one(1, OpcRead, Ns4k, 2100, 15, layout);

    // one entry short of the page end, the last slot chains to a single entry
    layout.list_off = 4096 - 8 * 14;
    rw_one(1, OpcWrite, Ns4k, 2200, 15, layout);
    rw_one(1, OpcRead, Ns4k, 2200, 15, layout);

    // 1 MiB with PRP1 at an offset and the list starting near a page end
    layout.prp1_off = 'h40;
    layout.list_off = 4096 - 8 * 3;
    rw_one(1, OpcWrite, Ns512, 4096, 2047, layout);
    rw_one(1, OpcRead, Ns512, 4096, 2047, layout);

    // list in the middle of a page so that a 255-entry list chains once
    layout.prp1_off = 0;
    layout.list_off = 2048;
    rw_one(1, OpcWrite, Ns4k, 3000, 255, layout);
    rw_one(1, OpcRead, Ns4k, 3000, 255, layout);

    // chained list pages that start at an offset of their own
    layout.list_off = 4096 - 8 * 4;
    layout.chain_off = 4096 - 8 * 5;
    rw_one(1, OpcWrite, Ns4k, 3400, 15, layout);
    rw_one(1, OpcRead, Ns4k, 3400, 15, layout);
  endtask

  task automatic test_xfer_1mib(input bit lba_4k);
    layout_t layout;
    int unsigned nsid, nlb;
    bring_up();
    host_create_pair(1, 64, 1);
    nsid = lba_4k ? Ns4k : Ns512;
    nlb = lba_4k ? 255 : 2047;
    layout = layout_default();
    rw_one(1, OpcWrite, nsid, 8192, nlb, layout);
    rw_one(1, OpcRead, nsid, 8192, nlb, layout);
    layout.prp1_off = 'h100;
    layout.list_off = 'h800;
    rw_one(1, OpcWrite, nsid, 16384, nlb, layout);
    rw_one(1, OpcRead, nsid, 16384, nlb, layout);
    be_xfer_min = 4;
    be_xfer_max = 65536;
    rw_one(1, OpcRead, nsid, 8192, nlb, layout);
  endtask

  // PRP1 at every dword offset, 4 KiB reads and writes with several open
  task automatic test_prp1_offsets();
    layout_t layout;
    tb_cmd cmd;
    bring_up();
    host_create_pair(1, 256, 1);
    for (int unsigned off = 0; off < PageBytes; off += 4) begin
      layout = layout_default();
      layout.prp1_off = off;
      cmd = build_rw(1, OpcWrite, Ns512, 4 * off, 1 + (off / 4) % 8, layout);
      host_place(cmd);
      cmd = build_rw(1, OpcRead, Ns512, 100000 + 4 * off, 1 + (off / 4) % 8, layout);
      host_place(cmd);
      if (off % 32 == 28) host_ring(1);
      while (cmd_live.num() > 24) @(posedge vif.clk);
    end
    host_ring(1);
    host_wait_idle();
    // read back what was written, again at every offset
    for (int unsigned off = 0; off < PageBytes; off += 4) begin
      layout = layout_default();
      layout.prp1_off = (off + 512) % PageBytes;
      host_place(build_rw(1, OpcRead, Ns512, 4 * off, 1 + (off / 4) % 8, layout));
      if (off % 32 == 28) host_ring(1);
      while (cmd_live.num() > 24) @(posedge vif.clk);
    end
    host_ring(1);
  endtask

  // DIRECTED: DOORBELLS

  // Small queues so that tails, heads and phases wrap many times
  task automatic test_doorbell_wrap();
    tb_cmd cmd;
    bring_up();
    host_create_pair(1, 8, 1, 0, 4);
    host_create_pair(2, 5, 2, 0, 3);
    for (int i = 0; i < 120; i++) begin
      for (int q = 1; q <= 2; q++) begin
        cmd = build_rw(q, chance(50) ? OpcRead : OpcWrite, Ns512, 64 * i + 8 * q, urange(0, 7),
                       layout_random());
        host_place(cmd);
        if (chance(40)) host_ring(q);
      end
      if (chance(10)) begin
        host_ring(1);
        host_ring(2);
      end
    end
    host_ring(1);
    host_ring(2);
  endtask

  task automatic expect_event(input hnv_evt_code_e code, input int unsigned arg,
                              input int unsigned count_before);
    int unsigned waited;
    waited = 0;
    while (fw_event_count(code) == count_before && waited < 5000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw_event_count(code) == count_before) begin
      tb_error($sformatf("no %s event for arg %h", code.name(), arg));
      return;
    end
    for (int i = fw_events.size() - 1; i >= 0; i--) begin
      if (fw_events[i].event_word.code == code) begin
        if (fw_events[i].event_word.arg != arg)
          tb_error($sformatf("%s event arg %h, expected %h", code.name(),
                             fw_events[i].event_word.arg, arg));
        break;
      end
    end
  endtask

  task automatic test_doorbell_invalid();
    longint unsigned stamp;
    int unsigned value_events, reg_events;
    tb_cmd cmd;

    // while disabled the write is dropped without an event
    apply_reset();
    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    ring_sq(0, 3, 0, stamp);
    ring_cq(0, 1, 0);
    repeat (50) @(posedge vif.clk);
    if (fw_event_count(EvtDoorbellValue) + fw_event_count(EvtDoorbellReg) != 0)
      tb_error("doorbell while disabled raised an event");
    host_enable();
    host_create_pair(1, 64, 1);

    // SQ tail at the queue size
    value_events = fw_event_count(EvtDoorbellValue);
    ring_sq(1, 64, 0, stamp);
    expect_event(EvtDoorbellValue, 24'h00_0001, value_events);
    ring_sq(1, 1000, 0, stamp);
    expect_event(EvtDoorbellValue, 24'h00_0001, value_events + 1);

    // CQ head at the size, and past the tail with nothing posted
    ring_cq(1, 64, 0);
    expect_event(EvtDoorbellValue, 24'h01_0001, value_events + 2);
    ring_cq(1, 5, 0);
    expect_event(EvtDoorbellValue, 24'h01_0001, value_events + 3);

    // queues that do not exist
    reg_events = fw_event_count(EvtDoorbellReg);
    ring_sq(100, 1, 0, stamp);
    expect_event(EvtDoorbellReg, 200, reg_events);
    ring_cq(100, 1, 0);
    expect_event(EvtDoorbellReg, 201, reg_events + 1);
    ring_sq(77, 0, 0, stamp);
    expect_event(EvtDoorbellReg, 154, reg_events + 2);

    // the queue still works after the ignored writes
    rw_one(1, OpcRead, Ns4k, 10, 0, layout_default());

    // overrun: SQE reads held back, so the head stays while the tail moves
    host_rd_lat_min = 3000;
    host_rd_lat_max = 3000;
    for (int i = 0; i < 60; i++) host_place(build_rw(1, OpcRead, Ns512, 8 * i, 0, layout_default()));
    host_ring(1);
    repeat (20) @(posedge vif.clk);
    // 60 posted from the old tail, 3 free slots: advancing by 4 overruns the head
    ring_sq(1, (sqs[1].tail + 4) % 64, 0, stamp);
    expect_event(EvtDoorbellValue, 24'h00_0001, value_events + 4);
    host_rd_lat_min = 1;
    host_rd_lat_max = 1;
    host_wait_idle();
    rw_one(1, OpcRead, Ns4k, 10, 0, layout_default());
  endtask

  // DIRECTED: PARSER AND DESCRIPTOR ERRORS

  task automatic run_status(tb_cmd cmd, input hnv_status_t expected, input string what);
    if (cmd.exp_status != expected)
      tb_error($sformatf("%s: model predicts %s, test expects %s", what,
                         status_str(cmd.exp_status), status_str(expected)));
    run_one(cmd);
  endtask

  task automatic test_parser_errors();
    layout_t layout;
    tb_cmd cmd;
    hnv_sqe_t sqe;
    bring_up();
    host_create_pair(1, 64, 1);
    layout = layout_default();

    run_status(build_rw(1, OpcRead, 0, 0, 0, layout), status_of(SctGeneric, ScInvalidNamespace),
               "NSID 0");
    run_status(build_rw(1, OpcWrite, NsInactive, 0, 0, layout),
               status_of(SctGeneric, ScInvalidNamespace), "inactive namespace");
    run_status(build_rw(1, OpcRead, 33, 0, 0, layout), status_of(SctGeneric, ScInvalidNamespace),
               "NSID past the table");
    run_status(build_flush(1, 0), status_of(SctGeneric, ScInvalidNamespace), "flush of NSID 0");

    run_status(build_rw(1, OpcRead, NsSmall, 1017, 7, layout),
               status_of(SctGeneric, ScLbaOutOfRange), "LBA range past the end");
    run_status(build_rw(1, OpcRead, NsSmall, 1016, 7, layout), status_of(SctGeneric, ScSuccess),
               "LBA range to the last LBA");
    run_status(build_rw(1, OpcWrite, NsSmall, 64'hffff_ffff_ffff_fff0, 31, layout),
               status_of(SctGeneric, ScLbaOutOfRange), "LBA range wrapping");
    run_status(build_rw(1, OpcRead, NsSmall, 2048, 0, layout),
               status_of(SctGeneric, ScLbaOutOfRange), "SLBA past the end");

    run_status(build_rw(1, OpcRead, Ns4k, 0, 256, layout), status_of(SctGeneric, ScInvalidField),
               "MDTS plus one LBA");
    run_status(build_rw(1, OpcWrite, Ns512, 0, 2048, layout),
               status_of(SctGeneric, ScInvalidField), "MDTS plus 512 bytes");

    cmd = build_rw(1, OpcRead, Ns4k, 0, 0, layout);
    cmd.sqe.cdw0.psdt = PsdtReserved;
    predict(cmd, layout);
    run_status(cmd, status_of(SctGeneric, ScInvalidField), "PSDT reserved");

    // NSID is checked ahead of PSDT and MDTS
    cmd = build_rw(1, OpcRead, 0, 0, 300, layout);
    cmd.sqe.cdw0.psdt = PsdtReserved;
    predict(cmd, layout);
    run_status(cmd, status_of(SctGeneric, ScInvalidNamespace), "NSID before PSDT");
    // MDTS ahead of the LBA range
    run_status(build_rw(1, OpcRead, NsSmall, 1000, 300, layout),
               status_of(SctGeneric, ScInvalidField), "MDTS before range");

    layout.inject = InjPrp1Byte;
    run_status(build_rw(1, OpcRead, Ns4k, 0, 0, layout),
               status_of(SctGeneric, ScPrpOffsetInvalid), "PRP1 not dword aligned");
    layout.inject = InjPrp2Offset;
    layout.prp1_off = 'h400;
    run_status(build_rw(1, OpcWrite, Ns4k, 0, 0, layout),
               status_of(SctGeneric, ScPrpOffsetInvalid), "PRP2 page pointer with an offset");
    layout.inject = InjListPtr;
    layout.prp1_off = 0;
    run_status(build_rw(1, OpcRead, Ns4k, 0, 3, layout),
               status_of(SctGeneric, ScPrpOffsetInvalid), "PRP list pointer not qword aligned");
    layout.inject = InjListOffset;
    layout.bad_entry = 1;
    run_status(build_rw(1, OpcRead, Ns4k, 0, 3, layout),
               status_of(SctGeneric, ScPrpOffsetInvalid), "PRP list entry with an offset");
    layout.bad_entry = 0;
    layout.list_off = 4096 - 16;
    run_status(build_rw(1, OpcWrite, Ns4k, 0, 7, layout),
               status_of(SctGeneric, ScPrpOffsetInvalid), "PRP list entry ahead of a chain");
    layout.bad_entry = 6;
    run_status(build_rw(1, OpcRead, Ns4k, 0, 7, layout),
               status_of(SctGeneric, ScPrpOffsetInvalid), "PRP list entry after a chain");
    layout.inject = InjChainPtr;
    run_status(build_rw(1, OpcWrite, Ns4k, 0, 7, layout),
               status_of(SctGeneric, ScPrpOffsetInvalid), "PRP chain pointer not qword aligned");

    // commands for firmware
    sqe = '0;
    sqe.cdw0.opcode = 8'h08;  // Write Zeroes
    sqe.nsid = Ns4k;
    run_status(build_raw(1, sqe), status_of(SctGeneric, ScInvalidOpcode), "Write Zeroes routed");
    sqe = '0;
    sqe.cdw0.opcode = OpcRead;
    sqe.cdw0.fuse = 2'b01;
    sqe.nsid = Ns4k;
    run_status(build_raw(1, sqe), status_of(SctGeneric, ScInvalidOpcode), "fused Read routed");
    run_status(build_flush(1, NsidBroadcast), status_of(SctGeneric, ScSuccess),
               "broadcast flush routed");
    sqe = '0;
    sqe.cdw0.opcode = AdmIdentify;
    run_status(build_raw(0, sqe), status_of(SctGeneric, ScInvalidOpcode), "Identify routed");

    // good commands still pass
    rw_one(1, OpcWrite, Ns4k, 40, 3, layout_default());
    rw_one(1, OpcRead, Ns4k, 40, 3, layout_default());
  endtask

  // DIRECTED: ERROR INJECTION

  task automatic test_host_errors();
    layout_t layout;
    inject_e kinds[4] = '{InjHostData, InjHostDecerr, InjBuffer, InjBackend};
    bring_up();
    host_create_pair(1, 64, 1);
    foreach (kinds[i]) begin
      layout = layout_default();
      layout.inject = kinds[i];
      layout.prp1_off = 4 * i;
      rw_one(1, OpcRead, Ns4k, 100 + 8 * i, 3, layout);
      rw_one(1, OpcWrite, Ns4k, 200 + 8 * i, 3, layout);
      rw_one(1, OpcRead, Ns4k, 200 + 8 * i, 3, layout_default());
      // a long transfer split by the back end
      be_xfer_min = 512;
      be_xfer_max = 8192;
      rw_one(1, OpcRead, Ns512, 4096 + 512 * i, 255, layout);
      rw_one(1, OpcWrite, Ns512, 8192 + 512 * i, 255, layout);
      be_xfer_min = 0;
      be_xfer_max = 0;
    end
    layout = layout_default();
    layout.inject = InjDescRead;
    rw_one(1, OpcRead, Ns4k, 300, 7, layout);
    rw_one(1, OpcWrite, Ns4k, 300, 7, layout);
    rw_one(1, OpcRead, Ns4k, 300, 7, layout_default());
  endtask

  // SGL

  task automatic test_sgl();
    layout_t layout;
    bring_up();
    host_create_pair(1, 64, 1);
    for (int i = 0; i < 40; i++) begin
      layout = layout_default();
      layout.sgl = 1;
      layout.sgl_blocks = (i < 4) ? 1 : 0;
      layout.sgl_chain = (i % 3) == 2;
      rw_one(1, OpcWrite, Ns512, 64 * i, urange(0, 31), layout);
      layout.sgl_buckets = (i % 2) == 1;
      rw_one(1, OpcRead, Ns512, 64 * i, urange(0, 31), layout);
    end
  endtask

  // A Read whose second transfer lies in a bit bucket, while the first one
  // still reads the buffer: the answers must come in transfer order because
  // the back end frees the buffer of the oldest open transfer
  task automatic test_xfer_order();
    layout_t layout;
    knobs_fast();
    host_b_lat_min = 600;
    host_b_lat_max = 600;
    buf_rd_lat_min = 100;
    buf_rd_lat_max = 100;
    be_xfer_min = 8192;
    be_xfer_max = 8192;
    be_xfer_open_max = 4;
    bring_up();
    host_create_pair(1, 64, 1);
    for (int i = 0; i < 4; i++) begin
      layout = layout_default();
      layout.sgl = 1;
      layout.sgl_first_len = 8192;
      rw_one(1, OpcRead, Ns512, 64 * i, 31, layout);
    end
    // the same with PRP, where every transfer moves data
    for (int i = 0; i < 4; i++) rw_one(1, OpcRead, Ns512, 1024 + 64 * i, 31, layout_default());
  endtask

  // RANDOM TRAFFIC

  function automatic tb_cmd random_cmd(int unsigned q, bit with_errors, bit big);
    tb_cmd cmd;
    layout_t layout;
    int unsigned pick, nsid, nlb, tries;
    longint unsigned slba;
    bit [7:0] opcode;
    hnv_sqe_t sqe;

    pick = urange(0, 99);
    if (pick < 8) return build_flush(q, chance(50) ? Ns4k : Ns512);
    opcode = (pick < 54) ? OpcRead : OpcWrite;
    nsid = chance(50) ? Ns4k : Ns512;
    layout = layout_random();
    layout.sgl = chance(10);
    layout.sgl_chain = layout.sgl && chance(30);
    layout.sgl_buckets = layout.sgl && chance(30);

    pick = urange(0, 99);
    if (nsid == Ns4k) nlb = (pick < 70) ? urange(0, 3) : (pick < 97 || !big) ? urange(4, 31) : urange(32, 255);
    else nlb = (pick < 70) ? urange(0, 15) : (pick < 97 || !big) ? urange(16, 255) : urange(256, 2047);

    tries = 0;
    do begin
      slba = urange(0, 1 << 16) * 8;
      tries++;
    end while (!lba_free(nsid, slba, slba + nlb + 1, opcode == OpcWrite) && tries < 50);
    // a Read with the back-end fields of one in flight
    if (opcode == OpcRead && lba_busy.size() > 0 && chance(25)) begin
      lba_range_t twin;
      twin = lba_busy[urange(0, lba_busy.size() - 1)];
      if (!twin.is_write) begin
        nsid = twin.nsid;
        slba = twin.lo;
        nlb = int'(twin.hi - twin.lo) - 1;
      end
    end

    if (with_errors && chance(8)) begin
      pick = urange(0, 13);
      case (pick)
        0: nsid = chance(50) ? 0 : NsInactive;
        1: begin
          nsid = NsSmall;
          slba = 1024 - urange(0, nlb);
          if (nlb == 0) slba = 1024;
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
        12: begin
          sqe = '0;
          sqe.cdw0.opcode = 8'h08;
          sqe.nsid = nsid;
          return build_raw(q, sqe);
        end
        default: ;
      endcase
    end
    if (layout.sgl) layout.inject = (layout.inject inside {InjPrp1Byte}) ? InjNone : layout.inject;
    cmd = build_rw(q, opcode, nsid, slba, nlb, layout);
    if (cmd.exp_backend)
      lba_busy.push_back('{nsid: nsid, lo: slba, hi: slba + nlb + 1, is_write: cmd.is_write,
                           cmd: cmd});
    return cmd;
  endfunction

  task automatic run_random(input int unsigned count, input int unsigned queues,
                            input int unsigned depth, input bit with_errors, input bit big);
    int unsigned issued, q, tries, my_epoch;
    int unsigned sq_list[$];
    tb_cmd cmd;
    my_epoch = epoch;
    for (int unsigned i = 1; i <= queues; i++) sq_list.push_back(i);
    issued = 0;
    while (issued < count && epoch == my_epoch) begin
      q = sq_list[urange(0, sq_list.size() - 1)];
      tries = 0;
      while ((sqs[q].outstanding >= depth || sq_free(q) == 0) && tries < queues) begin
        q = (q % queues) + 1;
        tries++;
      end
      if (tries == queues) begin
        foreach (sq_list[i]) host_ring(sq_list[i]);
        @(posedge vif.clk);
        continue;
      end
      cmd = random_cmd(q, with_errors, big);
      host_place(cmd);
      issued++;
      if (unrung[q].size() >= host_db_batch || chance(30)) host_ring(q);
      if (chance(5)) repeat (urange(1, 200)) @(posedge vif.clk);
    end
    if (epoch == my_epoch) foreach (sq_list[i]) host_ring(sq_list[i]);
  endtask

  task automatic random_queues(input int unsigned queues, input int unsigned entries,
                               input bit shared_cqs, input bit wrr);
    int unsigned cqid;
    for (int unsigned q = 1; q <= queues; q++) begin
      cqid = (shared_cqs && q > 2 && chance(50)) ? urange(1, 2) : 0;
      host_create_pair(q, entries, q % HnvDefaultCfg.num_vectors, wrr ? urange(0, 3) : 0,
                       entries, cqid, !chance(10));
    end
  endtask

  task automatic test_random_one();
    int unsigned count;
    if (!$value$plusargs("COUNT=%d", count)) count = 3000;
    knobs_stress();
    host_db_batch = urange(1, 8);
    bring_up();
    random_queues(1, urange(8, 256), 0, 0);
    run_random(count, 1, urange(1, 64), 1, 1);
  endtask

  task automatic test_random_many();
    int unsigned count, queues;
    bit wrr;
    if (!$value$plusargs("COUNT=%d", count)) count = 6000;
    knobs_stress();
    host_db_batch = urange(1, 8);
    queues = urange(4, 16);
    wrr = chance(50);
    fw_hpw = urange(0, 7);
    fw_mpw = urange(0, 3);
    fw_lpw = urange(0, 1);
    bring_up(wrr);
    // some vectors coalesce, with the shortest timer so that none waits long
    for (int unsigned v = 1; v <= queues; v++)
      if (chance(40)) fw_program_vector(v, urange(0, 3), 1, 0);
    // and some with two units, so that a timer that starts early is seen
    for (int unsigned v = 1; v <= queues; v++)
      if (chance(30)) fw_program_vector(v, urange(0, 3), 2, 0);
    random_queues(queues, urange(8, 128), 1, wrr);
    run_random(count, queues, urange(4, 32), 1, 1);
  endtask

  // Full CQ with 1,024 commands completing: 32 SQs of 64 feed one CQ of 64
  // entries that the host stops draining for a while
  task automatic test_cq_full();
    knobs_fast();
    host_cq_hold = 0;
    bring_up();
    host_create_pair(1, 64, 1, 0, 64);
    for (int unsigned q = 2; q <= 32; q++) host_create_pair(q, 64, 1, 0, 64, 1);
    host_cq_hold = 1;
    for (int unsigned n = 0; n < 1024; n++) begin
      int unsigned q;
      q = 1 + n % 32;
      host_place(build_rw(q, chance(50) ? OpcRead : OpcWrite, Ns512, 8 * n, urange(0, 7),
                          layout_random()));
      if (n % 32 == 31) host_ring(q);
    end
    for (int unsigned q = 1; q <= 32; q++) host_ring(q);
    repeat (20000) @(posedge vif.clk);
    if (cqs[1].arrived != 63)
      tb_error($sformatf("full CQ holds %0d CQEs, expected 63", cqs[1].arrived));
    host_cq_hold = 0;
  endtask

  // RESET

  task automatic test_reset_only();
    bit [31:0] data;
    bring_up();
    apply_reset(40);
    queues_forget();
    active_cqs.delete();
    start_processes();
    reg_read(32'(RegCsts), data);
    if (data[0]) tb_error("CSTS.RDY set after reset");
    reg_read(32'(RegVs), data);
    if (data != VsValue) tb_error($sformatf("VS reads %h after reset", data));
    reg_read(32'(RegCc), data);
    if (data != 0) tb_error($sformatf("CC reads %h after reset", data));
    fw_bring_up();
    host_enable();
    host_create_pair(1, 64, 1);
    rw_one(1, OpcRead, Ns4k, 1, 0, layout_default());
  endtask

  // Every input handshake offered through reset and in the first cycle after it
  task automatic test_reset_first_cycle();
    bit [31:0] data;
    int unsigned waited;
    bit aw_done, w_done, ar_done, b_done, r_done;
    lite_manual = 1;
    be_stray_tag = 5;
    vif.rst_n <= 1'b0;
    epoch++;
    vif.reg_req <= '0;
    vif.reg_req.ar_valid <= 1'b1;
    vif.reg_req.ar_addr <= 32'(RegVs);
    vif.reg_req.aw_valid <= 1'b1;
    vif.reg_req.aw_addr <= 32'(RegAqa);
    vif.reg_req.w_valid <= 1'b1;
    vif.reg_req.w_data <= 32'h001f_001f;
    vif.reg_req.w_strb <= 4'hf;
    vif.reg_req.b_ready <= 1'b1;
    vif.reg_req.r_ready <= 1'b1;
    repeat (20) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    aw_done = 0;
    w_done = 0;
    ar_done = 0;
    b_done = 0;
    r_done = 0;
    waited = 0;
    while (!(b_done && r_done) && waited < 200) begin
      @(posedge vif.clk);
      waited++;
      if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) begin
        aw_done = 1;
        vif.reg_req.aw_valid <= 1'b0;
      end
      if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) begin
        w_done = 1;
        vif.reg_req.w_valid <= 1'b0;
      end
      if (vif.reg_req.ar_valid && vif.reg_rsp.ar_ready) begin
        ar_done = 1;
        vif.reg_req.ar_valid <= 1'b0;
      end
      if (vif.reg_rsp.b_valid && vif.reg_req.b_ready) begin
        b_done = 1;
        if (vif.reg_rsp.b_resp != AxiRespOkay) tb_error("first write after reset not OKAY");
      end
      if (vif.reg_rsp.r_valid && vif.reg_req.r_ready) begin
        r_done = 1;
        if (vif.reg_rsp.r_data != VsValue)
          tb_error($sformatf("first read after reset returns %h", vif.reg_rsp.r_data));
      end
    end
    if (!(b_done && r_done)) tb_error("register accesses offered at reset end never finished");
    vif.reg_req <= '0;
    lite_manual = 0;
    @(posedge vif.clk);
    start_processes();
    reg_read(32'(RegAqa), data);
    if (data != 32'h001f_001f) tb_error($sformatf("AQA reads %h", data));
    fw_bring_up();
    host_enable();
    host_create_pair(1, 64, 1);

    // the transfer request that the back end offered through reset names a
    // tag whose descriptors are not ready, so it is refused with an abort and
    // EvtDescNotReady
    if (be_stray_tag >= 0) tb_error("stray transfer request never answered");
    if (fw_find_event(EvtDescNotReady, 5, 0) < 0 || fw_event_count(EvtBackendBreach) != 0)
      tb_error($sformatf("stray request raised %0d EvtDescNotReady and %0d EvtBackendBreach",
                         fw_event_count(EvtDescNotReady), fw_event_count(EvtBackendBreach)));
    rw_one(1, OpcRead, Ns4k, 1, 0, layout_default());
  endtask

  // A write whose SQE was read and whose CQE has not arrived may or may not
  // reach the media before a reset, so the media stands as the back end has
  // it. Writes with a checked CQE, and those never fetched, keep their
  // expected data.
  function automatic void media_follow_undecided_writes();
    longint unsigned addr;
    foreach (cmd_live[k])
      if (cmd_live[k].is_write && cmd_live[k].state == CmdFetched) begin
        addr = media_addr(cmd_live[k].nsid, cmd_live[k].slba * lba_bytes(cmd_live[k].nsid));
        mem_copy(SpExpMedia, addr, SpMedia, addr, cmd_live[k].data_len);
      end
  endfunction

  task automatic test_reset_mid_traffic();
    int unsigned decided, undecided;
    knobs_stress();
    bring_up();
    random_queues(4, 64, 0, 0);

    // CQEs wait before the host takes them, so the reset finds writes
    // whose CQE was checked still open
    host_consume_delay = 4000;
    fork
      run_random(400, 4, 16, 0, 0);
    join_none
    repeat (urange(3000, 20000)) @(posedge vif.clk);
    host_db_batch = 1;
    host_consume_delay = 0;
    decided = 0;
    undecided = 0;
    foreach (cmd_live[k])
      if (cmd_live[k].is_write && cmd_live[k].state == CmdFetched) undecided++;
      else if (cmd_live[k].is_write && cmd_live[k].state == CmdCqeWritten) decided++;
    $display("  at the reset: %0d writes undecided, %0d with their CQE checked", undecided,
             decided);
    if (decided == 0) tb_error("the reset found no write with its CQE checked");
    media_follow_undecided_writes();
    apply_reset(10);
    media_follow_undecided_writes();
    queues_forget();
    extents_reset();
    active_cqs.delete();
    lba_busy.delete();
    @(posedge vif.clk);
    start_processes();
    fw_bring_up();
    host_enable();
    random_queues(3, 32, 0, 0);
    run_random(300, 3, 8, 0, 0);
  endtask

  // PERFORMANCE
  // Each figure is taken over a window in steady state. Commands are counted
  // when the host consumes their CQE.

  // Keep every listed SQ at depth with commands from make, ringing every eight
  task automatic keep_loaded(input int unsigned first, input int unsigned last,
                             input int unsigned depth, input longint unsigned stop_cycle,
                             input bit [7:0] opcode, input int unsigned nlb, input bit sequential);
    longint unsigned next_lba[NumQueuesMax];
    foreach (next_lba[q]) next_lba[q] = 64'(q) << 20;
    foreach (next_lba[q]) next_lba[q] += 64'(seed_index() - 1) * 4104;
    while (cycle < stop_cycle) begin
      for (int unsigned q = first; q <= last; q++) begin
        while (sqs[q].outstanding < depth && sq_free(q) > 0) begin
          longint unsigned slba;
          slba = sequential ? next_lba[q] : 64'(urange(0, 1 << 20)) * 8;
          next_lba[q] += nlb + 1;
          host_place(build_rw(q, opcode, Ns4k, slba, nlb, layout_default()));
          if (unrung[q].size() >= 8) host_ring(q);
        end
        if (unrung[q].size() > 0) host_ring(q);
      end
      @(posedge vif.clk);
    end
  endtask

  // 64 queues at depth 32, 4 KiB random reads, back end 60 us, host up to 2 us
  task automatic test_perf_reads();
    longint unsigned start;
    int unsigned window;
    int unsigned done_start;
    real rate;
    knobs_fast();
    host_rd_lat_max = 960;
    host_b_lat_max = 960;
    host_cqe_b_lat_max = 960;
    host_reorder = 1;
    be_lat_min = 28800;
    be_lat_max = 28800;
    bring_up();
    random_queues(64, 64, 0, 0);
    repeat (777 * (seed_index() - 1)) @(posedge vif.clk);
    window = 60000;
    fork
      keep_loaded(1, 64, 32, cycle + 40000 + window, OpcRead, 0, 0);
    join_none
    repeat (40000) @(posedge vif.clk);
    start = cycle;
    done_start = cmds_done;
    repeat (int'(window)) @(posedge vif.clk);
    rate = real'(cmds_done - done_start) * 480.0 / real'(cycle - start);
    $display("METRIC read_4k_mcmds_per_s %0.2f", rate);
    if (rate < 3.0) tb_error($sformatf("4 KiB reads reach %0.2f M/s, target 3.0", rate));
  endtask

  // 128 KiB sequential transfers on four queues at depth 4, host latency 1 us.
  // The rate is the data moved at the host port: W strobes for Reads and R
  // beats for Writes, whose transfers are beat aligned.
  task automatic test_perf_seq(input bit [7:0] opcode);
    longint unsigned start, bytes_start;
    int unsigned window;
    int unsigned done_start;
    real rate;
    string direction;
    knobs_fast();
    host_rd_lat_min = 480;
    host_rd_lat_max = 480;
    host_b_lat_min = 480;
    host_b_lat_max = 480;
    host_cqe_b_lat_min = 480;
    host_cqe_b_lat_max = 480;
    be_lat_min = 100;
    be_lat_max = 100;
    be_xfer_min = 16384;
    be_xfer_max = 16384;
    bring_up();
    random_queues(4, 64, 0, 0);
    repeat (777 * (seed_index() - 1)) @(posedge vif.clk);
    window = 60000;
    fork
      keep_loaded(1, 4, 4, cycle + 30000 + window, opcode, 31, 1);
    join_none
    repeat (30000) @(posedge vif.clk);
    start = cycle;
    done_start = cmds_done;
    bytes_start = host_data_bytes;
    repeat (int'(window)) @(posedge vif.clk);
    rate = real'(host_data_bytes - bytes_start) * 0.48 / real'(cycle - start);
    direction = (opcode == OpcRead) ? "read" : "write";
    $display("  %0d commands of 128 KiB completed in the window", cmds_done - done_start);
    $display("METRIC seq_%s_gbytes_per_s %0.2f", direction, rate);
    if (rate < 13.5)
      tb_error($sformatf("128 KiB sequential %ss reach %0.2f GB/s, target 13.5", direction, rate));
  endtask

  // DISPATCH

  task automatic run_test(input string name);
    case (name)
      "qd1": test_qd1();
      "qd1_read": test_qd1_read();
      "qd1_write": test_qd1_write();
      "qd1_flush": test_qd1_flush();
      "qd1_prp_list": test_qd1_prp_list();
      "prp_two_pages": test_prp_two_pages();
      "prp_list_chain": test_prp_list_chain();
      "xfer_1mib_4k": test_xfer_1mib(1);
      "xfer_1mib_512": test_xfer_1mib(0);
      "prp1_offsets": test_prp1_offsets();
      "doorbell_wrap": test_doorbell_wrap();
      "doorbell_invalid": test_doorbell_invalid();
      "parser_errors": test_parser_errors();
      "host_errors": test_host_errors();
      "sgl": test_sgl();
      "random_one": test_random_one();
      "random_many": test_random_many();
      "cq_full": test_cq_full();
      "reset_only": test_reset_only();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_mid_traffic": test_reset_mid_traffic();
      "xfer_order": test_xfer_order();
      "perf_reads": test_perf_reads();
      "perf_seq_read": test_perf_seq(OpcRead);
      "perf_seq_write": test_perf_seq(OpcWrite);
      default: begin
        bit found;
        run_test_recovery(name, found);
        if (!found) run_test_firmware(name, found);
        if (!found) run_test_acceptance(name, found);
        if (!found) run_test_coverage(name, found);
        if (!found) run_test_backend(name, found);
        if (!found) run_test_queues(name, found);
        if (!found) run_test_checks(name, found);
        if (!found) run_test_target(name, found);
        if (!found) run_test_drain(name, found);
        if (!found) tb_error($sformatf("unknown test %s", name));
      end
    endcase
  endtask
