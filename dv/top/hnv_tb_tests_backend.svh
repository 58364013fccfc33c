  // BACK END THAT TAKES NO COMMAND

  localparam int unsigned StallIoCommands = HnvDefaultCfg.num_ctx - HnvDefaultCfg.admin_ctx -
                                            HnvDefaultCfg.urgent_ctx;
  localparam int unsigned HostCommandLimit = 200000;
  localparam int unsigned StallReleaseCycles = 50000;

  function automatic int unsigned count_in_state(tb_cmd cmds[$], cmd_state_e state);
    int unsigned count;
    count = 0;
    foreach (cmds[i]) if (cmds[i].state == state) count++;
    return count;
  endfunction

  function automatic int unsigned count_completed(tb_cmd cmds[$]);
    return count_in_state(cmds, CmdCqeWritten) + count_in_state(cmds, CmdDone);
  endfunction

  // Returns once no SQE read has been issued for quiet cycles in a row
  task automatic wait_fetch_settled(tb_cmd cmds[$], input int unsigned quiet);
    int unsigned seen, still;
    seen = 0;
    still = 0;
    while (still < quiet && vif.rst_n) begin
      repeat (100) @(posedge vif.clk);
      if (count_in_state(cmds, CmdSubmitted) == 0) break;
      if (cmds.size() - count_in_state(cmds, CmdSubmitted) == seen) begin
        still += 100;
      end else begin
        seen = cmds.size() - count_in_state(cmds, CmdSubmitted);
        still = 0;
      end
    end
  endtask

  task automatic place_stall_load(input int unsigned q, input int unsigned count,
                                  input longint unsigned first_lba, input bit mixed,
                                  ref tb_cmd cmds[$]);
    tb_cmd cmd;
    layout_t layout;
    int unsigned pick;
    for (int unsigned i = 0; i < count; i++) begin
      if (mixed) begin
        layout = layout_random();
        pick = urange(0, 9);
        if (pick == 0) cmd = build_flush(q, Ns4k);
        else
          cmd = build_rw(q, (pick <= 5) ? OpcRead : OpcWrite, Ns4k, first_lba + 16 * i,
                         urange(0, 15), layout);
      end else begin
        cmd = build_rw(q, i[0] ? OpcWrite : OpcRead, Ns4k, first_lba + i, 0, layout_default());
      end
      host_place(cmd);
      cmds.push_back(cmd);
      if (unrung[q].size() >= 8) host_ring(q);
    end
    host_ring(q);
  endtask

  task automatic test_admin_behind_stalled_backend();
    tb_cmd io_cmds[$];
    tb_cmd routed[$];
    hnv_sqe_t sqe;
    longint unsigned start;

    knobs_fast();
    bring_up();
    host_create_pair(1, 1024, 1);
    host_create_pair(2, 64, 2);

    // I/O load on a stalled back end
    be_cmd_ready_pct = 0;
    place_stall_load(1, StallIoCommands, 64'h1000, 0, io_cmds);
    wait_fetch_settled(io_cmds, 4000);
    $display("  %0d of %0d I/O commands fetched with the back end stalled",
             io_cmds.size() - count_in_state(io_cmds, CmdSubmitted), io_cmds.size());

    // routed admin and I/O commands
    sqe = '0;
    sqe.cdw0.opcode = AdmGetFeatures;
    sqe.cdw10 = 32'h7;
    routed.push_back(build_raw(0, sqe));
    routed.push_back(build_flush(2, NsidBroadcast));
    foreach (routed[i]) begin
      if (!routed[i].routed)
        tb_error($sformatf("%s: not predicted as routed", routed[i].describe()));
      host_submit(routed[i]);
    end

    start = cycle;
    while (count_in_state(routed, CmdDone) < routed.size() && cycle - start <= HostCommandLimit &&
           vif.rst_n)
      @(posedge vif.clk);
    foreach (routed[i]) begin
      if (routed[i].state != CmdDone)
        tb_error($sformatf({"%s: no completion within %0d cycles with the back end stalled ",
                            "(state %s, popped by firmware %0d). No latency is specified for ",
                            "routed commands, so the host driver's per-command limit applies."},
                           routed[i].describe(), HostCommandLimit, routed[i].state.name(),
                           routed[i].fw_pop_cycle != 0));
      else
        $display("  %s done %0d cycles after its doorbell", routed[i].describe(),
                 routed[i].cqe_cycle - routed[i].db_cycle);
    end
    if (count_completed(io_cmds) != 0)
      tb_error($sformatf("%0d I/O commands completed while the back end took no command",
                         count_completed(io_cmds)));

    // release
    be_cmd_ready_pct = 100;
    host_wait_idle();
  endtask

  task automatic test_backend_stall_release();
    tb_cmd cmds[$];
    tb_cmd with_backend[$];
    tb_cmd without_backend[$];
    int unsigned ready_pct;

    knobs_stress();
    ready_pct = be_cmd_ready_pct;
    bring_up();
    host_create_pair(1, 128, 1);
    host_create_pair(2, 128, 2);

    // load both SQs while the back end takes nothing
    be_cmd_ready_pct = 0;
    place_stall_load(1, 100, 64'h10_0000, 1, cmds);
    place_stall_load(2, 100, 64'h20_0000, 1, cmds);
    repeat (StallReleaseCycles) @(posedge vif.clk);

    foreach (cmds[i]) begin
      if (!cmds[i].exp_backend) without_backend.push_back(cmds[i]);
      else with_backend.push_back(cmds[i]);
    end
    $display("  %0d of %0d commands fetched after %0d stalled cycles, %0d need no back end",
             cmds.size() - count_in_state(cmds, CmdSubmitted), cmds.size(), StallReleaseCycles,
             without_backend.size());
    if (count_completed(with_backend) != 0)
      tb_error($sformatf("%0d commands for the back end completed while it took no command",
                         count_completed(with_backend)));
    foreach (with_backend[i])
      if (with_backend[i].be_seen)
        tb_error($sformatf("%s: reached the stalled back end", with_backend[i].describe()));

    // release
    be_cmd_ready_pct = ready_pct;
    host_wait_idle();
  endtask

  // SMALL TRANSFER INTAKE
  // Eight 4 KiB commands with their data in PRP1, cut by the back end into
  // transfers of 4 to 100 bytes with four open per tag. The intake interval is
  // the mean spacing of request handshakes, taken after the first 64 and
  // before the last 64, while every tag still has transfers to offer. The
  // bound is the walk of one such transfer.

  task automatic test_small_xfers(input bit [7:0] opcode);
    localparam int unsigned Commands = 8;
    localparam int unsigned Margin = 64;
    localparam int unsigned WalkCycles = 4;
    tb_cmd cmds[$];
    longint unsigned taken[$];
    int unsigned count;
    real interval;
    string direction;
    knobs_fast();
    be_xfer_min = 4;
    be_xfer_max = 100;
    be_xfer_open_max = 4;
    bring_up();
    host_create_pair(1, 64, 1);
    xfer_log.delete();
    xfer_log_on = 1;
    for (int unsigned i = 0; i < Commands; i++) begin
      cmds.push_back(build_rw(1, opcode, Ns4k, 64'h1000 + 64'(i), 0, layout_default()));
      host_place(cmds[$]);
    end
    host_ring(1);
    foreach (cmds[i]) host_wait(cmds[i]);
    xfer_log_on = 0;
    foreach (xfer_log[i]) taken.push_back(xfer_log[i].taken);
    xfer_log.delete();
    taken.sort();
    count = taken.size();
    if (count < 4 * Margin) begin
      tb_error($sformatf("only %0d transfers taken", count));
      return;
    end
    interval = real'(taken[count-Margin-1] - taken[Margin]) / real'(count - 2 * Margin - 1);
    direction = (opcode == OpcRead) ? "read" : "write";
    $display("METRIC small_xfer_%s_cycles_per_transfer %0.2f over %0d transfers, bound %0d",
             direction, interval, count - 2 * Margin, WalkCycles);
    if (interval > real'(WalkCycles))
      tb_error($sformatf("small transfers taken every %0.2f cycles, bound %0d", interval,
                         WalkCycles));
  endtask

  // DISPATCH

  task automatic run_test_backend(input string name, output bit found);
    found = 1;
    case (name)
      "admin_behind_stalled_backend": test_admin_behind_stalled_backend();
      "backend_stall_release": test_backend_stall_release();
      "small_xfers_read": test_small_xfers(OpcRead);
      "small_xfers_write": test_small_xfers(OpcWrite);
      default: found = 0;
    endcase
  endtask
