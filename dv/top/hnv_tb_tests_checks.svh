  // BOUND CHECKS

  localparam int unsigned TimerScanBound = 131;  // T_timer
  localparam int unsigned TimerCreditSlack = 1;  // CQE B to its credit
  localparam int unsigned PhaseSlack = 3;        // stated cycle, and reset release seen here
  localparam int unsigned CreditFetchBound = 256 - 3 + 134;  // head doorbell to SQE AR
  localparam int unsigned CreditLateBound = 2 + 134 + 6 + 127 * 7 + 7;  // same, 128 CQs at once

  // Credits whose B lies in [from, to], on vectors 1 to 128
  function automatic int unsigned credits_between(longint unsigned from, longint unsigned to);
    int unsigned count;
    count = 0;
    foreach (credit_log[i])
      if (credit_log[i].stamp >= from && credit_log[i].stamp <= to) count++;
    return count;
  endfunction

  // DRAIN WORST CASE
  // Descriptor reads are held until well after the disable, so the last beat
  // of a list read is the last response owed. Each list ends its first read
  // with a chain entry at the page end, and many list commands wait behind it,
  // so their results can queue ahead of the last one on the way to idle.

  task automatic test_drain_worst();
    layout_t layout;
    tb_cmd cmds[$];
    int unsigned waiting, last_waiting, quiet;
    knobs_fast();
    bring_up();
    for (int unsigned q = 1; q <= 4; q++) host_create_pair(q, 64, q);

    host_desc_rd_release = cycle + 8000;
    layout = layout_default();
    layout.list_off = 4096 - 8 * 8;
    for (int unsigned i = 0; i < 24; i++) begin
      cmds.push_back(build_rw(1 + i % 4, OpcRead, Ns4k, 64'h3_0000 + 64 * i, 15, layout));
      host_place(cmds[i]);
    end
    for (int unsigned q = 1; q <= 4; q++) host_ring(q);

    // list commands fetched and held before the back end
    last_waiting = 0;
    quiet = 0;
    while (quiet < 500 && cycle + 2000 < host_desc_rd_release) begin
      @(posedge vif.clk);
      waiting = 0;
      foreach (cmds[i]) if (cmds[i].fetch_cycle != 0 && !cmds[i].be_seen) waiting++;
      if (waiting != last_waiting) quiet = 0;
      else quiet++;
      last_waiting = waiting;
    end
    $display("  %0d list commands held before the back end, %0d descriptor reads open", waiting,
             desc_reads_open);
    if (desc_reads_open == 0) tb_error("no descriptor read open at the disable");
    if (waiting < 7)
      tb_error($sformatf("only %0d list commands held, seven are needed for six results ahead",
                         waiting));

    disable_and_measure();
    if (last_desc_rsp != last_owed_response())
      tb_error("the last response owed was not a descriptor read");
    forget_all();
    disable_pending = 0;
    host_desc_rd_release = 0;

    host_enable();
    host_create_pair(1, 64, 1);
    place_reads(1, 8, 64'h4_0000, 1);
  endtask

  // LATE SQ CREDIT FLAG
  // Every CQ has two entries, so one unreleased CQE leaves it no credit. The
  // next SQE of each SQ waits for its CQ, and the host then releases all CQs
  // with back-to-back head doorbells. With only_last set, only the SQ of the
  // last CQ released has an SQE waiting, so no other grant goes before it and
  // its fetch shows the delay of the credit flags alone, and it must come
  // within CreditFetchBound of the head doorbell handshake. With all SQs
  // waiting, every SQ's fetch must come within CreditLateBound of its own
  // CQ's head doorbell. Host reads answer after one cycle, well inside the
  // round trip that bound assumes.

  task automatic test_credit_flag_late(input bit only_last);
    localparam int unsigned Pairs = 128;
    tb_cmd first[Pairs+1], second[Pairs+1];
    longint unsigned stamp_was[Pairs+1], released[Pairs+1];
    longint unsigned worst, spread_lo, spread_hi, delay;
    int unsigned worst_q, pending, bound;
    knobs_fast();
    bring_up();
    for (int unsigned q = 1; q <= Pairs; q++) begin
      host_cq_hold_one[q] = 1;
      host_create_pair(q, 8, 0, 0, 2, 0, 0);
    end

    for (int unsigned q = 1; q <= Pairs; q++) begin
      first[q] = build_rw(q, OpcRead, Ns512, 64'h5_0000 + 8 * q, 0, layout_default());
      host_submit(first[q]);
    end
    for (int unsigned c = 0; c < 20000; c++) begin
      pending = 0;
      for (int unsigned q = 1; q <= Pairs; q++) if (cqs[q].arrived == 0) pending++;
      if (pending == 0) break;
      @(posedge vif.clk);
    end
    if (pending != 0) tb_error($sformatf("%0d CQs did not receive their first CQE", pending));

    for (int unsigned q = (only_last ? Pairs : 1); q <= Pairs; q++) begin
      second[q] = build_rw(q, OpcRead, Ns512, 64'h6_0000 + 8 * q, 0, layout_default());
      host_submit(second[q]);
    end
    repeat (2000) @(posedge vif.clk);
    for (int unsigned q = (only_last ? Pairs : 1); q <= Pairs; q++)
      if (second[q].fetch_cycle != 0)
        tb_error($sformatf("SQ %0d fetched with its CQ of two entries holding a CQE", q));

    for (int unsigned q = 1; q <= Pairs; q++) begin
      stamp_was[q] = cqs[q].db_stamp;
      released[q] = 0;
    end
    for (int unsigned q = 1; q <= Pairs; q++) host_cq_hold_one[q] = 0;
    for (int unsigned c = 0; c < 20000; c++) begin
      pending = 0;
      for (int unsigned q = 1; q <= Pairs; q++) begin
        if (released[q] == 0 && cqs[q].db_stamp != stamp_was[q]) released[q] = cqs[q].db_stamp;
        if (released[q] == 0 || second[q] != null && second[q].fetch_cycle == 0) pending++;
      end
      if (pending == 0) break;
      @(posedge vif.clk);
    end

    worst = 0;
    worst_q = 0;
    spread_lo = 0;
    spread_hi = 0;
    for (int unsigned q = 1; q <= Pairs; q++) begin
      if (spread_lo == 0 || released[q] < spread_lo) spread_lo = released[q];
      if (released[q] > spread_hi) spread_hi = released[q];
      if (second[q] == null) continue;
      if (released[q] == 0 || second[q].fetch_cycle == 0) begin
        tb_error($sformatf("SQ %0d: no SQE fetch after its CQ head doorbell", q));
        continue;
      end
      if (second[q].fetch_cycle <= released[q]) begin
        tb_error($sformatf("SQ %0d fetched in cycle %0d, before its CQ head doorbell in %0d", q,
                           second[q].fetch_cycle, released[q]));
        continue;
      end
      delay = second[q].fetch_cycle - released[q];
      if (delay > worst) begin
        worst = delay;
        worst_q = q;
      end
    end
    $display("  %0d CQ head doorbells within %0d cycles", Pairs, spread_hi - spread_lo);
    $display("METRIC credit_flag_fetch_cycles%s %0d (SQ %0d, head doorbell to SQE fetch AR)",
             only_last ? "_last" : "", worst, worst_q);
    bound = only_last ? CreditFetchBound : CreditLateBound;
    if (worst > bound)
      tb_error($sformatf("SQ %0d fetched %0d cycles after its CQ head doorbell, bound %0d",
                         worst_q, worst, bound));
    foreach (second[q]) if (second[q] != null) host_wait(second[q]);
  endtask

  // TIMER EXPIRY IN A RUN OF CREDITS
  // A timer request first places the prescaler tick to within T_timer, and
  // the tick must agree with a prescaler counting from the release of reset.
  // Vector 1 is then given a timer of two units whose expiry falls inside a
  // run of Flush completions on vectors 2 to 9, each of which takes a read of
  // the vector table from the scan.

  task automatic test_timer_in_credits();
    tb_cmd probe, timed;
    tb_cmd flushes[$];
    longint unsigned tick_lo, tick_hi, expiry_lo, expiry_hi, start_hi, request, limit, due_cycle;
    longint unsigned response_to_b, released, phase_tick, probe_b, timed_b;
    int unsigned count_was, others_was, run, credits, units;
    knobs_fast();
    released = cycle + 16;
    bring_up();
    for (int unsigned q = 1; q <= 9; q++) host_create_pair(q, 64, q);
    for (int unsigned v = 2; v <= 9; v++) fw_program_vector(v, 255, 255, 0);

    // prescaler phase
    fw_program_vector(1, 255, 1, 0);
    count_was = msix_count[1];
    probe = build_flush(1, Ns4k);
    run_one(probe);
    for (int unsigned c = 0; c < 2 * CyclesPer100us && msix_count[1] == count_was; c++)
      @(posedge vif.clk);
    if (msix_count[1] == count_was) begin
      tb_error("timer of one unit raised no MSI-X on vector 1");
      return;
    end
    host_cqe_b(probe, probe_b);
    if (!probe.cqe_b_seen()) return;
    request = msix_last[1];
    tick_hi = request - 1;
    tick_lo = request - TimerScanBound - credits_between(probe_b + 1, request);
    if (tick_lo <= probe_b) tick_lo = probe_b + 1;
    if (request > probe_b + TimerCreditSlack + CyclesPer100us + TimerScanBound +
                  credits_between(probe_b, request))
      tb_error($sformatf("timer of one unit fired %0d cycles after the CQE B", request - probe_b));
    response_to_b = probe_b - probe.be_crsp_cycle;

    // the prescaler counts from the release of reset, a cycle either way
    phase_tick = released + (tick_hi - released + CyclesPer100us / 2) / CyclesPer100us *
        CyclesPer100us;
    if (phase_tick + PhaseSlack < tick_lo || phase_tick > tick_hi + PhaseSlack)
      tb_error($sformatf("prescaler tick between cycles %0d and %0d, expected at %0d", tick_lo,
                         tick_hi, phase_tick));
    if (phase_tick > tick_lo + PhaseSlack) tick_lo = phase_tick - PhaseSlack;
    if (phase_tick + PhaseSlack < tick_hi) tick_hi = phase_tick + PhaseSlack;
    $display("  prescaler tick between cycles %0d and %0d, command response to CQE B %0d cycles",
             tick_lo, tick_hi, response_to_b);

    // timed CQE half a unit after a tick
    units = 2;
    fw_program_vector(1, 255, units, 0);
    while ((cycle - tick_hi) % CyclesPer100us != CyclesPer100us / 2) @(posedge vif.clk);
    timed = build_flush(1, Ns4k);
    count_was = msix_count[1];
    run_one(timed);
    host_cqe_b(timed, timed_b);
    if (!timed.cqe_b_seen()) return;
    start_hi = timed_b + TimerCreditSlack;
    expiry_lo = tick_lo;
    expiry_hi = tick_hi;
    while (expiry_hi <= start_hi) begin
      expiry_lo += CyclesPer100us;
      expiry_hi += CyclesPer100us;
    end
    if (expiry_lo <= start_hi) tb_error("timed CQE too close to a prescaler tick");
    expiry_lo += longint'(units - 1) * CyclesPer100us;
    expiry_hi += longint'(units - 1) * CyclesPer100us;

    // run of credits across the expiry
    due_cycle = expiry_lo - 40 - response_to_b;
    be_due_at = due_cycle;
    for (int unsigned i = 0; i < 128; i++) begin
      flushes.push_back(build_flush(2 + i % 8, Ns4k));
      host_place(flushes[i]);
    end
    while (cycle + 6000 < due_cycle) @(posedge vif.clk);
    for (int unsigned q = 2; q <= 9; q++) host_ring(q);
    others_was = 0;
    for (int unsigned v = 2; v <= 9; v++) others_was += msix_count[v];

    limit = expiry_hi + 4000;
    while (msix_count[1] == count_was && cycle < limit) @(posedge vif.clk);
    be_due_at = 0;
    if (msix_count[1] == count_was) begin
      tb_error($sformatf("timer of %0d units raised no MSI-X on vector 1", units));
      return;
    end
    request = msix_last[1];
    run = 0;
    for (int unsigned v = 2; v <= 9; v++) run += msix_count[v];
    if (run != others_was) tb_error("another vector requested inside the window");
    run = credits_between(expiry_lo - TimerCreditSlack, expiry_hi + TimerScanBound);
    credits = credits_between(expiry_lo - TimerCreditSlack, request);
    $display("  expiry between cycles %0d and %0d, %0d credits around it", expiry_lo, expiry_hi,
             run);
    if (run == 0) tb_error("the run of credits missed the timer expiry");
    if (request <= expiry_lo)
      tb_error($sformatf("timer request in cycle %0d, before the expiry at %0d at the earliest",
                         request, expiry_lo));
    $display("METRIC timer_in_credits_cycles %0d (expiry to request, T_timer + N = %0d + %0d)",
             request > expiry_hi ? request - expiry_hi : 0, TimerScanBound, credits);
    if (request > expiry_hi + TimerScanBound + credits)
      tb_error($sformatf("timer request %0d cycles after the expiry, T_timer + N is %0d",
                         request - expiry_hi, TimerScanBound + credits));

    foreach (flushes[i]) host_wait(flushes[i]);
    for (int unsigned v = 2; v <= 9; v++) fw_program_vector(v, 255, 255, 1);
  endtask

  // BACK-END TWINS
  // Reads with equal back-end fields on three SQs, each twin with its own
  // fault, answered by the back end in random order. Every CQE must carry the
  // status of its own command.

  task automatic test_backend_twins();
    layout_t layout;
    tb_cmd cmds[$];
    inject_e kinds[4] = '{InjNone, InjBuffer, InjBackend, InjHostData};
    knobs_fast();
    be_reorder = 1;
    be_lat_min = 20;
    be_lat_max = 400;
    be_xfer_min = 512;
    be_xfer_max = 4096;
    host_b_lat_max = 200;
    host_reorder = 1;
    bring_up();
    for (int unsigned q = 1; q <= 3; q++) host_create_pair(q, 64, q);
    for (int unsigned round = 0; round < 12; round++) begin
      for (int unsigned i = 0; i < 6; i++) begin
        layout = layout_default();
        layout.inject = kinds[(i + round) % 4];
        layout.sgl = (round % 3) == 1;
        layout.sgl_buckets = (round % 3) == 1 && i % 2 == 0;
        cmds.push_back(build_rw(1 + i % 3, OpcRead, Ns512, 64'h7000 + 64 * (round % 4), 15,
                                layout));
        host_place(cmds[$]);
      end
      for (int unsigned q = 1; q <= 3; q++) host_ring(q);
    end
    foreach (cmds[i]) host_wait(cmds[i]);
  endtask

  // DISPATCH

  task automatic run_test_checks(input string name, output bit found);
    found = 1;
    case (name)
      "drain_worst": test_drain_worst();
      "credit_flag_late": test_credit_flag_late(0);
      "credit_flag_last": test_credit_flag_late(1);
      "timer_in_credits": test_timer_in_credits();
      "backend_twins": test_backend_twins();
      default: found = 0;
    endcase
  endtask
