  // QUEUE POINTERS AND CREDITS

  localparam bit [7:0] AdmAsyncEvent = 8'h0c;
  localparam int unsigned MeetLimit = 20000;  // cycles an awaited step may take

  // HELPERS

  longint unsigned meet_lba = 0;
  int unsigned     meet_hist[int];
  int unsigned     race_taken, race_refused;
  bit              race_last_taken;
  int              race_refused_max, race_taken_min;  // offsets from the AR of the first read
  bit              meet_stop;
  int unsigned     meet_running;
  bit              storm_stop[NumQueuesMax];
  bit              storm_busy[NumQueuesMax];

  // Flushes, with a 512-byte Read now and then, each on its own LBA. On
  // the admin SQ an Identify, which firmware completes.
  function automatic tb_cmd meet_cmd(int unsigned q);
    hnv_sqe_t sqe;
    if (q == 0) begin
      sqe = '0;
      sqe.cdw0.opcode = AdmIdentify;
      return build_raw(0, sqe);
    end
    meet_lba += 8;
    if (meet_lba % 32 == 0) return build_rw(q, OpcRead, Ns512, meet_lba, 0, layout_default());
    return build_flush(q, Ns4k);
  endfunction

  function automatic void meet_note(longint unsigned stamp, longint unsigned target);
    meet_offset(longint'(stamp) - longint'(target));
  endfunction

  function automatic void meet_offset(longint distance);
    int offset;
    offset = int'(distance);
    if (!meet_hist.exists(offset)) meet_hist[offset] = 0;
    meet_hist[offset]++;
  endfunction

  // An offset of the window that no doorbell reached means the case the
  // test is written for never happened, which fails the test
  function automatic void meet_require(string what, int low, int high);
    for (int offset = low; offset <= high; offset++)
      if (!meet_hist.exists(offset))
        tb_error($sformatf("%s: no doorbell at offset %0d", what, offset));
    meet_show(what, low, high);
    meet_hist.delete();
  endfunction

  function automatic void meet_show(string what, int low, int high);
    string line;
    line = "";
    for (int offset = low; offset <= high; offset++)
      line = {line, $sformatf(" %0d:%0d", offset,
                              meet_hist.exists(offset) ? meet_hist[offset] : 0)};
    $display("  %s, doorbells by offset:%s", what, line);
  endfunction

  task automatic wait_fetched(tb_cmd cmd);
    longint unsigned start;
    start = cycle;
    while (cmd.fetch_cycle == 0 && cycle - start < MeetLimit) @(posedge vif.clk);
    if (cmd.fetch_cycle == 0) tb_error($sformatf("%s: not fetched", cmd.describe()));
  endtask

  task automatic wait_sq_idle(input int unsigned q);
    longint unsigned start;
    start = cycle;
    while (sqs[q].outstanding != 0 && cycle - start < 10 * MeetLimit) @(posedge vif.clk);
    if (sqs[q].outstanding != 0)
      tb_error($sformatf("SQ %0d still has %0d commands open", q, sqs[q].outstanding));
    repeat (20) @(posedge vif.clk);
  endtask

  task automatic wait_cqe_written(input tb_cmd cmd, input string what);
    longint unsigned start;
    start = cycle;
    while (cmd.state != CmdCqeWritten && cmd.state != CmdDone && cycle - start < MeetLimit)
      @(posedge vif.clk);
    if (cmd.state != CmdCqeWritten && cmd.state != CmdDone)
      tb_error($sformatf("%s: %s has no CQE (state %s)", what, cmd.describe(), cmd.state.name()));
  endtask

  // Doorbell to AR handshake of the fetch it starts, at idle
  task automatic lead_cycles(input int unsigned q, output int unsigned lead);
    tb_cmd cmd;
    cmd = meet_cmd(q);
    host_submit(cmd);
    wait_fetched(cmd);
    lead = int'(cmd.fetch_cycle - cmd.db_cycle);
    wait_sq_idle(q);
  endtask

  // Model side of an SQ tail doorbell that the block takes
  function automatic void note_sq_doorbell(int unsigned q, int unsigned value,
                                           longint unsigned stamp);
    if (value < sqs[q].db_tail) cover_hit(CovSqTailWrap);
    sqs[q].db_seq_prev = sqs[q].db_seq;
    sqs[q].db_seq += ring_dist(sqs[q].db_tail, value, sqs[q].entries);
    sqs[q].db_tail_prev = sqs[q].db_tail;
    sqs[q].db_tail = value;
    sqs[q].db_stamp = stamp;
    sqs[q].rung = value;
    foreach (unrung[q][i]) unrung[q][i].db_cycle = stamp;
    unrung[q].delete();
  endfunction

  // SQ TAIL DOORBELL MEETING A FETCH

  // Tail doorbell past the head that the block held at the first doorbell,
  // legal only once the head has passed the SQEs in flight. Either outcome
  // is allowed, and the model follows the one the block reports. The model
  // takes the doorbell only once the first read has issued, because before
  // that the new tail would make the SQ look empty to the fetch checks.
  task automatic sq_ring_past_head(input int unsigned q, input tb_cmd first,
                                   input int unsigned count, output longint unsigned stamp);
    tb_cmd placed[$];
    tb_cmd cmd;
    int unsigned db_tail, db_tail_prev, rung, refusals, index, value;
    longint unsigned db_seq, db_seq_prev, db_stamp, start;
    bit taken;
    for (int unsigned i = 0; i < count; i++) begin
      cmd = meet_cmd(q);
      host_place(cmd, 1);
      placed.push_back(cmd);
    end
    db_tail = sqs[q].db_tail;
    db_tail_prev = sqs[q].db_tail_prev;
    rung = sqs[q].rung;
    db_seq = sqs[q].db_seq;
    db_seq_prev = sqs[q].db_seq_prev;
    db_stamp = sqs[q].db_stamp;
    refusals = fw_event_count(EvtDoorbellValue);
    value = sqs[q].tail;
    ring_sq(q, value, 0, stamp);

    taken = 0;
    start = cycle;
    forever begin
      if (!taken && first.fetch_cycle != 0) begin
        note_sq_doorbell(q, value, stamp);
        taken = 1;
      end
      if (fw_event_count(EvtDoorbellValue) != refusals || placed[0].fetch_cycle != 0 ||
          cycle - start >= MeetLimit)
        break;
      @(posedge vif.clk);
    end

    if (fw_event_count(EvtDoorbellValue) != refusals) begin
      race_refused++;
      race_last_taken = 0;
      index = last_event(EvtDoorbellValue);
      if (fw_events[index].event_word.arg != 24'(q))
        tb_error($sformatf("EvtDoorbellValue argument %h, expected SQ %0d",
                           fw_events[index].event_word.arg, q));
      foreach (placed[i])
        if (placed[i].fetch_cycle != 0)
          tb_error($sformatf("%s: fetched after its doorbell was refused", placed[i].describe()));
      sqs[q].db_tail = db_tail;
      sqs[q].db_tail_prev = db_tail_prev;
      sqs[q].rung = rung;
      sqs[q].db_seq = db_seq;
      sqs[q].db_seq_prev = db_seq_prev;
      sqs[q].db_stamp = db_stamp;
      unrung[q] = placed;

      // the same value again once the earlier SQEs have completed
      start = cycle;
      while (sqs[q].outstanding > count && cycle - start < MeetLimit) @(posedge vif.clk);
      host_ring(q);
    end else if (placed[0].fetch_cycle != 0) begin
      race_taken++;
      race_last_taken = 1;
      repeat (200) @(posedge vif.clk);
      if (fw_event_count(EvtDoorbellValue) != refusals)
        tb_error($sformatf("SQ %0d doorbell both refused and fetched", q));
    end else begin
      tb_error($sformatf("SQ %0d doorbell to %0d neither refused nor fetched", q, value));
    end
  endtask

  // Second doorbell swept across the fetch that the first one starts: an
  // advance within the room the host knows of, an advance that needs the
  // head to have passed the fetched SQEs, and a rewrite of the same value
  task automatic sq_meet_sweep(input int unsigned q, input bit with_race);
    int unsigned entries, ahead, more, lead, span;
    tb_cmd first, cmd;
    longint unsigned stamp;
    entries = sqs[q].entries;
    span = (entries - 1 < 8) ? entries - 1 : 8;
    lead_cycles(q, lead);
    race_taken = 0;
    race_refused = 0;
    race_refused_max = -1000;
    race_taken_min = 1000;
    for (int unsigned delay = 0; delay <= lead + 24; delay++)
      for (int unsigned kind = 0; kind < 3; kind++) begin
        ahead = 1 + (delay + kind) % span;
        if (kind == 0 && ahead + 1 > entries - 1) ahead = entries - 2;
        if (kind == 0 && entries < 3) continue;
        if (kind == 1 && !with_race) continue;
        first = null;
        for (int unsigned i = 0; i < ahead; i++) begin
          cmd = meet_cmd(q);
          host_place(cmd);
          if (i == 0) first = cmd;
        end
        host_ring(q);
        while (cycle + 1 < first.db_cycle + delay) @(posedge vif.clk);

        case (kind)
          0: begin
            more = urange(1, (entries - 1 - ahead < 8) ? entries - 1 - ahead : 8);
            for (int unsigned i = 0; i < more; i++) host_place(meet_cmd(q));
            host_ring(q);
            stamp = sqs[q].db_stamp;
          end
          1: sq_ring_past_head(q, first, entries - ahead, stamp);
          default: ring_sq(q, sqs[q].db_tail, 1, stamp);
        endcase

        wait_fetched(first);
        meet_note(stamp, first.fetch_cycle);
        if (kind == 1 && race_last_taken && int'(stamp - first.fetch_cycle) < race_taken_min)
          race_taken_min = int'(stamp - first.fetch_cycle);
        if (kind == 1 && !race_last_taken && int'(stamp - first.fetch_cycle) > race_refused_max)
          race_refused_max = int'(stamp - first.fetch_cycle);
        wait_sq_idle(q);
      end
    if (with_race)
      $display("%s", $sformatf({"  SQ %0d: %0d doorbells past the fetched head taken, from ",
                                "offset %0d, %0d refused, up to offset %0d"}, q, race_taken,
                               race_taken_min, race_refused, race_refused_max));
    meet_require($sformatf("SQ %0d of %0d entries, lead %0d", q, entries, lead), 0, 20);
  endtask

  task automatic test_sq_doorbell_meets_fetch();
    int unsigned sizes[4] = '{2, 3, 8, 64};
    knobs_fast();
    host_consume_delay = 150;
    bring_up();
    foreach (sizes[i]) host_create_pair(1 + i, sizes[i], 1 + i, 0, 64);
    foreach (sizes[i]) sq_meet_sweep(1 + i, sizes[i] <= 8);
    host_consume_delay = 0;
  endtask

  // CQ HEAD DOORBELL MEETING A CQE

  task automatic keep_sqs_busy(input int unsigned queues[$], input int unsigned depth);
    meet_running++;
    while (!meet_stop) begin
      foreach (queues[k]) begin
        int unsigned q;
        q = queues[k];
        while (sqs[q].outstanding < depth && sq_free(q) > 0 && !meet_stop) begin
          host_place(meet_cmd(q));
          if (chance(50)) host_ring(q);
        end
        host_ring(q);
      end
      @(posedge vif.clk);
    end
    meet_running--;
  endtask

  // The host consumes a held CQ by hand. Per step it releases what has
  // arrived after a swept delay, or releases at once and then rewrites the
  // same head back to back across the CQE that the release lets through, or
  // rewrites the same head back to back before releasing.
  task automatic cq_meet_sweep(input int unsigned cq, input int unsigned queues[$],
                               inout int unsigned cqes);
    longint unsigned stamps[$], start;
    int unsigned taken;
    host_cq_hold_one[cq] = 1;
    meet_stop = 0;
    done_log.delete();
    done_log_on = 1;
    fork
      keep_sqs_busy(queues, 8);
    join_none

    for (int unsigned delay = 0; delay < 24; delay++)
      for (int unsigned kind = 0; kind < 3; kind++) begin
        start = cycle;
        while (cqs[cq].arrived == 0 && cycle - start < MeetLimit) @(posedge vif.clk);
        if (cqs[cq].arrived == 0) begin
          tb_error($sformatf("no CQE arrived in CQ %0d", cq));
          break;
        end
        case (kind)
          0: begin
            host_consume(cq, taken);
            repeat (delay) @(posedge vif.clk);
            ring_cq(cq, cqs[cq].head);
            stamps.push_back(cqs[cq].db_stamp);
          end
          1: begin
            host_consume(cq, taken);
            ring_cq(cq, cqs[cq].head);
            stamps.push_back(cqs[cq].db_stamp);
            repeat (delay % 8) @(posedge vif.clk);
            for (int unsigned i = 0; i < 40; i++) begin
              ring_cq(cq, cqs[cq].db_head);
              stamps.push_back(cqs[cq].db_stamp);
              repeat (urange(0, 2)) @(posedge vif.clk);
            end
          end
          default: begin
            repeat (delay % 8) @(posedge vif.clk);
            for (int unsigned i = 0; i < 12; i++) begin
              ring_cq(cq, cqs[cq].db_head);
              stamps.push_back(cqs[cq].db_stamp);
              repeat (urange(0, 2)) @(posedge vif.clk);
            end
            host_consume(cq, taken);
            ring_cq(cq, cqs[cq].head);
            stamps.push_back(cqs[cq].db_stamp);
          end
        endcase
      end

    meet_stop = 1;
    while (meet_running != 0) @(posedge vif.clk);
    host_cq_hold_one[cq] = 0;
    foreach (queues[k]) wait_sq_idle(queues[k]);
    done_log_on = 0;

    cq_meet_tally(cq, stamps, cqes);
  endtask

  // Each head doorbell against the nearest CQE AW of its CQ
  function automatic void cq_meet_tally(input int unsigned cq, input longint unsigned stamps[$],
                                        inout int unsigned cqes);
    longint unsigned writes[$], best;
    longint offset, nearest;
    foreach (done_log[i])
      if (sqs[done_log[i].sqid].cqid == cq) writes.push_back(done_log[i].cqe_aw_cycle);
    foreach (stamps[s]) begin
      best = '1;
      nearest = 0;
      foreach (writes[w]) begin
        offset = longint'(stamps[s]) - longint'(writes[w]);
        if ((offset < 0 ? -offset : offset) < best) begin
          best = (offset < 0) ? -offset : offset;
          nearest = offset;
        end
      end
      meet_offset(nearest);
    end
    cqes += writes.size();
  endfunction

  task automatic admin_complete_held();
    fw_held_t held;
    held = fw_held.pop_front();
    fw_complete(held.tag, fw_policy_status(0, held.sqe), fw_policy_dw0(0, held.sqe));
  endtask

  task automatic wait_admin_step(input int unsigned held, input string what);
    longint unsigned start;
    start = cycle;
    while ((cqs[0].arrived != 1 || fw_held.size() != held) && cycle - start < MeetLimit)
      @(posedge vif.clk);
    if (cqs[0].arrived != 1 || fw_held.size() != held)
      tb_error($sformatf("%s: %0d CQEs in the admin CQ and %0d Identify held, expected 1 and %0d",
                         what, cqs[0].arrived, fw_held.size(), held));
  endtask

  // Admin CQEs that find a free slot, so their AW does not wait on a head
  // doorbell. Firmware holds every Identify, and the test completes one at a
  // time after a random gap while exactly one older CQE is unconsumed. The
  // head doorbell follows the completion by a swept delay and either
  // releases the older CQE or rewrites the head released just before.
  task automatic cq_meet_free_slot(inout int unsigned cqes);
    longint unsigned stamps[$], start, written;
    tb_cmd first;
    int unsigned taken, latency;
    fw_hold_opcode = AdmIdentify;
    host_cq_hold_one[0] = 1;
    done_log.delete();
    done_log_on = 1;

    // one CQE in the CQ and two Identify held
    first = meet_cmd(0);
    host_submit(first);
    for (int unsigned i = 0; i < 2; i++) host_submit(meet_cmd(0));
    start = cycle;
    while (fw_held.size() < 3 && cycle - start < MeetLimit) @(posedge vif.clk);
    if (fw_held.size() < 3) tb_error($sformatf("firmware holds %0d Identify, expected 3",
                                               fw_held.size()));
    admin_complete_held();
    written = lite_b_cycle;
    wait_admin_step(2, "first admin CQE");
    latency = 0;
    if (first.cqe_aw_cycle > written) latency = int'(first.cqe_aw_cycle - written);
    else tb_error("first admin CQE has no AW after its completion write");
    $display("  admin completion write to CQE AW: %0d cycles", latency);

    // new Identify go in after the doorbell so that the firmware model
    // keeps off the register port while the doorbell is swept
    for (int unsigned pass = 0; pass < 2; pass++)
      for (int unsigned delay = 0; delay <= latency + 4; delay++)
        for (int unsigned kind = 0; kind < 2; kind++) begin
          repeat (urange(0, 40)) @(posedge vif.clk);
          host_consume(0, taken);
          if (taken != 1) tb_error($sformatf("host took %0d admin CQEs, expected 1", taken));
          if (kind == 1) ring_cq(0, cqs[0].head);
          admin_complete_held();
          repeat (delay) @(posedge vif.clk);
          ring_cq(0, cqs[0].head);
          stamps.push_back(cqs[0].db_stamp);
          host_submit(meet_cmd(0));
          wait_admin_step(2, $sformatf("delay %0d", delay));
        end

    fw_hold_opcode = -1;
    while (fw_held.size() > 0) admin_complete_held();
    host_cq_hold_one[0] = 0;
    wait_sq_idle(0);
    done_log_on = 0;
    cq_meet_tally(0, stamps, cqes);
  endtask

  // The admin CQ of three entries comes last. Admin commands take no CQ
  // credit, so in the sweep its CQEs wait at the issue stage for the slot
  // that the doorbell releases and always meet it at one offset. The other
  // offsets come from CQEs that find a free slot.
  task automatic test_cq_doorbell_meets_cqe();
    int unsigned cqes;
    knobs_fast();
    be_lat_min = 1;
    be_lat_max = 40;
    apply_reset();
    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    host_enable(16, 3);
    host_create_pair(1, 16, 1, 0, 2);
    host_create_pair(2, 16, 1, 0, 0, 1);
    host_create_pair(3, 16, 3, 0, 3);
    host_create_pair(4, 16, 3, 0, 0, 3);
    cqes = 0;
    cq_meet_sweep(1, '{1, 2}, cqes);
    meet_require($sformatf("CQ 1 of %0d entries, %0d CQEs", cqs[1].entries, cqes), -2, 2);
    cqes = 0;
    cq_meet_sweep(3, '{3, 4}, cqes);
    meet_require($sformatf("CQ 3 of %0d entries, %0d CQEs", cqs[3].entries, cqes), -2, 2);
    cqes = 0;
    cq_meet_sweep(0, '{0}, cqes);
    meet_show("CQ 0 with CQEs waiting for room", -2, 2);
    cq_meet_free_slot(cqes);
    meet_require($sformatf("CQ 0 of %0d entries, %0d CQEs", cqs[0].entries, cqes), -2, 2);
  endtask

  // DELETION MEETING DOORBELLS AND CQES

  // Places and rings one SQE at a time while there is room
  task automatic ring_storm(input int unsigned q, input bit abort_ok);
    tb_cmd cmd;
    storm_busy[q] = 1;
    storm_stop[q] = 0;
    while (!storm_stop[q]) begin
      if (sq_free(q) > 0 && sqs[q].outstanding < 24) begin
        cmd = meet_cmd(q);
        cmd.abort_ok = abort_ok;
        host_place(cmd);
        host_ring(q);
      end
      repeat (urange(1, 6)) @(posedge vif.clk);
    end
    storm_busy[q] = 0;
  endtask

  task automatic storm_end(input int unsigned q);
    storm_stop[q] = 1;
    while (storm_busy[q]) @(posedge vif.clk);
  endtask

  task automatic wait_sq_gone(input int unsigned q);
    longint unsigned start;
    int unsigned left;
    start = cycle;
    do begin
      @(posedge vif.clk);
      left = 0;
      foreach (cmd_live[k]) if (cmd_live[k].sqid == q && cmd_live[k].state == CmdFetched) left++;
    end while (left != 0 && cycle - start < MeetLimit);
    if (left != 0) tb_error($sformatf("%0d commands of deleted SQ %0d never completed", left, q));
  endtask

  task automatic delete_sq_storming(input int unsigned q);
    int unsigned events_before, refused_before, dropped;
    longint unsigned stamp;
    bit seen;
    events_before = fw_event_count(EvtSqDeleted);
    fw_queue_cmd(QopDeleteSq, q, 0, '0);
    fw_delete_stamp[q] = lite_b_cycle;
    wait_event(EvtSqDeleted, events_before, 200000, seen);
    if (!seen) tb_error($sformatf("no EvtSqDeleted for SQ %0d", q));

    storm_end(q);
    wait_sq_gone(q);
    dropped = forget_unfetched(q);
    $display("  SQ %0d deleted with %0d SQEs never fetched", q, dropped);

    // a doorbell after the deletion names a queue that does not exist
    // Events of storm doorbells rung after the delete may still be on their
    // way to firmware, so they are let in before the count is taken.
    repeat (300) @(posedge vif.clk);
    refused_before = fw_event_count(EvtDoorbellReg);
    ring_sq(q, sqs[q].tail, 0, stamp);
    repeat (300) @(posedge vif.clk);
    if (fw_event_count(EvtDoorbellReg) != refused_before + 1)
      tb_error($sformatf("tail doorbell of deleted SQ %0d raised no EvtDoorbellReg", q));
    else if (fw_events[last_event(EvtDoorbellReg)].event_word.arg != 24'(2 * q))
      tb_error($sformatf("EvtDoorbellReg argument %h, expected %h",
                         fw_events[last_event(EvtDoorbellReg)].event_word.arg, 2 * q));
    model_drop_sq(q);
  endtask

  // Head doorbells one slot at a time while firmware deletes the CQ
  task automatic release_one_by_one(input int unsigned cq, ref bit done);
    int unsigned taken, head;
    head = cqs[cq].db_head;
    host_consume(cq, taken);
    for (int unsigned i = 1; i <= taken; i++) begin
      ring_cq(cq, (head + i) % cqs[cq].entries, cqs[cq].valid);
      repeat (urange(0, 8)) @(posedge vif.clk);
    end
    done = 1;
  endtask

  task automatic test_delete_meets_traffic();
    bit released, seen;
    int unsigned events_before, refused_before;
    longint unsigned start;
    knobs_fast();
    host_rd_lat_max = 100;
    be_lat_min = 100;
    be_lat_max = 3000;
    bring_up();
    host_create_pair(1, 32, 1, 0, 16);
    host_create_pair(2, 32, 1, 0, 0, 1);
    host_create_pair(3, 32, 3);
    for (int unsigned round = 0; round < 2; round++) begin
      fork
        ring_storm(1, 1);
        ring_storm(2, 1);
        ring_storm(3, 0);
      join_none
      repeat (4000) @(posedge vif.clk);

      // SQ 1 goes while its doorbells and CQEs keep coming
      delete_sq_storming(1);

      // SQ 2 fills CQ 1, which needs every credit back from the grants of
      // deleted SQ 1, then goes with its CQEs held, then CQ 1 goes under
      // head doorbells
      host_cq_hold_one[1] = 1;
      storm_end(3);
      start = cycle;
      while (cqs[1].arrived < cqs[1].entries - 1 && cycle - start < MeetLimit)
        @(posedge vif.clk);
      if (cqs[1].arrived != cqs[1].entries - 1)
        tb_error($sformatf("CQ 1 holds %0d CQEs after SQ 1 was deleted, expected %0d",
                           cqs[1].arrived, cqs[1].entries - 1));
      delete_sq_storming(2);
      released = 0;
      events_before = fw_event_count(EvtCqDeleted);
      fork
        release_one_by_one(1, released);
      join_none
      repeat (urange(2, 20)) @(posedge vif.clk);
      fw_queue_cmd(QopDeleteCq, 1, 0, '0);
      wait_event(EvtCqDeleted, events_before, MeetLimit, seen);
      if (!seen) tb_error("no EvtCqDeleted for CQ 1");
      cqs[1].valid = 0;
      while (!released) @(posedge vif.clk);

      // later head doorbells name a queue that does not exist
      repeat (300) @(posedge vif.clk);
      for (int unsigned i = 0; i < 2; i++) begin
        refused_before = fw_event_count(EvtDoorbellReg);
        ring_cq(1, cqs[1].head, 0);
        repeat (200) @(posedge vif.clk);
        if (fw_event_count(EvtDoorbellReg) != refused_before + 1)
          tb_error("head doorbell of deleted CQ 1 raised no EvtDoorbellReg");
        else if (fw_events[last_event(EvtDoorbellReg)].event_word.arg != 24'd3)
          tb_error($sformatf("EvtDoorbellReg argument %h, expected 3",
                             fw_events[last_event(EvtDoorbellReg)].event_word.arg));
      end
      cqs[1].valid = 1;
      model_drop_cq(1);
      host_cq_hold_one[1] = 0;

      // the same IDs again, rung as soon as each create completes
      host_create_pair(1, 32, 1, 0, 16);
      host_create_pair(2, 32, 1, 0, 0, 1);
    end
    fork
      ring_storm(1, 0);
      ring_storm(2, 0);
    join_none
    repeat (4000) @(posedge vif.clk);
    storm_end(1);
    storm_end(2);
  endtask

  // HALT MEETING A TAIL DOORBELL

  task automatic test_halt_meets_doorbell();
    int unsigned lead, ahead, slot, errors_before, resumes_before;
    tb_cmd first, cmd;
    longint unsigned base, failed_ar, start;
    knobs_fast();
    fw_auto_resume = 1;
    check_resume_order = 1;
    host_sqe_slow_sq = 1;
    bring_up();
    host_create_pair(1, 32, 1);
    lead_cycles(1, lead);
    for (int unsigned step = 0; step < 3 * (lead + 25); step++) begin
      int unsigned delay;
      delay = step % (lead + 25);
      host_sqe_rd_lat_extra = 3 * (step % 4);
      ahead = 1 + step % 8;
      slot = (sqs[1].tail + delay % ahead) % 32;
      base = sqs[1].base + slot * SqeBytes;
      host_errs.push_back('{lo: base, hi: base + SqeBytes, resp: step[0] ? AxiRespDecerr :
                            AxiRespSlverr, on_read: 1, on_write: 0});
      errors_before = fw_event_count(EvtSqeFetchError);
      resumes_before = fw_event_count(EvtSqResumed);
      first = null;
      for (int unsigned i = 0; i < ahead; i++) begin
        cmd = meet_cmd(1);
        host_place(cmd);
        if (i == 0) first = cmd;
      end
      host_ring(1);
      failed_ar = 0;
      while (cycle + 1 < first.db_cycle + delay) begin
        @(posedge vif.clk);
        if (failed_ar == 0) failed_ar = first.fetch_cycle;
      end
      for (int unsigned i = 0; i < 1 + step % 3; i++) host_place(meet_cmd(1));
      host_ring(1);

      // the refetch after the resume moves fetch_cycle, so the first AR is
      // caught while the test waits
      if (failed_ar == 0) begin
        wait_fetched(first);
        failed_ar = first.fetch_cycle;
      end
      meet_note(sqs[1].db_stamp, failed_ar);
      start = cycle;
      while (fw_event_count(EvtSqResumed) == resumes_before && cycle - start < MeetLimit)
        @(posedge vif.clk);
      if (fw_event_count(EvtSqeFetchError) != errors_before + 1)
        tb_error($sformatf("%0d EvtSqeFetchError for one failed read",
                           fw_event_count(EvtSqeFetchError) - errors_before));
      if (fw_event_count(EvtSqResumed) == resumes_before) tb_error("no EvtSqResumed");
      wait_sq_idle(1);
    end
    meet_require($sformatf("SQ 1 halted, lead %0d", lead), 0, 20);
    host_sqe_rd_lat_extra = 0;
    check_full_credit(1);
    fw_auto_resume = 0;
    host_sqe_rd_lat_extra = 0;
    host_sqe_slow_sq = -1;
  endtask

  // SQE READ ERROR MEETING A SECOND GRANT
  // SQ 1 fetches two SQEs per read. Once its first read is taken the host
  // shuts AR, so the next read waits in the host port and the one after it
  // in the fetcher. The last beat of the failing first read is swept from
  // before the next read is sized to after AR opens. Every SQE must run once
  // after the resume, so the halt leaves the fetch pointer at the failed slot.

  localparam int unsigned GrantMeetSteps = 64;
  localparam int unsigned GrantMeetHold = 40;  // cycles the host AR channel stays shut

  task automatic test_halt_meets_grant();
    int unsigned slot, errors_before, resumes_before, cancelled, index, dropped, both_dropped;
    int offsets[int];
    tb_cmd cmds[$];
    longint unsigned base, start, second_addr, failed_ar, rise;
    string line;
    knobs_fast();
    fw_auto_resume = 1;
    check_resume_order = 1;
    host_sqe_slow_sq = 1;
    fw_sq_burst = 1;
    bring_up();
    host_create_pair(1, 64, 1);
    fw_sq_burst = 3;
    sqe_ar_log = 1;
    cancelled = 0;
    both_dropped = 0;
    for (int unsigned step = 0; step < GrantMeetSteps; step++) begin
      host_sqe_rd_lat_extra = step;
      slot = sqs[1].tail;
      base = sqs[1].base + slot * SqeBytes;
      second_addr = sqs[1].base + ((slot + 2) % 64) * SqeBytes;
      host_errs.push_back('{lo: base, hi: base + SqeBytes, resp: step[0] ? AxiRespDecerr :
                            AxiRespSlverr, on_read: 1, on_write: 0});
      errors_before = fw_event_count(EvtSqeFetchError);
      resumes_before = fw_event_count(EvtSqResumed);
      sqe_ar_rises.delete();
      sqe_error_last = 0;
      dropped = stop_dropped_reads;
      cmds.delete();
      for (int unsigned i = 0; i < 6; i++) begin
        cmds.push_back(meet_cmd(1));
        host_place(cmds[i]);
      end
      host_ring(1);

      // shut AR once the failing read is taken
      wait_fetched(cmds[0]);
      host_ar_hold = 1;
      failed_ar = cmds[0].fetch_cycle;
      while (cycle < failed_ar + GrantMeetHold) @(posedge vif.clk);
      host_ar_hold = 0;

      start = cycle;
      while (fw_event_count(EvtSqResumed) == resumes_before && cycle - start < MeetLimit)
        @(posedge vif.clk);
      if (fw_event_count(EvtSqeFetchError) != errors_before + 1)
        tb_error($sformatf("%0d EvtSqeFetchError for one failed read",
                           fw_event_count(EvtSqeFetchError) - errors_before));
      else if (fw_events[last_event(EvtSqeFetchError)].event_word.arg != {8'd1, 4'd0, 12'(slot)})
        tb_error($sformatf("EvtSqeFetchError argument %h, expected SQ 1 slot %0d",
                           fw_events[last_event(EvtSqeFetchError)].event_word.arg, slot));
      if (fw_event_count(EvtSqResumed) == resumes_before) tb_error("no EvtSqResumed");
      wait_sq_idle(1);
      if (stop_dropped_reads - dropped >= 2) both_dropped++;

      // the last failed beat against the AR rise of the read after it,
      // which a grant cancelled at its sizing never raises
      rise = 0;
      foreach (sqe_ar_rises[i])
        if (sqe_ar_rises[i].addr == second_addr && sqe_ar_rises[i].stamp > failed_ar &&
            sqe_ar_rises[i].stamp <= sqe_error_last + 4 && rise == 0)
          rise = sqe_ar_rises[i].stamp;
      if (sqe_error_last == 0) tb_error("no failed SQE beat seen");
      else if (rise == 0) cancelled++;
      else begin
        index = int'(longint'(sqe_error_last) - longint'(rise));
        if (!offsets.exists(index)) offsets[index] = 0;
        offsets[index]++;
      end
    end
    sqe_ar_log = 0;
    host_sqe_rd_lat_extra = 0;
    host_sqe_slow_sq = -1;
    fw_auto_resume = 0;

    line = "";
    foreach (offsets[o]) line = {line, $sformatf(" %0d:%0d", o, offsets[o])};
    $display("  failed last beats by cycle from the AR rise of the next read:%s, %0d before it",
             line, cancelled);
    $display("  %0d halts with the read at the port and the one behind it in the fetcher dropped",
             both_dropped);
    if (cancelled == 0) tb_error("no failed read before the next one was sized");
    if (both_dropped == 0) tb_error("no halt met a read waiting in the fetcher");
    for (int o = 0; o < int'(GrantMeetHold) / 2; o++)
      if (!offsets.exists(o))
        tb_error($sformatf("no failed last beat %0d cycles into the AR wait", o));
    check_full_credit(1);
  endtask

  // SQE READS AFTER A DELETE OR HALT
  // SQ 1 fetches two SQEs per read while SQ 2 keeps list Reads and SQ 3
  // Writes going, so descriptor and data reads compete with its SQE reads
  // for the AR port. SQ 1 is deleted while its reads are sized and issued,
  // with AR ready at random in some rounds and held across the B of the
  // delete in others. It is then halted while AR is held, so that a read of
  // it can wait in the skid entry and another in the fetcher. The second
  // half of the halts interleaves the data beats of slow buffer writes with
  // the SQE beats, where a beat not taken would hold RREADY low after the
  // failed last beat. Last, five SQs fail while firmware reads no event, so
  // the fifth halt meets four events not popped and is not checked.

  localparam int unsigned LateDeleteRounds = 48;
  localparam int unsigned LateHaltRounds = 32;

  bit          late_stop;
  bit          late_busy;
  int unsigned late_counts[2][int];  // rounds by reads after cycle 0, delete and halt

  task automatic late_traffic();
    longint unsigned lba;
    late_busy = 1;
    lba = 64'h40_0000;
    while (!late_stop) begin
      if (sqs[2].outstanding < 6) begin
        host_place(build_rw(2, OpcRead, Ns4k, lba, 3, layout_default()));
        host_ring(2);
        lba += 4;
      end
      if (sqs[3].outstanding < 6) begin
        host_place(build_rw(3, OpcWrite, Ns4k, lba, 3, layout_default()));
        host_ring(3);
        lba += 4;
      end
      repeat (urange(1, 20)) @(posedge vif.clk);
    end
    late_busy = 0;
  endtask

  // Reads of SQ 1 that started after cycle 0 in this round
  function automatic int unsigned late_tally(bit halt, ref int unsigned held_seen,
                                             ref int unsigned free_seen);
    int unsigned count;
    count = 0;
    foreach (late_log[i]) begin
      if (late_log[i].halt != halt || late_log[i].q != 1) continue;
      count++;
      if (late_log[i].held != 0) held_seen++;
      else free_seen++;
    end
    if (!late_counts[halt].exists(count)) late_counts[halt][count] = 0;
    late_counts[halt][count]++;
    late_log.delete();
    return count;
  endfunction

  function automatic void late_show(bit halt, string what);
    string line;
    line = "";
    foreach (late_counts[halt][count])
      line = {line, $sformatf(" %0d:%0d", count, late_counts[halt][count])};
    $display("  %s, rounds by SQE reads after cycle 0:%s", what, line);
  endfunction

  task automatic late_delete_rounds(output int unsigned held_seen, output int unsigned free_seen);
    int unsigned events_before, reads_before;
    longint unsigned start;
    tb_cmd cmd;
    bit hold, seen;
    held_seen = 0;
    free_seen = 0;
    for (int unsigned round = 0; round < LateDeleteRounds; round++) begin
      hold = round % 3 == 2;
      host_ready_pct = (round % 3 == 1) ? 60 : 100;
      if (round > 0) begin
        fw_sq_burst = 1;
        host_create_pair(1, 64, 1, 0, 0, 1);
        fw_sq_burst = 3;
      end
      for (int unsigned i = 0; i < 48; i++) begin
        cmd = meet_cmd(1);
        cmd.abort_ok = 1;
        host_place(cmd);
      end
      host_ring(1);
      repeat (3 * (round % 24)) @(posedge vif.clk);

      // AR shut right after a read of SQ 1 is taken, so the reads behind it
      // fill the port, the skid entry and the fetcher
      if (hold) begin
        reads_before = sqe_reads[1];
        start = cycle;
        while (sqe_reads[1] == reads_before && cycle - start < MeetLimit) @(posedge vif.clk);
        host_ar_hold = 1;
        repeat (urange(0, 40)) @(posedge vif.clk);
      end
      late_log.delete();
      events_before = fw_event_count(EvtSqDeleted);
      fw_queue_cmd(QopDeleteSq, 1, 0, '0);
      if (hold) begin
        repeat (urange(0, 12)) @(posedge vif.clk);
        host_ar_hold = 0;
      end
      host_ready_pct = 100;
      wait_event(EvtSqDeleted, events_before, MeetLimit, seen);
      if (!seen) tb_error("no EvtSqDeleted for SQ 1");
      wait_sq_gone(1);
      void'(forget_unfetched(1));
      model_drop_sq(1);
      void'(late_tally(0, held_seen, free_seen));
    end
    host_ready_pct = 100;
  endtask

  task automatic late_halt_rounds(output int unsigned both, output int unsigned moved);
    int unsigned slot, resumes_before, moved_before, held_seen, free_seen;
    tb_cmd cmds[$];
    longint unsigned base, failed_ar, start;
    both = 0;
    moved_before = bound_halts_moved;
    fw_auto_resume = 1;
    check_resume_order = 1;
    host_sqe_slow_sq = 1;
    fw_sq_burst = 1;
    host_create_pair(1, 64, 1, 0, 0, 1);
    fw_sq_burst = 3;
    for (int unsigned round = 0; round < LateHaltRounds; round++) begin
      // data beats of slow buffer writes between the SQE beats
      host_interleave = round >= LateHaltRounds / 2;
      buf_ready_pct = (round >= LateHaltRounds / 2) ? 15 : 100;
      host_sqe_rd_lat_extra = 12 + round % 8;
      slot = sqs[1].tail;
      base = sqs[1].base + slot * SqeBytes;
      host_errs.push_back('{lo: base, hi: base + SqeBytes, resp: round[0] ? AxiRespDecerr :
                            AxiRespSlverr, on_read: 1, on_write: 0});
      resumes_before = fw_event_count(EvtSqResumed);
      sqe_error_last = 0;
      cmds.delete();
      for (int unsigned i = 0; i < 10; i++) begin
        cmds.push_back(meet_cmd(1));
        host_place(cmds[i]);
      end
      host_ring(1);
      late_log.delete();

      // AR shut from the failing read until a few cycles past its last beat
      wait_fetched(cmds[0]);
      host_ar_hold = 1;
      failed_ar = cmds[0].fetch_cycle;
      start = cycle;
      while (sqe_error_last <= failed_ar && cycle - start < MeetLimit) @(posedge vif.clk);
      if (sqe_error_last <= failed_ar) tb_error("no failed SQE beat seen");
      repeat (round % 8) @(posedge vif.clk);
      host_ar_hold = 0;

      start = cycle;
      while (fw_event_count(EvtSqResumed) == resumes_before && cycle - start < MeetLimit)
        @(posedge vif.clk);
      if (fw_event_count(EvtSqResumed) == resumes_before) tb_error("no EvtSqResumed");
      wait_sq_idle(1);
      if (late_tally(1, held_seen, free_seen) == HaltReads) both++;
    end
    host_interleave = 0;
    buf_ready_pct = 100;
    host_sqe_rd_lat_extra = 0;
    host_sqe_slow_sq = -1;
    moved = bound_halts_moved - moved_before;
  endtask

  // One failed read on each of SQs 4 to 8 while firmware reads no event
  task automatic late_full_event_queue(output int unsigned unchecked);
    int unsigned slot, halts_before, unchecked_before, resumes_before;
    longint unsigned start;
    unchecked_before = bound_halts_unchecked;
    resumes_before = fw_event_count(EvtSqResumed);
    fw_event_hold = 1;
    for (int unsigned q = 4; q <= 8; q++) begin
      halts_before = bound_halts;
      fail_next_sqe(q, slot);
      host_submit(meet_cmd(q));
      start = cycle;
      while (bound_halts == halts_before && cycle - start < MeetLimit) @(posedge vif.clk);
      if (bound_halts == halts_before) tb_error($sformatf("SQE read of SQ %0d did not fail", q));
    end
    repeat (200) @(posedge vif.clk);
    fw_event_hold = 0;
    start = cycle;
    while (fw_event_count(EvtSqResumed) < resumes_before + 5 && cycle - start < MeetLimit)
      @(posedge vif.clk);
    if (fw_event_count(EvtSqResumed) < resumes_before + 5)
      tb_error("the five halted SQs were not all resumed");
    unchecked = bound_halts_unchecked - unchecked_before;
  endtask

  task automatic test_sq_stop_late_reads();
    int unsigned held_seen, free_seen, both, moved, unchecked;
    knobs_fast();
    be_lat_max = 200;
    fw_sq_burst = 1;
    bring_up();
    host_create_pair(1, 64, 1);
    fw_sq_burst = 3;
    host_create_pair(2, 64, 2);
    host_create_pair(3, 64, 3);
    host_create_pair(4, 16, 4);
    for (int unsigned q = 5; q <= 8; q++) host_create_pair(q, 16, 4, 0, 0, 4);
    late_counts[0].delete();
    late_counts[1].delete();
    late_log_on = 1;
    late_stop = 0;
    fork
      late_traffic();
    join_none

    late_delete_rounds(held_seen, free_seen);
    late_show(0, $sformatf("SQ 1 deleted %0d times", LateDeleteRounds));
    $display("  reads after a delete: %0d with held AR cycles, %0d without", held_seen,
             free_seen);
    if (!late_counts[0].exists(DeleteReads))
      tb_error($sformatf("no delete was followed by %0d SQE reads", DeleteReads));
    if (held_seen == 0) tb_error("no SQE read after a delete waited behind a held AR");
    if (free_seen == 0) tb_error("no SQE read after a delete started without a held AR cycle");

    late_halt_rounds(both, moved);
    late_show(1, $sformatf("SQ 1 halted %0d times", LateHaltRounds));
    $display("  %0d halts with the skid and fetcher reads after cycle 0, %0d with cycle 0 moved",
             both, moved);
    if (both == 0) tb_error("no halt had a read in the skid entry and one in the fetcher");

    late_full_event_queue(unchecked);
    $display("  %0d halts with four other EvtSqeFetchError events not popped", unchecked);
    if (unchecked == 0) tb_error("no halt met four other unread EvtSqeFetchError events");

    late_log_on = 0;
    late_stop = 1;
    while (late_busy) @(posedge vif.clk);
    fw_auto_resume = 0;
    check_full_credit(1);
  endtask

  // FAILED LAST BEAT IN THE R SKID ENTRY
  // Firmware leaves the event queue full of doorbell events, so the result
  // of a firmware descriptor fetch cannot leave the descriptor prefetch, and
  // the prefetch soon refuses a list beat at the R slice. The host sends
  // list beats one at a time and sees each refusal as RREADY low after a
  // beat. The test then takes one doorbell event at a time, and each event
  // taken lets the prefetch move on by a fixed number of list beats, which
  // the first step measures. In the second step the beats of a failed SQE
  // read go first, all but the last. In the third the host sends one list
  // beat fewer than the first step took, and then the failed last beat,
  // which finds the refused list beat ahead of it and waits in the skid
  // entry. RREADY stays low until the test takes the other doorbell events,
  // a different number of cycles in each round, and cycle 0 of the halt
  // moves to the end of that run. AR is held from the failed read's AR to a
  // few cycles past cycle 0, so the reads of the SQ sized before the halt
  // start after cycle 0.

  localparam int unsigned SkidRounds = 8;
  localparam int unsigned SkidQueues = 4;        // SQs 1 to 4 fail in turn
  localparam int unsigned SkidRoutedSq = 5;
  localparam int unsigned SkidFetches = 24;      // firmware fetches per round
  localparam int unsigned SkidFetchBytes = 16384; // one list beat each
  localparam int unsigned SkidNoQueue = 120;     // doorbells here raise EvtDoorbellReg

  int unsigned skid_doorbell_events;             // doorbell events left in the queue

  task automatic skid_fill_events();
    bit [31:0] count;
    longint unsigned stamp;
    int unsigned rings;
    rings = 0;
    fw_read(FwEvtCount, count);
    while (count < HnvDefaultCfg.event_fifo_entries &&
           rings < 2 * HnvDefaultCfg.event_fifo_entries) begin
      ring_sq(SkidNoQueue, 1, 0, stamp);
      rings++;
      repeat (4) @(posedge vif.clk);
      fw_read(FwEvtCount, count);
    end
    if (count != HnvDefaultCfg.event_fifo_entries)
      tb_error($sformatf("FwEvtCount %0d after %0d doorbells to no queue, expected %0d", count,
                         rings, HnvDefaultCfg.event_fifo_entries));
    skid_doorbell_events = rings;
  endtask

  task automatic skid_take_one(input string what);
    bit [31:0] data;
    fw_read(FwEvtTake, data);
    if (skid_doorbell_events > 0) skid_doorbell_events--;
    if (data[31:24] != EvtDoorbellReg)
      tb_error($sformatf("%s: FwEvtTake returned %h, expected EvtDoorbellReg", what, data));
  endtask

  // Takes doorbell events one at a time until the refusal count or the
  // state of the failed read changes, at most four
  task automatic skid_step(input bit on_refusal, input string what);
    int unsigned refusals, state, taken;
    longint unsigned start;
    refusals = host_desc_refusals;
    state = host_fail_state;
    taken = 0;
    while (taken < 4 && (on_refusal ? host_desc_refusals == refusals : host_fail_state == state))
        begin
      skid_take_one(what);
      taken++;
      start = cycle;
      while ((on_refusal ? host_desc_refusals == refusals : host_fail_state == state) &&
             cycle - start < 300)
        @(posedge vif.clk);
    end
    if (on_refusal ? host_desc_refusals == refusals : host_fail_state == state)
      tb_error($sformatf("%s: nothing moved after %0d events taken", what, taken));
  endtask

  task automatic test_halt_rready_low();
    int unsigned holds[8] = '{1, 3, 6, 12, 25, 50, 100, 200};
    int unsigned q, slot, moved_before, unchecked_before, late_before, resumes_before;
    int unsigned fetched, refusals, beats, step;
    longint unsigned start, move;
    string what;
    tb_cmd cmd, cmds[$], routed[$];
    tb_fw_plan plan, plans[$];
    knobs_fast();
    bring_up();
    fw_sq_burst = 1;
    for (q = 1; q <= SkidQueues; q++) host_create_pair(q, 64, q);
    fw_sq_burst = 3;
    host_create_pair(SkidRoutedSq, 64, SkidRoutedSq);
    fw_auto_resume = 1;
    host_r_staged = 1;

    for (int unsigned round = 0; round < SkidRounds; round++) begin
      q = 1 + round % SkidQueues;
      what = $sformatf("round %0d", round);
      moved_before = bound_halts_moved;
      unchecked_before = bound_halts_unchecked;
      late_before = bound_halt_late;
      resumes_before = fw_event_count(EvtSqResumed);

      // list reads of firmware fetches, held at the host
      host_desc_rd_hold = 1;
      routed.delete();
      plans.delete();
      for (int unsigned i = 0; i < SkidFetches; i++) begin
        cmd = build_routed_data(SkidRoutedSq, VendorRead, SkidFetchBytes, 1, layout_default());
        plan = fw_plan_data(cmd, SkidFetchBytes, 0);
        fw_submit(cmd, plan, status_of(SctGeneric, ScSuccess), 0);
        routed.push_back(cmd);
        plans.push_back(plan);
      end
      host_ring(SkidRoutedSq);
      start = cycle;
      do begin
        repeat (50) @(posedge vif.clk);
        fetched = 0;
        foreach (routed[i]) if (routed[i].fw_pop_cycle != 0) fetched++;
      end while (fetched < SkidFetches && cycle - start < MeetLimit);
      repeat (500) @(posedge vif.clk);
      fw_event_hold = 1;
      repeat (50) @(posedge vif.clk);
      skid_fill_events();

      // list beats until the first refusal, then one event for the step size
      refusals = host_desc_refusals;
      beats = host_desc_beats;
      host_desc_rd_hold = 0;
      start = cycle;
      while (host_desc_refusals == refusals && cycle - start < MeetLimit) @(posedge vif.clk);
      if (host_desc_refusals == refusals) tb_error($sformatf("%s: no list beat was refused", what));
      beats = host_desc_beats - beats;
      skid_step(1, what);
      step = host_desc_run;

      // the failed SQE read waits at the host, and the AR is shut behind it
      slot = sqs[q].tail;
      host_errs.push_back('{lo: sqs[q].base + slot * SqeBytes,
                            hi: sqs[q].base + (slot + 1) * SqeBytes,
                            resp: round[0] ? AxiRespDecerr : AxiRespSlverr, on_read: 1,
                            on_write: 0});
      cmds.delete();
      for (int unsigned i = 0; i < 8; i++) begin
        cmds.push_back(meet_cmd(q));
        host_place(cmds[i]);
      end
      host_ring(q);
      wait_fetched(cmds[0]);
      host_ar_hold = 1;
      repeat (20) @(posedge vif.clk);
      if (host_fail_state != 1) tb_error($sformatf("%s: the failed SQE read is not waiting", what));

      // its beats but the last, then the list beats of one step
      host_fail_release = 1;
      skid_step(1, what);
      if (host_fail_state != 2) tb_error($sformatf("%s: the failed SQE read did not go", what));
      if (host_desc_waiting < step)
        tb_error($sformatf("%s: %0d list beats at the host, %0d needed", what, host_desc_waiting,
                           step));

      // one list beat fewer, then the failed last beat
      host_fail_last_after = step - 1;
      skid_step(0, what);
      start = cycle;
      while (host_fail_state != 0 && cycle - start < 300) @(posedge vif.clk);
      if (host_fail_state != 0) tb_error($sformatf("%s: the failed last beat was not taken", what));
      host_fail_release = 0;
      host_fail_last_after = -1;
      repeat (holds[round]) @(posedge vif.clk);
      while (skid_doorbell_events > 0) skid_take_one(what);
      fw_event_hold = 0;

      start = cycle;
      while (bound_halts_moved == moved_before && cycle - start < MeetLimit) @(posedge vif.clk);
      move = (bound_halts_moved > moved_before) ? bound_halt_moves[$] : 0;
      repeat (round % 8) @(posedge vif.clk);
      host_ar_hold = 0;

      start = cycle;
      while (fw_event_count(EvtSqResumed) == resumes_before && cycle - start < MeetLimit)
        @(posedge vif.clk);
      if (fw_event_count(EvtSqResumed) == resumes_before)
        tb_error($sformatf("%s: no EvtSqResumed for SQ %0d", what, q));
      wait_sq_idle(q);
      foreach (routed[i]) fw_check_done(routed[i], plans[i]);

      $display("%s", $sformatf({"  %s: %0d list beats to the first refusal and %0d per event, ",
                                "SQ %0d slot %0d failed, RREADY low for %0d cycles after its ",
                                "last beat, %0d reads after cycle 0"}, what, beats, step, q,
                               slot, move, bound_halt_late - late_before));
      if (bound_halts_moved != moved_before + 1)
        tb_error($sformatf("%s: %0d halts with cycle 0 moved, expected 1", what,
                           bound_halts_moved - moved_before));
      else if (move <= holds[round])
        tb_error($sformatf("%s: RREADY low %0d cycles after the failed last beat, held %0d",
                           what, move, holds[round]));
      if (bound_halts_unchecked != unchecked_before)
        tb_error($sformatf("%s: the halt was not checked", what));
      if (bound_halt_late == late_before)
        tb_error($sformatf("%s: no SQE read of SQ %0d started after cycle 0", what, q));
    end
    host_r_staged = 0;
    fw_auto_resume = 0;
    for (q = 1; q <= SkidQueues; q++) check_full_credit(q);
  endtask

  // TAIL DOORBELL WRAPPING PAST THE QUEUE SIZE

  task automatic wrap_to_end(input int unsigned q);
    int unsigned entries;
    entries = sqs[q].entries;
    while (sqs[q].tail != entries - 1) begin
      host_place(meet_cmd(q));
      if (unrung[q].size() >= 8 || sqs[q].tail == entries - 1) host_ring(q);
    end
    host_ring(q);
    wait_sq_idle(q);
  endtask

  task automatic test_doorbell_wrap_sizes();
    int unsigned sizes[9] = '{2, 3, 4, 5, 7, 16, 33, 257, 1024};
    int unsigned entries, count, rounds, head;
    longint unsigned seq_before, start;
    knobs_fast();
    be_lat_max = 30;
    bring_up();
    foreach (sizes[i]) host_create_pair(1 + i, sizes[i], 1 + i, 0, sizes[i]);
    foreach (sizes[i]) begin
      int unsigned q;
      q = 1 + i;
      entries = sizes[i];
      rounds = (entries <= 64) ? 4 : 2;
      for (int unsigned round = 0; round < rounds; round++) begin
        wrap_to_end(q);

        // one doorbell from entries - 1 to count - 1, and on odd rounds one
        // head doorbell that wraps the CQ as well
        case (round)
          0: count = 1;
          1: count = entries - 1;
          default: count = (entries > 2) ? urange(2, (entries - 1 < 9) ? entries - 1 : 9) : 1;
        endcase
        host_cq_hold_one[q] = round[0];
        head = cqs[q].head;
        seq_before = sqs[q].db_seq;
        for (int unsigned c = 0; c < count; c++) host_place(meet_cmd(q));
        host_ring(q);
        if (sqs[q].db_tail != count - 1 || sqs[q].db_seq - seq_before != count)
          tb_error($sformatf("SQ %0d doorbell %0d after %0d SQEs", q, sqs[q].db_tail, count));
        if (round[0]) begin
          start = cycle;
          while (cqs[q].arrived < count && cycle - start < 10 * MeetLimit) @(posedge vif.clk);
          host_cq_hold_one[q] = 0;
        end
        wait_sq_idle(q);
        if (cqs[q].head != (head + count) % entries || cqs[q].db_head != cqs[q].head)
          tb_error($sformatf("CQ %0d head %0d, doorbell %0d, expected %0d", q, cqs[q].head,
                             cqs[q].db_head, (head + count) % entries));
      end
    end
  endtask

  // FULL CQ WITH 1,024 COMMANDS COMPLETED

  task automatic test_cq_full_1024();
    localparam int unsigned Queues = 16;
    localparam int unsigned Extra = 256;
    int unsigned open_after, filled_before;
    longint unsigned start;
    knobs_fast();
    host_rd_lat_max = 200;
    host_b_lat_max = 200;
    host_cqe_b_lat_max = 200;
    host_reorder = 1;
    be_lat_max = 2000;
    bring_up();
    host_create_pair(1, 128, 1, 0, 1025);
    for (int unsigned q = 2; q <= Queues; q++) host_create_pair(q, 128, 1, 0, 0, 1);
    host_cq_hold_one[1] = 1;
    for (int unsigned n = 0; n < 1024 + Extra; n++) begin
      int unsigned q;
      q = 1 + n % Queues;
      host_place(build_rw(q, n[0] ? OpcWrite : OpcRead, Ns512, 64'(n) * 16, urange(0, 7),
                          layout_random()));
      if (unrung[q].size() >= 8) host_ring(q);
    end
    for (int unsigned q = 1; q <= Queues; q++) host_ring(q);

    filled_before = cover_cq_1024_cqes;
    start = cycle;
    while (cqs[1].arrived < 1024 && cycle - start < 2_000_000) @(posedge vif.clk);
    repeat (20000) @(posedge vif.clk);
    open_after = 0;
    foreach (cmd_live[k]) if (cmd_live[k].state != CmdCqeWritten) open_after++;
    $display("  CQ 1 holds %0d CQEs after %0d cycles, %0d commands wait", cqs[1].arrived,
             cycle - start, open_after);
    if (cqs[1].arrived != 1024)
      tb_error($sformatf("full CQ of 1,025 entries holds %0d CQEs, expected 1,024",
                         cqs[1].arrived));
    if (cover_cq_1024_cqes != filled_before + 1)
      tb_error($sformatf("%0d CQE writes left CQ 1 full with 1,024 CQEs, expected 1",
                         cover_cq_1024_cqes - filled_before));
    if (open_after != Extra)
      tb_error($sformatf("%0d commands without CQE, expected %0d", open_after, Extra));
    host_cq_hold_one[1] = 0;
  endtask

  // DOORBELLS TO EVERY QUEUE BACK TO BACK

  // One SQ tail doorbell per AXI4-Lite handshake, each write offered in the
  // cycle after the previous one was taken, B always ready
  task automatic stream_sq_doorbells(input int unsigned queues[$]);
    int unsigned sent, answered, waited, q;
    bit aw_done, w_done;
    lite_lock.get();
    sent = 0;
    answered = 0;
    waited = 0;
    aw_done = 0;
    w_done = 0;
    vif.reg_req.b_ready <= 1'b1;
    vif.reg_req.aw_addr <= 32'(RegDoorbellBase) + 8 * queues[0];
    vif.reg_req.w_data <= sqs[queues[0]].tail;
    vif.reg_req.w_strb <= 4'hf;
    vif.reg_req.aw_valid <= 1'b1;
    vif.reg_req.w_valid <= 1'b1;
    while (answered < queues.size()) begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout || !vif.rst_n) begin
        tb_error("doorbell stream stalled");
        break;
      end
      if (vif.reg_rsp.b_valid && vif.reg_req.b_ready) begin
        answered++;
        if (vif.reg_rsp.b_resp != AxiRespOkay)
          tb_error($sformatf("doorbell response %0d", vif.reg_rsp.b_resp));
      end
      if (sent == queues.size()) continue;
      if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) begin
        aw_done = 1;
        vif.reg_req.aw_valid <= 1'b0;
      end
      if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) begin
        w_done = 1;
        vif.reg_req.w_valid <= 1'b0;
      end
      if (aw_done && w_done) begin
        q = queues[sent];
        note_sq_doorbell(q, sqs[q].tail, cycle);
        sent++;
        aw_done = 0;
        w_done = 0;
        if (sent < queues.size()) begin
          vif.reg_req.aw_addr <= 32'(RegDoorbellBase) + 8 * queues[sent];
          vif.reg_req.w_data <= sqs[queues[sent]].tail;
          vif.reg_req.aw_valid <= 1'b1;
          vif.reg_req.w_valid <= 1'b1;
        end
      end
    end
    vif.reg_req.aw_valid <= 1'b0;
    vif.reg_req.w_valid <= 1'b0;
    vif.reg_req.b_ready <= 1'b0;
    lite_lock.put();
  endtask

  task automatic test_doorbells_all_queues();
    int unsigned order[$];
    int unsigned count;
    longint unsigned first, last;
    hnv_sqe_t sqe;
    knobs_fast();
    host_rd_lat_max = 40;
    be_lat_max = 200;
    bring_up(0, 64);
    for (int unsigned q = 1; q < NumQueuesMax; q++)
      host_create_pair(q, 16, q % HnvDefaultCfg.num_vectors, 0, 16);
    for (int unsigned q = 0; q < NumQueuesMax; q++) order.push_back(q);
    for (int unsigned round = 0; round < 6; round++) begin
      if (round == 1) order.reverse();
      if (round >= 2) order.shuffle();
      foreach (order[k]) begin
        int unsigned q;
        q = order[k];
        count = urange(1, 3);
        if (sq_free(q) < count) continue;
        for (int unsigned c = 0; c < count; c++) begin
          if (q == 0) begin
            sqe = '0;
            sqe.cdw0.opcode = AdmIdentify;
            host_place(build_raw(0, sqe));
          end else host_place(meet_cmd(q));
        end
      end
      first = cycle;
      stream_sq_doorbells(order);
      last = cycle;
      $display("  round %0d: %0d doorbells in %0d cycles", round, order.size(), last - first);
      repeat (urange(0, 300)) @(posedge vif.clk);
    end
    host_wait_idle();
    for (int unsigned q = 0; q < NumQueuesMax; q++)
      if (sqe_fetched[q] != sqs[q].placed_seq)
        tb_error($sformatf("SQ %0d: %0d SQEs fetched, %0d placed", q, sqe_fetched[q],
                           sqs[q].placed_seq));
  endtask

  // CQ CREDIT CASES

  // CQ 1 of four entries holds two unreleased CQEs, so one slot is free
  task automatic fill_to_one_credit(input int unsigned q);
    tb_cmd cmd;
    host_cq_hold_one[1] = 1;
    while (cqs[1].arrived < 2) begin
      cmd = meet_cmd(q);
      host_submit(cmd);
      wait_cqe_written(cmd, "filling CQ 1");
    end
    repeat (100) @(posedge vif.clk);
  endtask

  task automatic release_cq(input int unsigned cq);
    longint unsigned start;
    host_cq_hold_one[cq] = 0;
    start = cycle;
    while (cqs[cq].arrived != 0 && cycle - start < MeetLimit) @(posedge vif.clk);
    repeat (50) @(posedge vif.clk);
  endtask

  // With its CQ held, an idle SQ must fill every slot of that CQ, which
  // shows that no credit of the CQ was lost
  task automatic check_full_credit(input int unsigned q);
    int unsigned cq, slots, count;
    longint unsigned start;
    cq = sqs[q].cqid;
    slots = cqs[cq].entries - 1;
    count = (slots + 2 < sqs[q].entries - 1) ? slots + 2 : sqs[q].entries - 1;
    wait_sq_idle(q);
    host_cq_hold_one[cq] = 1;
    for (int unsigned i = 0; i < count; i++) begin
      host_place(meet_cmd(q));
      if (unrung[q].size() >= 8) host_ring(q);
    end
    host_ring(q);
    start = cycle;
    while (cqs[cq].arrived < slots && cycle - start < MeetLimit) @(posedge vif.clk);
    repeat (500) @(posedge vif.clk);
    if (cqs[cq].arrived != slots)
      tb_error($sformatf("SQ %0d fills CQ %0d with %0d CQEs, expected %0d", q, cq,
                         cqs[cq].arrived, slots));
    release_cq(cq);
    wait_sq_idle(q);
  endtask

  task automatic fail_next_sqe(input int unsigned q, output int unsigned slot);
    longint unsigned base;
    slot = sqs[q].tail;
    base = sqs[q].base + slot * SqeBytes;
    host_errs.push_back('{lo: base, hi: base + SqeBytes, resp: AxiRespSlverr, on_read: 1,
                          on_write: 0});
  endtask

  task automatic test_credit_fetch_error();
    tb_cmd cmds[$];
    int unsigned slot, events_before;
    bit seen;
    knobs_fast();
    bring_up();
    host_create_pair(1, 16, 1, 0, 4);

    // one SQE on the last credit fails, then a resume
    for (int unsigned count = 1; count <= 3; count += 2) begin
      fill_to_one_credit(1);
      fail_next_sqe(1, slot);
      events_before = fw_event_count(EvtSqeFetchError);
      cmds.delete();
      for (int unsigned i = 0; i < count; i++) begin
        cmds.push_back(meet_cmd(1));
        host_place(cmds[i]);
      end
      host_ring(1);
      wait_event(EvtSqeFetchError, events_before, MeetLimit, seen);
      if (!seen) tb_error("no EvtSqeFetchError");
      events_before = fw_event_count(EvtSqResumed);
      sqe_fetch_rewind(1, slot);
      fw_resume_sq(1);
      wait_event(EvtSqResumed, events_before, MeetLimit, seen);
      if (!seen) tb_error("no EvtSqResumed");
      wait_cqe_written(cmds[0], $sformatf("resume with one credit, read of %0d", count));
      release_cq(1);
      wait_sq_idle(1);
    end

    // the same, with the SQ deleted instead and another created on CQ 1
    fill_to_one_credit(1);
    fail_next_sqe(1, slot);
    events_before = fw_event_count(EvtSqeFetchError);
    host_submit(meet_cmd(1));
    wait_event(EvtSqeFetchError, events_before, MeetLimit, seen);
    if (!seen) tb_error("no EvtSqeFetchError");
    sqe_fetch_rewind(1, slot);
    events_before = fw_event_count(EvtSqDeleted);
    fw_queue_cmd(QopDeleteSq, 1, 0, '0);
    wait_event(EvtSqDeleted, events_before, MeetLimit, seen);
    if (!seen) tb_error("no EvtSqDeleted");
    if (forget_unfetched(1) != 1) tb_error("the failed SQE was not the only one left");
    model_drop_sq(1);
    host_create_pair(2, 16, 2, 0, 0, 1);
    cmds.delete();
    cmds.push_back(meet_cmd(2));
    host_submit(cmds[0]);
    wait_cqe_written(cmds[0], "SQ 2 on the credit left by deleted SQ 1");
    release_cq(1);
    check_full_credit(2);
  endtask

  // GRANT WAITING THROUGH A DELETION
  // The host holds AR while reads of SQ 2 fill the AR register slice and the
  // fetcher, so a grant of SQ 1 waits for the fetcher. Firmware deletes SQ 1
  // through its window and, after EvtSqDeleted, creates CQ 1 again, SQ 1
  // again on CQ 3, or both. AR stays held until the event, or opens after
  // StaleHoldLimit cycles when the event waits for it. The slots of the
  // waiting grant must go back before the deletion completes, so every CQ
  // then fills to exactly its size less one, the new SQ 1 included, which is
  // rung past that before AR opens.

  localparam int unsigned StaleHoldLimit = 3000;  // cycles AR stays held for EvtSqDeleted
  localparam int unsigned StaleSqEntries = 128;
  localparam int unsigned StaleCqEntries = 64;
  localparam int unsigned StaleBeyond = 9;  // SQEs rung past the free slots, a grant and one

  longint unsigned stale_lba = 64'h20_0000;

  task automatic stale_place(input int unsigned q, input int unsigned count);
    place_reads(q, count, stale_lba, 0);
    stale_lba += count;
  endtask

  task automatic stale_create_cq(input int unsigned q);
    longint unsigned base;
    base = queue_alloc(StaleCqEntries * CqeBytes);
    model_add_cq(q, base, StaleCqEntries, q, 1);
    host_admin(build_create_cq(q, base, StaleCqEntries, q, 1), $sformatf("Create CQ %0d", q));
  endtask

  task automatic stale_delete(input bit is_cq, input int unsigned q);
    host_admin(build_delete(is_cq, q), $sformatf("Delete %s %0d", is_cq ? "CQ" : "SQ", q));
    if (is_cq) model_drop_cq(q);
    else model_drop_sq(q);
  endtask

  // With its CQ held by the host, the SQ must read exactly the CQ's free
  // slots and fill them
  task automatic stale_fill_check(input int unsigned q, input string what);
    int unsigned cq, slots, fetched;
    longint unsigned start;
    cq = sqs[q].cqid;
    slots = cqs[cq].entries - 1;
    start = cycle;
    while (cqs[cq].arrived < slots && cycle - start < MeetLimit) @(posedge vif.clk);
    repeat (500) @(posedge vif.clk);
    fetched = 0;
    foreach (cmd_live[k])
      if (cmd_live[k].sqid == q && cmd_live[k].state != CmdSubmitted) fetched++;
    if (fetched != slots || cqs[cq].arrived != slots)
      tb_error($sformatf("%s: SQ %0d read %0d SQEs and CQ %0d holds %0d CQEs, expected %0d each",
                         what, q, fetched, cq, cqs[cq].arrived, slots));
    release_cq(cq);
    wait_sq_idle(q);
  endtask

  task automatic stale_fill(input int unsigned q, input string what);
    wait_sq_idle(q);
    host_cq_hold_one[sqs[q].cqid] = 1;
    stale_place(q, cqs[sqs[q].cqid].entries - 1 + StaleBeyond);
    stale_fill_check(q, what);
  endtask

  task automatic stale_grant_round(input bit new_cq, input bit new_sq, input string what);
    hnv_fw_queue_cfg_reg_t cfg;
    tb_cmd cmd;
    int unsigned events_before, target, dropped;
    int index;
    longint unsigned base, opened, stamp;
    bit seen, held;

    // SQ 2 fills the host port, then SQ 1 is granted behind it
    host_ar_hold = 1;
    stale_place(2, 40);
    repeat (300) @(posedge vif.clk);
    cmd = build_rw(1, OpcRead, Ns512, stale_lba, 0, layout_default());
    cmd.abort_ok = 1;
    stale_lba++;
    host_submit(cmd);
    repeat (100) @(posedge vif.clk);

    // delete SQ 1
    events_before = fw_event_count(EvtSqDeleted);
    fw_queue_cmd(QopDeleteSq, 1, 0, '0);
    fw_delete_stamp[1] = lite_b_cycle;
    wait_event(EvtSqDeleted, events_before, StaleHoldLimit, held);
    opened = 0;
    if (!held) begin
      host_ar_hold = 0;
      opened = cycle;
      wait_event(EvtSqDeleted, events_before, MeetLimit, seen);
      if (!seen) tb_error($sformatf("%s: no EvtSqDeleted for SQ 1", what));
    end
    index = last_event(EvtSqDeleted);
    stamp = (index >= 0) ? fw_events[index].stamp : cycle;
    wait_sq_gone(1);
    dropped = forget_unfetched(1);
    model_drop_sq(1);
    if (held)
      $display("  %s: EvtSqDeleted %0d cycles after the Delete SQ B with AR held, %0d SQE dropped",
               what, stamp - fw_delete_stamp[1], dropped);
    else
      $display("  %s: EvtSqDeleted %0d cycles after AR opened, %0d SQE dropped", what,
               stamp - opened, dropped);

    // new queues through the window, as AR may still be held
    if (new_cq) begin
      events_before = fw_event_count(EvtCqDeleted);
      fw_queue_cmd(QopDeleteCq, 1, 0, '0);
      wait_event(EvtCqDeleted, events_before, MeetLimit, seen);
      if (!seen) tb_error($sformatf("%s: no EvtCqDeleted for CQ 1", what));
      model_drop_cq(1);
      base = queue_alloc(StaleCqEntries * CqeBytes);
      model_add_cq(1, base, StaleCqEntries, 1, 1);
      cfg = '0;
      cfg.size = 12'(StaleCqEntries - 1);
      cfg.id = 8'd1;
      cfg.ien = 1'b1;
      fw_queue_cmd(QopCreateCq, 1, base, cfg);
    end
    if (new_sq) begin
      target = new_cq ? 1 : 3;
      base = queue_alloc(StaleSqEntries * SqeBytes);
      model_add_sq(1, base, StaleSqEntries, target, 0);
      cfg = '0;
      cfg.size = 12'(StaleSqEntries - 1);
      cfg.id = 8'(target);
      cfg.burst = fw_sq_burst[2:0];
      fw_queue_cmd(QopCreateSq, 1, base, cfg);
      host_cq_hold_one[target] = 1;
      stale_place(1, StaleCqEntries - 1 + StaleBeyond);
    end
    repeat (50) @(posedge vif.clk);
    host_ar_hold = 0;

    host_wait_idle_except(1);
    if (new_sq) stale_fill_check(1, $sformatf("%s, new SQ 1", what));
  endtask

  task automatic test_stale_grant_delete();
    knobs_fast();
    bring_up();
    host_create_pair(1, StaleSqEntries, 1, 0, StaleCqEntries);
    host_create_pair(2, 64, 2);

    // CQ 1 again, filled by a new SQ 1
    stale_grant_round(1, 0, "CQ 1 created again");
    host_create_pair(1, StaleSqEntries, 1, 0, 0, 1);
    stale_fill(1, "CQ 1 created again, new SQ 1");

    // SQ 1 again on CQ 3, and the old CQ 1 filled by SQ 4
    stale_create_cq(3);
    stale_grant_round(0, 1, "SQ 1 created again on CQ 3");
    host_create_pair(4, StaleSqEntries, 1, 0, 0, 1);
    stale_fill(4, "SQ 1 created again on CQ 3, old CQ 1");
    stale_delete(0, 4);
    stale_delete(0, 1);
    stale_delete(1, 3);
    host_create_pair(1, StaleSqEntries, 1, 0, 0, 1);

    // both again
    stale_grant_round(1, 1, "CQ 1 and SQ 1 created again");
  endtask

  // Admin CQ head at 1 and an Asynchronous Event Request held at the
  // disable, then enable and Identify
  task automatic test_disable_admin_held();
    int unsigned acq_sizes[4] = '{32, 2, 4, 3};
    tb_cmd cmd;
    hnv_sqe_t sqe;
    longint unsigned rdy_low, start;
    knobs_fast();
    apply_reset();
    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    fw_hold_opcode = AdmAsyncEvent;
    foreach (acq_sizes[round]) begin
      host_enable(8, acq_sizes[round]);
      sqe = '0;
      sqe.cdw0.opcode = AdmIdentify;
      cmd = build_raw(0, sqe);
      host_submit(cmd);
      host_wait(cmd, MeetLimit);
      if (cmd.state != CmdDone) begin
        tb_error($sformatf("round %0d: Identify after enable did not complete", round));
        break;
      end
      start = cycle;
      while (cqs[0].db_head != 1 && cycle - start < MeetLimit) @(posedge vif.clk);
      if (cqs[0].db_head != 1) tb_error("admin CQ head doorbell never reached 1");

      sqe = '0;
      sqe.cdw0.opcode = AdmAsyncEvent;
      host_submit(build_raw(0, sqe));
      start = cycle;
      while (fw_held.size() == 0 && cycle - start < MeetLimit) @(posedge vif.clk);
      if (fw_held.size() == 0) tb_error("Asynchronous Event Request never reached firmware");

      host_disable(rdy_low);
      forget_all();
      disable_pending = 0;
      if (fw_held.size() != 0) tb_error("firmware still holds the request after the drain");
    end

    // I/O after the last enable
    host_enable(8, 2);
    host_create_pair(1, 16, 1);
    for (int unsigned i = 0; i < 8; i++) run_one(meet_cmd(1));
    check_full_credit(1);
    fw_hold_opcode = -1;
  endtask

  // Two-entry admin CQ with an Asynchronous Event Request held, then admin
  // commands that must be fetched and completed
  task automatic test_admin_cq_two_entries();
    tb_cmd held, cmd;
    hnv_sqe_t sqe;
    longint unsigned start;
    knobs_fast();
    apply_reset();
    start_processes();
    repeat (4) @(posedge vif.clk);
    fw_bring_up();
    fw_hold_opcode = AdmAsyncEvent;
    host_enable(8, 2);

    sqe = '0;
    sqe.cdw0.opcode = AdmAsyncEvent;
    held = build_raw(0, sqe);
    host_submit(held);
    start = cycle;
    while (fw_held.size() == 0 && cycle - start < MeetLimit) @(posedge vif.clk);
    if (fw_held.size() == 0) tb_error("Asynchronous Event Request never reached firmware");

    sqe = '0;
    sqe.cdw0.opcode = AdmIdentify;
    cmd = build_raw(0, sqe);
    host_submit(cmd);
    host_wait(cmd, MeetLimit);
    if (cmd.state != CmdDone) begin
      $display("  Identify behind the held request: state %s", cmd.state.name());
    end else begin
      host_create_pair(1, 16, 1);
      for (int unsigned i = 0; i < 4; i++) run_one(meet_cmd(1));
    end

    // firmware answers the request at last
    foreach (fw_held[i])
      fw_complete(fw_held[i].tag, fw_policy_status(0, fw_held[i].sqe),
                  fw_policy_dw0(0, fw_held[i].sqe));
    fw_held.delete();
    host_wait(held, MeetLimit);
    fw_hold_opcode = -1;
  endtask

  // Resume written while later reads of the halted SQ are still out, with
  // doorbells during the halt and a CQ whose credit cuts reads
  task automatic test_resume_before_reads_return();
    int unsigned slot, events_before, early;
    longint unsigned base;
    bit seen;
    knobs_fast();
    fw_auto_resume = 1;
    check_resume_order = 1;
    host_sqe_rd_lat_extra = 300;
    host_sqe_slow_sq = 1;
    bring_up();
    host_create_pair(1, 64, 1, 0, 20);
    host_create_pair(2, 64, 2);
    early = 0;
    for (int unsigned round = 0; round < 6; round++) begin
      slot = (sqs[1].tail + 8 * (round % 3) + round) % 64;
      base = sqs[1].base + slot * SqeBytes;
      host_errs.push_back('{lo: base, hi: base + SqeBytes, resp: round[0] ? AxiRespDecerr :
                            AxiRespSlverr, on_read: 1, on_write: 0});
      events_before = fw_event_count(EvtSqeFetchError);
      for (int unsigned i = 0; i < 32; i++) begin
        host_place(meet_cmd(1));
        if (unrung[1].size() >= 8) host_ring(1);
      end
      host_ring(1);
      place_reads(2, 8, 64'h8_0000 + 64'(round) * 64, 0);
      wait_event(EvtSqeFetchError, events_before, MeetLimit, seen);
      if (!seen) begin
        tb_error("no EvtSqeFetchError");
        continue;
      end
      if (sqe_reads_open_sq(1) != 0) early++;

      // doorbells while the SQ is halted
      for (int unsigned i = 0; i < 4; i++) begin
        host_place(meet_cmd(1));
        host_ring(1);
      end
      wait_event(EvtSqResumed, fw_event_count(EvtSqeFetchError) - 1, MeetLimit, seen);
      if (!seen) tb_error("no EvtSqResumed");
      wait_sq_idle(1);
    end
    $display("  %0d of 6 halts with later reads of the SQ still open", early);
    if (early == 0) tb_error("no resume was written before the later reads returned");
    check_full_credit(1);
    fw_auto_resume = 0;
    host_sqe_rd_lat_extra = 0;
    host_sqe_slow_sq = -1;
  endtask

  // URGENT SQ ON A SHARED CQ
  // The urgent SQ shares CQ 1 with eight loaded normal SQs whose commands
  // hold every slot of it, so the specification's urgent bound does not
  // apply and the figure is reported only.

  task automatic test_urgent_shared_cq();
    localparam int unsigned Normal = 32;
    localparam int unsigned Urgent = Normal + 1;
    int unsigned normal[$];
    int unsigned index, worst, cycles, held;
    tb_cmd cmd;
    longint unsigned start;
    index = seed_index();
    knobs_fast();
    be_lat_min = 4000;
    be_lat_max = 4000 + 400 * index;
    bring_up(1);
    host_create_pair(1, 64, 1, 1 + index % 3, 64);
    normal.push_back(1);
    for (int unsigned q = 2; q <= Normal; q++) begin
      host_create_pair(q, 64, q, 1 + (q + index) % 3, 64, (q <= 8) ? 1 : 0);
      normal.push_back(q);
    end
    host_create_pair(Urgent, 32, 1, QprioUrgent, 0, 1);
    load_stop = 0;
    load_depth = 40;
    fork
      load_flushes(normal);
    join_none

    // CQ 1 full of reservations and the normal pool nearly exhausted
    start = cycle;
    do begin
      repeat (100) @(posedge vif.clk);
      held = 0;
      foreach (cmd_live[k])
        if (cmd_live[k].sqid != 0 && cmd_live[k].sqid != Urgent && cmd_live[k].state == CmdFetched)
          held++;
    end while (held + 8 < NormalContexts - HnvDefaultCfg.urgent_ctx && cycle - start < 200000);
    $display("  %0d normal commands fetched after %0d cycles", held, cycle - start);

    worst = 0;
    for (int unsigned i = 0; i < 8; i++) begin
      cmd = build_rw(Urgent, OpcRead, Ns4k, 64'(i) * 8 + 64'(index) * 1024, 0, layout_default());
      host_submit(cmd);
      while (cmd.fetch_cycle == 0 && cycle - cmd.db_cycle < 60000) @(posedge vif.clk);
      if (cmd.fetch_cycle == 0) begin
        tb_error("urgent SQE on the shared CQ not fetched within 60,000 cycles");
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
    $display("METRIC urgent_shared_cq_fetch_cycles %0d seed_index %0d", worst, index);
  endtask

  // DELETION AGAINST A FULL EVENT QUEUE
  // Refused doorbells fill the event queue and the doorbell check queue
  // behind it while firmware takes no event, which the first lost doorbell
  // event shows. A finished SQ deletion must then wait for room instead of
  // losing its EvtSqDeleted.

  localparam int unsigned RoomNoQueue = 100;        // doorbells here raise EvtDoorbellReg
  localparam int unsigned RoomDoorbellEvents = 4;   // held by the doorbell check queue
  localparam int unsigned RoomHold = 2000;          // cycles the deletion waits for room

  task automatic test_finish_full_event_queue();
    bit [31:0] status, count;
    longint unsigned stamp;
    int unsigned rings, refused_before, deleted_before, kept;
    bit seen;
    knobs_fast();
    bring_up();
    host_create_pair(1, 16, 1);
    host_submit(meet_cmd(1));
    wait_sq_idle(1);

    // both queues full
    fw_event_hold = 1;
    repeat (100) @(posedge vif.clk);
    refused_before = fw_event_count(EvtDoorbellReg);
    deleted_before = fw_event_count(EvtSqDeleted);
    rings = 0;
    do begin
      ring_sq(RoomNoQueue, 1, 0, stamp);
      rings++;
      repeat (4) @(posedge vif.clk);
      fw_read(FwStatus, status);
    end while (!status[FwStatusEvtLostBit] && rings < 2 * HnvDefaultCfg.event_fifo_entries);
    if (!status[FwStatusEvtLostBit])
      tb_error($sformatf("no doorbell event lost after %0d refused doorbells", rings));
    fw_write(FwStatus, 32'd1 << FwStatusEvtLostBit);

    // the deletion waits for room
    fw_queue_cmd(QopDeleteSq, 1, 0, '0);
    repeat (RoomHold) @(posedge vif.clk);
    fw_read(FwEvtCount, count);
    if (count != HnvDefaultCfg.event_fifo_entries)
      tb_error($sformatf("FwEvtCount reads %0d while the deletion waits, expected %0d", count,
                         HnvDefaultCfg.event_fifo_entries));
    fw_read(FwStatus, status);
    if (status[FwStatusEvtLostBit])
      tb_error("FwStatus bit 5 set while the SQ deletion waited for event room");
    if (fw_event_count(EvtSqDeleted) != deleted_before)
      tb_error("EvtSqDeleted taken while firmware took no event");

    // firmware makes room, and the deletion event comes last
    fw_event_hold = 0;
    wait_event(EvtSqDeleted, deleted_before, MeetLimit, seen);
    if (!seen) begin
      tb_error("no EvtSqDeleted for SQ 1 after firmware took the queued events");
    end else begin
      if (fw_events[last_event(EvtSqDeleted)].event_word.arg != 24'd1)
        tb_error($sformatf("EvtSqDeleted argument %h, expected 1",
                           fw_events[last_event(EvtSqDeleted)].event_word.arg));
      if (last_event(EvtDoorbellReg) > last_event(EvtSqDeleted))
        tb_error("a doorbell event queued before the deletion came after EvtSqDeleted");
    end
    kept = fw_event_count(EvtDoorbellReg) - refused_before;
    $display("  %0d refused doorbells, %0d events kept", rings, kept);
    if (kept != HnvDefaultCfg.event_fifo_entries + RoomDoorbellEvents)
      tb_error($sformatf("%0d doorbell events kept, expected %0d", kept,
                         HnvDefaultCfg.event_fifo_entries + RoomDoorbellEvents));
    model_drop_sq(1);
  endtask

  // DISPATCH

  task automatic run_test_queues(input string name, output bit found);
    found = 1;
    case (name)
      "sq_doorbell_meets_fetch": test_sq_doorbell_meets_fetch();
      "cq_doorbell_meets_cqe": test_cq_doorbell_meets_cqe();
      "delete_meets_traffic": test_delete_meets_traffic();
      "halt_meets_doorbell": test_halt_meets_doorbell();
      "halt_meets_grant": test_halt_meets_grant();
      "sq_stop_late_reads": test_sq_stop_late_reads();
      "halt_rready_low": test_halt_rready_low();
      "doorbell_wrap_sizes": test_doorbell_wrap_sizes();
      "cq_full_1024": test_cq_full_1024();
      "doorbells_all_queues": test_doorbells_all_queues();
      "credit_fetch_error": test_credit_fetch_error();
      "stale_grant_delete": test_stale_grant_delete();
      "disable_admin_held": test_disable_admin_held();
      "admin_cq_two_entries": test_admin_cq_two_entries();
      "resume_before_reads_return": test_resume_before_reads_return();
      "urgent_shared_cq": test_urgent_shared_cq();
      "finish_full_event_queue": test_finish_full_event_queue();
      default: found = 0;
    endcase
  endtask
