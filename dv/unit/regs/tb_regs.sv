// Register map, doorbell decode, firmware requests and event queue of hnv_regs.
module tb_regs;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned EventDepth = Cfg.event_fifo_entries;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [31:0] FwBase = 32'(RegFwBase);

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
  bit                              sources_on;
  bit                              pop_in_flight;
  hnv_event_t                      expected_events    [        $];
  hnv_rcmd_t                       routed             [        $];
  int                              source_served      [NumEvtSrc];
  bit                              source_taken       [NumEvtSrc];

  // Observed outputs, filled by the monitors
  hnv_doorbell_t                   seen_doorbells     [        $];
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
    @(negedge clk);
    fork
      begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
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
        repeat ($urandom_range(0, 2)) @(negedge clk);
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
    repeat ($urandom_range(0, 3)) @(negedge clk);
    req.b_ready = 1'b1;
    do begin
      #4;
      done    = rsp.b_valid;
      resp    = rsp.b_resp;
      b_cycle = cycle;
      @(negedge clk);
    end while (!done);
    req.b_ready = 1'b0;
  endtask

  task automatic lite_read(input logic [31:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    logic done;
    @(negedge clk);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    req.ar_addr  = addr;
    req.ar_valid = 1'b1;
    do begin
      #4;
      done = rsp.ar_ready;
      @(negedge clk);
    end while (!done);
    req.ar_valid = 1'b0;
    req.ar_addr  = 'x;
    repeat ($urandom_range(0, 3)) @(negedge clk);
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

  always begin
    sample_point();
    if (rst_n) begin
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
      if (!pop_in_flight && fw_irq !== (expected_events.size() != 0 || rcmd_valid)) begin
        fail("fw_irq_o does not match the event and routed FIFOs");
      end
      for (int s = 0; s < NumEvtSrc; s++) begin
        source_taken[s] = evt_valid[s] && evt_ready[s];
        if (source_taken[s]) begin
          expected_events.push_back(evt[s]);
          source_served[s]++;
        end
      end
    end else if (cycle > 1) begin
      // Every valid and ready low while rst_ni is low
      if (rsp.aw_ready || rsp.w_ready || rsp.ar_ready || rsp.b_valid || rsp.r_valid ||
          db_valid || qcmd_valid || cpl_valid || xfer_valid || fetch_valid || ns_valid ||
          vec_valid || rcmd_pop || drain_ack || evt_ready != '0) begin
        fail("handshake output high in reset");
      end
    end
  end

  // Request consumers answer after random delays.
  always @(negedge clk) begin
    qcmd_ready  <= $urandom_range(0, 3) == 0;
    cpl_ready   <= $urandom_range(0, 3) == 0;
    xfer_ready  <= $urandom_range(0, 3) == 0;
    fetch_ready <= $urandom_range(0, 3) == 0;
  end

  task automatic pop_event();
    pop_in_flight = 1'b1;
    write_ok(FwBase + 32'(FwEvtPop), 32'd0);
    void'(expected_events.pop_front());
    @(negedge clk);
    pop_in_flight = 1'b0;
  endtask

  // EVENT SOURCES

  for (genvar s = 0; s < NumEvtSrc; s++) begin : g_source
    initial begin
      evt_valid[s] = 1'b0;
      evt[s]       = '0;
      forever begin
        @(negedge clk);
        if (source_taken[s]) begin
          evt_valid[s]    = 1'b0;
          source_taken[s] = 1'b0;
        end
        if (!evt_valid[s] && sources_on && $urandom_range(0, 15) == 0) begin
          evt_valid[s] = 1'b1;
          evt[s].code  = hnv_evt_code_e'($urandom_range(1, 15));
          evt[s].arg   = {8'(s), 16'($urandom)};
        end
      end
    end
  end

  // ROUTED FIFO MODEL

  always_comb begin
    rcmd_valid = routed.size() != 0;
    rcmd       = routed.size() != 0 ? routed[0] : '0;
    rcmd_count = RcmdCountW'(routed.size());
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
      expect_read(FwBase + 32'(FwIrqStatus), {30'd0, routed.size() != 0, expected_events.size() != 0
                  });
      if (routed.size() == 0) begin
        expect_read(FwBase + 32'(FwRcmdHeader), '0);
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

  // The firmware side reads and pops events while the sources run.
  task automatic check_events(input int count);
    int popped;
    int known;
    popped = 0;
    sources_on = 1'b1;
    while (popped < count) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      repeat ($urandom_range(0, 40)) @(posedge clk);
      lite_read(FwBase + 32'(FwEvtCount), data, resp);
      if (data > EventDepth) fail($sformatf("event count %0d above the depth", data));
      // An event taken while the read is on its way may or may not be seen.
      known = expected_events.size();
      lite_read(FwBase + 32'(FwEvtData), data, resp);
      if (known == 0) begin
        if (data != 0 && (expected_events.size() == 0 || data !== 32'(expected_events[0]))) begin
          fail("event data not 0 with the queue empty");
        end
        continue;
      end
      if (data !== 32'(expected_events[0])) begin
        fail($sformatf("event 0x%08h, expected 0x%08h", data, expected_events[0]));
      end
      pop_event();
      popped++;
    end
    sources_on = 1'b0;
    // Empty the queue.
    repeat (40) @(posedge clk);
    while (expected_events.size() != 0) begin
      expect_read(FwBase + 32'(FwEvtData), 32'(expected_events[0]));
      pop_event();
    end
    expect_read(FwBase + 32'(FwEvtCount), 32'd0);
    expect_read(FwBase + 32'(FwEvtData), 32'd0);
    write_ok(FwBase + 32'(FwEvtPop), 32'd0);
    expect_read(FwBase + 32'(FwEvtCount), 32'd0);
    for (int s = 0; s < NumEvtSrc; s++) begin
      if (source_served[s] == 0) fail($sformatf("event source %0d never served", s));
    end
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
    expected_events.delete();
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

  // SEQUENCE

  initial begin
    errors = 0;
    cycle = 0;
    sources_on = 1'b0;
    pop_in_flight = 1'b0;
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
    for (int s = 0; s < NumEvtSrc; s++) source_served[s] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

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

    finish_test();
  end

endmodule
