// Register map, doorbell decode, firmware requests and event queue of hnv_regs.
module tb_regs;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned EventDepth = Cfg.event_fifo_entries;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [31:0] FwBase = 32'(RegFwBase);
  localparam int unsigned UnitSource = 0;
  localparam int unsigned ManualSource = NumEvtSrc - 1;

  logic                            clk;
  logic                            rst_n;
  hnv_ctrl_t                       ctrl;
  hnv_lite_req_t                   req;
  hnv_lite_rsp_t                   rsp;
  hnv_cc_t                         cc;
  hnv_aqa_t                        aqa;
  logic           [ HostAddrW-1:0] asq;
  logic           [ HostAddrW-1:0] acq;
  logic                            csts_rdy;
  logic           [           7:0] fw_status;
  logic                            evt_lost;
  logic                            db_valid;
  hnv_doorbell_t                   db;
  logic                            qcmd_valid;
  hnv_queue_cmd_t                  qcmd;
  logic                            qcmd_ready;
  logic                            ns_valid;
  hnv_ns_entry_t                   ns;
  hnv_arb_cfg_t                    arb_cfg;
  logic                            vec_valid;
  hnv_vec_cfg_t                    vec;
  logic                            rcmd_valid;
  hnv_rcmd_t                       rcmd;
  logic           [RcmdCountW-1:0] rcmd_count;
  logic                            rcmd_pop;
  logic                            cpl_valid;
  hnv_fw_cpl_t                     cpl;
  logic                            cpl_ready;
  logic                            xfer_valid;
  hnv_fw_xfer_t                    xfer;
  logic                            xfer_ready;
  logic                            fetch_valid;
  hnv_fw_fetch_t                   fetch;
  logic                            fetch_ready;
  logic                            drain_ack;
  logic           [ NumEvtSrc-1:0] evt_valid;
  hnv_event_t     [ NumEvtSrc-1:0] evt;
  logic           [ NumEvtSrc-1:0] evt_ready;
  logic                            fw_irq;

  int                              errors;
  int                              cycle;
  string                           test_name;
  bit                              fast_master;
  bit                              sources_on;
  int                              source_rate;
  int                              fill_left;
  int                              event_serial;
  hnv_rcmd_t                       routed                [        $];
  hnv_rcmd_t                       stale_rcmd;
  int                              source_served         [NumEvtSrc];
  bit                              source_taken          [NumEvtSrc];

  // Observed outputs, filled by the monitors
  hnv_doorbell_t                   seen_doorbells        [        $];
  int                              seen_ns;
  int                              seen_vec;
  int                              seen_drain_ack;
  int                              seen_pops;
  hnv_queue_cmd_t                  seen_qcmd;
  hnv_fw_cpl_t                     seen_cpl;
  hnv_fw_xfer_t                    seen_xfer;
  hnv_fw_fetch_t                   seen_fetch;
  int                              request_handshakes;
  int                              request_cycle;
  int                              b_cycle;

  // Event queue as the port must show it, rebuilt from the port
  hnv_event_t                      event_model           [        $];
  int                              model_size_before;
  hnv_event_t                      model_head_before;
  hnv_event_t                      taken_events          [        $];
  logic           [          31:0] ar_addresses          [        $];
  logic           [          31:0] aw_addresses          [        $];
  int                              ar_cycles             [        $];
  int                              r_answers;
  int                              b_answers;
  int                              last_ar_cycle;
  int                              last_r_rise;
  int                              last_r_delay;
  bit                              r_open_before;
  bit                              b_open_before;
  bit                              in_reset_before;
  bit                              push_before;
  int                              last_removal;
  int                              takes_with_push;
  int                              empty_takes_with_push;
  int                              close_removals;

  // Request consumers
  logic                            qcmd_random;
  logic                            cpl_random;
  logic                            xfer_random;
  logic                            fetch_random;
  bit                              hold_requests;
  bit                              unit_mode;
  int                              unit_serial;
  bit                              unit_taken;
  hnv_event_t                      unit_event;
  logic           [ NumEvtSrc-1:0] source_valid;
  hnv_event_t     [ NumEvtSrc-1:0] source_event;
  bit                              manual_on;
  logic                            manual_valid;
  hnv_event_t                      manual_event;

  // DUT

  hnv_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctrl_i          (ctrl),
      .reg_req_i       (req),
      .reg_rsp_o       (rsp),
      .cc_o            (cc),
      .aqa_o           (aqa),
      .asq_o           (asq),
      .acq_o           (acq),
      .csts_rdy_i      (csts_rdy),
      .fw_status_i     (fw_status),
      .evt_lost_i      (evt_lost),
      .db_valid_o      (db_valid),
      .db_o            (db),
      .qcmd_valid_o    (qcmd_valid),
      .qcmd_o          (qcmd),
      .qcmd_ready_i    (qcmd_ready),
      .ns_valid_o      (ns_valid),
      .ns_o            (ns),
      .arb_cfg_o       (arb_cfg),
      .vec_valid_o     (vec_valid),
      .vec_o           (vec),
      .rcmd_valid_i    (rcmd_valid),
      .rcmd_i          (rcmd),
      .rcmd_count_i    (rcmd_count),
      .rcmd_pop_o      (rcmd_pop),
      .fw_cpl_valid_o  (cpl_valid),
      .fw_cpl_o        (cpl),
      .fw_cpl_ready_i  (cpl_ready),
      .fw_xfer_valid_o (xfer_valid),
      .fw_xfer_o       (xfer),
      .fw_xfer_ready_i (xfer_ready),
      .fw_fetch_valid_o(fetch_valid),
      .fw_fetch_o      (fetch),
      .fw_fetch_ready_i(fetch_ready),
      .drain_ack_o     (drain_ack),
      .tags_clear_o    (),
      .evt_valid_i     (evt_valid),
      .evt_i           (evt),
      .evt_ready_o     (evt_ready),
      .fw_irq_o        (fw_irq)
  );

  `include "tb_watchdog.svh"

  // AXI4-LITE MASTER
  // Inputs change on the falling edge and outputs are sampled just before
  // the rising edge. AW and W start after independent random delays, and B
  // and R are taken after a random delay.

  task automatic sample_point();
    @(negedge clk);
    #4;
  endtask

  task automatic lite_write(input logic [31:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    logic done;
    if (!fast_master) @(negedge clk);
    fork
      begin
        repeat (fast_master ? 0 : $urandom_range(0, 2)) @(negedge clk);
        req.aw_addr  = addr;
        req.aw_valid = 1'b1;
        do begin
          #4;
          done = rsp.aw_ready;
          @(negedge clk);
        end while (!done);
        req.aw_valid = 1'b0;
        req.aw_addr  = 'x;
      end
      begin
        logic w_done;
        repeat (fast_master ? 0 : $urandom_range(0, 2)) @(negedge clk);
        req.w_data  = data;
        req.w_strb  = 4'hf;
        req.w_valid = 1'b1;
        do begin
          #4;
          w_done = rsp.w_ready;
          @(negedge clk);
        end while (!w_done);
        req.w_valid = 1'b0;
        req.w_data  = 'x;
      end
    join
    repeat (fast_master ? 0 : $urandom_range(0, 3)) @(negedge clk);
    take_b(resp, b_cycle);
  endtask

  task automatic lite_read(input logic [31:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    logic done;
    if (!fast_master) @(negedge clk);
    repeat (fast_master ? 0 : $urandom_range(0, 2)) @(negedge clk);
    req.ar_addr  = addr;
    req.ar_valid = 1'b1;
    do begin
      #4;
      done = rsp.ar_ready;
      @(negedge clk);
    end while (!done);
    req.ar_valid = 1'b0;
    req.ar_addr  = 'x;
    repeat (fast_master ? 0 : $urandom_range(0, 3)) @(negedge clk);
    req.r_ready = 1'b1;
    do begin
      #4;
      done = rsp.r_valid;
      data = rsp.r_data;
      resp = rsp.r_resp;
      @(negedge clk);
    end while (!done);
    req.r_ready = 1'b0;
  endtask

  task automatic write_ok(input logic [31:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    lite_write(addr, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("write 0x%05h answered %0d", addr, resp));
  endtask

  task automatic expect_read(input logic [31:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp = AxiRespOkay);
    logic [31:0] data;
    logic [ 1:0] resp;
    lite_read(addr, data, resp);
    if (resp != expected_resp) begin
      fail($sformatf("read 0x%05h answered %0d, expected %0d", addr, resp, expected_resp));
    end else if (resp == AxiRespOkay && data !== expected) begin
      fail($sformatf("read 0x%05h gave 0x%08h, expected 0x%08h", addr, data, expected));
    end
  endtask

  // MONITORS

  // The port rules for the event queue: a read or FwEvtPop write sees the
  // queue of the cycle before its RVALID or BVALID rises, FwEvtTake and
  // FwEvtPop remove that head, and the removal shows from the next cycle.
  function automatic void remove_head(input hnv_event_t head);
    hnv_event_t removed;
    removed = event_model.pop_front();
    if (removed !== head) fail("two removals met in adjacent cycles");
    if (cycle - last_removal <= 3) close_removals++;
    last_removal = cycle;
  endfunction

  task automatic check_read_answer(input logic [31:0] addr, input logic [31:0] data);
    logic [31:0] head_word;
    head_word = model_size_before != 0 ? 32'(model_head_before) : '0;
    if (addr == FwBase + 32'(FwEvtTake)) begin
      if (push_before && model_size_before == 0) empty_takes_with_push++;
      if (push_before && model_size_before != 0) takes_with_push++;
      if (data !== head_word) begin
        fail($sformatf("FwEvtTake gave 0x%08h, expected 0x%08h", data, head_word));
      end
      if (model_size_before != 0) begin
        remove_head(model_head_before);
        foreach (taken_events[n]) begin
          if (taken_events[n] == model_head_before) fail("FwEvtTake returned an event twice");
        end
        taken_events.push_back(model_head_before);
      end
    end else if (addr == FwBase + 32'(FwEvtData)) begin
      if (data !== head_word) begin
        fail($sformatf("FwEvtData gave 0x%08h, expected 0x%08h", data, head_word));
      end
    end else if (addr == FwBase + 32'(FwEvtCount)) begin
      if (data !== 32'(model_size_before)) begin
        fail($sformatf("FwEvtCount gave %0d, expected %0d", data, model_size_before));
      end
    end
  endtask

  always begin
    sample_point();
    if (rst_n) begin
      int         size_now;
      hnv_event_t head_now;
      size_now = event_model.size();
      head_now = size_now != 0 ? event_model[0] : '0;

      if (in_reset_before && (rsp.aw_ready || rsp.w_ready || rsp.ar_ready)) begin
        fail("ready high in the first cycle after reset");
      end

      // Accesses and their answers
      if (req.ar_valid && rsp.ar_ready) begin
        ar_addresses.push_back(req.ar_addr);
        ar_cycles.push_back(cycle);
        last_ar_cycle = cycle;
      end
      if (req.aw_valid && rsp.aw_ready) aw_addresses.push_back(req.aw_addr);
      if (rsp.r_valid && !r_open_before) begin
        r_answers++;
        last_r_rise = cycle;
        if (ar_addresses.size() == 0) begin
          fail("R without a read");
        end else begin
          last_r_delay = cycle - ar_cycles.pop_front();
          check_read_answer(ar_addresses.pop_front(), rsp.r_data);
        end
      end
      if (rsp.b_valid && !b_open_before) begin
        b_answers++;
        if (aw_addresses.size() == 0) begin
          fail("B without a write");
        end else if (aw_addresses.pop_front() == FwBase + 32'(FwEvtPop) &&
                     model_size_before != 0) begin
          remove_head(model_head_before);
        end
      end
      r_open_before = rsp.r_valid && !req.r_ready;
      b_open_before = rsp.b_valid && !req.b_ready;

      if (db_valid) seen_doorbells.push_back(db);
      if (ns_valid) seen_ns++;
      if (vec_valid) seen_vec++;
      if (drain_ack) seen_drain_ack++;
      if (rcmd_pop) begin
        seen_pops++;
        if (routed.size() != 0) void'(routed.pop_front());
      end
      if (qcmd_valid && qcmd_ready) begin
        seen_qcmd = qcmd;
        request_handshakes++;
        request_cycle = cycle;
      end
      if (cpl_valid && cpl_ready) begin
        seen_cpl = cpl;
        request_handshakes++;
        request_cycle = cycle;
      end
      if (xfer_valid && xfer_ready) begin
        seen_xfer = xfer;
        request_handshakes++;
        request_cycle = cycle;
      end
      if (fetch_valid && fetch_ready) begin
        seen_fetch = fetch;
        request_handshakes++;
        request_cycle = cycle;
      end
      if (fw_irq !== (size_now != 0 || rcmd_valid)) begin
        fail("fw_irq_o does not match the event and routed FIFOs");
      end
      push_before = 1'b0;
      for (int s = 0; s < NumEvtSrc; s++) begin
        source_taken[s] = evt_valid[s] && evt_ready[s];
        push_before |= source_taken[s];
        if (source_taken[s]) begin
          event_model.push_back(evt[s]);
          source_served[s]++;
          if (unit_mode && s == UnitSource) unit_taken = 1'b1;
        end
      end
      model_size_before = size_now;
      model_head_before = head_now;
      in_reset_before   = 1'b0;
    end else begin
      // Accesses taken before the reset get no answer.
      event_model.delete();
      taken_events.delete();
      ar_addresses.delete();
      aw_addresses.delete();
      ar_cycles.delete();
      model_size_before = 0;
      model_head_before = '0;
      r_open_before     = 1'b0;
      b_open_before     = 1'b0;
      in_reset_before   = 1'b1;
      if (cycle > 1) begin
        // Every valid and ready low while rst_ni is low
        if (rsp.aw_ready || rsp.w_ready || rsp.ar_ready || rsp.b_valid || rsp.r_valid ||
            db_valid || qcmd_valid || cpl_valid || xfer_valid || fetch_valid || ns_valid ||
            vec_valid || rcmd_pop || drain_ack || evt_ready != '0) begin
          fail("handshake output high in reset");
        end
      end
    end
  end

  // REQUEST CONSUMERS
  // Consumers answer after random delays. In unit mode a consumer takes its
  // request only in the cycle its event enters the event queue.

  always @(negedge clk) begin
    if (unit_taken) unit_serial++;
    unit_taken = 1'b0;
    qcmd_random  <= $urandom_range(0, 3) == 0;
    cpl_random   <= $urandom_range(0, 3) == 0;
    xfer_random  <= $urandom_range(0, 3) == 0;
    fetch_random <= $urandom_range(0, 3) == 0;
  end

  // The event and the readies are apart, so that the event does not appear
  // to depend on the grant that it requests.
  always_comb begin
    unit_event.code = qcmd_valid ? EvtCqDeleted : xfer_valid ? EvtXferDone :
        fetch_valid ? EvtFetchDone : EvtSqResumed;
    unit_event.arg = 24'h80_0000 | 24'(unit_serial);
  end

  always_comb begin
    if (unit_mode) begin
      qcmd_ready  = qcmd_valid && evt_ready[UnitSource];
      cpl_ready   = cpl_valid && evt_ready[UnitSource];
      xfer_ready  = xfer_valid && evt_ready[UnitSource];
      fetch_ready = fetch_valid && evt_ready[UnitSource];
    end else begin
      qcmd_ready  = qcmd_random && !hold_requests;
      cpl_ready   = cpl_random && !hold_requests;
      xfer_ready  = xfer_random && !hold_requests;
      fetch_ready = fetch_random && !hold_requests;
    end
  end

  task automatic pop_event();
    write_ok(FwBase + 32'(FwEvtPop), 32'd0);
  endtask

  // EVENT SOURCES
  // Random sources, a fill count that raises exactly that many events, the
  // unit of unit mode on one source and a source driven by the test.

  always_comb begin
    evt_valid = source_valid;
    evt       = source_event;
    if (unit_mode) begin
      evt_valid[UnitSource] = qcmd_valid || cpl_valid || xfer_valid || fetch_valid;
      evt[UnitSource]       = unit_event;
    end
    if (manual_on) begin
      evt_valid[ManualSource] = manual_valid;
      evt[ManualSource]       = manual_event;
    end
  end

  for (genvar s = 0; s < NumEvtSrc; s++) begin : g_source
    initial begin
      source_valid[s] = 1'b0;
      source_event[s] = '0;
      forever begin
        bit free;
        bit raise;
        @(negedge clk);
        if (source_taken[s] || !rst_n) begin
          source_valid[s] = 1'b0;
          source_taken[s] = 1'b0;
        end
        free = !source_valid[s] && rst_n && !(unit_mode && s == UnitSource) &&
            !(manual_on && s == ManualSource);
        raise = fill_left > 0 || sources_on && $urandom_range(1, source_rate) == 1;
        if (free && raise) begin
          if (fill_left > 0) fill_left--;
          event_serial++;
          source_valid[s]      = 1'b1;
          source_event[s].code = hnv_evt_code_e'($urandom_range(1, 15));
          source_event[s].arg  = 24'(event_serial);
        end
      end
    end
  end

  // ROUTED FIFO MODEL
  // The head fields of an empty FIFO are whatever its storage last held.

  always_comb begin
    rcmd_valid = routed.size() != 0;
    rcmd       = routed.size() != 0 ? routed[0] : stale_rcmd;
    rcmd_count = RcmdCountW'(routed.size());
  end

  always @(negedge clk) begin
    if (!rst_n || rcmd_pop) begin
      stale_rcmd.tag  = TagW'($urandom);
      stale_rcmd.sqid = QidW'($urandom);
      for (int dword = 0; dword < 16; dword++) stale_rcmd.sqe[32*dword+:32] = $urandom;
    end
  end

  // CHECKS

  task automatic check_controller_registers();
    logic    [63:0] cap;
    logic    [ 1:0] resp;
    hnv_cc_t        cc_value;
    logic    [ 1:0] shst;
    logic           cfs;

    cap = {
      8'h00,
      4'd0,
      4'd0,
      3'd0,
      8'h01,
      1'b0,
      4'd0,
      CapTimeout,
      5'd0,
      2'b01,
      1'b1,
      16'(Cfg.queue_entries_max - 1)
    };
    expect_read(32'(RegCap), cap[31:0]);
    expect_read(32'(RegCap) + 4, cap[63:32]);
    expect_read(32'(RegVs), VsValue);
    write_ok(32'(RegIntms), 32'hffff_ffff);
    write_ok(32'(RegIntmc), 32'hffff_ffff);
    write_ok(32'(RegNssr), 32'h4e56_4d65);
    expect_read(32'(RegIntms), '0);
    expect_read(32'(RegIntmc), '0);
    expect_read(32'(RegNssr), '0);

    // CC with EN low takes every field; reserved bits read 0.
    write_ok(32'(RegCc), 32'hffff_fff0);
    cc_value = '0;
    cc_value.iocqes = 4'hf;
    cc_value.iosqes = 4'hf;
    cc_value.shn = 2'b11;
    cc_value.ams = 3'b111;
    cc_value.mps = 4'hf;
    cc_value.css = 3'b111;
    expect_read(32'(RegCc), 32'(cc_value));
    if (cc !== cc_value) fail("cc_o does not follow CC");

    // The write that sets EN still takes CSS, MPS and AMS. Once EN is set
    // they keep their values.
    write_ok(32'(RegCc), 32'h0046_0001);
    cc_value.en = 1'b1;
    cc_value.iocqes = 4'h4;
    cc_value.iosqes = 4'h6;
    cc_value.shn = 2'b00;
    cc_value.ams = 3'b000;
    cc_value.mps = 4'h0;
    cc_value.css = 3'b000;
    expect_read(32'(RegCc), 32'(cc_value));
    write_ok(32'(RegCc), 32'h0046_0871);
    expect_read(32'(RegCc), 32'(cc_value));
    write_ok(32'(RegCc), 32'h0046_4800);
    cc_value.en  = 1'b0;
    cc_value.shn = 2'b01;
    expect_read(32'(RegCc), 32'(cc_value));
    write_ok(32'(RegCc), 32'h0046_0800);
    cc_value.shn = 2'b00;
    cc_value.ams = 3'b001;
    expect_read(32'(RegCc), 32'(cc_value));
    if (cc !== cc_value) fail("cc_o does not follow CC after EN");

    // Admin queue registers
    write_ok(32'(RegAqa), 32'hffff_ffff);
    expect_read(32'(RegAqa), 32'h0fff_0fff);
    write_ok(32'(RegAqa), 32'h001f_003f);
    expect_read(32'(RegAqa), 32'h001f_003f);
    if (aqa.acqs !== 12'h01f || aqa.asqs !== 12'h03f) fail("aqa_o does not follow AQA");
    write_ok(32'(RegAsq), 32'h1234_5fff);
    write_ok(32'(RegAsq) + 4, 32'h0000_00ab);
    write_ok(32'(RegAcq), 32'h8765_4321);
    write_ok(32'(RegAcq) + 4, 32'hffff_0001);
    expect_read(32'(RegAsq), 32'h1234_5000);
    expect_read(32'(RegAsq) + 4, 32'h0000_00ab);
    expect_read(32'(RegAcq), 32'h8765_4000);
    expect_read(32'(RegAcq) + 4, 32'hffff_0001);
    if (asq !== 64'h0000_00ab_1234_5000) fail("asq_o does not follow ASQ");
    if (acq !== 64'hffff_0001_8765_4000) fail("acq_o does not follow ACQ");

    // CSTS from csts_rdy_i and FwCtrl
    for (int round = 0; round < 8; round++) begin
      shst = 2'($urandom);
      cfs = 1'($urandom);
      csts_rdy = 1'($urandom);
      write_ok(FwBase + 32'(FwCtrl), {23'd0, 1'b0, 4'd0, shst, 1'b0, cfs});
      expect_read(32'(RegCsts), {28'd0, shst, cfs, csts_rdy});
      expect_read(FwBase + 32'(FwCtrl), {28'd0, shst, 1'b0, cfs});
    end
    lite_write(32'(RegCsts), 32'hffff_ffff, resp);
    expect_read(32'(RegCsts), {28'd0, shst, cfs, csts_rdy});
  endtask

  task automatic check_doorbells();
    int offsets[$];
    // Every doorbell once, including the CQ head doorbell of the last queue
    for (int index = 0; index < 2 * NumQueues; index++) offsets.push_back(index);
    offsets.shuffle();
    foreach (offsets[n]) begin
      logic [31:0] value;
      int          count_before;
      value = $urandom;
      count_before = seen_doorbells.size();
      write_ok(32'(RegDoorbellBase) + 4 * offsets[n], value);
      repeat (2) @(posedge clk);
      if (seen_doorbells.size() != count_before + 1) begin
        fail($sformatf(
             "doorbell %0d gave %0d pulses", offsets[n], seen_doorbells.size() - count_before));
      end else begin
        hnv_doorbell_t got;
        got = seen_doorbells[$];
        if (32'(got.qid) != offsets[n] / 2 || got.is_cq != 1'(offsets[n] % 2) ||
            got.value != value[15:0]) begin
          fail($sformatf(
               "doorbell %0d decoded as qid %0d is_cq %0d value 0x%04h",
               offsets[n],
               got.qid,
               got.is_cq,
               got.value
               ));
        end
      end
    end
    // Doorbells read 0.
    expect_read(32'(RegDoorbellBase), '0);
    expect_read(32'(RegDoorbellBase) + 8 * 128 + 4, '0);
  endtask

  task automatic check_reserved_offsets();
    logic [31:0] reserved     [$];
    logic [31:0] errors_at    [$];
    int          count_before;
    reserved = '{
        32'h0038,
        32'h0ffc,
        32'h0040,
        32'h0e00,
        32'(RegDoorbellBase) + 8 * NumQueues,
        32'h2000,
        32'h3ffc
    };
    errors_at = '{
        FwBase + 32'h020,
        FwBase + 32'h03c,
        FwBase + 32'h088,
        FwBase + 32'h08c,
        FwBase + 32'h0a8,
        FwBase + 32'h0cc,
        FwBase + 32'h0d4,
        FwBase + 32'h0f8,
        FwBase + 32'h100,
        FwBase + 32'hffc,
        32'h0000_4000,
        32'h0000_fffc,
        32'h0001_1000,
        32'h0002_0000,
        32'h8001_0000
    };
    count_before = seen_doorbells.size();
    foreach (reserved[n]) begin
      write_ok(reserved[n], 32'hdead_beef);
      expect_read(reserved[n], '0);
    end
    foreach (errors_at[n]) begin
      logic [1:0] resp;
      lite_write(errors_at[n], 32'hdead_beef, resp);
      if (resp != AxiRespSlverr) fail($sformatf("write 0x%08h answered %0d", errors_at[n], resp));
      expect_read(errors_at[n], '0, AxiRespSlverr);
    end
    repeat (2) @(posedge clk);
    if (seen_doorbells.size() != count_before) fail("reserved offset raised a doorbell");
    if (qcmd_valid || cpl_valid || xfer_valid || fetch_valid)
      fail("reserved offset raised a request");
  endtask

  // A request register holds B until its consumer takes the request.
  task automatic write_request(input logic [11:0] offset, input logic [31:0] value,
                               input string name);
    int handshakes;
    handshakes = request_handshakes;
    write_ok(FwBase + 32'(offset), value);
    if (request_handshakes != handshakes + 1 || request_cycle >= b_cycle) begin
      fail({name, " answered before its request was taken"});
    end
  endtask

  task automatic check_requests();
    for (int round = 0; round < 24; round++) begin
      logic                  [31:0] lo;
      logic                  [31:0] hi;
      logic                  [31:0] cfg_value;
      logic                  [31:0] cmd_value;
      logic                  [31:0] data;
      logic                  [ 1:0] resp;
      hnv_fw_queue_cfg_reg_t        queue_cfg;
      hnv_fw_queue_cmd_reg_t        queue_cmd;
      hnv_fw_cpl_reg_t              cpl_reg;
      hnv_fw_tag_dir_reg_t          tag_dir;

      // Queue command
      lo = $urandom;
      hi = $urandom;
      cfg_value = $urandom;
      cmd_value = $urandom;
      queue_cfg = hnv_fw_queue_cfg_reg_t'(cfg_value);
      queue_cmd = hnv_fw_queue_cmd_reg_t'(cmd_value);
      write_ok(FwBase + 32'(FwQueueBaseLo), lo);
      write_ok(FwBase + 32'(FwQueueBaseHi), hi);
      write_ok(FwBase + 32'(FwQueueCfg), cfg_value);
      write_request(FwQueueCmd, cmd_value, "FwQueueCmd");
      if (seen_qcmd.op !== hnv_qop_e'(queue_cmd.op) || seen_qcmd.qid !== queue_cmd.qid ||
          seen_qcmd.base !== {hi, lo[31:12], 12'd0} || seen_qcmd.size !== queue_cfg.size ||
          seen_qcmd.prio !== hnv_qprio_e'(queue_cfg.prio) || seen_qcmd.burst !== queue_cfg.burst ||
          seen_qcmd.ien !== queue_cfg.ien || seen_qcmd.cqid !== queue_cfg.id ||
          seen_qcmd.vector !== queue_cfg.id) begin
        fail("queue command fields differ from the registers");
      end
      expect_read(FwBase + 32'(FwQueueBaseLo), {lo[31:12], 12'd0});
      expect_read(FwBase + 32'(FwQueueBaseHi), hi);

      // Firmware completion
      lo = $urandom;
      cmd_value = $urandom;
      cpl_reg = hnv_fw_cpl_reg_t'(cmd_value);
      write_ok(FwBase + 32'(FwCplDw0), lo);
      write_request(FwCplCtrl, cmd_value, "FwCplCtrl");
      if (seen_cpl.tag !== cpl_reg.tag || seen_cpl.status !== cpl_reg.status ||
          seen_cpl.dw0 !== lo) begin
        fail("completion fields differ from the registers");
      end

      // Firmware transfer
      lo = $urandom;
      hi = $urandom;
      data = $urandom;
      cmd_value = $urandom;
      tag_dir = hnv_fw_tag_dir_reg_t'(cmd_value);
      write_ok(FwBase + 32'(FwXferOffset), lo);
      write_ok(FwBase + 32'(FwXferLength), hi);
      write_ok(FwBase + 32'(FwXferBuffer), data);
      write_request(FwXferCtrl, cmd_value, "FwXferCtrl");
      if (seen_xfer.tag !== tag_dir.tag || seen_xfer.to_device !== tag_dir.to_device ||
          seen_xfer.offset !== lo[XferOffW-1:0] || seen_xfer.length !== hi[XferLenW-1:0] ||
          seen_xfer.buf_addr !== data[BufAddrW-1:0]) begin
        fail("transfer fields differ from the registers");
      end
      expect_read(FwBase + 32'(FwXferOffset), lo);
      expect_read(FwBase + 32'(FwXferLength), hi);

      // Descriptor fetch
      hi = $urandom;
      cmd_value = $urandom;
      tag_dir = hnv_fw_tag_dir_reg_t'(cmd_value);
      write_ok(FwBase + 32'(FwFetchLength), hi);
      write_request(FwFetchCtrl, cmd_value, "FwFetchCtrl");
      if (seen_fetch.tag !== tag_dir.tag || seen_fetch.to_device !== tag_dir.to_device ||
          seen_fetch.length !== hi[XferLenW-1:0]) begin
        fail("fetch fields differ from the registers");
      end
      expect_read(FwBase + 32'(FwFetchLength), hi);

      // Namespace, vector and arbitration tables
      begin
        int                  ns_before;
        int                  vec_before;
        int                  ack_before;
        hnv_fw_ns_ctrl_reg_t ns_reg;
        hnv_fw_vector_reg_t  vec_reg;
        hnv_fw_arb_reg_t     arb_reg;
        lo = $urandom;
        hi = $urandom;
        ns_reg = hnv_fw_ns_ctrl_reg_t'($urandom);
        vec_reg = hnv_fw_vector_reg_t'($urandom);
        arb_reg = hnv_fw_arb_reg_t'($urandom);
        ns_before = seen_ns;
        vec_before = seen_vec;
        ack_before = seen_drain_ack;
        write_ok(FwBase + 32'(FwNsSizeLo), lo);
        write_ok(FwBase + 32'(FwNsSizeHi), hi);
        write_ok(FwBase + 32'(FwNsCtrl), 32'(ns_reg));
        @(posedge clk);
        if (seen_ns != ns_before + 1) fail("FwNsCtrl pulse count");
        if (ns.index !== ns_reg.index || ns.nsze !== {hi, lo} || ns.active !== ns_reg.active ||
            ns.lba_4k !== ns_reg.lba_4k || ns.route_fw !== ns_reg.route_fw) begin
          fail("namespace entry differs from the registers");
        end
        write_ok(FwBase + 32'(FwVectorCtrl), 32'(vec_reg));
        @(posedge clk);
        if (seen_vec != vec_before + 1) fail("FwVectorCtrl pulse count");
        if (vec.vector !== vec_reg.vector || vec.threshold !== vec_reg.threshold ||
            vec.time_100us !== vec_reg.time_100us ||
            vec.disable_coalescing !== vec_reg.disable_coalescing) begin
          fail("vector entry differs from the register");
        end
        write_ok(FwBase + 32'(FwArbWeights), 32'(arb_reg));
        if (arb_cfg.hpw !== arb_reg.hpw || arb_cfg.mpw !== arb_reg.mpw ||
            arb_cfg.lpw !== arb_reg.lpw) begin
          fail("arbitration weights differ from the register");
        end
        write_ok(FwBase + 32'(FwCtrl), 32'(1) << FwCtrlDrainAckBit);
        write_ok(FwBase + 32'(FwCtrl), 32'd0);
        @(posedge clk);
        if (seen_drain_ack != ack_before + 1) fail("drain acknowledge pulse count");
        fw_status = 8'($urandom_range(0, 31));
        expect_read(FwBase + 32'(FwStatus), 32'(fw_status));
        lite_write(FwBase + 32'(FwStatus), 32'hffff_ffff, resp);
        expect_read(FwBase + 32'(FwStatus), 32'(fw_status));

        // lost doorbell event: sticky, write 1 to clear, a new loss wins
        @(negedge clk);
        evt_lost = 1'b1;
        @(negedge clk);
        evt_lost = 1'b0;
        expect_read(FwBase + 32'(FwStatus), 32'(fw_status) | (32'd1 << FwStatusEvtLostBit));
        write_ok(FwBase + 32'(FwStatus), ~(32'd1 << FwStatusEvtLostBit));
        expect_read(FwBase + 32'(FwStatus), 32'(fw_status) | (32'd1 << FwStatusEvtLostBit));
        evt_lost = 1'b1;
        write_ok(FwBase + 32'(FwStatus), 32'd1 << FwStatusEvtLostBit);
        evt_lost = 1'b0;
        expect_read(FwBase + 32'(FwStatus), 32'(fw_status) | (32'd1 << FwStatusEvtLostBit));
        write_ok(FwBase + 32'(FwStatus), 32'd1 << FwStatusEvtLostBit);
        expect_read(FwBase + 32'(FwStatus), 32'(fw_status));
      end
    end
  endtask

  task automatic check_routed();
    for (int round = 0; round < 40; round++) begin
      int        pops_before;
      hnv_rcmd_t head;
      if ($urandom_range(0, 2) != 0) begin
        hnv_rcmd_t entry;
        entry.tag  = TagW'($urandom);
        entry.sqid = QidW'($urandom_range(0, NumQueues - 1));
        for (int dword = 0; dword < 16; dword++) entry.sqe[32*dword+:32] = $urandom;
        @(negedge clk);
        routed.push_back(entry);
      end
      expect_read(FwBase + 32'(FwRcmdCount), 32'(routed.size()));
      expect_read(FwBase + 32'(FwIrqStatus), {30'd0, routed.size() != 0, event_model.size() != 0});
      if (routed.size() == 0) begin
        expect_read(FwBase + 32'(FwRcmdHeader), '0);
        expect_read(FwBase + 32'(FwRcmdSqe) + 4 * $urandom_range(0, 15), '0);
        continue;
      end
      head = routed[0];
      expect_read(FwBase + 32'(FwRcmdHeader), {1'b1, 7'd0, head.sqid, 6'd0, head.tag});
      for (int dword = 0; dword < 16; dword++) begin
        expect_read(FwBase + 32'(FwRcmdSqe) + 4 * dword, head.sqe[32*dword+:32]);
      end
      pops_before = seen_pops;
      write_ok(FwBase + 32'(FwRcmdPop), 32'd1);
      @(posedge clk);
      if (seen_pops != pops_before + 1) fail("FwRcmdPop pulse count");
    end
  endtask

  // The firmware side reads and pops events while the sources run. The
  // monitor checks every value read against its event queue model.
  task automatic check_events(input int count);
    int popped;
    popped = 0;
    sources_on = 1'b1;
    while (popped < count) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      repeat ($urandom_range(0, 40)) @(posedge clk);
      lite_read(FwBase + 32'(FwEvtCount), data, resp);
      if (data > EventDepth) fail($sformatf("event count %0d above the depth", data));
      lite_read(FwBase + 32'(FwEvtData), data, resp);
      if (data == 0) continue;
      pop_event();
      popped++;
    end
    sources_on = 1'b0;
    drain_events();
    write_ok(FwBase + 32'(FwEvtPop), 32'd0);
    expect_read(FwBase + 32'(FwEvtCount), 32'd0);
    for (int s = 0; s < NumEvtSrc; s++) begin
      if (source_served[s] == 0) fail($sformatf("event source %0d never served", s));
    end
  endtask

  // Empty the queue once every source is quiet.
  task automatic drain_events();
    repeat (40) @(posedge clk);
    while (event_model.size() != 0) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      lite_read(FwBase + 32'(FwEvtData), data, resp);
      pop_event();
    end
    expect_read(FwBase + 32'(FwEvtCount), 32'd0);
    expect_read(FwBase + 32'(FwEvtData), 32'd0);
  endtask

  // Reset in the middle of an access, then an access in the first cycle
  // after reset.
  task automatic check_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    fork
      begin
        logic [1:0] ignored;
        lite_write(FwBase + 32'(FwQueueCmd), 32'h0000_0101, ignored);
      end
      begin
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    req = '0;
    routed.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // First cycle after reset: the write waits for ready and then lands.
    req.aw_addr = 32'(RegAqa);
    req.aw_valid = 1'b1;
    req.w_data = 32'h0005_0007;
    req.w_valid = 1'b1;
    req.w_strb = 4'hf;
    req.b_ready = 1'b1;
    while (req.aw_valid || req.w_valid || req.b_ready) begin
      logic aw_done;
      logic w_done;
      logic b_done;
      #4;
      aw_done = req.aw_valid && rsp.aw_ready;
      w_done  = req.w_valid && rsp.w_ready;
      b_done  = rsp.b_valid;
      @(negedge clk);
      if (aw_done) req.aw_valid = 1'b0;
      if (w_done) req.w_valid = 1'b0;
      if (b_done) req.b_ready = 1'b0;
    end
    lite_read(32'(RegAqa), data, resp);
    if (data !== 32'h0005_0007) fail("write in the first cycle after reset lost");
    expect_read(32'(RegCc), 32'd0);
    expect_read(32'(RegAsq), 32'd0);
    if (qcmd_valid) fail("queue command survived reset");
  endtask

  // HANDOFF TESTS

  // Raise exactly count events and wait until the queue holds them.
  task automatic fill_events(input int count);
    fill_left = count;
    wait (fill_left == 0);
    @(negedge clk);
    while (source_valid != '0) @(negedge clk);
    @(negedge clk);
  endtask

  function automatic bit request_valid();
    return qcmd_valid || cpl_valid || xfer_valid || fetch_valid;
  endfunction

  // Drive AW and W until both are taken, without waiting for B.
  task automatic present_write(input logic [31:0] addr, input logic [31:0] data);
    bit aw_done;
    bit w_done;
    req.aw_addr  = addr;
    req.aw_valid = 1'b1;
    req.w_data   = data;
    req.w_strb   = 4'hf;
    req.w_valid  = 1'b1;
    aw_done      = 1'b0;
    w_done       = 1'b0;
    while (!aw_done || !w_done) begin
      bit aw_now;
      bit w_now;
      #4;
      aw_now = req.aw_valid && rsp.aw_ready;
      w_now  = req.w_valid && rsp.w_ready;
      @(negedge clk);
      if (aw_now) begin
        req.aw_valid = 1'b0;
        aw_done      = 1'b1;
      end
      if (w_now) begin
        req.w_valid = 1'b0;
        w_done      = 1'b1;
      end
    end
  endtask

  task automatic take_b(output logic [1:0] resp, output int taken_cycle);
    bit done;
    req.b_ready = 1'b1;
    do begin
      #4;
      done        = rsp.b_valid;
      resp        = rsp.b_resp;
      taken_cycle = cycle;
      @(negedge clk);
    end while (!done);
    req.b_ready = 1'b0;
  endtask

  // Each handoff waits for room in a full event queue. Reads are answered
  // meanwhile, and FwEvtTake reads make the room. Two other sources also
  // wait, so the unit may need more than one take.
  task automatic test_handoff_reads();
    logic [11:0] offsets[4];
    logic [31:0] csts_value;
    offsets  = '{FwQueueCmd, FwCplCtrl, FwXferCtrl, FwFetchCtrl};
    csts_rdy = 1'b1;
    write_ok(FwBase + 32'(FwCtrl), 32'h0000_0004);
    csts_value = 32'h0000_0005;

    foreach (offsets[n]) begin
      logic [31:0] value;
      bit          done;
      int          handoff_b;
      int          handshakes;
      int          takes;
      int          last_take;
      $display("cycle %0d: handoff 0x%03h", cycle, offsets[n]);
      value = $urandom;
      handshakes = request_handshakes;
      fill_events(EventDepth - event_model.size());
      expect_read(FwBase + 32'(FwEvtCount), EventDepth);
      fill_left = 2;
      unit_mode = 1'b1;
      done = 1'b0;
      fork
        begin
          write_ok(FwBase + 32'(offsets[n]), value);
          handoff_b = b_cycle;
          done = 1'b1;
        end
      join_none
      wait (qcmd_valid || cpl_valid || xfer_valid || fetch_valid);
      repeat ($urandom_range(4, 20)) @(negedge clk);

      // Host and firmware reads while the handoff waits
      expect_read(32'(RegCsts), csts_value);
      if (last_r_delay != 2) fail($sformatf("CSTS answered %0d cycles after AR", last_r_delay));
      expect_read(FwBase + 32'(offsets[n]), value);
      expect_read(FwBase + 32'(FwEvtCount), EventDepth);
      expect_read(FwBase + 32'(FwStatus), 32'(fw_status));
      if (done) fail("handoff answered while the event queue was full");

      // Take events until the unit has its room
      takes = 0;
      while (!done && takes < 4) begin
        logic [31:0] data;
        logic [ 1:0] resp;
        lite_read(FwBase + 32'(FwEvtTake), data, resp);
        if (data == 0) fail("FwEvtTake read 0 from a full queue");
        last_take = last_r_rise;
        takes++;
        repeat (4) @(negedge clk);
      end
      wait (done);
      if (takes > 3) fail($sformatf("handoff needed %0d takes", takes));
      if (handoff_b <= last_take) fail("handoff B came before the take that made room");
      if (request_handshakes != handshakes + 1) fail("handoff request taken more than once");
      unit_mode = 1'b0;
      drain_events();
    end
    if (unit_serial != 4) fail($sformatf("%0d unit events entered the queue", unit_serial));
  endtask

  // A write presented while a handoff waits is held and taken only after the
  // handoff's B. Reads are answered meanwhile.
  task automatic test_handoff_write_waits();
    hnv_cc_t cc_before;
    hold_requests = 1'b1;
    write_ok(32'(RegCc), 32'h0046_0001);
    cc_before = cc;

    for (int round = 0; round < 4; round++) begin
      logic [31:0] value;
      logic [11:0] offset;
      bit          done;
      int          handoff_b;
      int          second_b;
      int          effect_cycle;
      int          doorbells_before;
      logic [ 1:0] resp;
      value = $urandom;
      offset = round == 0 ? FwQueueCmd : round == 1 ? FwCplCtrl : round == 2 ? FwXferCtrl :
          FwFetchCtrl;
      doorbells_before = seen_doorbells.size();
      done = 1'b0;
      fork
        begin
          write_ok(FwBase + 32'(offset), value);
          handoff_b = b_cycle;
          done = 1'b1;
        end
      join_none
      wait (qcmd_valid || cpl_valid || xfer_valid || fetch_valid);
      @(negedge clk);

      // The host disables the controller, or rings a doorbell.
      if (round % 2 == 0) present_write(32'(RegCc), 32'h0046_0000);
      else present_write(32'(RegDoorbellBase) + 8, 32'h0000_0003);
      repeat ($urandom_range(2, 10)) @(negedge clk);
      if (rsp.aw_ready || rsp.w_ready) fail("a second write was taken while one was held");
      expect_read(32'(RegCc), 32'(cc_before));
      expect_read(FwBase + 32'(offset), value);
      expect_read(32'(RegCsts), {31'd0, csts_rdy});
      repeat (5) @(negedge clk);
      if (cc !== cc_before || seen_doorbells.size() != doorbells_before) begin
        fail("write taken while a handoff waits");
      end
      if (done) fail("handoff answered before its unit took the request");

      // Release the unit and watch the held write land.
      hold_requests = 1'b0;
      effect_cycle  = 0;
      while (effect_cycle == 0) begin
        @(negedge clk);
        #4;
        if (cc !== cc_before || seen_doorbells.size() != doorbells_before) effect_cycle = cycle;
        if (cycle > last_ar_cycle + 1000) begin
          fail("held write never taken");
          break;
        end
      end
      wait (done);
      @(negedge clk);
      take_b(resp, second_b);
      if (resp != AxiRespOkay) fail("held write answered an error");
      if (effect_cycle <= handoff_b) fail("held write took effect before the handoff's B");
      if (second_b <= handoff_b) fail("B of the held write came first");
      hold_requests = 1'b1;
      if (round % 2 == 0) begin
        write_ok(32'(RegCc), 32'h0046_0001);
        cc_before = cc;
      end
    end
    hold_requests = 1'b0;
  endtask

  // FwEvtTake, FwEvtData and FwEvtCount reads against FwEvtPop writes and
  // pushes, from a reader and a writer that run at once.
  task automatic test_take_meets_pop();
    for (int phase = 0; phase < 6; phase++) begin
      // The queue fills, drains, then stays near empty with few pushes.
      sources_on  = phase % 3 != 1;
      source_rate = phase % 3 == 0 ? 16 : 120;
      fast_master = phase >= 3;
      fork
        for (int n = 0; n < 300; n++) begin
          logic [31:0] data;
          logic [ 1:0] resp;
          logic [11:0] offset;
          int          pick;
          pick = $urandom_range(0, 9);
          offset = pick < 5 ? FwEvtTake : pick < 7 ? FwEvtData : pick < 9 ? FwEvtCount : FwIrqStatus;
          lite_read(FwBase + 32'(offset), data, resp);
        end
        for (int n = 0; n < 200; n++) begin
          logic [ 1:0] resp;
          logic [11:0] offset;
          int          pick;
          pick   = $urandom_range(0, 9);
          offset = pick < 6 ? FwEvtPop : pick < 8 ? FwEvtTake : FwCplDw0;
          lite_write(FwBase + 32'(offset), $urandom, resp);
          if (resp != AxiRespOkay) fail("event write answered an error");
        end
      join
    end
    fast_master = 1'b0;
    sources_on  = 1'b0;
    source_rate = 16;
    repeat (40) @(negedge clk);
    while (event_model.size() != 0) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      lite_read(FwBase + 32'(FwEvtTake), data, resp);
    end
    expect_read(FwBase + 32'(FwEvtTake), 32'd0);
    expect_read(FwBase + 32'(FwEvtCount), 32'd0);
    $display("events raised %0d, taken by FwEvtTake %0d", event_serial, taken_events.size());
    $display("takes with a push in their cycle %0d, on empty %0d, removals 2 or 3 cycles apart %0d",
             takes_with_push, empty_takes_with_push, close_removals);
    if (taken_events.size() < 200 || takes_with_push == 0 || empty_takes_with_push == 0 ||
        close_removals == 0) begin
      fail("a meeting case was not reached");
    end
  endtask

  // A take on an empty queue, and a push one or two cycles either side of
  // the cycle in which a take is made.
  task automatic test_take_empty();
    logic [31:0] data;
    logic [ 1:0] resp;
    expect_read(FwBase + 32'(FwEvtTake), 32'd0);
    expect_read(FwBase + 32'(FwEvtCount), 32'd0);
    lite_write(FwBase + 32'(FwEvtTake), 32'hffff_ffff, resp);
    if (resp != AxiRespOkay) fail("write to FwEvtTake answered an error");
    expect_read(FwBase + 32'(FwEvtTake), 32'd0);

    // The take is made in step 1, one cycle after its AR handshake.
    manual_on = 1'b1;
    for (int offset = -2; offset <= 2; offset++) begin
      hnv_event_t event_value;
      logic [31:0] expected;
      event_serial++;
      event_value.code = EvtSqDeleted;
      event_value.arg = 24'(event_serial);
      expected = offset < 0 ? 32'(event_value) : 32'd0;
      @(negedge clk);
      for (int step = -2; step <= 4; step++) begin
        if (step == 1 + offset) begin
          manual_valid = 1'b1;
          manual_event = event_value;
        end
        if (step == 2 + offset) manual_valid = 1'b0;
        if (step == 0) begin
          req.ar_addr  = FwBase + 32'(FwEvtTake);
          req.ar_valid = 1'b1;
          req.r_ready  = 1'b1;
        end
        #4;
        if (step == 0 && !rsp.ar_ready) fail("AR not taken at once");
        if (step == 2) begin
          if (!rsp.r_valid) fail("FwEvtTake not answered two cycles after AR");
          else if (rsp.r_data !== expected) begin
            fail($sformatf(
                 "push at take %0d: FwEvtTake gave 0x%08h, expected 0x%08h",
                 offset,
                 rsp.r_data,
                 expected
                 ));
          end
        end
        @(negedge clk);
        if (step == 0) req.ar_valid = 1'b0;
      end
      req.r_ready = 1'b0;
      expect_read(FwBase + 32'(FwEvtCount), offset < 0 ? 32'd0 : 32'd1);
      if (offset >= 0) expect_read(FwBase + 32'(FwEvtTake), 32'(event_value));
      expect_read(FwBase + 32'(FwEvtTake), 32'd0);
    end
    manual_on = 1'b0;

    // FwEvtPop and FwEvtTake presented together: the first taken removes
    // the first event, the other the second.
    for (int round = 0; round < 8; round++) begin
      int         r_rise;
      int         b_rise;
      hnv_event_t queued [$];
      fill_events(3);
      queued = event_model;
      @(negedge clk);
      fork
        lite_read(FwBase + 32'(FwEvtTake), data, resp);
        lite_write(FwBase + 32'(FwEvtPop), 32'd0, resp);
      join
      expect_read(FwBase + 32'(FwEvtCount), 32'd1);
      expect_read(FwBase + 32'(FwEvtData), 32'(queued[2]));
      if (data !== 32'(queued[0]) && data !== 32'(queued[1])) begin
        fail("FwEvtTake next to FwEvtPop returned neither of the first two events");
      end
      drain_events();
    end
  endtask

  // FwRcmdHeader and FwRcmdSqe read 0 while the routed-command FIFO is
  // empty, whatever its storage holds.
  task automatic check_rcmd_empty();
    expect_read(FwBase + 32'(FwRcmdCount), 32'd0);
    expect_read(FwBase + 32'(FwRcmdHeader), 32'd0);
    for (int dword = 0; dword < 16; dword++) begin
      expect_read(FwBase + 32'(FwRcmdSqe) + 4 * dword, 32'd0);
    end
    expect_read(FwBase + 32'(FwIrqStatus), 32'd0);
  endtask

  task automatic test_rcmd_empty_reads();
    check_rcmd_empty();
    for (int round = 0; round < 4; round++) begin
      hnv_rcmd_t entry;
      entry.tag  = TagW'($urandom);
      entry.sqid = QidW'($urandom_range(0, NumQueues - 1));
      for (int dword = 0; dword < 16; dword++) entry.sqe[32*dword+:32] = $urandom;
      @(negedge clk);
      routed.push_back(entry);
      expect_read(FwBase + 32'(FwRcmdHeader), {1'b1, 7'd0, entry.sqid, 6'd0, entry.tag});
      expect_read(FwBase + 32'(FwRcmdSqe) + 60, entry.sqe[32*15+:32]);
      write_ok(FwBase + 32'(FwRcmdPop), 32'd1);
      repeat (2) @(negedge clk);
      check_rcmd_empty();
    end
    // Again after a reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    check_rcmd_empty();
  endtask

  // Reset while a handoff waits with a read and a write held, then a read
  // and a write presented in the first cycle after reset.
  task automatic test_reset_in_handoff();
    for (int round = 0; round < 4; round++) begin
      int          r_before;
      int          b_before;
      logic [31:0] aqa_value;
      logic [31:0] read_data;
      bit          read_done;
      hold_requests = 1'b1;
      write_ok(32'(RegAqa), 32'h0001_0001);
      fork
        begin
          logic [ 1:0] ignored;
          logic [11:0] offset;
          offset = round == 0 ? FwQueueCmd : round == 1 ? FwCplCtrl : round == 2 ? FwXferCtrl :
              FwFetchCtrl;
          lite_write(FwBase + 32'(offset), 32'h0000_0101, ignored);
        end
      join_none
      wait (qcmd_valid || cpl_valid || xfer_valid || fetch_valid);
      @(negedge clk);
      // A read answered and not taken, then a write held
      req.ar_addr  = FwBase + 32'(FwEvtCount);
      req.ar_valid = 1'b1;
      @(negedge clk);
      req.ar_valid = 1'b0;
      present_write(32'(RegCc), 32'h0046_0001);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (!rsp.r_valid) fail("read not answered while a handoff waits");

      disable fork;
      rst_n = 1'b0;
      req = '0;
      hold_requests = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      r_before = r_answers;
      b_before = b_answers;

      // First cycle after reset
      aqa_value    = 32'h0007_0005 + round;
      req.ar_addr  = 32'(RegCsts);
      req.ar_valid = 1'b1;
      req.r_ready  = 1'b1;
      req.aw_addr  = 32'(RegAqa);
      req.aw_valid = 1'b1;
      req.w_data   = aqa_value;
      req.w_valid  = 1'b1;
      req.w_strb   = 4'hf;
      req.b_ready  = 1'b1;
      read_done    = 1'b0;
      while (req.aw_valid || req.w_valid || req.ar_valid || req.b_ready || req.r_ready) begin
        bit aw_now;
        bit w_now;
        bit ar_now;
        bit b_now;
        bit r_now;
        #4;
        aw_now = req.aw_valid && rsp.aw_ready;
        w_now  = req.w_valid && rsp.w_ready;
        ar_now = req.ar_valid && rsp.ar_ready;
        b_now  = req.b_ready && rsp.b_valid;
        r_now  = req.r_ready && rsp.r_valid;
        if (r_now) read_data = rsp.r_data;
        @(negedge clk);
        if (aw_now) req.aw_valid = 1'b0;
        if (w_now) req.w_valid = 1'b0;
        if (ar_now) req.ar_valid = 1'b0;
        if (b_now) req.b_ready = 1'b0;
        if (r_now) req.r_ready = 1'b0;
      end
      repeat (4) @(negedge clk);
      if (r_answers != r_before + 1 || b_answers != b_before + 1) begin
        fail("answers after reset do not match the accesses after reset");
      end
      if (read_data !== {31'd0, csts_rdy}) fail("CSTS after reset");
      if (request_valid()) fail("handoff request survived reset");
      expect_read(32'(RegAqa), aqa_value);
      expect_read(32'(RegCc), 32'd0);
      expect_read(FwBase + 32'(FwQueueCmd), 32'd0);
      expect_read(FwBase + 32'(FwXferCtrl), 32'd0);
    end
  endtask

  // SEQUENCE

  initial begin
    errors = 0;
    cycle = 0;
    sources_on = 1'b0;
    source_rate = 16;
    fast_master = 1'b0;
    fill_left = 0;
    event_serial = 0;
    hold_requests = 1'b0;
    unit_mode = 1'b0;
    unit_serial = 0;
    unit_taken = 1'b0;
    manual_on = 1'b0;
    manual_valid = 1'b0;
    manual_event = '0;
    rst_n = 1'b0;
    ctrl = '0;
    req = '0;
    csts_rdy = 1'b0;
    fw_status = 8'h00;
    evt_lost = 1'b0;
    seen_ns = 0;
    seen_vec = 0;
    seen_drain_ack = 0;
    seen_pops = 0;
    request_handshakes = 0;
    request_cycle = 0;
    b_cycle = 0;
    r_answers = 0;
    b_answers = 0;
    last_ar_cycle = 0;
    last_r_rise = 0;
    last_r_delay = 0;
    last_removal = 0;
    takes_with_push = 0;
    empty_takes_with_push = 0;
    close_removals = 0;
    for (int s = 0; s < NumEvtSrc; s++) source_served[s] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_random";
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "regs_random": begin
        $display("cycle %0d: check_controller_registers", cycle);
        check_controller_registers();
        $display("cycle %0d: check_doorbells", cycle);
        check_doorbells();
        $display("cycle %0d: check_reserved_offsets", cycle);
        check_reserved_offsets();
        $display("cycle %0d: check_requests", cycle);
        check_requests();
        $display("cycle %0d: check_routed", cycle);
        check_routed();
        $display("cycle %0d: check_events", cycle);
        check_events(300);
        $display("cycle %0d: check_reset", cycle);
        check_reset();
        check_controller_registers();
        $display("cycle %0d: check_events", cycle);
        check_events(50);
      end
      "regs_handoff_reads": test_handoff_reads();
      "regs_handoff_write_waits": test_handoff_write_waits();
      "regs_take_meets_pop": test_take_meets_pop();
      "regs_take_empty": test_take_empty();
      "regs_rcmd_empty_reads": test_rcmd_empty_reads();
      "regs_reset_in_handoff": test_reset_in_handoff();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

endmodule
