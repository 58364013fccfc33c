// Context table against a sequential context model, with random events on few tags.
module tb_ctx_table;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = '{
      num_queues: 8,
      queue_entries_max: 4096,
      num_ctx: 16,
      num_ns: 32,
      num_vectors: 8,
      page_bytes: 4096,
      mdts_bytes: 1048576,
      host_reads_out: 64,
      host_writes_out: 64,
      sqe_per_fetch: 8,
      sqe_reads_out: 8,
      sqe_stage_entries: 128,
      pool_chunks: 32,
      sgl_desc_max: 256,
      admin_ctx: 2,
      urgent_ctx: 2,
      admin_stage: 8,
      urgent_stage: 16,
      write_stage_slots: 8,
      routed_fifo_entries: 32,
      event_fifo_entries: 32,
      xfer_slots: 16
  };
  localparam int unsigned NumTags = Cfg.num_ctx;
  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned FieldLatency = 2;
  localparam int unsigned IdleLag = 2;
  localparam int unsigned HoldCycles = 50;
  localparam int unsigned BurstLength = 8;

  typedef struct {
    hnv_ctx_phase_e  phase;
    bit              desc_ready;
    bit              cmd_rsp_seen;
    int unsigned     open_xfers;
    int unsigned     next_offset;
    hnv_status_t     status;
    logic [31:0]     dw0;
    int unsigned     data_len;
    hnv_ctx_fields_t fields;
  } ctx_model_t;

  // DUT SIGNALS

  logic                                            clk;
  logic                                            rst_n;
  hnv_ctrl_t                                       ctrl;
  logic                                            tag_valid;
  logic            [           TagW-1:0]           tag;
  logic                                            tag_ready;
  logic                                            ctx_new_valid;
  hnv_ctx_new_t                                    ctx_new;
  logic                                            ctx_new_ready;
  logic            [NumFieldClients-1:0]           fld_req_valid;
  logic            [NumFieldClients-1:0][TagW-1:0] fld_req_tag;
  logic            [NumFieldClients-1:0]           fld_req_ready;
  logic            [NumFieldClients-1:0]           fld_rsp_valid;
  hnv_ctx_fields_t                                 fld_rsp;
  logic            [      NumCtxSrc-1:0]           ev_valid;
  hnv_ctx_ev_t     [      NumCtxSrc-1:0]           ev;
  logic            [      NumCtxSrc-1:0]           ev_ready;
  logic            [      NumCtxSrc-1:0]           ev_rsp_valid;
  hnv_ctx_ev_rsp_t                                 ev_rsp;
  logic                                            hw_cmd_valid;
  logic            [           TagW-1:0]           hw_cmd_tag;
  logic                                            hw_cmd_ready;
  logic                                            data_done_valid;
  logic            [           TagW-1:0]           data_done_tag;
  logic                                            data_done_ready;
  logic                                            cpl_valid;
  hnv_cpl_req_t                                    cpl;
  logic                                            cpl_ready;
  logic                                            cqe_done_valid;
  hnv_cqe_done_t                                   cqe_done;
  logic                                            ctx_free_valid;
  hnv_pool_e                                       ctx_free_pool;
  logic                                            sq_count_inc_valid;
  hnv_sq_adv_t                                     sq_count_inc;
  logic                                            sq_count_dec_valid;
  hnv_sq_adv_t                                     sq_count_dec;
  logic            [   NumQueuesMax-1:0]           sq_idle;
  logic                                            idle;

  hnv_ctx_table #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .tag_valid_o         (tag_valid),
      .tag_o               (tag),
      .tag_ready_i         (tag_ready),
      .ctx_new_valid_i     (ctx_new_valid),
      .ctx_new_i           (ctx_new),
      .ctx_new_ready_o     (ctx_new_ready),
      .fld_req_valid_i     (fld_req_valid),
      .fld_req_tag_i       (fld_req_tag),
      .fld_req_ready_o     (fld_req_ready),
      .fld_rsp_valid_o     (fld_rsp_valid),
      .fld_rsp_o           (fld_rsp),
      .ev_valid_i          (ev_valid),
      .ev_i                (ev),
      .ev_ready_o          (ev_ready),
      .ev_rsp_valid_o      (ev_rsp_valid),
      .ev_rsp_o            (ev_rsp),
      .hw_cmd_valid_o      (hw_cmd_valid),
      .hw_cmd_tag_o        (hw_cmd_tag),
      .hw_cmd_ready_i      (hw_cmd_ready),
      .data_done_valid_o   (data_done_valid),
      .data_done_tag_o     (data_done_tag),
      .data_done_ready_i   (data_done_ready),
      .cpl_valid_o         (cpl_valid),
      .cpl_o               (cpl),
      .cpl_ready_i         (cpl_ready),
      .cqe_done_valid_i    (cqe_done_valid),
      .cqe_done_i          (cqe_done),
      .ctx_free_valid_o    (ctx_free_valid),
      .ctx_free_pool_o     (ctx_free_pool),
      .sq_count_inc_valid_i(sq_count_inc_valid),
      .sq_count_inc_i      (sq_count_inc),
      .sq_count_dec_valid_i(sq_count_dec_valid),
      .sq_count_dec_i      (sq_count_dec),
      .sq_idle_o           (sq_idle),
      .idle_o              (idle)
  );

  // MODEL STATE

  ctx_model_t model[NumTags];
  bit live[NumTags];  // context written, no CQE done yet
  bit held[NumTags];  // tag taken, context not yet written
  bit cpl_seen[NumTags];
  int unsigned sq_count[NumQueues];
  int unsigned sq_extra[NumQueues];  // counted without a context
  bit idle_history[IdleLag][NumQueues];
  hnv_ctx_ev_rsp_t exp_rsp[NumCtxSrc][$];
  hnv_cpl_req_t exp_cpl[$];
  int unsigned exp_done[$];
  int unsigned exp_hw_cmd[$];
  hnv_ctx_fields_t exp_field[FieldLatency][NumFieldClients];
  bit exp_field_valid[FieldLatency][NumFieldClients];
  logic exp_free_valid;
  hnv_pool_e exp_free_pool;
  hnv_cqe_done_t done_queue[$];
  int unsigned done_delay[$];
  int unsigned fresh_next;
  int unsigned live_max;
  int unsigned new_delay;
  bit traffic;
  bit quiet;
  bit directed;  // the sequence drives the parser and event ports itself
  bit hw_stall;  // prefetch takes no hardware command
  bit hw_always;  // prefetch takes one every cycle
  bit seq_tag_ready;
  bit seq_new_valid;
  hnv_ctx_new_t seq_new;
  bit seq_inc_valid;
  hnv_sq_adv_t seq_inc;
  bit seq_ev_valid[NumCtxSrc];
  hnv_ctx_ev_t seq_ev[NumCtxSrc];
  int unsigned cycle;
  int unsigned errors;
  int unsigned count_cpl;
  int unsigned count_done;
  int unsigned count_ok;
  int unsigned count_refused;
  int unsigned count_routed_refused;  // back-end start on a routed tag, refused for that alone
  int unsigned count_same_tag;
  int unsigned count_alloc;
  int unsigned last_ev_tag;
  bit last_ev_valid;
  bit taken_tag;
  int unsigned taken_value;
  string test_name;

  // handshakes seen at the last edge, for the drivers
  bit hs_ctx_new;
  bit hs_ev[NumCtxSrc];
  bit hs_fld[NumFieldClients];

  task automatic fail(input string why);
    $display("ERROR cycle %0d: %s", cycle, why);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  function automatic bit is_error(input hnv_status_t status);
    return status.sct != 3'd0 || status.sc != 8'd0;
  endfunction

  // CONTEXT MODEL

  function automatic void model_finish(input int unsigned t);
    hnv_cpl_req_t expect_cpl;
    expect_cpl.tag = TagW'(t);
    expect_cpl.sqid = model[t].fields.sqid;
    expect_cpl.cid = model[t].fields.cid;
    expect_cpl.status = model[t].status;
    expect_cpl.dw0 = model[t].dw0;
    expect_cpl.pool = model[t].fields.pool;
    exp_cpl.push_back(expect_cpl);
  endfunction

  function automatic void model_init(input hnv_ctx_new_t req);
    int unsigned t = int'(req.tag);
    model[t] = '{
        phase: CtxParsed,
        desc_ready: 0,
        cmd_rsp_seen: 0,
        open_xfers: 0,
        next_offset: 0,
        status: '0,
        dw0: '0,
        data_len: int'(req.fields.data_len),
        fields: req.fields
    };
    cpl_seen[t] = 0;
    case (req.route)
      RouteFw: model[t].phase = CtxFirmware;
      RouteError: begin
        model[t].phase  = CtxDataDone;
        model[t].status = req.status;
        model_finish(t);
      end
      default: exp_hw_cmd.push_back(t);
    endcase
  endfunction

  function automatic void model_event(input int unsigned src, input hnv_ctx_ev_t e);
    int unsigned t = int'(e.tag);
    bit ok;
    hnv_status_t merge;
    case (e.op)
      CtxEvFetchStart: if (model[t].phase == CtxFirmware) model[t].phase = CtxFwFetch;
      CtxEvDescReady: begin
        // an answer after the data phase end frees the chunks at once
        if (model[t].phase == CtxDataDone && !model[t].desc_ready) exp_done.push_back(t);
        model[t].desc_ready = 1;
        if (model[t].phase == CtxParsed) model[t].phase = CtxReady;
        if (model[t].phase == CtxFwFetch) model[t].phase = CtxFirmware;
      end
      CtxEvDescError: begin
        if (model[t].phase == CtxFwFetch) model[t].phase = CtxFirmware;
        if (model[t].phase == CtxParsed) begin
          if (!is_error(model[t].status)) model[t].status = e.status;
          model[t].phase = CtxDataDone;
          model_finish(t);
        end
      end
      CtxEvCmdIssued: if (model[t].phase == CtxReady) model[t].phase = CtxBackend;
      CtxEvXferStart: begin
        ok = model[t].desc_ready
            && (model[t].phase == CtxBackend || (model[t].phase == CtxFirmware && e.firmware))
            && !model[t].cmd_rsp_seen && model[t].open_xfers < 255
            && int'(e.offset) == model[t].next_offset
            && (model[t].phase == CtxFirmware
                || int'(e.offset) + int'(e.length) <= model[t].data_len);
        if (ok) begin
          model[t].open_xfers++;
          model[t].next_offset += int'(e.length);
          count_ok++;
        end else begin
          count_refused++;
        end
        if (!ok && !e.firmware && model[t].phase == CtxFirmware && model[t].desc_ready
            && !model[t].cmd_rsp_seen && int'(e.offset) == model[t].next_offset) begin
          count_routed_refused++;
        end
        exp_rsp[src].push_back('{tag: e.tag, ok: ok, desc_ready: model[t].desc_ready});
      end
      CtxEvXferDone: begin
        if (model[t].open_xfers > 0) model[t].open_xfers--;
        merge = '0;
        case (e.xfer_status)
          XferHostErr, XferAborted: merge = hnv_status(SctGeneric, ScDataTransferError);
          XferBufErr: merge = hnv_status(SctGeneric, ScInternalError);
          default: ;
        endcase
        if (e.xfer_status != XferOk && !is_error(model[t].status)) model[t].status = merge;
      end
      CtxEvCmdRsp, CtxEvFwCpl: begin
        if ((e.op == CtxEvCmdRsp ? model[t].phase == CtxBackend
                                 : model[t].phase inside {CtxFirmware, CtxFwFetch})
            && !model[t].cmd_rsp_seen) begin
          model[t].cmd_rsp_seen = 1;
          if (e.op == CtxEvFwCpl) model[t].dw0 = e.dw0;
          if (is_error(e.status) && !is_error(model[t].status)) model[t].status = e.status;
        end
      end
      CtxEvAbort: if (!is_error(model[t].status)) model[t].status = e.status;
      default: ;
    endcase
    if (model[t].phase inside {CtxBackend, CtxFirmware} && model[t].cmd_rsp_seen
        && model[t].open_xfers == 0) begin
      model[t].phase = CtxDataDone;
      if (model[t].desc_ready) exp_done.push_back(t);
      model_finish(t);
    end
  endfunction

  function automatic void model_clear();
    for (int t = 0; t < NumTags; t++) begin
      live[t] = 0;
      held[t] = 0;
      cpl_seen[t] = 0;
    end
    for (int q = 0; q < NumQueues; q++) begin
      sq_count[q] = 0;
      sq_extra[q] = 0;
      for (int k = 0; k < IdleLag; k++) idle_history[k][q] = 1;
    end
    for (int s = 0; s < NumCtxSrc; s++) exp_rsp[s].delete();
    exp_cpl.delete();
    exp_done.delete();
    exp_hw_cmd.delete();
    done_queue.delete();
    done_delay.delete();
    for (int k = 0; k < FieldLatency; k++) begin
      for (int c = 0; c < NumFieldClients; c++) exp_field_valid[k][c] = 0;
    end
    exp_free_valid = 0;
    fresh_next = 0;
    last_ev_valid = 0;
    taken_tag = 0;
  endfunction

  // STIMULUS HELPERS

  function automatic int unsigned pick_live();
    int unsigned candidates[$];
    for (int t = 0; t < NumTags; t++) if (live[t]) candidates.push_back(t);
    if (candidates.size() == 0) return NumTags;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic hnv_status_t random_status();
    hnv_status_t status = '0;
    case ($urandom_range(
        3
    ))
      0: status = hnv_status(SctGeneric, ScSuccess);
      1: status = hnv_status(SctMedia, 8'h81);
      2: status = hnv_status(SctGeneric, ScInternalError);
      default: status = hnv_status(3'($urandom), 8'($urandom));
    endcase
    status.dnr = 1'($urandom);
    return status;
  endfunction

  function automatic hnv_ctx_ev_t make_event(input int unsigned src, input int unsigned t);
    hnv_ctx_ev_t e = '0;
    int unsigned length;
    int unsigned roll = $urandom_range(99);
    e.tag = TagW'(t);
    e.status = random_status();
    e.dw0 = $urandom;
    e.xfer_status = roll < 70 ? XferOk : hnv_xfer_status_e'($urandom_range(3));
    length = ($urandom_range(1, 8) * 4) << ($urandom_range(1) * 7);
    e.length = XferLenW'(length);
    e.offset = XferOffW'(roll < 80 ? model[t].next_offset : 4 * $urandom_range(64));
    // starts from both sources on both kinds of command
    e.firmware = $urandom_range(99) < (model[t].phase == CtxFirmware ? 70 : 30);
    unique case (src)
      CtxSrcDesc: begin
        e.op = (roll < 85 || model[t].phase != CtxParsed) ? CtxEvDescReady : CtxEvDescError;
        if (model[t].phase == CtxFirmware && roll < 20) e.op = CtxEvFetchStart;
        if (model[t].phase == CtxFwFetch && roll >= 85) e.op = CtxEvDescError;
        if (roll >= 97) e.op = CtxEvAbort;
      end
      CtxSrcFirmware: begin
        e.op = CtxEvFwCpl;
        if (model[t].phase == CtxFirmware && roll < 50) begin
          e.op = model[t].open_xfers > 0 && roll < 25 ? CtxEvXferDone : CtxEvXferStart;
        end
      end
      default: begin
        unique case (model[t].phase)
          CtxReady: e.op = CtxEvCmdIssued;
          CtxBackend, CtxFirmware: begin
            if (model[t].open_xfers > 0 && roll < 45) e.op = CtxEvXferDone;
            else if (roll < 75) e.op = CtxEvXferStart;
            else e.op = CtxEvCmdRsp;
          end
          default:  e.op = hnv_ctx_ev_e'($urandom_range(int'(CtxEvDescReady), int'(CtxEvAbort)));
        endcase
      end
    endcase
    return e;
  endfunction

  function automatic hnv_ctx_new_t make_new(input int unsigned t);
    hnv_ctx_new_t req;
    int unsigned  roll = $urandom_range(99);
    req = '0;
    req.tag = TagW'(t);
    req.fields.sqid = QidW'($urandom_range(NumQueues - 1));
    req.fields.cid = 16'($urandom);
    req.fields.opcode = 8'($urandom_range(2));
    req.fields.ns_index = NsIdxW'($urandom);
    req.fields.slba = {$urandom, $urandom};
    req.fields.nlb = 16'($urandom);
    req.fields.dptr = {$urandom, $urandom, $urandom, $urandom};
    req.fields.data_len = XferLenW'(roll < 10 ? 0 : 4 * $urandom_range(1, 1024));
    req.fields.pool = hnv_pool_e'($urandom_range(2));
    req.route = roll < 70 ? RouteHw : roll < 90 ? RouteFw : RouteError;
    req.fields.routed = req.route == RouteFw;
    req.status = hnv_status(SctGeneric, ScInvalidField);
    return req;
  endfunction

  // CLOCK AND CONTROL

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
      hs_ctx_new = 0;
      for (int s = 0; s < NumCtxSrc; s++) hs_ev[s] = 0;
      for (int c = 0; c < NumFieldClients; c++) hs_fld[c] = 0;
    end else begin
      int unsigned accepted;
      accepted = 0;

      // a queued hardware command is offered at once while the prefetch takes every cycle
      if (hw_always && hw_cmd_ready && exp_hw_cmd.size() > 0 && !hw_cmd_valid) begin
        fail($sformatf("%0d hardware commands queued and none offered", exp_hw_cmd.size()));
      end

      // field responses
      for (int c = 0; c < NumFieldClients; c++) begin
        if (fld_rsp_valid[c] != exp_field_valid[FieldLatency-1][c]) begin
          fail($sformatf("field response valid %0d on client %0d", fld_rsp_valid[c], c));
        end else if (fld_rsp_valid[c] && fld_rsp !== exp_field[FieldLatency-1][c]) begin
          fail($sformatf("field response data on client %0d", c));
        end
      end
      for (int k = FieldLatency - 1; k > 0; k--) begin
        exp_field[k] = exp_field[k-1];
        exp_field_valid[k] = exp_field_valid[k-1];
      end
      for (int c = 0; c < NumFieldClients; c++) begin
        hs_fld[c] = fld_req_valid[c] && fld_req_ready[c];
        exp_field_valid[0][c] = hs_fld[c];
        if (hs_fld[c]) begin
          // SQ, CID, pool and routing are not kept in the fields RAM
          exp_field[0][c] = model[int'(fld_req_tag[c])].fields;
          exp_field[0][c].sqid = '0;
          exp_field[0][c].cid = '0;
          exp_field[0][c].pool = PoolAdmin;
          exp_field[0][c].routed = 1'b0;
        end
      end

      // tag hand-out
      if (tag_valid && tag_ready) begin
        int unsigned t;
        t = int'(tag);
        if (t >= NumTags || live[t] || held[t]) fail($sformatf("tag %0d handed out twice", t));
        if (fresh_next < NumTags) begin
          if (t != fresh_next) fail($sformatf("fresh tag %0d, expected %0d", t, fresh_next));
          fresh_next++;
        end
        held[t] = 1;
        taken_tag = 1;
        taken_value = t;
        count_alloc++;
      end else begin
        taken_tag = 0;
      end

      // new contexts
      hs_ctx_new = ctx_new_valid && ctx_new_ready;
      if (hs_ctx_new) begin
        model_init(ctx_new);
        held[int'(ctx_new.tag)] = 0;
        live[int'(ctx_new.tag)] = 1;
        accepted++;
      end

      // events
      for (int s = 0; s < NumCtxSrc; s++) begin
        hs_ev[s] = ev_valid[s] && ev_ready[s];
        if (hs_ev[s]) begin
          if (last_ev_valid && last_ev_tag == int'(ev[s].tag)) count_same_tag++;
          model_event(s, ev[s]);
          accepted++;
        end
      end
      last_ev_valid = 0;
      for (int s = 0; s < NumCtxSrc; s++) begin
        if (hs_ev[s]) begin
          last_ev_valid = 1;
          last_ev_tag   = int'(ev[s].tag);
        end
      end
      if (accepted > 1) fail("more than one event accepted in a cycle");

      // event answers
      for (int s = 0; s < NumCtxSrc; s++) begin
        if (ev_rsp_valid[s]) begin
          if (exp_rsp[s].size() == 0) begin
            fail($sformatf("unexpected answer on source %0d", s));
          end else begin
            hnv_ctx_ev_rsp_t want;
            want = exp_rsp[s].pop_front();
            if (ev_rsp !== want) begin
              fail($sformatf(
                   "answer tag %0d ok %0d, expected tag %0d ok %0d",
                   ev_rsp.tag,
                   ev_rsp.ok,
                   want.tag,
                   want.ok
                   ));
            end
          end
        end
      end

      // completions
      if (cpl_valid && cpl_ready) begin
        if (exp_cpl.size() == 0) begin
          fail($sformatf("unexpected completion of tag %0d", cpl.tag));
        end else begin
          hnv_cpl_req_t want;
          want = exp_cpl.pop_front();
          if (cpl !== want) begin
            fail($sformatf(
                 "completion tag %0d status %h, expected tag %0d status %h",
                 cpl.tag,
                 cpl.status,
                 want.tag,
                 want.status
                 ));
          end
          if (cpl_seen[int'(cpl.tag)]) fail($sformatf("tag %0d completed twice", cpl.tag));
          cpl_seen[int'(cpl.tag)] = 1;
          done_queue.push_back('{tag: cpl.tag, sqid: cpl.sqid, pool: cpl.pool});
          done_delay.push_back(cycle + $urandom_range(30));
          count_cpl++;
        end
      end

      if (data_done_valid && data_done_ready) begin
        if (exp_done.size() == 0 || int'(data_done_tag) != exp_done[0]) begin
          fail($sformatf("unexpected data phase end of tag %0d", data_done_tag));
        end else begin
          void'(exp_done.pop_front());
          count_done++;
        end
      end

      if (hw_cmd_valid && hw_cmd_ready) begin
        if (exp_hw_cmd.size() == 0 || int'(hw_cmd_tag) != exp_hw_cmd[0]) begin
          fail($sformatf("unexpected hardware command tag %0d", hw_cmd_tag));
        end else begin
          void'(exp_hw_cmd.pop_front());
        end
      end

      // context release
      if (ctx_free_valid != exp_free_valid) begin
        fail("context release pulse");
      end else if (ctx_free_valid && ctx_free_pool != exp_free_pool) begin
        fail("context release pool");
      end
      exp_free_valid = cqe_done_valid;
      if (cqe_done_valid) begin
        exp_free_pool = cqe_done.pool;
        live[int'(cqe_done.tag)] = 0;
        sq_count[int'(cqe_done.sqid)]--;
      end

      // per-SQ counts
      if (sq_count_inc_valid) sq_count[int'(sq_count_inc.qid)] += int'(sq_count_inc.count);
      if (sq_count_dec_valid) sq_count[int'(sq_count_dec.qid)] -= int'(sq_count_dec.count);
      for (int q = 0; q < NumQueues; q++) begin
        if (sq_idle[q] != idle_history[IdleLag-1][q]) begin
          fail($sformatf("SQ %0d idle %0d, expected %0d", q, sq_idle[q], idle_history[IdleLag-1][q]
               ));
        end
      end
      for (int q = NumQueues; q < NumQueuesMax; q++) begin
        if (!sq_idle[q]) fail($sformatf("SQ %0d beyond the configuration is busy", q));
      end
      for (int k = IdleLag - 1; k > 0; k--) idle_history[k] = idle_history[k-1];
      for (int q = 0; q < NumQueues; q++) idle_history[0][q] = sq_count[q] == 0;
    end
  end

  // DRIVERS

  hnv_ctx_new_t pending_new;
  bit           pending_new_valid;

  always @(negedge clk) begin
    if (!rst_n || ctrl.reinit || quiet) begin
      tag_ready <= 0;
      ctx_new_valid <= 0;
      ev_valid <= '0;
      fld_req_valid <= '0;
      cqe_done_valid <= 0;
      sq_count_inc_valid <= 0;
      sq_count_dec_valid <= 0;
      cpl_ready <= 0;
      data_done_ready <= 0;
      hw_cmd_ready <= 0;
      if (!rst_n || ctrl.reinit) pending_new_valid = 0;
    end else begin
      int unsigned in_use;
      in_use = 0;
      for (int t = 0; t < NumTags; t++) if (live[t] || held[t]) in_use++;

      // parser, with the SQ count the fetcher would have raised
      if (directed) begin
        tag_ready <= seq_tag_ready;
        ctx_new_valid <= seq_new_valid;
        ctx_new <= seq_new;
        sq_count_inc_valid <= seq_inc_valid;
        sq_count_inc <= seq_inc;
      end else begin
        sq_count_inc_valid <= 0;
        if (taken_tag) begin
          pending_new = make_new(taken_value);
          pending_new_valid = 1;
          new_delay = $urandom_range(3);
          sq_count_inc_valid <= 1;
          sq_count_inc.qid   <= pending_new.fields.sqid;
          sq_count_inc.count <= 1;
        end
        tag_ready <= traffic && !pending_new_valid && in_use < live_max && $urandom_range(3) != 0;
        if (hs_ctx_new) begin
          pending_new_valid = 0;
          ctx_new_valid <= 0;
        end else if (pending_new_valid) begin
          if (new_delay > 0) begin
            new_delay--;
          end else begin
            ctx_new_valid <= 1;
            ctx_new <= pending_new;
          end
        end
      end

      // event sources
      for (int s = 0; s < NumCtxSrc; s++) begin
        if (directed) begin
          ev_valid[s] <= seq_ev_valid[s];
          ev[s] <= seq_ev[s];
        end else if (!ev_valid[s] || hs_ev[s]) begin
          int unsigned t;
          t = pick_live();
          if (traffic && t < NumTags && $urandom_range(9) < 8) begin
            ev_valid[s] <= 1;
            ev[s] <= make_event(s, t);
          end else begin
            ev_valid[s] <= 0;
          end
        end
      end

      // field clients
      for (int c = 0; c < NumFieldClients; c++) begin
        if (!fld_req_valid[c] || hs_fld[c]) begin
          int unsigned t;
          t = pick_live();
          fld_req_valid[c] <= t < NumTags && $urandom_range(3) == 0;
          fld_req_tag[c]   <= TagW'(t);
        end
      end

      // consumers
      cpl_ready <= $urandom_range(3) != 0;
      data_done_ready <= $urandom_range(3) != 0;
      hw_cmd_ready <= !hw_stall && (hw_always || $urandom_range(4) != 0);

      // CQE done, once no source still holds an event for the tag
      cqe_done_valid <= 0;
      if (done_queue.size() > 0 && done_delay[0] <= cycle) begin
        bit busy;
        busy = 0;
        for (int s = 0; s < NumCtxSrc; s++) begin
          if (ev_valid[s] && ev[s].tag == done_queue[0].tag) busy = 1;
        end
        for (int c = 0; c < NumFieldClients; c++) begin
          if (fld_req_valid[c] && fld_req_tag[c] == done_queue[0].tag) busy = 1;
        end
        if (!busy) begin
          cqe_done_valid <= 1;
          cqe_done <= done_queue.pop_front();
          void'(done_delay.pop_front());
        end
      end

      // SQ counts without contexts, as for dropped SQE reads
      sq_count_dec_valid <= 0;
      if (!directed && !taken_tag && $urandom_range(7) == 0) begin
        int unsigned q;
        int unsigned amount;
        q = $urandom_range(NumQueues - 1);
        amount = $urandom_range(1, 8);
        // every count stands for a reserved context
        if (sq_count[q] + amount + in_use <= NumTags) begin
          sq_extra[q] += amount;
          sq_count_inc_valid <= 1;
          sq_count_inc.qid   <= QidW'(q);
          sq_count_inc.count <= SqeBurstW'(amount);
        end
      end
      if ($urandom_range(5) == 0) begin
        int unsigned q;
        int unsigned amount;
        q = $urandom_range(NumQueues - 1);
        if (sq_extra[q] > 0) begin
          amount = $urandom_range(1, sq_extra[q] > 8 ? 8 : sq_extra[q]);
          sq_extra[q] -= amount;
          sq_count_dec_valid <= 1;
          sq_count_dec.qid   <= QidW'(q);
          sq_count_dec.count <= SqeBurstW'(amount);
        end
      end
    end
  end

  // SEQUENCE

  task automatic run_phase(input int unsigned cycles, input int unsigned limit);
    live_max = limit;
    traffic  = 1;
    repeat (cycles) @(posedge clk);
  endtask

  // Contexts left open by the random events stay open, only the queued outputs must drain.
  task automatic drain();
    traffic = 0;
    repeat (400) @(posedge clk);
  endtask

  task automatic random_run();
    // one tag at a time puts every event on the same context
    run_phase(4000, 1);
    run_phase(6000, 3);
    run_phase(6000, NumTags);

    // reinitialization with contexts in flight
    quiet = 1;
    @(posedge clk);
    @(negedge clk);
    ctrl.reinit = 1;
    @(negedge clk);
    ctrl.reinit = 0;
    model_clear();
    quiet = 0;
    if (cpl_valid || data_done_valid || hw_cmd_valid || !idle) fail("outputs after reinit");
    run_phase(6000, 4);

    // asynchronous reset in mid-traffic
    #2 rst_n = 0;
    model_clear();
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    run_phase(6000, NumTags);
  endtask

  // DIRECTED DRIVERS

  // The sequence sets its requests just after a rising edge, once the monitor
  // has recorded the handshakes, and the driver applies them at the falling edge.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic take_tag(output int unsigned t);
    seq_tag_ready = 1;
    do step(); while (!taken_tag);
    seq_tag_ready = 0;
    t = taken_value;
  endtask

  // Offer a new context for up to the given number of edges. One that is not
  // taken stays offered.
  task automatic offer_new(input int unsigned t, input hnv_route_e route, input int unsigned edges,
                           output bit taken);
    hnv_ctx_new_t req;
    req = make_new(t);
    req.route = route;
    req.fields.routed = route == RouteFw;
    seq_new = req;
    seq_new_valid = 1;
    seq_inc_valid = 1;
    seq_inc.qid = req.fields.sqid;
    seq_inc.count = 1;
    taken = 0;
    for (int k = 0; k < edges && !taken; k++) begin
      step();
      seq_inc_valid = 0;
      taken = hs_ctx_new;
    end
    if (taken) seq_new_valid = 0;
  endtask

  task automatic wait_new(input int unsigned edges, output bit taken);
    taken = 0;
    for (int k = 0; k < edges && !taken; k++) begin
      step();
      taken = hs_ctx_new;
    end
    if (taken) seq_new_valid = 0;
  endtask

  task automatic send_event(input int unsigned src, input hnv_ctx_ev_t e);
    seq_ev[src] = e;
    seq_ev_valid[src] = 1;
    do step(); while (!hs_ev[src]);
    seq_ev_valid[src] = 0;
  endtask

  // ROUTED COMMANDS PAST A STALLED PREFETCH

  // The prefetch FIFO has a place for every context. With the prefetch
  // stalled, every new context is taken on the edge it is offered, whatever
  // its route, and a firmware completion still finishes a routed command.
  task automatic routed_bypass_run();
    int unsigned tags[BurstLength];
    int unsigned t;
    int unsigned routed_tag;
    int unsigned cpl_before;
    bit taken;
    hnv_ctx_ev_t e;

    directed = 1;
    live_max = NumTags;
    step();

    // back-to-back hardware commands with the prefetch taking every cycle
    hw_always = 1;
    for (int i = 0; i < BurstLength; i++) take_tag(tags[i]);
    for (int i = 0; i < BurstLength; i++) begin
      offer_new(tags[i], RouteHw, 1, taken);
      if (!taken) fail($sformatf("hardware command %0d of a burst not taken at once", i));
    end
    repeat (4) step();
    if (exp_hw_cmd.size() != 0) fail("burst not passed to the prefetch");
    hw_always = 0;

    // descriptor errors end the burst and free its contexts
    for (int i = 0; i < BurstLength; i++) begin
      e = '0;
      e.tag = TagW'(tags[i]);
      e.op = CtxEvDescError;
      e.status = hnv_status(SctGeneric, ScDataTransferError);
      send_event(CtxSrcDesc, e);
    end
    repeat (2 * HoldCycles) step();
    for (int k = 0; k < NumTags; k++) begin
      if (live[k]) fail($sformatf("tag %0d of the burst still live", k));
    end

    // stall the prefetch and give every context but three a hardware command
    hw_stall = 1;
    repeat (2) step();
    for (int i = 0; i < NumTags - 3; i++) begin
      take_tag(t);
      offer_new(t, RouteHw, 1, taken);
      if (!taken) fail($sformatf("hardware command %0d held by a stalled prefetch", i));
    end
    if (exp_hw_cmd.size() != NumTags - 3) fail("hardware commands reached a stalled prefetch");

    // routed, error and hardware contexts are still taken at once
    cpl_before = count_cpl;
    take_tag(routed_tag);
    offer_new(routed_tag, RouteFw, 1, taken);
    if (!taken) fail("routed command held behind a stalled prefetch");
    take_tag(t);
    offer_new(t, RouteError, 1, taken);
    if (!taken) fail("error command held behind a stalled prefetch");
    take_tag(t);
    offer_new(t, RouteHw, 1, taken);
    if (!taken) fail("last hardware command held by a stalled prefetch");

    // firmware finishes the routed command while the prefetch is stalled
    e = '0;
    e.tag = TagW'(routed_tag);
    e.op = CtxEvFwCpl;
    e.dw0 = 32'h0000_5a5a;
    send_event(CtxSrcFirmware, e);
    repeat (HoldCycles) step();
    if (count_cpl != cpl_before + 2) begin
      fail($sformatf("%0d completions behind a stalled prefetch, expected 2", count_cpl - cpl_before
           ));
    end
    if (exp_hw_cmd.size() != NumTags - 2) fail("hardware commands reached a stalled prefetch");

    // the queued commands leave one per cycle once the prefetch takes again
    hw_stall  = 0;
    hw_always = 1;
    repeat (NumTags + 4) step();
    if (exp_hw_cmd.size() != 0) fail("hardware commands not passed to the prefetch");
    hw_always = 0;

    directed  = 0;
    run_phase(4000, NumTags);
  endtask

  // FETCH ANSWER AFTER A FIRMWARE COMPLETION
  // Firmware may write FwCplCtrl while the descriptor fetch it asked for is
  // still reading the host, so the fetch answer can reach a routed context
  // whose data phase has ended. The prefetch has filled pool chunks for the
  // tag by then, and they are freed only by a data phase end, so a fetch that
  // succeeds must raise it once whichever comes first. A command whose fetch
  // is answered before the completion is run first as the usual order.
  task automatic late_fetch_run();
    int unsigned first_tag;
    int unsigned late_tag;
    int unsigned done_before;
    bit taken;
    hnv_ctx_ev_t e;

    directed = 1;
    live_max = NumTags;
    step();

    take_tag(first_tag);
    offer_new(first_tag, RouteFw, 4, taken);
    if (!taken) fail("routed command not taken");
    done_before = count_done;
    e = '0;
    e.tag = TagW'(first_tag);
    e.op = CtxEvDescReady;
    send_event(CtxSrcDesc, e);
    e.op = CtxEvFwCpl;
    send_event(CtxSrcFirmware, e);
    repeat (HoldCycles) step();
    if (count_done != done_before + 1) fail("fetch answered first: no data phase end");

    take_tag(late_tag);
    offer_new(late_tag, RouteFw, 4, taken);
    if (!taken) fail("routed command not taken");
    done_before = count_done;
    e = '0;
    e.tag = TagW'(late_tag);
    e.op = CtxEvFwCpl;
    send_event(CtxSrcFirmware, e);
    e.op = CtxEvDescReady;
    send_event(CtxSrcDesc, e);
    repeat (HoldCycles) step();
    if (count_done != done_before + 1) fail("fetch answered after the completion: no data end");

    directed = 0;
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    directed = 0;
    hw_stall = 0;
    hw_always = 0;
    seq_tag_ready = 0;
    seq_new_valid = 0;
    seq_new = '0;
    seq_inc_valid = 0;
    seq_inc = '0;
    for (int s = 0; s < NumCtxSrc; s++) begin
      seq_ev_valid[s] = 0;
      seq_ev[s] = '0;
    end
    ctrl = '0;
    rst_n = 0;
    traffic = 0;
    quiet = 0;
    cycle = 0;
    errors = 0;
    tag_ready = 0;
    ctx_new_valid = 0;
    ctx_new = '0;
    ev_valid = '0;
    ev = '0;
    fld_req_valid = '0;
    fld_req_tag = '0;
    cqe_done_valid = 0;
    cqe_done = '0;
    sq_count_inc_valid = 0;
    sq_count_inc = '0;
    sq_count_dec_valid = 0;
    sq_count_dec = '0;
    cpl_ready = 0;
    data_done_ready = 0;
    hw_cmd_ready = 0;
    pending_new_valid = 0;
    model_clear();
    repeat (3) @(posedge clk);
    #1 rst_n = 1;

    case (test_name)
      "random": random_run();
      "routed_bypass": routed_bypass_run();
      "late_fetch": late_fetch_run();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain();
    for (int s = 0; s < NumCtxSrc; s++) begin
      if (exp_rsp[s].size() != 0)
        fail($sformatf("%0d answers missing on source %0d", exp_rsp[s].size(), s));
    end
    if (exp_cpl.size() != 0) fail($sformatf("%0d completions missing", exp_cpl.size()));
    if (exp_done.size() != 0) fail($sformatf("%0d data phase ends missing", exp_done.size()));
    if (test_name == "random") begin
      if (count_alloc <= 2 * NumTags) fail("free tags were not reused");
      if (count_same_tag < 1000)
        fail($sformatf("only %0d back-to-back same-tag events", count_same_tag));
      if (count_routed_refused < 10)
        fail($sformatf("only %0d back-end starts on ready routed tags", count_routed_refused));
    end
    $display("completions %0d, data phase ends %0d, transfers accepted %0d refused %0d", count_cpl,
             count_done, count_ok, count_refused);
    $display("back-to-back same-tag events %0d, tags handed out %0d", count_same_tag, count_alloc);
    $display("back-end starts refused on routed tags %0d", count_routed_refused);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
