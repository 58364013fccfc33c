  // DISABLE WITH FIRMWARE TRANSFERS QUEUED

  localparam longint unsigned Kib = 1024;
  localparam int unsigned DrainXferWait = 200000;  // cycles for the transfers to start moving

  bit              drain_watch;           // the data write monitor runs
  longint unsigned drain_write_open_last; // latest cycle with a host data write without B

  task automatic watch_data_writes();
    drain_write_open_last = 0;
    drain_watch = 1;
    fork
      while (drain_watch) begin
        @(posedge vif.clk);
        if (host_writes_open != 0) drain_write_open_last = cycle;
      end
    join_none
  endtask

  // Three transfers that cover the 1 MiB command, lengths in KiB
  function automatic void drain_xfer_plan(tb_fw_plan plan, bit behind);
    longint unsigned lengths[$];
    longint unsigned offset;
    if (behind) lengths = '{128, 832, 64};
    else lengths = '{896, 64, 64};
    offset = 0;
    foreach (lengths[i]) begin
      plan.xfers.push_back(fw_xfer_make(offset * Kib, lengths[i] * Kib, XferOk));
      offset += lengths[i];
    end
  endfunction

  // A 1 MiB Read or Write on a namespace routed to firmware, its PRP list on
  // three pages. Firmware fetches the descriptors and sends three transfers
  // at once. The host disables while the first one moves data. With behind
  // set the first is short and the large one waits behind it at the walker.
  // Firmware answers EvtDisable as its procedure says, so the drain
  // acknowledge follows the EvtXferDone of all three.

  task automatic test_disable_fw_xfer(input bit to_device, input bit behind);
    tb_cmd cmd;
    tb_fw_plan plan;
    layout_t layout;
    longint unsigned first_len, moved_base, moved, trigger, last_answer, last_rsp;
    int unsigned sent_before, events_before, answers, waited;
    bit [7:0] opcode;
    string last_kind;

    knobs_fast();
    host_rd_lat_min = 20;
    host_rd_lat_max = 300;
    host_b_lat_min = 20;
    host_b_lat_max = 400;
    host_reorder = 1;
    host_ready_pct = 80;
    buf_rd_lat_max = 8;
    buf_b_lat_max = 8;
    bring_up();
    host_create_pair(1, 64, 1);
    fw_route_namespace(Ns4k, 1);
    opcode = to_device ? OpcWrite : OpcRead;

    // 100 to 120 list slots per page, so the 255 entries take three pages
    layout = layout_default();
    layout.list_off = PageBytes - 8 * urange(100, 120);
    layout.chain_off = PageBytes - 8 * urange(100, 120);
    cmd = route_rw(1, opcode, Ns4k, 64'h2_0000, 255, layout);
    plan = fw_plan_status(cmd, status_of(SctGeneric, ScSuccess), 32'hd7a1_0001);
    plan.fetch_len = cmd.data_len;
    plan.to_device = to_device;
    plan.pipelined = 1;
    drain_xfer_plan(plan, behind);
    first_len = plan.xfers[0].length;
    trigger = behind ? urange(4, 32) * Kib : urange(16, 96) * Kib;

    // start of the first transfer's data
    sent_before = fw_xfers_sent;
    events_before = fw_events.size();
    moved_base = host_data_bytes;
    fw_submit(cmd, plan, plan.status);
    waited = 0;
    while (!(fw_xfers_sent == sent_before + 3 && host_data_bytes - moved_base >= trigger) &&
           waited < DrainXferWait) begin
      @(posedge vif.clk);
      waited++;
    end
    moved = host_data_bytes - moved_base;
    answers = 0;
    for (int i = events_before; i < fw_events.size(); i++)
      if (fw_events[i].event_word.code == EvtXferDone) answers++;
    $display("  at the disable: %0d of 3 transfers sent, %0d of %0d KiB moved, %0d %s",
             fw_xfers_sent - sent_before, moved / Kib, first_len / Kib, host_writes_open,
             "host data writes without B");
    if (fw_xfers_sent != sent_before + 3 || moved < trigger || moved >= first_len || answers != 0)
      tb_error("the first transfer was not moving data with the other two queued");

    // every transfer ends aborted, and the command is dropped
    foreach (plan.xfers[i]) plan.xfers[i].exp_status = XferAborted;
    plan.dropped = 1;
    watch_data_writes();
    disable_and_measure();
    drain_watch = 0;

    // answers, all taken before the drain acknowledge
    for (int i = 0; i < 2000 && !plan.done; i++) @(posedge vif.clk);
    if (!plan.done) tb_error($sformatf("%s: firmware plan did not finish", cmd.describe()));
    answers = 0;
    last_answer = 0;
    for (int i = events_before; i < fw_events.size(); i++)
      if (fw_events[i].event_word.code == EvtXferDone &&
          fw_events[i].event_word.arg[9:0] == plan.tag[9:0]) begin
        answers++;
        last_answer = fw_events[i].stamp;
      end
    $display("METRIC disable_fw_xfer_answer_cycles %0d (%s)",
             last_answer > disable_stamp ? last_answer - disable_stamp : 0,
             "B of CC.EN = 0 to the last EvtXferDone taken");
    if (answers != 3) tb_error($sformatf("%0d EvtXferDone events for tag %0d, expected 3", answers,
                                         plan.tag));
    if (last_answer >= fw_ack_cycle)
      tb_error($sformatf("last EvtXferDone taken in cycle %0d, drain acknowledge B in cycle %0d",
                         last_answer, fw_ack_cycle));

    // T_drain needs a CSTS poll after the last response owed
    last_rsp = last_owed_response();
    last_kind = (last_rsp == fw_ack_cycle) ? "drain acknowledge" : "port response";
    $display("  last response owed in cycle %0d (%s), RDY = 0 read with its AR %0d cycles later",
             last_rsp, last_kind,
             disable_rdy_low_ar > last_rsp ? disable_rdy_low_ar - last_rsp : 0);
    if (disable_rdy_low_ar <= last_rsp)
      tb_error("no CSTS poll after the last response owed, so T_drain was not checked");
    if (drain_write_open_last > disable_rdy_low_ar)
      tb_error($sformatf("host data write without B in cycle %0d, RDY = 0 read at AR cycle %0d",
                         drain_write_open_last, disable_rdy_low_ar));
    forget_all();
    disable_pending = 0;

    // the tag, the descriptor pool and the walker serve the same command again
    host_enable();
    host_create_pair(1, 64, 1);
    cmd = route_rw(1, opcode, Ns4k, 64'h3_0000, 255, layout);
    fw_run_data(cmd, 262144, 0);
  endtask

  task automatic run_test_drain(input string name, output bit found);
    found = 1;
    case (name)
      "disable_fw_xfer_read": test_disable_fw_xfer(0, 0);
      "disable_fw_xfer_write": test_disable_fw_xfer(1, 0);
      "disable_fw_xfer_queued": test_disable_fw_xfer(0, 1);
      default: found = 0;
    endcase
  endtask
