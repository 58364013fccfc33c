  // SGL LIMIT AND FIRMWARE WINDOW TESTS

  // SGL CHAINS

  // Cut the one Data Block that the builder placed in the SQE into blocks of
  // dword lengths over the same bytes
  function automatic void sgl_split_blocks(tb_cmd cmd, int unsigned blocks,
                                           output hnv_sgl_desc_t descs[$]);
    hnv_sgl_desc_t whole, desc;
    longint unsigned addr, pos;
    int unsigned dwords, len;
    descs.delete();
    whole = hnv_sgl_desc_t'(cmd.sqe.dptr);
    if (cmd.segs.size() != 1 || whole.sgl_type != SglDataBlock) begin
      tb_error($sformatf("%s: expected one Data Block in the SQE", cmd.describe()));
      return;
    end
    dwords = whole.length / 4;
    addr = whole.address;
    pos = 0;
    cmd.segs.delete();
    for (int unsigned i = 0; i < blocks; i++) begin
      len = 4 * (dwords / blocks + ((i < dwords % blocks) ? 1 : 0));
      desc = '0;
      desc.sgl_type = SglDataBlock;
      desc.address = addr;
      desc.length = len;
      descs.push_back(desc);
      cmd.segs.push_back('{addr: addr, len: len, offset: int'(pos), bit_bucket: 0});
      addr += len;
      pos += len;
    end
  endfunction

  // Write a chain of segments, counts[s] data descriptors in segment s, each
  // segment but the last ending with a pointer to the next. Segments are
  // packed into list pages and never cross one.
  function automatic void sgl_place_chain(tb_cmd cmd, hnv_sgl_desc_t descs[$],
                                          int unsigned counts[$]);
    longint unsigned seg_addr[$];
    int unsigned seg_bytes[$];
    longint unsigned page, addr;
    int unsigned used, index;
    hnv_sgl_desc_t pointer;

    // placement
    page = 0;
    used = PageBytes;
    foreach (counts[s]) begin
      seg_bytes.push_back(16 * (counts[s] + ((s + 1 < counts.size()) ? 1 : 0)));
      if (used + seg_bytes[s] > PageBytes) begin
        page = page_alloc();
        own_list_page(cmd, page);
        used = 0;
      end
      seg_addr.push_back(page + used);
      used += seg_bytes[s];
    end

    // descriptors
    index = 0;
    foreach (counts[s]) begin
      addr = seg_addr[s];
      for (int unsigned i = 0; i < counts[s]; i++) begin
        host_wr_desc(addr, descs[index++]);
        addr += 16;
      end
      if (s + 1 < counts.size()) begin
        pointer = '0;
        pointer.sgl_type = (s + 2 == counts.size()) ? SglLastSegment : SglSegment;
        pointer.address = seg_addr[s+1];
        pointer.length = seg_bytes[s+1];
        host_wr_desc(addr, pointer);
      end
    end

    pointer = '0;
    pointer.sgl_type = (counts.size() == 1) ? SglLastSegment : SglSegment;
    pointer.address = seg_addr[0];
    pointer.length = seg_bytes[0];
    cmd.sqe.dptr = hnv_dptr_t'(pointer);
  endfunction

  // A 4 KiB command whose SGL holds the given number of Data Blocks in two
  // segments
  function automatic tb_cmd sgl_many_blocks(int unsigned q, bit [7:0] opcode,
                                            longint unsigned slba, int unsigned blocks);
    layout_t layout;
    tb_cmd cmd;
    hnv_sgl_desc_t descs[$];
    int unsigned counts[$];
    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 1;
    cmd = build_rw(q, opcode, Ns512, slba, 7, layout);
    sgl_split_blocks(cmd, blocks, descs);
    counts.push_back(200);
    counts.push_back(blocks - 200);
    sgl_place_chain(cmd, descs, counts);
    return cmd;
  endfunction

  // A 4 KiB command whose SGL is a chain of the given number of segments.
  // 127 segments hold one Data Block of 32 bytes each, the last one holds the
  // 128th, and the segments between hold only the pointer to the next.
  function automatic tb_cmd sgl_many_segments(int unsigned q, bit [7:0] opcode,
                                              longint unsigned slba, int unsigned segments);
    layout_t layout;
    tb_cmd cmd;
    hnv_sgl_desc_t descs[$];
    int unsigned counts[$];
    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 1;
    cmd = build_rw(q, opcode, Ns512, slba, 7, layout);
    sgl_split_blocks(cmd, 128, descs);
    for (int unsigned s = 0; s < segments; s++)
      counts.push_back((s < 127 || s == segments - 1) ? 1 : 0);
    sgl_place_chain(cmd, descs, counts);
    return cmd;
  endfunction

  // The prefetch rejects the SGL, so nothing reaches the back end
  function automatic void expect_sgl_count(tb_cmd cmd);
    cmd.exp_status = status_of(SctGeneric, ScInvalidSglCount);
    cmd.exp_backend = 0;
    cmd.exp_data = 0;
  endfunction

  task automatic test_sgl_count();
    tb_cmd cmd;
    tb_fw_plan plan;
    layout_t layout;
    hnv_sgl_desc_t descs[$];
    int unsigned counts[$];
    bring_up();
    host_create_pair(1, 64, 1);

    // 256 Data Blocks are allowed and 257 are not
    run_one(sgl_many_blocks(1, OpcWrite, 1000, 256));
    run_one(sgl_many_blocks(1, OpcRead, 1000, 256));
    cmd = sgl_many_blocks(1, OpcRead, 2000, 257);
    expect_sgl_count(cmd);
    run_one(cmd);
    cmd = sgl_many_blocks(1, OpcWrite, 2000, 257);
    expect_sgl_count(cmd);
    run_one(cmd);
    rw_one(1, OpcRead, Ns512, 2000, 7, layout_default());

    // 256 segments are allowed and 257 are not
    run_one(sgl_many_segments(1, OpcWrite, 3000, 256));
    run_one(sgl_many_segments(1, OpcRead, 3000, 256));
    cmd = sgl_many_segments(1, OpcRead, 4000, 257);
    expect_sgl_count(cmd);
    run_one(cmd);
    cmd = sgl_many_segments(1, OpcWrite, 4000, 257);
    expect_sgl_count(cmd);
    run_one(cmd);

    // the same count check on a firmware descriptor fetch
    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 1;
    cmd = build_routed_data(1, VendorRead, 4096, 1, layout);
    sgl_split_blocks(cmd, 257, descs);
    counts.push_back(200);
    counts.push_back(57);
    sgl_place_chain(cmd, descs, counts);
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScInvalidSglCount), 32'hc0de_0101);
    plan.status.dnr = 1;
    plan.fetch_len = 4096;
    plan.fetch_sc = ScInvalidSglCount;
    fw_submit(cmd, plan, plan.status);
    fw_check_done(cmd, plan);

    rw_one(1, OpcRead, Ns512, 4000, 7, layout_default());
  endtask

  // SGL LENGTHS AND SUBTYPES

  function automatic tb_cmd sgl_one_block(int unsigned q, bit [7:0] opcode, longint unsigned slba,
                                          output hnv_sgl_desc_t whole);
    layout_t layout;
    tb_cmd cmd;
    layout = layout_default();
    layout.sgl = 1;
    layout.sgl_blocks = 1;
    cmd = build_rw(q, opcode, Ns512, slba, 7, layout);
    whole = hnv_sgl_desc_t'(cmd.sqe.dptr);
    return cmd;
  endfunction

  function automatic void expect_sgl_type(tb_cmd cmd);
    cmd.exp_status = status_of(SctGeneric, ScSglTypeInvalid);
    cmd.exp_backend = 0;
    cmd.exp_data = 0;
  endfunction

  // Descriptors may describe more than the command's data, up to lengths
  // near 4 GiB, and a segment descriptor must have subtype 0
  task automatic test_sgl_lengths();
    tb_cmd cmd;
    hnv_sgl_desc_t whole, descs[$];
    int unsigned counts[$];
    bring_up();
    host_create_pair(1, 64, 1);

    // one Data Block far longer than the data
    for (int i = 0; i < 2; i++) begin
      cmd = sgl_one_block(1, (i == 0) ? OpcWrite : OpcRead, 5000, whole);
      whole.length = 32'hffff_fffc;
      cmd.sqe.dptr = hnv_dptr_t'(whole);
      run_one(cmd);
    end

    // two Data Blocks whose lengths add up past 32 bits
    cmd = sgl_one_block(1, OpcRead, 5100, whole);
    sgl_split_blocks(cmd, 2, descs);
    descs[1].length = 32'hffff_fffc;
    counts.delete();
    counts.push_back(2);
    sgl_place_chain(cmd, descs, counts);
    run_one(cmd);

    // a Bit Bucket of 4 MiB takes all of a Read's data
    cmd = sgl_one_block(1, OpcRead, 5200, whole);
    whole.sgl_type = SglBitBucket;
    whole.address = '0;
    whole.length = 32'h0040_0000;
    descs.delete();
    descs.push_back(whole);
    cmd.segs[0].bit_bucket = 1;
    cmd.segs[0].addr = 0;
    counts.delete();
    counts.push_back(1);
    sgl_place_chain(cmd, descs, counts);
    run_one(cmd);

    // subtype 1 on the Last Segment in the SQE, on a Segment in a segment,
    // and on a Data Block
    cmd = sgl_one_block(1, OpcRead, 5300, whole);
    descs.delete();
    descs.push_back(whole);
    counts.delete();
    counts.push_back(1);
    sgl_place_chain(cmd, descs, counts);
    cmd.sqe.dptr[123:120] = 4'h1;
    expect_sgl_type(cmd);
    run_one(cmd);

    cmd = sgl_one_block(1, OpcWrite, 5400, whole);
    sgl_split_blocks(cmd, 3, descs);
    counts.delete();
    counts.push_back(1);
    counts.push_back(1);
    counts.push_back(1);
    sgl_place_chain(cmd, descs, counts);
    begin
      hnv_sgl_desc_t first, pointer;
      first = hnv_sgl_desc_t'(cmd.sqe.dptr);
      pointer = hnv_sgl_desc_t'(rd32(SpHost, first.address + 16)[127:0]);
      pointer.subtype = 4'h1;
      host_wr_desc(first.address + 16, pointer);
    end
    expect_sgl_type(cmd);
    run_one(cmd);

    cmd = sgl_one_block(1, OpcRead, 5500, whole);
    whole.subtype = 4'h1;
    cmd.sqe.dptr = hnv_dptr_t'(whole);
    expect_sgl_type(cmd);
    run_one(cmd);

    rw_one(1, OpcRead, Ns512, 5500, 7, layout_default());
  endtask

  // FIRMWARE WINDOW

  // One register access while the caller holds lite_lock, so that the
  // firmware model cannot run between two accesses of a sequence
  task automatic held_access(input bit is_write, input bit [31:0] addr, input bit [31:0] wdata,
                             input bit [3:0] strb, output bit [31:0] rdata,
                             output bit [1:0] resp);
    int unsigned waited;
    bit addr_done, data_done;
    rdata = '0;
    resp = AxiRespSlverr;
    addr_done = 0;
    data_done = !is_write;
    if (is_write) begin
      vif.reg_req.aw_addr <= addr;
      vif.reg_req.aw_valid <= 1'b1;
      vif.reg_req.w_data <= wdata;
      vif.reg_req.w_strb <= strb;
      vif.reg_req.w_valid <= 1'b1;
      vif.reg_req.b_ready <= 1'b1;
    end else begin
      vif.reg_req.ar_addr <= addr;
      vif.reg_req.ar_valid <= 1'b1;
      vif.reg_req.r_ready <= 1'b1;
    end
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout) begin
        tb_error($sformatf("register access to %h not answered", addr));
        break;
      end
      if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) vif.reg_req.aw_valid <= 1'b0;
      if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) vif.reg_req.w_valid <= 1'b0;
      if (vif.reg_req.ar_valid && vif.reg_rsp.ar_ready) vif.reg_req.ar_valid <= 1'b0;
      if (is_write && vif.reg_rsp.b_valid) begin
        resp = vif.reg_rsp.b_resp;
        break;
      end
      if (!is_write && vif.reg_rsp.r_valid) begin
        resp = vif.reg_rsp.r_resp;
        rdata = vif.reg_rsp.r_data;
        break;
      end
    end
    vif.reg_req.aw_valid <= 1'b0;
    vif.reg_req.w_valid <= 1'b0;
    vif.reg_req.ar_valid <= 1'b0;
    vif.reg_req.b_ready <= 1'b0;
    vif.reg_req.r_ready <= 1'b0;
  endtask

  task automatic held_write(input bit [31:0] addr, input bit [31:0] data,
                            input bit [1:0] exp_resp = AxiRespOkay);
    bit [31:0] unused;
    bit [1:0] resp;
    held_access(1, addr, data, 4'hf, unused, resp);
    if (resp != exp_resp)
      tb_error($sformatf("register write %h: response %0d, expected %0d", addr, resp, exp_resp));
  endtask

  task automatic held_read(input bit [31:0] addr, output bit [31:0] data,
                           input bit [1:0] exp_resp = AxiRespOkay);
    bit [1:0] resp;
    held_access(0, addr, 0, 4'hf, data, resp);
    if (resp != exp_resp)
      tb_error($sformatf("register read %h: response %0d, expected %0d", addr, resp, exp_resp));
  endtask

  task automatic held_expect(input bit [31:0] addr, input bit [31:0] expected, input string what);
    bit [31:0] data;
    held_read(addr, data);
    if (data != expected)
      tb_error($sformatf("%s: %h reads %h, expected %h", what, addr, data, expected));
  endtask

  // Wait until firmware has nothing to serve, then take the register port
  task automatic window_lock();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge vif.clk);
      quiet = vif.fw_irq ? 0 : quiet + 1;
    end
    lite_lock.get();
  endtask

  function automatic bit [31:0] fw_addr(bit [11:0] offset);
    return 32'(RegFwBase) + 32'(offset);
  endfunction

  task automatic fw_expect(input bit [11:0] offset, input bit [31:0] expected,
                           input string what);
    bit [31:0] data;
    fw_read(offset, data);
    if (data != expected)
      tb_error($sformatf("%s: firmware offset %h reads %h, expected %h", what, offset, data,
                         expected));
  endtask

  // Registers that only hold a value for a later request. Reserved bits are
  // stored, and FwQueueBaseLo bits 11:0 read 0. Each register reports once,
  // with every bit that ever read back wrong.
  task automatic window_patterns();
    bit [11:0] offsets[10] = '{FwCplDw0, FwXferOffset, FwXferLength, FwXferBuffer, FwFetchLength,
                               FwQueueBaseLo, FwQueueBaseHi, FwQueueCfg, FwNsSizeLo, FwNsSizeHi};
    bit [31:0] patterns[6] = '{32'hffff_ffff, 32'h0000_0000, 32'ha5a5_a5a5, 32'h5a5a_5a5a,
                               32'h0123_4567, 32'hfedc_ba98};
    bit [31:0] wrong[10];
    bit [31:0] expected, data;
    foreach (wrong[r]) wrong[r] = '0;
    foreach (patterns[p]) begin
      foreach (offsets[r]) held_write(fw_addr(offsets[r]), patterns[p] ^ (32'(r) << 28));
      foreach (offsets[r]) begin
        expected = patterns[p] ^ (32'(r) << 28);
        if (offsets[r] == FwQueueBaseLo) expected[11:0] = '0;
        held_read(fw_addr(offsets[r]), data);
        wrong[r] |= data ^ expected;
      end
    end

    // a walking one through each register
    foreach (offsets[r])
      for (int b = 0; b < 32; b++) begin
        expected = 32'd1 << b;
        held_write(fw_addr(offsets[r]), expected);
        if (offsets[r] == FwQueueBaseLo && b < 12) expected = 0;
        held_read(fw_addr(offsets[r]), data);
        wrong[r] |= data ^ expected;
      end
    foreach (offsets[r])
      if (wrong[r] != 0)
        tb_error($sformatf("firmware offset %h: bits %h do not read back as written",
                           offsets[r], wrong[r]));

    // address bits 1:0 and the strobes are ignored
    begin
      bit [31:0] unused;
      bit [1:0] resp;
      held_access(1, fw_addr(FwCplDw0) + 2, 32'h1357_9bdf, 4'h1, unused, resp);
      if (resp != AxiRespOkay) tb_error("write with address bits 1:0 set not OKAY");
      held_expect(fw_addr(FwCplDw0) + 3, 32'h1357_9bdf, "write with one strobe");
    end
  endtask

  // Unmapped offsets answer SLVERR and a write there changes nothing.
  // Reserved BAR0 offsets read 0 and answer OKAY.
  task automatic window_unmapped();
    bit [11:0] holes[] = '{12'h020, 12'h03c, 12'h088, 12'h08c, 12'h0a8, 12'h0ac,
                           12'h0cc, 12'h0d4, 12'h0dc, 12'h0e4, 12'h0ec, 12'h0f8, 12'h0fc,
                           12'h100, 12'h800, 12'hffc};
    bit [31:0] outside[] = '{32'h0000_4000, 32'h0000_fffc, 32'h0001_1000, 32'h0002_0000,
                             32'h8000_0000, 32'hffff_fffc};
    bit [31:0] reserved[] = '{32'h0000_000c, 32'h0000_0010, 32'h0000_0018, 32'h0000_0020,
                              32'h0000_0038, 32'h0000_0ffc, 32'h0000_1408, 32'h0000_2000,
                              32'h0000_3ffc};
    bit [31:0] data;
    int unsigned events;

    held_write(fw_addr(FwCplDw0), 32'h600d_cafe);
    foreach (holes[i]) begin
      held_write(fw_addr(holes[i]), 32'hdead_beef, AxiRespSlverr);
      held_read(fw_addr(holes[i]), data, AxiRespSlverr);
    end
    held_expect(fw_addr(FwCplDw0), 32'h600d_cafe, "after unmapped writes");
    foreach (outside[i]) begin
      held_write(outside[i], 32'hdead_beef, AxiRespSlverr);
      held_read(outside[i], data, AxiRespSlverr);
    end
    foreach (reserved[i]) begin
      held_write(reserved[i], 32'hffff_ffff);
      held_expect(reserved[i], 0, "reserved BAR0 offset");
    end

    // doorbells read 0, and the identification registers hold their values
    held_expect(32'(RegDoorbellBase), 0, "SQ 0 tail doorbell");
    held_expect(32'(RegDoorbellBase) + 4, 0, "CQ 0 head doorbell");
    held_expect(32'(RegDoorbellBase) + 8 * 128 + 4, 0, "CQ 128 head doorbell");
    held_expect(32'(RegCap), 32'h1403_0fff, "CAP low");
    held_expect(32'(RegCap) + 4, 32'h0000_0020, "CAP high");
    held_expect(32'(RegVs), VsValue, "VS");
    lite_lock.put();

    // the reserved offsets above the doorbells raised nothing
    events = fw_events.size();
    repeat (300) @(posedge vif.clk);
    if (fw_events.size() != events) tb_error("a reserved BAR0 write raised an event");
    window_lock();
  endtask

  // Dropped doorbell events set FwStatus bit 5, which only a 1 clears. The
  // event queue holds 32 and the doorbell check queue four more, so 48
  // refused doorbells with firmware kept off the port must lose some.
  task automatic window_event_lost();
    localparam int unsigned Flood = 48;
    bit [31:0] data;
    int unsigned events_before, received, sent;

    held_expect(fw_addr(FwEvtCount), 0, "event count before the flood");
    held_write(fw_addr(FwEvtPop), 0);
    held_write(fw_addr(FwRcmdPop), 0);
    held_expect(fw_addr(FwEvtCount), 0, "event pop when empty");
    held_expect(fw_addr(FwEvtData), 0, "event data when empty");
    held_expect(fw_addr(FwRcmdCount), 0, "routed pop when empty");
    held_read(fw_addr(FwRcmdHeader), data);
    if (data[31]) tb_error("FwRcmdHeader valid with the routed FIFO empty");
    held_expect(fw_addr(FwIrqStatus), 0, "interrupt status when empty");
    held_read(fw_addr(FwStatus), data);
    if (data[FwStatusEvtLostBit]) tb_error("FwStatus bit 5 set before any drop");

    // one refused doorbell, then the pops when empty left the count right
    events_before = fw_events.size();
    held_write(32'(RegDoorbellBase) + 8 * 100, 1);
    repeat (20) @(posedge vif.clk);
    held_expect(fw_addr(FwEvtCount), 1, "event count after one doorbell");
    held_expect(fw_addr(FwIrqStatus), 1, "interrupt status with one event");
    held_expect(fw_addr(FwEvtData), {EvtDoorbellReg, 24'd200}, "head event");

    sent = 1;
    for (int i = 0; i < Flood; i++) begin
      held_write(32'(RegDoorbellBase) + 8 * 100 + 4, 1);
      sent++;
    end
    repeat (50) @(posedge vif.clk);
    held_expect(fw_addr(FwEvtCount), 32, "event count with the queue full");
    held_read(fw_addr(FwStatus), data);
    if (!data[FwStatusEvtLostBit]) tb_error("FwStatus bit 5 clear after the flood");

    // writing 0 keeps the bit, writing 1 clears it, and a new drop sets it
    held_write(fw_addr(FwStatus), 0);
    held_read(fw_addr(FwStatus), data);
    if (!data[FwStatusEvtLostBit]) tb_error("FwStatus bit 5 cleared by writing 0");
    held_write(fw_addr(FwStatus), 32'd1 << FwStatusEvtLostBit);
    held_read(fw_addr(FwStatus), data);
    if (data[FwStatusEvtLostBit]) tb_error("FwStatus bit 5 still set after writing 1");
    held_write(32'(RegDoorbellBase) + 8 * 100, 2);
    sent++;
    repeat (20) @(posedge vif.clk);
    held_read(fw_addr(FwStatus), data);
    if (!data[FwStatusEvtLostBit]) tb_error("FwStatus bit 5 clear after a drop on a full queue");
    held_write(fw_addr(FwStatus), 32'd1 << FwStatusEvtLostBit);
    held_read(fw_addr(FwStatus), data);
    if (data[FwStatusEvtLostBit]) tb_error("FwStatus bit 5 still set after the second clear");
    lite_lock.put();

    // firmware drains what was kept
    window_lock();
    received = fw_events.size() - events_before;
    $display("  %0d refused doorbells, %0d events reached firmware", sent, received);
    if (received < 36 || received >= sent)
      tb_error($sformatf("%0d of %0d doorbell events kept, expected at least 36 and a drop",
                         received, sent));
    for (int i = events_before; i < fw_events.size(); i++)
      if (fw_events[i].event_word.code != EvtDoorbellReg ||
          !(fw_events[i].event_word.arg inside {24'd200, 24'd201}))
        tb_error($sformatf("flood event %s arg %h", fw_events[i].event_word.code.name(),
                           fw_events[i].event_word.arg));
    held_expect(fw_addr(FwEvtCount), 0, "event count after the drain");
    held_read(fw_addr(FwStatus), data);
    if (data[FwStatusEvtLostBit]) tb_error("FwStatus bit 5 set after the drain");
  endtask

  // Registers whose write loads a setting: the arbitration weights, a vector
  // and FwCtrl. Only the weight register's unused bits 7:0 are written as 1.
  task automatic window_settings();
    hnv_fw_vector_reg_t vec;
    bit [31:0] value, csts;

    value = 32'h0307_0fff;
    held_write(fw_addr(FwArbWeights), value);
    held_expect(fw_addr(FwArbWeights), value, "FwArbWeights");
    value = {8'(fw_hpw), 8'(fw_mpw), 8'(fw_lpw), 8'h00};
    held_write(fw_addr(FwArbWeights), value);
    held_expect(fw_addr(FwArbWeights), value, "FwArbWeights restored");

    // vector 100 serves no CQ
    vec = '0;
    vec.vector = 8'd100;
    vec.threshold = 8'hfe;
    vec.time_100us = 8'h81;
    vec.disable_coalescing = 1'b1;
    held_write(fw_addr(FwVectorCtrl), vec);
    held_expect(fw_addr(FwVectorCtrl), vec, "FwVectorCtrl");
    vec.vector = 8'd128;
    vec.threshold = 8'h01;
    vec.time_100us = 8'h7e;
    vec.disable_coalescing = 1'b0;
    held_write(fw_addr(FwVectorCtrl), vec);
    held_expect(fw_addr(FwVectorCtrl), vec, "FwVectorCtrl vector 128");

    // CFS and SHST show in CSTS, bit 8 reads 0 and bit 9 stays set
    held_write(fw_addr(FwCtrl), 32'h0000_010d);
    held_expect(fw_addr(FwCtrl), 32'h0000_020d, "FwCtrl with CFS, SHST 3 and bit 8");
    held_read(32'(RegCsts), csts);
    if (csts[3:1] != 3'b111 || !csts[0])
      tb_error($sformatf("CSTS %h with CFS and SHST 3 written", csts));
    held_write(fw_addr(FwCtrl), 32'h0000_0004);
    held_expect(fw_addr(FwCtrl), 32'h0000_0204, "FwCtrl with SHST 1");
    held_read(32'(RegCsts), csts);
    if (csts[3:1] != 3'b010) tb_error($sformatf("CSTS %h with SHST 1 written", csts));
    held_write(fw_addr(FwCtrl), 32'h0000_0000);
    held_expect(fw_addr(FwCtrl), 32'h0000_0200, "FwCtrl cleared");
    held_read(32'(RegCsts), csts);
    if (csts[3:1] != 0 || !csts[0]) tb_error($sformatf("CSTS %h after FwCtrl cleared", csts));
  endtask

  // A namespace loaded here with a size above 32 bits decides the range
  // check of the commands that follow
  task automatic window_namespace();
    hnv_fw_ns_ctrl_reg_t ctrl;
    tb_cmd cmd;
    ctrl = '0;
    ctrl.index = 5'd20;
    ctrl.active = 1'b1;
    fw_write(FwNsSizeLo, 32'h0000_0010);
    fw_write(FwNsSizeHi, 32'h0000_0001);
    fw_write(FwNsCtrl, ctrl);
    fw_expect(FwNsSizeLo, 32'h0000_0010, "FwNsSizeLo");
    fw_expect(FwNsSizeHi, 32'h0000_0001, "FwNsSizeHi");
    fw_expect(FwNsCtrl, ctrl, "FwNsCtrl");
    ns_table[20] = '{active: 1, lba_4k: 0, nsze: 64'h1_0000_0010};

    rw_one(1, OpcWrite, 21, 64'h1_0000_0008, 7, layout_default());
    rw_one(1, OpcRead, 21, 64'h1_0000_0008, 7, layout_default());
    cmd = build_rw(1, OpcRead, 21, 64'h1_0000_0009, 7, layout_default());
    if (cmd.exp_status != status_of(SctGeneric, ScLbaOutOfRange))
      tb_error("model does not predict LBA Out of Range past the loaded size");
    run_one(cmd);

    // the route bit reads back, and clearing it again leaves the entry as it was
    ctrl.route_fw = 1'b1;
    fw_write(FwNsCtrl, ctrl);
    fw_expect(FwNsCtrl, ctrl, "FwNsCtrl with the route bit");
    ctrl.route_fw = 1'b0;
    ctrl.lba_4k = 1'b1;
    fw_write(FwNsCtrl, ctrl);
    fw_expect(FwNsCtrl, ctrl, "FwNsCtrl with 4 KiB LBAs");
    ns_table[20].lba_4k = 1;
    cmd = build_rw(1, OpcRead, 21, 64'h1_0000_000f, 0, layout_default());
    run_one(cmd);
    cmd = build_rw(1, OpcRead, 21, 64'h1_0000_000f, 1, layout_default());
    run_one(cmd);
  endtask

  // Queue commands through the window, each read back after its B
  task automatic window_queue_commands();
    hnv_fw_queue_cfg_reg_t cfg;
    hnv_fw_queue_cmd_reg_t qcmd;
    longint unsigned cq_base, sq_base;
    int unsigned events_before;

    cq_base = queue_alloc(16 * CqeBytes);
    sq_base = queue_alloc(16 * SqeBytes);
    cfg = '0;
    cfg.size = 12'd15;
    cfg.id = 8'd9;
    fw_queue_cmd(QopCreateCq, 120, cq_base, cfg);
    fw_expect(FwQueueBaseLo, {cq_base[31:12], 12'h000}, "FwQueueBaseLo");
    fw_expect(FwQueueBaseHi, cq_base[63:32], "FwQueueBaseHi");
    fw_expect(FwQueueCfg, cfg, "FwQueueCfg for a CQ");
    qcmd = '0;
    qcmd.op = QopCreateCq;
    qcmd.qid = 8'd120;
    fw_expect(FwQueueCmd, qcmd, "FwQueueCmd create CQ");

    cfg = '0;
    cfg.size = 12'd15;
    cfg.id = 8'd120;
    cfg.prio = 2'd2;
    cfg.burst = 3'd2;
    fw_queue_cmd(QopCreateSq, 120, sq_base, cfg);
    fw_expect(FwQueueCfg, cfg, "FwQueueCfg for an SQ");
    qcmd.op = QopCreateSq;
    fw_expect(FwQueueCmd, qcmd, "FwQueueCmd create SQ");

    events_before = fw_event_count(EvtSqDeleted);
    cfg = '0;
    fw_queue_cmd(QopDeleteSq, 120, 0, cfg);
    qcmd.op = QopDeleteSq;
    fw_expect(FwQueueCmd, qcmd, "FwQueueCmd delete SQ");
    expect_event(EvtSqDeleted, 120, events_before);

    // operation 0 names no command and changes no queue
    events_before = fw_events.size();
    fw_queue_cmd(QopNone, 1, 0, cfg);
    qcmd.op = QopNone;
    qcmd.qid = 8'd1;
    fw_expect(FwQueueCmd, qcmd, "FwQueueCmd with operation 0");
    repeat (200) @(posedge vif.clk);
    if (fw_events.size() != events_before) tb_error("queue operation 0 raised an event");
    qcmd.qid = 8'd120;

    events_before = fw_event_count(EvtCqDeleted);
    fw_queue_cmd(QopDeleteCq, 120, 0, cfg);
    qcmd.op = QopDeleteCq;
    fw_expect(FwQueueCmd, qcmd, "FwQueueCmd delete CQ");
    expect_event(EvtCqDeleted, 120, events_before);
  endtask

  // Completion, transfer and fetch registers hold what the firmware model
  // wrote for a routed command, and a transfer or completion for a tag that
  // is not routed is refused or ignored
  task automatic window_requests();
    tb_cmd cmd;
    tb_fw_plan plan;
    hnv_fw_tag_dir_reg_t ctrl;
    hnv_fw_cpl_reg_t cpl;
    tb_fw_xfer last;
    int index;
    int unsigned from;

    // a Read that firmware fails with DNR set, then a Write that succeeds
    for (int unsigned pass = 0; pass < 2; pass++) begin
      bit to_device;
      to_device = pass == 1;
      cmd = build_routed_data(1, to_device ? VendorWrite : VendorRead, 12288, !to_device,
                              layout_default());
      plan = fw_plan_data(cmd, 8192, 1);
      if (!to_device) begin
        plan.status = status_of(SctGeneric, ScInternalError);
        plan.status.dnr = 1;
      end
      fw_submit(cmd, plan, plan.status);
      fw_check_done(cmd, plan);
      last = plan.xfers[plan.xfers.size()-1];
      ctrl = '0;
      ctrl.tag = plan.tag[9:0];
      ctrl.to_device = to_device;
      cpl = '0;
      cpl.tag = plan.tag[9:0];
      cpl.status = plan.status;
      fw_expect(FwFetchLength, 12288, "FwFetchLength");
      fw_expect(FwFetchCtrl, ctrl, "FwFetchCtrl");
      fw_expect(FwXferOffset, 32'(last.offset), "FwXferOffset");
      fw_expect(FwXferLength, 32'(last.length), "FwXferLength");
      fw_expect(FwXferBuffer, 32'(last.buf_addr), "FwXferBuffer");
      fw_expect(FwXferCtrl, ctrl, "FwXferCtrl");
      fw_expect(FwCplDw0, plan.dw0, "FwCplDw0");
      fw_expect(FwCplCtrl, cpl, "FwCplCtrl");
    end

    // tag 1000 holds no command, so the transfer is refused with status 3
    from = fw_events.size();
    fw_write(FwXferOffset, 0);
    fw_write(FwXferLength, 512);
    fw_write(FwXferBuffer, 32'h9800_0000);
    ctrl = '0;
    ctrl.tag = 10'd1000;
    ctrl.to_device = 1'b1;
    fw_write(FwXferCtrl, ctrl);
    fw_expect(FwXferCtrl, ctrl, "FwXferCtrl for a free tag");
    fw_wait_event(EvtXferDone, EvtXferDone, 1000, from, index);
    if (index >= 0 && fw_events[index].event_word.arg[17:16] != XferAborted)
      tb_error($sformatf("transfer for a free tag answered status %0d",
                         fw_events[index].event_word.arg[17:16]));

    // and a completion for it writes no CQE, which the CQE check would catch
    fw_write(FwCplDw0, 32'h0bad_0bad);
    cpl = '0;
    cpl.tag = 10'd1000;
    fw_write(FwCplCtrl, cpl);
    fw_expect(FwCplCtrl, cpl, "FwCplCtrl for a free tag");
    repeat (2000) @(posedge vif.clk);
  endtask

  task automatic test_fw_window_regs();
    bit [11:0] writable[] = '{FwCplDw0, FwCplCtrl, FwXferOffset, FwXferLength, FwXferBuffer,
                              FwXferCtrl, FwFetchLength, FwFetchCtrl, FwQueueBaseLo,
                              FwQueueBaseHi, FwQueueCfg, FwQueueCmd, FwNsSizeLo, FwNsSizeHi,
                              FwNsCtrl, FwArbWeights, FwVectorCtrl, FwCtrl};
    bit [31:0] data;

    // reset values, read before the firmware model runs
    apply_reset();
    foreach (writable[i]) fw_expect(writable[i], 0, "after reset");
    fw_read(FwStatus, data);
    if (data[2:0] != 0 || data[FwStatusEvtLostBit])
      tb_error($sformatf("FwStatus %h after reset", data));
    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    host_enable();
    host_create_pair(1, 64, 1);

    window_lock();
    window_patterns();
    window_unmapped();
    window_event_lost();
    window_settings();
    lite_lock.put();

    window_namespace();
    window_queue_commands();
    window_requests();
    rw_one(1, OpcRead, Ns4k, 77, 1, layout_default());
  endtask

  // DISABLE MEETING THE TAG REQUEST

  // A parsed command asks for its tag for a single cycle, and a stop in that
  // cycle sends it back without one. Each round therefore writes CC.EN = 0 a
  // swept number of cycles after the last R beat of an eight-SQE read, so
  // that in some rounds the stop meets one of the eight asking.
  task automatic test_disable_meets_tag();
    localparam int unsigned Batch = 8;
    localparam int unsigned Rounds = 40;
    tb_cmd batch[$];
    longint unsigned rdy_low, start, data_end;
    int unsigned done_before, completed, dropped;
    bit [31:0] data;

    knobs_fast();
    apply_reset();
    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    completed = 0;
    dropped = 0;

    for (int unsigned delay = 0; delay < Rounds; delay++) begin
      host_enable(8, 8);
      host_create_pair(1, 2 * Batch, 1);

      // one doorbell for the whole batch
      batch.delete();
      for (int unsigned i = 0; i < Batch; i++) begin
        batch.push_back(meet_cmd(1));
        host_place(batch[i]);
      end
      done_before = cmds_done;
      host_ring(1);

      start = cycle;
      while (batch[Batch-1].sqe_data_cycle == 0 && cycle - start < MeetLimit)
        @(posedge vif.clk);
      if (batch[Batch-1].sqe_data_cycle == 0) begin
        tb_error($sformatf("round %0d: the SQE read returned no data", delay));
        break;
      end
      data_end = batch[Batch-1].sqe_data_cycle;
      while (cycle < data_end + delay) @(posedge vif.clk);

      host_disable(rdy_low);
      completed += cmds_done - done_before;
      dropped += Batch - (cmds_done - done_before);
      repeat (100) @(posedge vif.clk);
      if (be_open_commands != 0)
        tb_error($sformatf("round %0d: back end still holds %0d commands after the drain", delay,
                           be_open_commands));
      fw_read(FwStatus, data);
      if (fw_status_state(data) != 0)
        tb_error($sformatf("round %0d: recovery state %0d after the drain", delay,
                           fw_status_state(data)));
      forget_all();
      disable_pending = 0;
    end
    $display("  %0d rounds: %0d commands completed before the drain ended, %0d dropped", Rounds,
             completed, dropped);

    // reads after the last enable
    host_enable();
    host_create_pair(1, 64, 1);
    place_reads(1, 48, 64'h4000, 1);
    host_wait_idle();
  endtask

  // DISPATCH

  task automatic run_test_coverage(input string name, output bit found);
    found = 1;
    case (name)
      "sgl_count": test_sgl_count();
      "fw_window_regs": test_fw_window_regs();
      "sgl_lengths": test_sgl_lengths();
      "disable_meets_tag": test_disable_meets_tag();
      default: found = 0;
    endcase
  endtask
