  // REGISTER TARGET, DRAIN AND ROUTED FIFO TESTS

  localparam int unsigned ChanWritesMax = 7;          // writes posted and not answered
  localparam int unsigned TargetOpenMax = 2;          // one access in service and one held
  localparam int unsigned HandoffReadAfter = 2000;    // handoff wait before the CSTS read
  localparam int unsigned HandoffEventsAfter = 5000;  // handoff wait before events are taken
  localparam int unsigned ReadAnswerLimit = 1000;
  localparam int unsigned HandoffPhaseLimit = 400000;

  typedef enum int unsigned {
    ChanAccepted,
    ChanTaken,
    ChanAnswered
  } chan_stage_e;

  // CHANNEL-LEVEL REGISTER MASTER
  // Keeps several accesses open on the register port, so that reads go on
  // and the next write is offered while a handoff write waits for its B.
  // The caller holds lite_lock, which keeps the host driver and the
  // firmware model off the port.

  tb_lite_op chan_write_todo[$];
  tb_lite_op chan_read_todo[$];
  tb_lite_op chan_write_open[$];
  tb_lite_op chan_read_open[$];
  tb_lite_op chan_write_now;  // AW and W offered
  tb_lite_op chan_read_now;   // AR offered
  bit        chan_aw_done;
  bit        chan_w_done;
  bit        chan_on;

  function automatic bit chan_is_handoff(bit [31:0] addr);
    return addr == fw_addr(FwQueueCmd) || addr == fw_addr(FwCplCtrl) ||
           addr == fw_addr(FwXferCtrl) || addr == fw_addr(FwFetchCtrl);
  endfunction

  // The oldest open access owns a BVALID or RVALID that rises, and was
  // taken in the cycle before
  function automatic void chan_note_valid(tb_lite_op open[$]);
    if (open.size() == 0 || open[0].taken) return;
    if (open[0].is_write && chan_is_handoff(open[0].addr)) return;
    open[0].taken = 1;
    open[0].taken_cycle = cycle - 1;
  endfunction

  task automatic chan_port();
    tb_lite_op op;
    chan_write_todo.delete();
    chan_read_todo.delete();
    chan_write_open.delete();
    chan_read_open.delete();
    chan_write_now = null;
    chan_read_now = null;
    vif.reg_req <= '0;
    while (chan_on) begin
      @(posedge vif.clk);

      // handshakes of the cycle that ended
      if (chan_write_now != null) begin
        if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) chan_aw_done = 1;
        if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) chan_w_done = 1;
        if (chan_aw_done && chan_w_done) begin
          chan_write_now.accepted = 1;
          chan_write_now.accept_cycle = cycle;
          chan_write_open.push_back(chan_write_now);
          chan_write_now = null;
        end
      end
      if (chan_read_now != null && vif.reg_req.ar_valid && vif.reg_rsp.ar_ready) begin
        chan_read_now.accepted = 1;
        chan_read_now.accept_cycle = cycle;
        chan_read_open.push_back(chan_read_now);
        chan_read_now = null;
      end
      if (vif.reg_rsp.b_valid) chan_note_valid(chan_write_open);
      if (vif.reg_rsp.r_valid) chan_note_valid(chan_read_open);
      if (vif.reg_rsp.b_valid && vif.reg_req.b_ready) begin
        if (chan_write_open.size() == 0) tb_error("register B with no write open");
        else begin
          op = chan_write_open.pop_front();
          op.resp = vif.reg_rsp.b_resp;
          op.answered = 1;
          op.answer_cycle = cycle;
        end
      end
      if (vif.reg_rsp.r_valid && vif.reg_req.r_ready) begin
        if (chan_read_open.size() == 0) tb_error("register R with no read open");
        else begin
          op = chan_read_open.pop_front();
          op.resp = vif.reg_rsp.r_resp;
          op.data = vif.reg_rsp.r_data;
          op.answered = 1;
          op.answer_cycle = cycle;
        end
      end
      if (chan_write_open.size() > TargetOpenMax)
        tb_error($sformatf("%0d register writes accepted without B, the target holds at most %0d",
                           chan_write_open.size(), TargetOpenMax));
      if (chan_read_open.size() > TargetOpenMax)
        tb_error($sformatf("%0d register reads accepted without R, the target holds at most %0d",
                           chan_read_open.size(), TargetOpenMax));

      // next offers
      if (chan_write_now == null && chan_write_todo.size() > 0) begin
        chan_write_now = chan_write_todo.pop_front();
        chan_aw_done = 0;
        chan_w_done = 0;
        vif.reg_req.aw_addr <= chan_write_now.addr;
        vif.reg_req.w_data <= chan_write_now.data;
        vif.reg_req.w_strb <= 4'hf;
      end
      vif.reg_req.aw_valid <= chan_write_now != null && !chan_aw_done;
      vif.reg_req.w_valid <= chan_write_now != null && !chan_w_done;
      if (chan_read_now == null && chan_read_todo.size() > 0) begin
        chan_read_now = chan_read_todo.pop_front();
        vif.reg_req.ar_addr <= chan_read_now.addr;
      end
      vif.reg_req.ar_valid <= chan_read_now != null;
      vif.reg_req.b_ready <= chance(lite_ready_pct);
      vif.reg_req.r_ready <= chance(lite_ready_pct);
    end
    vif.reg_req <= '0;
  endtask

  function automatic tb_lite_op chan_post(bit is_write, bit [31:0] addr, bit [31:0] data);
    tb_lite_op op;
    op = new();
    op.is_write = is_write;
    op.addr = addr;
    op.data = data;
    op.post_cycle = cycle;
    if (is_write) chan_write_todo.push_back(op);
    else chan_read_todo.push_back(op);
    return op;
  endfunction

  function automatic int unsigned chan_writes_owed();
    return chan_write_todo.size() + chan_write_open.size() + (chan_write_now != null ? 1 : 0);
  endfunction

  // Nothing on the port can make progress any more, so the test ends here
  task automatic chan_abort(input string reason);
    $display("  register port: %0d writes and %0d reads open, %0d and %0d not accepted",
             chan_write_open.size(), chan_read_open.size(),
             chan_write_todo.size() + (chan_write_now != null ? 1 : 0),
             chan_read_todo.size() + (chan_read_now != null ? 1 : 0));
    abort_with_state(reason);
  endtask

  function automatic bit chan_reached(tb_lite_op op, chan_stage_e stage);
    case (stage)
      ChanAccepted: return op.accepted;
      ChanTaken: return op.taken;
      default: return op.answered;
    endcase
  endfunction

  task automatic chan_await(input tb_lite_op op, input chan_stage_e stage,
                            input longint unsigned limit, input string what);
    longint unsigned start;
    string missing, state;
    start = cycle;
    while (!chan_reached(op, stage)) begin
      if (cycle - start >= limit) begin
        missing = stage == ChanAccepted ? "not accepted" : stage == ChanTaken ? "not taken" :
            op.is_write ? "no B" : "no R";
        state = op.accepted ? $sformatf("accepted at %0d", op.accept_cycle) : "not accepted";
        tb_error($sformatf("%s: %s within %0d cycles (posted at %0d, %s)", what, missing, limit,
                           op.post_cycle, state));
        chan_abort("register port hang");
      end
      @(posedge vif.clk);
    end
  endtask

  task automatic chan_write_room();
    longint unsigned start;
    start = cycle;
    while (chan_writes_owed() >= ChanWritesMax) begin
      if (cycle - start >= HandoffPhaseLimit) begin
        tb_error($sformatf("%0d register writes without B for %0d cycles", chan_writes_owed(),
                           HandoffPhaseLimit));
        chan_abort("register port hang");
      end
      @(posedge vif.clk);
    end
  endtask

  // A write that may be held at the port, whose B is not waited for
  task automatic chan_write_posted(input bit [31:0] addr, input bit [31:0] data, input string what,
                                   output tb_lite_op op);
    chan_write_room();
    op = chan_post(1, addr, data);
    chan_await(op, ChanAccepted, HandoffPhaseLimit, what);
  endtask

  task automatic chan_read(input bit [31:0] addr, input string what, output bit [31:0] data);
    tb_lite_op op;
    op = chan_post(0, addr, 0);
    chan_await(op, ChanAnswered, ReadAnswerLimit, what);
    if (op.resp != AxiRespOkay) tb_error($sformatf("%s: response %0d", what, op.resp));
    data = op.data;
  endtask

  // HANDOFF WITH THE EVENT QUEUE FULL
  // A firmware main thread sends handoffs and takes no event. Once a handoff
  // has waited some thousands of cycles, the host reads CSTS, firmware reads
  // back the registers the handoff was sent with and, in the queue test, the
  // host rings a doorbell and writes a reserved offset. A separate event
  // context starts later and takes events with FwEvtTake reads, which the
  // target answers while the handoff waits. Each write behind a handoff is
  // held at the port until the handoff's B.

  tb_lite_op       handoff_now;                 // the main thread's handoff, until its B
  string           handoff_what;
  bit [31:0]       handoff_regs[bit [31:0]];    // registers of handoff_now, by address
  bit              handoff_main_done;
  longint unsigned handoff_main_end;
  longint unsigned handoff_longest;
  hnv_event_t      handoff_events[$];           // returned by FwEvtTake, in order
  int unsigned     handoff_expected;            // events the phase raises
  int unsigned     handoff_count_start;         // FwEvtCount before the first take
  bit              handoff_count_waiting;       // that read was answered before the B
  tb_lite_op       handoff_writes[$];           // every write of the phase, in order
  int unsigned     handoff_ready_pct;

  task automatic handoff_begin(input int unsigned expected);
    window_lock();
    fw_event_hold = 1;
    handoff_ready_pct = lite_ready_pct;
    lite_ready_pct = 70;
    handoff_now = null;
    handoff_regs.delete();
    handoff_main_done = 0;
    handoff_longest = 0;
    handoff_events.delete();
    handoff_expected = expected;
    handoff_count_start = 0;
    handoff_count_waiting = 0;
    handoff_writes.delete();
    chan_on = 1;
    fork
      chan_port();
    join_none
    @(posedge vif.clk);
  endtask

  // Every write of the phase gets an OKAY B, and one that follows a handoff
  // is taken only after that handoff's B. At least one write must have been
  // offered while the handoff before it waited.
  task automatic handoff_check_writes();
    tb_lite_op prior, op;
    int unsigned held;
    foreach (handoff_writes[i])
      chan_await(handoff_writes[i], ChanAnswered, HandoffPhaseLimit,
                 $sformatf("write %0d of the phase to %h", i, handoff_writes[i].addr));
    held = 0;
    foreach (handoff_writes[i]) begin
      op = handoff_writes[i];
      if (op.resp != AxiRespOkay)
        tb_error($sformatf("write %0d of the phase to %h answered %0d", i, op.addr, op.resp));
      if (i == 0) continue;
      prior = handoff_writes[i-1];
      if (op.answer_cycle <= prior.answer_cycle)
        tb_error($sformatf("B of write %0d to %h at %0d, not after the B of write %0d to %h at %0d",
                           i, op.addr, op.answer_cycle, i - 1, prior.addr,
                           prior.answer_cycle));
      if (!chan_is_handoff(prior.addr)) continue;
      if (op.taken && op.taken_cycle <= prior.answer_cycle)
        tb_error($sformatf({"write %0d to %h (accepted at %0d) taken at %0d, not after the B",
                            " of the handoff write to %h at %0d"}, i, op.addr,
                           op.accept_cycle, op.taken_cycle, prior.addr, prior.answer_cycle));
      if (op.post_cycle >= prior.accept_cycle && op.post_cycle < prior.answer_cycle) held++;
    end
    if (held == 0) tb_error("no write was offered while a handoff waited for its B");
    $display("  %0d writes offered while a handoff waited for its B", held);
  endtask

  // The events taken and those still queued add up to the events raised
  task automatic handoff_end();
    bit [31:0] count, data;
    handoff_check_writes();
    chan_read(fw_addr(FwEvtCount), "FwEvtCount read after the event context", count);
    if (handoff_events.size() + count != handoff_expected)
      tb_error($sformatf("%0d events taken and FwEvtCount %0d at the end, %0d events raised",
                         handoff_events.size(), count, handoff_expected));
    if (count == 0) begin
      chan_read(fw_addr(FwEvtTake), "FwEvtTake read of the empty queue", data);
      if (data != 0)
        tb_error($sformatf("FwEvtTake reads %h with the queue empty, expected 0", data));
    end
    chan_on = 0;
    repeat (2) @(posedge vif.clk);
    fw_event_hold = 0;
    lite_ready_pct = handoff_ready_pct;
    lite_lock.put();
    $display("  longest handoff wait %0d cycles, %0d events taken, FwEvtCount %0d then %0d",
             handoff_longest, handoff_events.size(), handoff_count_start, count);
  endtask

  task automatic handoff_send(input bit [31:0] addr, input bit [31:0] data, input string what);
    chan_write_room();
    handoff_now = chan_post(1, addr, data);
    handoff_what = what;
    handoff_writes.push_back(handoff_now);
    chan_await(handoff_now, ChanAccepted, HandoffPhaseLimit, what);
  endtask

  task automatic handoff_finish(input tb_lite_op op);
    chan_await(op, ChanAnswered, HandoffPhaseLimit, handoff_what);
    if (op.answer_cycle - op.post_cycle > handoff_longest)
      handoff_longest = op.answer_cycle - op.post_cycle;
  endtask

  function automatic bit handoff_waited(int unsigned cycles);
    return handoff_now != null && !handoff_now.answered && cycle - handoff_now.post_cycle >= cycles;
  endfunction

  function automatic void handoff_read_first(input tb_lite_op read, input tb_lite_op waiting,
                                             input string what, input string handoff);
    if (waiting.answered && waiting.answer_cycle < read.answer_cycle)
      tb_error($sformatf("the %s got its B at %0d, before the %s was answered at %0d", handoff,
                         waiting.answer_cycle, what, read.answer_cycle));
  endfunction

  // Reads and writes while the main thread's handoff waits for its B. With
  // sq set, the host rings that SQ's doorbell with the tail placed before
  // the phase and writes all ones to the reserved INTMS.
  task automatic handoff_reads(input int unsigned sq);
    tb_lite_op waiting, csts, doorbell;
    tb_lite_op reads[bit [31:0]];
    bit [31:0] expected[bit [31:0]];
    int unsigned tail;
    string what;
    while (!handoff_waited(HandoffReadAfter)) begin
      if (handoff_main_done) begin
        tb_error($sformatf("no handoff waited %0d cycles for its B, so no access met one",
                           HandoffReadAfter));
        return;
      end
      @(posedge vif.clk);
    end
    waiting = handoff_now;
    what = handoff_what;
    expected = handoff_regs;
    csts = chan_post(0, 32'(RegCsts), 0);
    foreach (expected[addr]) reads[addr] = chan_post(0, addr, 0);
    if (sq != 0) begin
      tail = sqs[sq].tail;
      doorbell = chan_post(1, 32'(RegDoorbellBase) + 8 * sq, 32'(tail));
      handoff_writes.push_back(doorbell);
      handoff_writes.push_back(chan_post(1, 32'(RegIntms), '1));
    end

    // reads answered ahead of the B
    chan_await(csts, ChanAnswered, ReadAnswerLimit,
               $sformatf("CSTS read while the %s waits for its B", what));
    $display("  CSTS read answered %0d cycles after its post, the %s waited %0d cycles by then",
             csts.answer_cycle - csts.post_cycle, what, csts.answer_cycle - waiting.post_cycle);
    handoff_read_first(csts, waiting, "CSTS read", what);
    if (csts.resp != AxiRespOkay || csts.data[3:0] != 4'b0001)
      tb_error($sformatf("CSTS reads %h, response %0d, while a handoff waits, expected RDY 1 only",
                         csts.data, csts.resp));
    foreach (reads[addr]) begin
      chan_await(reads[addr], ChanAnswered, ReadAnswerLimit,
                 $sformatf("read of %h while the %s waits for its B", addr, what));
      handoff_read_first(reads[addr], waiting, $sformatf("read of %h", addr), what);
      if (reads[addr].resp != AxiRespOkay || reads[addr].data != expected[addr])
        tb_error($sformatf("%h reads %h, response %0d, while the %s waits, expected %h as written",
                           addr, reads[addr].data, reads[addr].resp, what, expected[addr]));
    end

    // doorbell held until the B, then applied
    if (sq != 0) begin
      chan_await(doorbell, ChanTaken, HandoffPhaseLimit, $sformatf("SQ %0d doorbell", sq));
      note_sq_doorbell(sq, tail, doorbell.taken_cycle);
      if (!waiting.answered || doorbell.taken_cycle <= waiting.answer_cycle)
        tb_error($sformatf("SQ %0d doorbell taken at %0d, before the B of the %s", sq,
                           doorbell.taken_cycle, what));
      $display("  SQ %0d doorbell posted at %0d, accepted at %0d, taken at %0d, %s B at %0d", sq,
               doorbell.post_cycle, doorbell.accept_cycle, doorbell.taken_cycle, what,
               waiting.answer_cycle);
    end
  endtask

  // Takes events until the phase's events are in. It reads FwEvtCount
  // first, and the takes that follow must find at least that many events.
  task automatic handoff_event_context();
    tb_lite_op waiting, count, take;
    longint unsigned start;
    string what;
    bit empty_reported;
    while (!handoff_waited(HandoffEventsAfter) &&
           !(handoff_main_done && cycle - handoff_main_end >= HandoffEventsAfter))
      @(posedge vif.clk);
    waiting = handoff_now;
    what = handoff_what;
    $display("  event context starts at %0d%s", cycle,
             waiting != null ? $sformatf(", the %s has waited %0d cycles", what,
                                         cycle - waiting.post_cycle) : "");

    count = chan_post(0, fw_addr(FwEvtCount), 0);
    chan_await(count, ChanAnswered, ReadAnswerLimit, "FwEvtCount read of the event context");
    if (count.resp != AxiRespOkay) tb_error($sformatf("FwEvtCount read answered %0d", count.resp));
    if (count.data > HnvDefaultCfg.event_fifo_entries)
      tb_error($sformatf("FwEvtCount reads %0d, the queue holds %0d", count.data,
                         HnvDefaultCfg.event_fifo_entries));
    handoff_count_start = count.data;
    if (waiting != null) begin
      handoff_read_first(count, waiting, "FwEvtCount read", what);
      handoff_count_waiting = !waiting.answered || waiting.answer_cycle > count.answer_cycle;
    end

    start = cycle;
    empty_reported = 0;
    while (handoff_events.size() < handoff_expected) begin
      if (cycle - start >= HandoffPhaseLimit) begin
        tb_error($sformatf("%0d of %0d events taken within %0d cycles", handoff_events.size(),
                           handoff_expected, HandoffPhaseLimit));
        chan_abort("events missing");
      end
      take = chan_post(0, fw_addr(FwEvtTake), 0);
      chan_await(take, ChanAnswered, ReadAnswerLimit, "FwEvtTake read of the event context");
      if (take.resp != AxiRespOkay) tb_error($sformatf("FwEvtTake read answered %0d", take.resp));
      if (take.data[31:24] == 0) begin
        if (take.data != 0)
          tb_error($sformatf("FwEvtTake reads %h, an event of code 0", take.data));
        if (handoff_events.size() < handoff_count_start && !empty_reported)
          tb_error($sformatf("FwEvtTake reads empty at %0d after %0d events, FwEvtCount read %0d",
                             take.answer_cycle, handoff_events.size(), handoff_count_start));
        empty_reported = 1;
        repeat (8) @(posedge vif.clk);
        continue;
      end
      handoff_events.push_back(hnv_event_t'(take.data));
      fw_events.push_back('{event_word: hnv_event_t'(take.data), stamp: cycle});
    end
  endtask

  // Every event is of the expected code, and each argument comes the
  // expected number of times. Only the argument bits under the mask are
  // specified for the code.
  task automatic handoff_check_events(input hnv_evt_code_e code, input int unsigned args[$],
                                      input bit [23:0] mask, input int unsigned times);
    int unsigned seen[int unsigned];
    bit [23:0] arg;
    foreach (args[i]) seen[args[i]] = 0;
    foreach (handoff_events[i]) begin
      arg = handoff_events[i].arg & mask;
      if (handoff_events[i].code != code) begin
        tb_error($sformatf("event %s arg %h, only %s expected", handoff_events[i].code.name(),
                           handoff_events[i].arg, code.name()));
        continue;
      end
      if (!seen.exists(arg)) begin
        tb_error($sformatf("%s with arg %h", code.name(), handoff_events[i].arg));
        continue;
      end
      seen[arg]++;
    end
    foreach (seen[arg])
      if (seen[arg] != times)
        tb_error($sformatf("%s with arg %h came %0d times, expected %0d", code.name(), arg,
                           seen[arg], times));
  endtask

  // CQ DELETIONS

  task automatic handoff_delete_cqs(input int unsigned first, input int unsigned count);
    hnv_fw_queue_cmd_reg_t qcmd;
    tb_lite_op op;
    for (int unsigned q = first; q < first + count; q++) begin
      qcmd = '0;
      qcmd.op = QopDeleteCq;
      qcmd.qid = q[7:0];
      handoff_regs.delete();
      handoff_regs[fw_addr(FwQueueCmd)] = qcmd;
      handoff_send(fw_addr(FwQueueCmd), qcmd, $sformatf("FwQueueCmd write of Delete CQ %0d", q));
      op = handoff_now;
      handoff_finish(op);
    end
    handoff_now = null;
    handoff_main_done = 1;
    handoff_main_end = cycle;
  endtask

  task automatic test_handoff_evt_full_queue();
    hnv_fw_queue_cfg_reg_t cfg;
    longint unsigned base;
    bit [31:0] count;
    tb_cmd cmd;
    int unsigned qids[$], queues, sq;
    if (!$value$plusargs("COUNT=%d", queues)) queues = 40;
    sq = queues + 1;
    knobs_fast();
    bring_up();

    // CQs created through the window raise no event
    for (int unsigned q = 1; q <= queues; q++) begin
      base = queue_alloc(16 * CqeBytes);
      model_add_cq(q, base, 16, 1, 1);
      cfg = '0;
      cfg.size = 12'd15;
      cfg.ien = 1'b1;
      cfg.id = 8'd1;
      fw_queue_cmd(QopCreateCq, q, base, cfg);
      qids.push_back(q);
    end
    fw_read(FwEvtCount, count);
    if (count != 0) tb_error($sformatf("%0d events after the CQ creates", count));

    // a Read placed on a pair of its own, rung while a handoff waits
    host_create_pair(sq, 64, 1);
    cmd = build_rw(sq, OpcRead, Ns4k, 100, 0, layout_default());
    host_place(cmd);

    handoff_begin(queues);
    fork
      handoff_delete_cqs(1, queues);
      handoff_reads(sq);
      handoff_event_context();
    join
    handoff_end();
    handoff_check_events(EvtCqDeleted, qids, 24'h00_00ff, 1);
    if (handoff_count_waiting && handoff_count_start != HnvDefaultCfg.event_fifo_entries)
      tb_error($sformatf("FwEvtCount reads %0d while a Delete CQ waits, expected %0d",
                         handoff_count_start, HnvDefaultCfg.event_fifo_entries));
    foreach (qids[i]) model_drop_cq(qids[i]);

    // the held doorbell was applied and the reserved write ignored
    host_wait(cmd);
    reg_read(32'(RegIntms), count);
    if (count != 0)
      tb_error($sformatf("INTMS reads %h after a write of all ones, expected 0", count));

    host_create_pair(1, 64, 1);
    rw_one(1, OpcRead, Ns4k, 100, 0, layout_default());
  endtask

  // 128 firmware transfers of one routed Read. The three parameter writes of
  // a transfer are offered while the previous FwXferCtrl still waits for its
  // B, so they are held until that B, and the transfer must use them.

  task automatic handoff_send_xfers(input int unsigned tag, input tb_fw_xfer xfers[$]);
    hnv_fw_tag_dir_reg_t ctrl;
    tb_lite_op op, last;
    last = null;
    foreach (xfers[n]) begin
      chan_write_posted(fw_addr(FwXferOffset), 32'(xfers[n].offset),
                        $sformatf("FwXferOffset write of transfer %0d", n), op);
      handoff_writes.push_back(op);
      chan_write_posted(fw_addr(FwXferLength), 32'(xfers[n].length),
                        $sformatf("FwXferLength write of transfer %0d", n), op);
      handoff_writes.push_back(op);
      chan_write_posted(fw_addr(FwXferBuffer), 32'(xfers[n].buf_addr),
                        $sformatf("FwXferBuffer write of transfer %0d", n), op);
      handoff_writes.push_back(op);
      if (last != null) handoff_finish(last);
      ctrl = '0;
      ctrl.tag = tag[9:0];
      ctrl.to_device = 1'b0;
      handoff_regs.delete();
      handoff_regs[fw_addr(FwXferOffset)] = 32'(xfers[n].offset);
      handoff_regs[fw_addr(FwXferLength)] = 32'(xfers[n].length);
      handoff_regs[fw_addr(FwXferBuffer)] = 32'(xfers[n].buf_addr);
      handoff_regs[fw_addr(FwXferCtrl)] = ctrl;
      handoff_send(fw_addr(FwXferCtrl), ctrl, $sformatf("FwXferCtrl write of transfer %0d", n));
      last = handoff_now;
    end
    handoff_finish(last);
    handoff_now = null;
    handoff_main_done = 1;
    handoff_main_end = cycle;
  endtask

  task automatic test_handoff_evt_full_xfer();
    localparam int unsigned Chunk = 4096;
    tb_cmd cmd;
    tb_fw_xfer xfers[$];
    hnv_sqe_t sqe;
    bit [31:0] data, dw0;
    bit found;
    int unsigned tag, sqid, from, regions[$], args[$], transfers;
    int index;
    if (!$value$plusargs("COUNT=%d", transfers)) transfers = 128;
    knobs_fast();
    bring_up();
    host_create_pair(1, 64, 1);
    fw_route_namespace(Ns512, 1);

    // the routed Read of 512 KiB, popped here rather than by the firmware model
    fw_rcmd_hold = 1;
    cmd = route_rw(1, OpcRead, Ns512, 64'h4_0000, transfers * Chunk / 512 - 1, layout_default());
    host_place(cmd);
    dw0 = 32'h0512_f00d;
    cmd.exp_dw0 = dw0;
    cmd.exp_status = status_of(SctGeneric, ScSuccess);
    host_ring(1);
    data = 0;
    for (int i = 0; i < 2000 && data == 0; i++) begin
      repeat (10) @(posedge vif.clk);
      fw_read(FwRcmdCount, data);
    end
    fw_pop_rcmd(found, tag, sqid, sqe);
    if (!found) begin
      tb_error("the routed Read never reached the routed-command FIFO");
      return;
    end
    cmd.fw_pop_cycle = cycle;
    if (sqid != 1 || sqe != cmd.sqe) tb_error($sformatf("routed SQE of SQ %0d differs", sqid));

    from = fw_events.size();
    fw_fetch(tag, cmd.data_len, 0);
    fw_wait_event(EvtFetchDone, EvtFetchError, tag, from, index);
    if (index < 0 || fw_events[index].event_word.code != EvtFetchDone) begin
      tb_error("descriptor fetch of the routed Read did not answer EvtFetchDone");
      return;
    end
    cmd.fw_moves_data = 1;

    // buffer data from the media, one region per transfer
    for (int unsigned n = 0; n < transfers; n++) begin
      xfers.push_back(fw_xfer_make(n * Chunk, Chunk, XferOk));
      mem_copy(SpBuffer, xfers[n].buf_addr, SpMedia,
               media_addr(cmd.nsid, cmd.slba * lba_bytes(cmd.nsid) + xfers[n].offset), Chunk);
      regions.push_back(fw_region_next);
      buf_regions[fw_region_next++] = '{lo: xfers[n].buf_addr, hi: xfers[n].buf_addr + Chunk,
                                        to_device: 0, tag: tag};
    end

    handoff_begin(transfers);
    fork
      handoff_send_xfers(tag, xfers);
      handoff_reads(0);
      handoff_event_context();
    join
    handoff_end();
    args.push_back({6'b0, 2'(XferOk), 6'b0, 10'(tag)});
    handoff_check_events(EvtXferDone, args, 24'h03_03ff, transfers);

    fw_rcmd_hold = 0;
    fw_complete(tag, status_of(SctGeneric, ScSuccess), dw0);
    host_wait(cmd);
    foreach (regions[i]) buf_regions.delete(regions[i]);
    foreach (xfers[n]) mem_free(SpBuffer, xfers[n].buf_addr, Chunk);
    rw_one(1, OpcRead, Ns4k, 100, 0, layout_default());
  endtask

  // DISABLE WITH A FULL ROUTED-COMMAND FIFO
  // 32 routed commands fill the FIFO and the 33rd waits in the parser.
  // Firmware never pops, acknowledges the drain with tags clear set, and the
  // drain must still finish within T_drain of the last response owed.

  task automatic test_disable_full_rcmd();
    localparam int unsigned Commands = 33;
    tb_cmd cmds[$];
    hnv_sqe_t sqe;
    bit [31:0] data;
    int unsigned fetched;
    knobs_fast();
    bring_up();
    fw_sq_burst = 3;
    host_create_pair(1, 64, 1);

    fw_rcmd_hold = 1;
    for (int unsigned i = 0; i < Commands; i++) begin
      sqe = '0;
      sqe.cdw0.opcode = 8'h08;  // Write Zeroes
      sqe.nsid = Ns4k;
      sqe.cdw10 = 32'(64 * i);
      cmds.push_back(build_raw(1, sqe));
      host_place(cmds[i]);
    end
    host_ring(1);
    repeat (3000) @(posedge vif.clk);
    fetched = 0;
    foreach (cmds[i]) if (cmds[i].state != CmdSubmitted) fetched++;
    fw_read(FwRcmdCount, data);
    $display("  %0d of %0d routed commands fetched, %0d queued for firmware", fetched, Commands,
             data);
    if (fetched != Commands) tb_error($sformatf("%0d of %0d routed SQEs fetched", fetched, Commands));
    if (data != HnvDefaultCfg.routed_fifo_entries)
      tb_error($sformatf("%0d routed commands queued, expected a full FIFO of %0d", data,
                         HnvDefaultCfg.routed_fifo_entries));

    fw_ack_tags_clear = 1;
    disable_and_measure();
    fw_ack_tags_clear = 0;
    foreach (cmds[i])
      if (cmds[i].state == CmdCqeWritten || cmds[i].state == CmdDone)
        tb_error($sformatf("%s: CQE for a routed command that the disable dropped",
                           cmds[i].describe()));
    forget_all();
    disable_pending = 0;
    fw_rcmd_hold = 0;

    host_enable();
    host_create_pair(1, 64, 1);
    rw_one(1, OpcRead, Ns4k, 200, 0, layout_default());
  endtask

  // ROUTED COMMAND WINDOW WHILE THE FIFO IS EMPTY
  // FwRcmdHeader and every FwRcmdSqe dword read 0 after reset, after the
  // only routed command was popped, after a drain dropped routed commands,
  // and after a reset that follows routed commands

  task automatic rcmd_window_empty(input string when);
    bit [31:0] data;
    bit [15:0] wrong;
    fw_read(FwRcmdCount, data);
    if (data != 0) tb_error($sformatf("%s: FwRcmdCount reads %0d, expected 0", when, data));
    fw_read(FwRcmdHeader, data);
    if (data != 0)
      tb_error($sformatf("%s: FwRcmdHeader reads %h with the routed-command FIFO empty, expected 0",
                         when, data));
    wrong = '0;
    for (int i = 0; i < 16; i++) begin
      fw_read(FwRcmdSqe + 12'(4 * i), data);
      wrong[i] = data != 0;
    end
    if (wrong != 0)
      tb_error($sformatf("%s: FwRcmdSqe dwords %b (bit n for dword n) read other than 0", when,
                         wrong));
  endtask

  function automatic tb_cmd rcmd_vendor(int unsigned index);
    hnv_sqe_t sqe;
    sqe = '0;
    sqe.cdw0.opcode = 8'h80;
    sqe.nsid = Ns4k;
    sqe.dptr.prp1 = {32'h0, mix32(index)} & ~64'hfff;
    sqe.cdw10 = mix32(index + 10);
    sqe.cdw11 = mix32(index + 11);
    sqe.cdw12 = mix32(index + 12);
    sqe.cdw13 = mix32(index + 13);
    sqe.cdw14 = mix32(index + 14);
    sqe.cdw15 = mix32(index + 15);
    return build_raw(1, sqe);
  endfunction

  task automatic rcmd_wait_count(input int unsigned expected);
    bit [31:0] data;
    data = 0;
    for (int i = 0; i < 2000 && data != expected; i++) begin
      repeat (10) @(posedge vif.clk);
      fw_read(FwRcmdCount, data);
    end
    if (data != expected)
      tb_error($sformatf("%0d routed commands queued, expected %0d", data, expected));
  endtask

  task automatic test_rcmd_header_reset();
    tb_cmd cmd;
    hnv_sqe_t sqe;
    bit found;
    int unsigned tag, sqid;

    // rst_ni low for six cycles, tags clear not yet set
    apply_reset(6);
    rcmd_window_empty("after reset");

    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    host_enable();
    host_create_pair(1, 64, 1);

    // one routed command, popped here
    fw_rcmd_hold = 1;
    cmd = rcmd_vendor(1);
    host_submit(cmd);
    rcmd_wait_count(1);
    fw_pop_rcmd(found, tag, sqid, sqe);
    if (!found) tb_error("the routed command never reached the FIFO head");
    else if (sqid != 1 || sqe != cmd.sqe) tb_error("the routed command reads back changed");
    rcmd_window_empty("after the only routed command was popped");
    if (found) begin
      fw_complete(tag, fw_policy_status(sqid, sqe), fw_policy_dw0(sqid, sqe));
      host_wait(cmd);
    end

    // routed commands dropped by a drain
    for (int unsigned i = 0; i < 3; i++) host_submit(rcmd_vendor(2 + i));
    rcmd_wait_count(3);
    disable_and_measure();
    rcmd_window_empty("after a drain dropped three routed commands");
    forget_all();
    disable_pending = 0;

    // reset once the FIFO storage has held entries
    fw_rcmd_hold = 0;
    host_enable();
    host_create_pair(1, 64, 1);
    fw_rcmd_hold = 1;
    for (int unsigned i = 0; i < 4; i++) host_submit(rcmd_vendor(5 + i));
    rcmd_wait_count(4);
    apply_reset(6);
    forget_all();
    rcmd_window_empty("after a reset that followed routed commands");
    fw_rcmd_hold = 0;

    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    host_enable();
    host_create_pair(1, 64, 1);
    run_one(rcmd_vendor(9));
    rw_one(1, OpcRead, Ns4k, 300, 0, layout_default());
  endtask

  // DISPATCH

  task automatic run_test_target(input string name, output bit found);
    found = 1;
    case (name)
      "handoff_evt_full_queue": test_handoff_evt_full_queue();
      "handoff_evt_full_xfer": test_handoff_evt_full_xfer();
      "disable_full_rcmd": test_disable_full_rcmd();
      "rcmd_header_reset": test_rcmd_header_reset();
      default: found = 0;
    endcase
  endtask
