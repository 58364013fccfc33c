// Dispatcher between a back-end model, a context model, a walker sink and DMA responders.
module tb_dispatch;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned NumBeTags = 48;
  localparam int unsigned FwTagBase = 512;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned FieldLatency = 2;

  typedef struct {
    bit          active;       // command accepted by the back end
    int unsigned data_len;
    int unsigned next_offset;
    int unsigned planned;      // transfers still to send
    int unsigned open;         // transfers without a response
    bit          early;        // command response once every transfer is offered
    bit          crsp_taken;
  } be_cmd_model_t;

  typedef struct {
    hnv_xfer_rsp_t rsp;
    int unsigned   due;
  } dma_item_t;

  typedef struct {
    hnv_ctx_ev_rsp_t rsp;
    int unsigned     due;
  } ctx_answer_t;

  // DUT SIGNALS

  logic                       clk;
  logic                       rst_n;
  hnv_ctrl_t                  ctrl;
  logic                       ready_valid;
  logic            [TagW-1:0] ready_tag;
  logic                       ready_ready;
  logic                       fld_req_valid;
  logic            [TagW-1:0] fld_req_tag;
  logic                       fld_req_ready;
  logic                       fld_rsp_valid;
  hnv_ctx_fields_t            fld_rsp;
  hnv_be_req_t                be_req;
  hnv_be_rsp_t                be_rsp;
  logic                       fw_xfer_valid;
  hnv_fw_xfer_t               fw_xfer;
  logic                       fw_xfer_ready;
  logic                       ev_valid;
  hnv_ctx_ev_t                ev;
  logic                       ev_ready;
  logic                       ev_rsp_valid;
  hnv_ctx_ev_rsp_t            ev_rsp;
  logic                       xfer_valid;
  hnv_xfer_t                  xfer;
  logic                       xfer_ready;
  logic                       c2h_rsp_valid;
  hnv_xfer_rsp_t              c2h_rsp;
  logic                       c2h_rsp_ready;
  logic                       h2c_rsp_valid;
  hnv_xfer_rsp_t              h2c_rsp;
  logic                       h2c_rsp_ready;
  logic                       evt_valid;
  hnv_event_t                 evt;
  logic                       evt_ready;
  logic                       idle;

  hnv_dispatch #(
      .Cfg     (Cfg),
      .be_req_t(hnv_be_req_t),
      .be_rsp_t(hnv_be_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .ready_valid_i  (ready_valid),
      .ready_tag_i    (ready_tag),
      .ready_ready_o  (ready_ready),
      .fld_req_valid_o(fld_req_valid),
      .fld_req_tag_o  (fld_req_tag),
      .fld_req_ready_i(fld_req_ready),
      .fld_rsp_valid_i(fld_rsp_valid),
      .fld_rsp_i      (fld_rsp),
      .be_req_o       (be_req),
      .be_rsp_i       (be_rsp),
      .fw_xfer_valid_i(fw_xfer_valid),
      .fw_xfer_i      (fw_xfer),
      .fw_xfer_ready_o(fw_xfer_ready),
      .ev_valid_o     (ev_valid),
      .ev_o           (ev),
      .ev_ready_i     (ev_ready),
      .ev_rsp_valid_i (ev_rsp_valid),
      .ev_rsp_i       (ev_rsp),
      .xfer_valid_o   (xfer_valid),
      .xfer_o         (xfer),
      .xfer_ready_i   (xfer_ready),
      .c2h_rsp_valid_i(c2h_rsp_valid),
      .c2h_rsp_i      (c2h_rsp),
      .c2h_rsp_ready_o(c2h_rsp_ready),
      .h2c_rsp_valid_i(h2c_rsp_valid),
      .h2c_rsp_i      (h2c_rsp),
      .h2c_rsp_ready_o(h2c_rsp_ready),
      .evt_valid_o    (evt_valid),
      .evt_o          (evt),
      .evt_ready_i    (evt_ready),
      .idle_o         (idle)
  );

  // TESTBENCH STATE

  hnv_ctx_fields_t fields        [   NumBeTags];
  be_cmd_model_t   be_cmd        [   NumBeTags];
  bit              tag_busy      [   NumBeTags];  // handed to the dispatcher, no response yet
  bit              issued_seen   [   NumBeTags];
  int unsigned     ready_queue   [           $];
  hnv_be_cmd_t     exp_cmd       [           $];
  int unsigned     exp_issue     [           $];
  hnv_ctx_ev_t     exp_start     [           $];
  hnv_xfer_t       exp_start_xfer[           $];
  hnv_xfer_t       exp_walk      [           $];
  hnv_ctx_ev_t     exp_done_ev   [           $];
  hnv_ctx_ev_t     exp_rsp_ev    [           $];
  int unsigned     exp_answer    [string];
  ctx_answer_t     ctx_answers   [           $];
  dma_item_t       dma_c2h       [           $];
  dma_item_t       dma_h2c       [           $];
  hnv_be_cmd_rsp_t crsp_queue    [           $];
  int unsigned     field_tag     [FieldLatency];
  bit              field_pending [FieldLatency];
  bit              traffic;
  bit              stopped;
  bit              cmd_offered;  // a command request was left waiting last cycle
  int unsigned     cycle;
  int unsigned     errors;
  int unsigned     count_cmd;
  int unsigned     count_walk;
  int unsigned     count_breach;
  int unsigned     count_early;  // command responses taken with transfers still open
  int unsigned     count_meet;   // cycles with a command response and a request of its tag
  int unsigned     count_fw;
  int unsigned     count_aborted;

  // handshakes at the last edge, for the drivers
  bit              hs_ready;
  int unsigned     hs_ready_tag;
  bit              hs_xreq;
  bit              hs_fw;
  bit              hs_crsp;
  bit              hs_c2h;
  bit              hs_h2c;

  function automatic void fail(input string why);
    $display("ERROR cycle %0d: %s", cycle, why);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic string xrsp_key(input int unsigned tag, input hnv_xfer_status_e status);
    return $sformatf("xrsp %0d %0d", tag, status);
  endfunction

  function automatic string evt_key(input hnv_evt_code_e code, input logic [23:0] arg);
    return $sformatf("evt %0d %h", code, arg);
  endfunction

  function automatic void expect_answer(input string key);
    if (exp_answer.exists(key)) exp_answer[key]++;
    else exp_answer[key] = 1;
  endfunction

  function automatic void take_answer(input string key);
    if (!exp_answer.exists(key)) begin
      fail($sformatf("unexpected %s", key));
    end else begin
      exp_answer[key]--;
      if (exp_answer[key] == 0) exp_answer.delete(key);
    end
  endfunction

  // A refused transfer gets an abort and, from the back end outside a disable, a breach event.
  function automatic void expect_refusal(input hnv_xfer_t x, input bit during_stop);
    count_aborted++;
    if (x.firmware) begin
      expect_answer(evt_key(EvtXferDone, {6'd0, XferAborted, 6'd0, x.tag}));
    end else begin
      expect_answer(xrsp_key(int'(x.tag), XferAborted));
      if (!during_stop) begin
        expect_answer(evt_key(EvtBackendBreach, 24'(x.tag)));
        count_breach++;
      end
    end
  endfunction

  function automatic bit misaligned(input hnv_xfer_t x);
    return x.length == 0 || x.offset[1:0] != 0 || x.length[1:0] != 0 || x.buf_addr[1:0] != 0;
  endfunction

  function automatic void intake(input hnv_xfer_t x);
    hnv_ctx_ev_t start;
    if (ctrl.stop || misaligned(x)) begin
      expect_refusal(x, ctrl.stop);
    end else begin
      start = '0;
      start.tag = x.tag;
      start.op = CtxEvXferStart;
      start.offset = x.offset;
      start.length = x.length;
      start.firmware = x.firmware;
      exp_start.push_back(start);
      exp_start_xfer.push_back(x);
    end
  endfunction

  function automatic void clear_all();
    for (int t = 0; t < NumBeTags; t++) begin
      be_cmd[t] = '{
          active: 0,
          data_len: 0,
          next_offset: 0,
          planned: 0,
          open: 0,
          early: 0,
          crsp_taken: 0
      };
      tag_busy[t] = 0;
      issued_seen[t] = 0;
    end
    ready_queue.delete();
    exp_cmd.delete();
    exp_issue.delete();
    exp_start.delete();
    exp_start_xfer.delete();
    exp_walk.delete();
    exp_done_ev.delete();
    exp_rsp_ev.delete();
    exp_answer.delete();
    ctx_answers.delete();
    dma_c2h.delete();
    dma_h2c.delete();
    crsp_queue.delete();
    for (int k = 0; k < FieldLatency; k++) field_pending[k] = 0;
  endfunction

  // CLOCK

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MONITOR

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
    if (!rst_n || ctrl.reinit) begin
      hs_ready = 0;
      hs_xreq = 0;
      hs_fw = 0;
      hs_crsp = 0;
      hs_c2h = 0;
      hs_h2c = 0;
    end else begin
      if (be_req.abort_all != ctrl.stop) fail("abort-all does not follow the disable");

      // ready tags and their field reads
      hs_ready = ready_valid && ready_ready;
      if (fld_req_valid && !(ready_valid && !ctrl.stop)) fail("field request without a ready tag");
      if (fld_req_valid && fld_req_tag != ready_tag) fail("field request tag");
      if (hs_ready != (fld_req_valid && fld_req_ready)) fail("ready taken without a field read");
      hs_ready_tag = int'(ready_tag);
      if (hs_ready) begin
        int unsigned t;
        hnv_be_cmd_t want;
        t = int'(ready_tag);
        want = '0;
        want.tag = ready_tag;
        want.opcode = fields[t].opcode;
        want.nsid = 32'(fields[t].ns_index) + 1;
        want.slba = fields[t].slba;
        want.nlb = fields[t].nlb;
        want.fua = fields[t].fua;
        want.lba_4k = fields[t].lba_4k;
        exp_cmd.push_back(want);
        exp_issue.push_back(t);
      end

      // back-end commands
      if (be_req.cmd_valid && ctrl.stop && !cmd_offered) fail("command request during a disable");
      cmd_offered = be_req.cmd_valid && !be_rsp.cmd_ready;
      if (be_req.cmd_valid && be_rsp.cmd_ready) begin
        int unsigned t;
        t = int'(be_req.cmd.tag);
        if (exp_cmd.size() == 0) begin
          fail("unexpected command request");
        end else begin
          if (be_req.cmd !== exp_cmd[0]) fail($sformatf("command request of tag %0d", t));
          void'(exp_cmd.pop_front());
        end
        be_cmd[t].active = 1;
        be_cmd[t].data_len = int'(fields[t].data_len);
        be_cmd[t].next_offset = 0;
        be_cmd[t].planned = $urandom_range(1, 4);
        be_cmd[t].open = 0;
        be_cmd[t].early = $urandom_range(3) == 0;
        be_cmd[t].crsp_taken = 0;
        count_cmd++;
      end

      // transfer requests
      hs_xreq = be_rsp.xreq_valid && be_req.xreq_ready;
      hs_fw   = fw_xfer_valid && fw_xfer_ready;
      if (hs_xreq && hs_fw) fail("two transfers taken in one cycle");
      if (hs_xreq) begin
        hnv_xfer_t   x;
        int unsigned t;
        t = int'(be_rsp.xreq.tag);
        x = '0;
        x.tag = be_rsp.xreq.tag;
        x.offset = be_rsp.xreq.offset;
        x.length = be_rsp.xreq.length;
        x.buf_addr = be_rsp.xreq.buf_addr;
        x.to_device = fields[t].to_device;
        intake(x);
      end
      if (hs_fw) begin
        hnv_xfer_t x;
        x = '0;
        x.tag = fw_xfer.tag;
        x.offset = fw_xfer.offset;
        x.length = fw_xfer.length;
        x.buf_addr = fw_xfer.buf_addr;
        x.to_device = fw_xfer.to_device;
        x.firmware = 1;
        intake(x);
        count_fw++;
      end

      // context events, answered in order after a random delay
      if (ev_valid && ev_ready) begin
        unique case (ev.op)
          CtxEvCmdIssued: begin
            if (ctrl.stop) begin
              issued_seen[int'(ev.tag)] = 1;
            end else if (exp_issue.size() == 0 || int'(ev.tag) != exp_issue[0]) begin
              fail($sformatf("issue event of tag %0d", ev.tag));
            end else begin
              void'(exp_issue.pop_front());
              issued_seen[int'(ev.tag)] = 1;
            end
          end
          CtxEvXferStart: begin
            if (exp_start.size() == 0 || ev !== exp_start[0]) begin
              fail($sformatf("transfer start event of tag %0d", ev.tag));
            end else begin
              hnv_xfer_t x;
              bit ok;
              int unsigned due;
              x = exp_start_xfer.pop_front();
              void'(exp_start.pop_front());
              if (!x.firmware && !issued_seen[int'(x.tag)])
                fail("transfer start before the issue event");
              ok  = $urandom_range(9) != 0;
              due = ctx_answers.size() > 0 ? ctx_answers[$].due : cycle;
              due = due + $urandom_range(1, 4);
              ctx_answers.push_back('{rsp: '{tag: ev.tag, ok: ok, desc_ready: 1'b1}, due: due});
              if (ok) exp_walk.push_back(x);
              else expect_refusal(x, 0);
            end
          end
          CtxEvXferDone: begin
            if (exp_done_ev.size() == 0 || ev !== exp_done_ev[0]) begin
              fail($sformatf("transfer done event of tag %0d", ev.tag));
            end else begin
              void'(exp_done_ev.pop_front());
            end
          end
          CtxEvCmdRsp: begin
            foreach (exp_start[i]) begin
              if (exp_start[i].tag == ev.tag)
                fail($sformatf("command response of tag %0d ahead of a transfer taken before it",
                               ev.tag));
            end
            if (exp_rsp_ev.size() == 0 || ev !== exp_rsp_ev[0]) begin
              fail($sformatf("command response event of tag %0d", ev.tag));
            end else begin
              void'(exp_rsp_ev.pop_front());
            end
          end
          default: fail("unexpected event");
        endcase
      end

      // walker
      if (xfer_valid && xfer_ready) begin
        if (exp_walk.size() == 0 || xfer !== exp_walk[0]) begin
          fail($sformatf("transfer to the walker, tag %0d", xfer.tag));
        end else begin
          hnv_xfer_rsp_t rsp;
          void'(exp_walk.pop_front());
          rsp.tag = xfer.tag;
          rsp.firmware = xfer.firmware;
          // Aborted is kept for refusals, so an aborted answer to the back end
          // closes nothing in the context.
          rsp.status = $urandom_range(4) != 0 ? XferOk
              : hnv_xfer_status_e'($urandom_range(1, xfer.firmware ? 3 : 2));
          if (xfer.to_device) dma_h2c.push_back('{rsp: rsp, due: cycle + $urandom_range(20)});
          else dma_c2h.push_back('{rsp: rsp, due: cycle + $urandom_range(20)});
          count_walk++;
        end
      end

      // DMA responses
      hs_c2h = c2h_rsp_valid && c2h_rsp_ready;
      hs_h2c = h2c_rsp_valid && h2c_rsp_ready;
      for (int d = 0; d < 2; d++) begin
        if (d == 0 ? hs_c2h : hs_h2c) begin
          hnv_xfer_rsp_t rsp;
          hnv_ctx_ev_t   want;
          rsp = d == 0 ? c2h_rsp : h2c_rsp;
          want = '0;
          want.tag = rsp.tag;
          want.op = CtxEvXferDone;
          want.xfer_status = rsp.status;
          if (rsp.firmware) begin
            exp_done_ev.push_back(want);
            expect_answer(evt_key(EvtXferDone, {6'd0, rsp.status, 6'd0, rsp.tag}));
          end else begin
            expect_answer(xrsp_key(int'(rsp.tag), rsp.status));
          end
        end
      end

      // command responses
      hs_crsp = be_rsp.crsp_valid && be_req.crsp_ready;
      if (be_rsp.crsp_valid && be_rsp.xreq_valid && be_rsp.xreq.tag == be_rsp.crsp.tag) count_meet++;
      if (hs_crsp && int'(be_rsp.crsp.tag) < NumBeTags && be_cmd[int'(be_rsp.crsp.tag)].open > 0)
        count_early++;
      if (hs_crsp) begin
        hnv_ctx_ev_t want;
        want = '0;
        want.tag = be_rsp.crsp.tag;
        want.op = CtxEvCmdRsp;
        want.status = hnv_status(be_rsp.crsp.sct, be_rsp.crsp.sc);
        exp_rsp_ev.push_back(want);
      end

      // answers to the back end and firmware
      if (be_req.xrsp_valid && be_rsp.xrsp_ready) begin
        int unsigned t;
        t = int'(be_req.xrsp.tag);
        take_answer(xrsp_key(t, be_req.xrsp.status));

        // a back-end transfer closes in the context at its response
        if (be_req.xrsp.status != XferAborted) begin
          hnv_ctx_ev_t want;
          want = '0;
          want.tag = be_req.xrsp.tag;
          want.op = CtxEvXferDone;
          want.xfer_status = be_req.xrsp.status;
          exp_done_ev.push_back(want);
        end
        if (t < NumBeTags && be_cmd[t].open > 0) be_cmd[t].open--;
        else fail($sformatf("transfer response for tag %0d with nothing open", t));
      end
      if (evt_valid && evt_ready) take_answer(evt_key(evt.code, evt.arg));
    end
  end

  // DRIVERS

  always @(negedge clk) begin
    if (!rst_n || ctrl.reinit) begin
      ready_valid <= 0;
      fld_req_ready <= 0;
      fld_rsp_valid <= 0;
      be_rsp <= '0;
      fw_xfer_valid <= 0;
      ev_ready <= 0;
      ev_rsp_valid <= 0;
      xfer_ready <= 0;
      c2h_rsp_valid <= 0;
      h2c_rsp_valid <= 0;
      evt_ready <= 0;
    end else begin
      // descriptor prefetch handing over ready commands
      if (traffic && ready_queue.size() < 2 && $urandom_range(3) == 0) begin
        int unsigned t;
        t = $urandom_range(NumBeTags - 1);
        if (!tag_busy[t]) begin
          tag_busy[t] = 1;
          fields[t].opcode = $urandom_range(1) == 1 ? OpcRead : OpcWrite;
          fields[t].to_device = fields[t].opcode == OpcWrite;
          fields[t].ns_index = NsIdxW'($urandom);
          fields[t].slba = {$urandom, $urandom};
          fields[t].nlb = 16'($urandom);
          fields[t].fua = 1'($urandom);
          fields[t].lba_4k = 1'($urandom);
          fields[t].data_len = XferLenW'(4 * $urandom_range(1, 4096));
          fields[t].sqid = QidW'($urandom);
          fields[t].cid = 16'($urandom);
          ready_queue.push_back(t);
        end
      end
      if (hs_ready) void'(ready_queue.pop_front());
      ready_valid <= ready_queue.size() > 0;
      if (ready_queue.size() > 0) ready_tag <= TagW'(ready_queue[0]);

      // field port with a fixed latency
      fld_req_ready <= $urandom_range(3) != 0;
      for (int k = FieldLatency - 1; k > 0; k--) begin
        field_pending[k] = field_pending[k-1];
        field_tag[k] = field_tag[k-1];
      end
      field_pending[0] = hs_ready;
      field_tag[0] = hs_ready_tag;
      fld_rsp_valid <= field_pending[FieldLatency-1];
      if (field_pending[FieldLatency-1]) begin
        fld_rsp <= fields[field_tag[FieldLatency-1]];
      end else begin
        fld_rsp <= hnv_ctx_fields_t'({$urandom, $urandom, $urandom, $urandom});
      end

      // back end: command acceptance
      be_rsp.cmd_ready  <= $urandom_range(2) != 0;
      be_rsp.xrsp_ready <= $urandom_range(3) != 0;

      // back end: transfers in offset order, some of them misaligned
      if (!be_rsp.xreq_valid || hs_xreq) begin
        int unsigned t;
        be_rsp.xreq_valid <= 0;
        t = $urandom_range(NumBeTags - 1);
        if ((traffic || stopped) && be_cmd[t].active && be_cmd[t].planned > 0 && $urandom_range(
                1
            ) == 0) begin
          hnv_be_xfer_t x;
          int unsigned  left;
          int unsigned  length;
          left = be_cmd[t].data_len - be_cmd[t].next_offset;
          length = be_cmd[t].planned == 1 ? left : 4 * $urandom_range(0, left / 4);
          x.tag = TagW'(t);
          x.offset = XferOffW'(be_cmd[t].next_offset);
          x.length = XferLenW'(length);
          x.buf_addr = 32'($urandom) & ~32'h3;
          if ($urandom_range(15) == 0) begin
            case ($urandom_range(
                2
            ))
              0: x.buf_addr[1:0] = 2'($urandom_range(1, 3));
              1: x.offset[0] = 1'b1;
              default: x.length[1] = !x.length[1];
            endcase
          end
          be_cmd[t].next_offset += length;
          be_cmd[t].planned--;
          be_cmd[t].open++;
          be_rsp.xreq_valid <= 1;
          be_rsp.xreq <= x;
        end
      end

      // back end: command response once every transfer is answered, or for an
      // early command once every transfer is offered
      for (int t = 0; t < NumBeTags; t++) begin
        if (be_cmd[t].active && be_cmd[t].planned == 0 && (be_cmd[t].open == 0 || be_cmd[t].early))
        begin
          be_cmd[t].active = 0;
          crsp_queue.push_back('{tag: TagW'(t), sct: 3'($urandom_range(1) == 1 ? 0 : $urandom),
                               sc: 8'($urandom_range(1) == 1 ? 0 : $urandom)});
        end
      end
      if (hs_crsp) begin
        be_cmd[int'(crsp_queue[0].tag)].crsp_taken = 1;
        void'(crsp_queue.pop_front());
      end
      for (int t = 0; t < NumBeTags; t++) begin
        if (be_cmd[t].crsp_taken && be_cmd[t].open == 0) begin
          be_cmd[t].crsp_taken = 0;
          tag_busy[t] = 0;
        end
      end
      be_rsp.crsp_valid <= crsp_queue.size() > 0;
      if (crsp_queue.size() > 0) be_rsp.crsp <= crsp_queue[0];

      // firmware transfers on tags the back end never sees
      if (!fw_xfer_valid || hs_fw) begin
        fw_xfer_valid <= (traffic || stopped) && $urandom_range(7) == 0;
        fw_xfer.tag <= TagW'(FwTagBase + $urandom_range(63));
        fw_xfer.offset <= XferOffW'(4 * $urandom_range(1023) + ($urandom_range(9) == 0));
        fw_xfer.length <= XferLenW'(4 * $urandom_range(1, 1023));
        fw_xfer.buf_addr <= 32'($urandom) & ~32'h3;
        fw_xfer.to_device <= 1'($urandom);
      end

      // context table
      ev_ready <= $urandom_range(3) != 0;
      ev_rsp_valid <= 0;
      if (ctx_answers.size() > 0 && ctx_answers[0].due <= cycle) begin
        ev_rsp_valid <= 1;
        ev_rsp <= ctx_answers[0].rsp;
        void'(ctx_answers.pop_front());
      end

      // walker, DMA and firmware events
      xfer_ready <= $urandom_range(3) != 0;
      evt_ready  <= $urandom_range(2) != 0;
      if (hs_c2h) void'(dma_c2h.pop_front());
      if (hs_h2c) void'(dma_h2c.pop_front());
      c2h_rsp_valid <= dma_c2h.size() > 0 && dma_c2h[0].due <= cycle;
      if (dma_c2h.size() > 0) c2h_rsp <= dma_c2h[0].rsp;
      h2c_rsp_valid <= dma_h2c.size() > 0 && dma_h2c[0].due <= cycle;
      if (dma_h2c.size() > 0) h2c_rsp <= dma_h2c[0].rsp;
    end
  end

  // SEQUENCE

  task automatic check_drained(input string where);
    if (exp_cmd.size() != 0)
      fail($sformatf("%s: %0d command requests missing", where, exp_cmd.size()));
    if (exp_issue.size() != 0) fail($sformatf("%s: issue events missing", where));
    if (exp_start.size() != 0) fail($sformatf("%s: transfer start events missing", where));
    if (exp_walk.size() != 0) fail($sformatf("%s: walker transfers missing", where));
    if (exp_done_ev.size() != 0) fail($sformatf("%s: transfer done events missing", where));
    if (exp_rsp_ev.size() != 0) fail($sformatf("%s: command response events missing", where));
    foreach (exp_answer[key]) fail($sformatf("%s: missing %s", where, key));
    if (!idle) fail($sformatf("%s: dispatcher not idle", where));
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    ctrl = '0;
    rst_n = 0;
    traffic = 0;
    stopped = 0;
    cycle = 0;
    errors = 0;
    ready_valid = 0;
    ready_tag = '0;
    fld_req_ready = 0;
    fld_rsp_valid = 0;
    fld_rsp = '0;
    be_rsp = '0;
    fw_xfer_valid = 0;
    fw_xfer = '0;
    ev_ready = 0;
    ev_rsp_valid = 0;
    ev_rsp = '0;
    xfer_ready = 0;
    c2h_rsp_valid = 0;
    c2h_rsp = '0;
    h2c_rsp_valid = 0;
    h2c_rsp = '0;
    evt_ready = 0;
    for (int t = 0; t < NumBeTags; t++) fields[t] = '0;
    clear_all();
    repeat (3) @(posedge clk);
    #1 rst_n = 1;

    traffic = 1;
    repeat (20000) @(posedge clk);
    traffic = 0;
    repeat (600) @(posedge clk);
    check_drained("after traffic");

    // disable with commands and transfers in flight
    traffic = 1;
    repeat (3000) @(posedge clk);
    @(negedge clk);
    ctrl.stop = 1;
    stopped   = 1;
    traffic   = 0;
    exp_issue.delete();
    repeat (1500) @(posedge clk);
    exp_cmd.delete();
    stopped = 0;
    repeat (600) @(posedge clk);
    check_drained("after disable");
    @(negedge clk);
    ctrl.reinit = 1;
    @(negedge clk);
    ctrl.reinit = 0;
    ctrl.stop   = 0;
    clear_all();

    // back to normal work after reinitialization
    traffic = 1;
    repeat (8000) @(posedge clk);
    traffic = 0;
    repeat (600) @(posedge clk);
    check_drained("after reinitialization");

    $display("commands %0d, walker transfers %0d, firmware transfers %0d", count_cmd, count_walk,
             count_fw);
    $display("aborted answers %0d, breach events %0d", count_aborted, count_breach);
    $display("early command responses %0d, cycles meeting a request of their tag %0d",
             count_early, count_meet);
    if (count_breach < 20) fail("too few breach cases");
    if (count_early < 20) fail("too few early command responses");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
