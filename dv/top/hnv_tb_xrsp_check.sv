// Transfer responses and EvtXferDone reads against the B of their host writes.
module hnv_tb_xrsp_check
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input hnv_lite_req_t reg_req_i,
    input hnv_lite_rsp_t reg_rsp_i,
    input hnv_host_req_t host_req_i,
    input hnv_host_rsp_t host_rsp_i,
    input hnv_be_req_t   be_req_i,
    input hnv_be_rsp_t   be_rsp_i
);

  class xrsp_xfer;
    int unsigned     tag;
    longint unsigned offset;
    longint unsigned length;
    longint unsigned serial;          // request order over both sources
    bit              firmware;
    bit              host_bound;
    tb_cmd           routed;          // routed command of a firmware transfer
    bit              answered;        // response valid, or EvtXferDone read
    longint unsigned answer_cycle;
    int unsigned     writes_open;     // AW taken, B not yet taken
    int unsigned     writes;
    longint unsigned last_b;          // cycle of the latest B of its writes
    longint unsigned last_w;          // cycle of the latest W beat of its writes
    bit              waits_at_abort;  // writes without B when abort_all rose
  endclass

  class xrsp_list;
    xrsp_xfer q[$];
  endclass

  class xrsp_tag;
    longint unsigned key;
    bit              host_bound;
    bit              crsp_done;
    xrsp_xfer        open[$];         // oldest first, as the responses come
    xrsp_xfer        closed[$];
    xrsp_xfer        firmware[$];     // firmware transfers on this back-end command
  endclass

  class xrsp_write;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    bit              data;
    xrsp_xfer        xfer;
  endclass

  xrsp_tag         tags[int unsigned];
  int unsigned     key_tags[longint unsigned][$];
  xrsp_write       by_id[int unsigned];
  xrsp_write       w_order[$];
  hnv_host_w_t     w_beats[$];

  int unsigned     answered_count;
  int unsigned     answered_with_writes;
  int unsigned     writes_attributed;
  int unsigned     writes_ambiguous;
  int unsigned     writes_backend;
  int unsigned     aborted_after_b;
  bit              abort_seen;
  longint unsigned next_serial;

  // firmware transfers
  xrsp_list        fw_waiting[int unsigned];  // by tag, EvtXferDone not yet read
  xrsp_list        fw_of_cmd[int unsigned];   // by command id, routed commands only
  tb_cmd           routed_tag[int unsigned];  // tag to routed command, from the FIFO reads
  int unsigned     fw_sent;
  int unsigned     fw_done_read;
  int unsigned     fw_done_host;
  int unsigned     fw_done_with_writes;
  int unsigned     fw_done_error;             // with host writes and a status other than OK
  int unsigned     fw_done_early;             // read sooner after the last B than that B after the last W
  longint unsigned fw_done_closest = '1;      // fewest cycles from the last B to the read
  int unsigned     fw_writes_routed;
  int unsigned     fw_writes_attributed;
  int unsigned     fw_writes_ambiguous;

  // TAG RECORDS

  function automatic void drop_tag(int unsigned tag);
    longint unsigned key;
    if (!tags.exists(tag)) return;
    key = tags[tag].key;
    if (key_tags.exists(key)) begin
      foreach (key_tags[key][i])
        if (key_tags[key][i] == tag) begin
          key_tags[key].delete(i);
          break;
        end
      if (key_tags[key].size() == 0) key_tags.delete(key);
    end
    tags.delete(tag);
  endfunction

  function automatic void take_command(hnv_be_cmd_t request);
    xrsp_tag entry;
    drop_tag(request.tag);
    entry = new();
    entry.key = be_key(request.opcode, request.nsid, request.slba, request.nlb);
    entry.host_bound = request.opcode == OpcRead;
    tags[request.tag] = entry;
    key_tags[entry.key].push_back(request.tag);
    routed_tag.delete(request.tag);
  endfunction

  // A request for a tag without a command is kept too, so that its response
  // pops the right entry.
  function automatic void take_request(hnv_be_xfer_t request);
    xrsp_xfer xfer;
    if (!tags.exists(request.tag)) begin
      tags[request.tag] = new();
      tags[request.tag].key = '1;
    end
    xfer = new();
    xfer.tag = request.tag;
    xfer.offset = request.offset;
    xfer.length = request.length;
    xfer.serial = next_serial++;
    xfer.host_bound = tags[request.tag].host_bound;
    tags[request.tag].open.push_back(xfer);
  endfunction

  // ATTRIBUTION
  // The first byte of a data write, from its first strobe, names the command
  // by the host page and the data offset by the command's segments. For a
  // command at the back end the transfer is the newest one of a tag with the
  // command's back-end fields that covers that offset, from the back end or
  // from firmware. A refused request can overlap a later one at the same
  // offset, and never moves data. For a routed command it is the firmware
  // transfer of its tag that covers the offset and whose EvtXferDone has not
  // been read.

  function automatic bit covers(xrsp_xfer xfer, longint unsigned offset);
    return offset >= xfer.offset && offset < xfer.offset + xfer.length;
  endfunction

  // Transfers not yet answered go first, then answered ones, newest first
  function automatic xrsp_xfer newest_cover(xrsp_tag entry, longint unsigned offset);
    xrsp_xfer best;
    best = null;
    foreach (entry.open[i])
      if (covers(entry.open[i], offset) && (best == null || entry.open[i].serial > best.serial))
        best = entry.open[i];
    foreach (entry.firmware[i])
      if (!entry.firmware[i].answered && covers(entry.firmware[i], offset) &&
          (best == null || entry.firmware[i].serial > best.serial))
        best = entry.firmware[i];
    if (best != null) return best;
    foreach (entry.closed[i])
      if (covers(entry.closed[i], offset) && (best == null || entry.closed[i].serial > best.serial))
        best = entry.closed[i];
    foreach (entry.firmware[i])
      if (entry.firmware[i].answered && covers(entry.firmware[i], offset) &&
          (best == null || entry.firmware[i].serial > best.serial))
        best = entry.firmware[i];
    return best;
  endfunction

  function automatic void attribute(xrsp_write write, logic [31:0] strb);
    longint unsigned first, offset;
    tb_cmd cmd;
    xrsp_xfer found[$];
    xrsp_xfer live[$];
    bit covered;
    int lane;

    lane = 0;
    while (lane < 31 && !strb[lane]) lane++;
    first = (write.addr & ~64'd31) + longint'(lane);
    if (!data_page_owner.exists(first >> 12)) return;
    cmd = data_page_owner[first>>12];
    if (!cmd.routed && !cmd.be_seen) return;
    if (cmd.routed) fw_writes_routed++;
    else writes_backend++;

    covered = 0;
    offset = 0;
    foreach (cmd.segs[i])
      if (!cmd.segs[i].bit_bucket && first >= cmd.segs[i].addr &&
          first < cmd.segs[i].addr + cmd.segs[i].len) begin
        offset = cmd.segs[i].offset + (first - cmd.segs[i].addr);
        covered = 1;
        break;
      end
    if (!covered) return;
    if (cmd.routed) begin
      attribute_routed(write, cmd, first, offset);
      return;
    end

    if (key_tags.exists(cmd.be_hash))
      foreach (key_tags[cmd.be_hash][i]) begin
        xrsp_xfer xfer;
        xfer = newest_cover(tags[key_tags[cmd.be_hash][i]], offset);
        if (xfer != null && xfer.host_bound) found.push_back(xfer);
      end
    if (found.size() == 0) begin
      tb_error($sformatf("%s: host write id %0d at %h (data offset %0d) after %s",
                         cmd.describe(), write.id, first, offset,
                         "every transfer of its tag was answered"));
      return;
    end
    foreach (found[i]) if (!found[i].answered) live.push_back(found[i]);

    // Twins with equal back-end fields are told apart only when one of them
    // still waits for its response.
    if (live.size() > 1) begin
      writes_ambiguous++;
      return;
    end
    if (live.size() == 0) begin
      tb_error($sformatf({"%s: host write id %0d at %h (data offset %0d) for tag %0d transfer ",
                          "at offset %0d, answered in cycle %0d"}, cmd.describe(), write.id, first,
                         offset, found[0].tag, found[0].offset, found[0].answer_cycle));
      return;
    end
    write.xfer = live[0];
    live[0].writes_open++;
    live[0].writes++;
    writes_attributed++;
    if (live[0].firmware) fw_writes_attributed++;
  endfunction

  function automatic void attribute_routed(xrsp_write write, tb_cmd cmd, longint unsigned first,
                                           longint unsigned offset);
    xrsp_xfer found[$];
    xrsp_xfer live[$];
    if (fw_of_cmd.exists(cmd.id))
      foreach (fw_of_cmd[cmd.id].q[i])
        if (fw_of_cmd[cmd.id].q[i].host_bound && covers(fw_of_cmd[cmd.id].q[i], offset))
          found.push_back(fw_of_cmd[cmd.id].q[i]);
    if (found.size() == 0) begin
      tb_error($sformatf("%s: host write id %0d at %h (data offset %0d) with no %s", cmd.describe(),
                         write.id, first, offset, "firmware transfer to the host covering it"));
      return;
    end
    foreach (found[i]) if (!found[i].answered) live.push_back(found[i]);

    // A refused transfer can overlap an accepted one while both wait
    if (live.size() > 1) begin
      fw_writes_ambiguous++;
      return;
    end
    if (live.size() == 0) begin
      tb_error($sformatf({"%s: host write id %0d at %h (data offset %0d) for tag %0d firmware ",
                          "transfer at offset %0d, whose EvtXferDone was read in cycle %0d"},
                         cmd.describe(), write.id, first, offset, found[$].tag, found[$].offset,
                         found[$].answer_cycle));
      return;
    end
    write.xfer = live[0];
    live[0].writes_open++;
    live[0].writes++;
    fw_writes_attributed++;
  endfunction

  // W beats follow AW order one burst at a time, and the host model may take
  // them ahead of their AW.
  function automatic void drain_w();
    xrsp_write write;
    hnv_host_w_t w;
    while (w_order.size() > 0 && w_beats.size() > 0) begin
      write = w_order[0];
      w = w_beats.pop_front();
      if (write.beat == 0 && write.data && by_id.exists(write.id) && by_id[write.id] == write)
        attribute(write, w.strb);
      if (write.xfer != null) write.xfer.last_w = cycle;
      write.beat++;
      if (write.beat > write.len) void'(w_order.pop_front());
    end
  endfunction

  // RESPONSE CHECK

  function automatic void check_answer(hnv_be_xfer_rsp_t xrsp);
    xrsp_xfer xfer;
    int unsigned status;
    if (!tags.exists(xrsp.tag) || tags[xrsp.tag].open.size() == 0) return;
    xfer = tags[xrsp.tag].open[0];
    if (xfer.answered || !tags[xrsp.tag].host_bound) return;
    xfer.answered = 1;
    xfer.answer_cycle = cycle;
    // Copy the status first. In a concatenated format string, Verilator 5.052
    // prints the whole struct for an enum field of a packed struct.
    status = xrsp.status;
    answered_count++;
    if (xfer.writes != 0) answered_with_writes++;
    if (xfer.waits_at_abort && xrsp.status == XferAborted) aborted_after_b++;
    if (xfer.writes_open != 0)
      tb_error($sformatf({"tag %0d transfer at offset %0d length %0d answered with status %0d, ",
                          "%0d of its %0d host writes without B"}, xrsp.tag, xfer.offset,
                         xfer.length, status, xfer.writes_open, xfer.writes));
  endfunction

  function automatic bit idle(xrsp_tag entry);
    if (entry.open.size() != 0) return 0;
    foreach (entry.firmware[i]) if (!entry.firmware[i].answered) return 0;
    return 1;
  endfunction

  function automatic void close_answer(int unsigned tag);
    xrsp_tag entry;
    if (!tags.exists(tag) || tags[tag].open.size() == 0) return;
    entry = tags[tag];
    entry.closed.push_back(entry.open.pop_front());
    if (entry.crsp_done && idle(entry)) drop_tag(tag);
  endfunction

  function automatic void take_b(int unsigned id);
    xrsp_write write;
    if (!by_id.exists(id)) return;
    write = by_id[id];
    by_id.delete(id);
    if (write.xfer != null) begin
      write.xfer.writes_open--;
      write.xfer.last_b = cycle;
    end
  endfunction

  // FIRMWARE TRANSFERS
  // A FwXferCtrl write sends a transfer built from the registers as the
  // writes before it left them, so the writes are applied in the order AW
  // and W were taken. The routed command of a tag is named by the
  // FwRcmdHeader read and the CID in the FwRcmdSqe read of dword 0 after it.

  localparam logic [31:0] FwBase = 32'(RegFwBase);
  localparam logic [19:0] OffsetMask = '1;
  localparam logic [20:0] LengthMask = '1;

  logic [31:0]     lite_aw_addr[$], lite_w_data[$], lite_ar_addr[$];
  logic [31:0]     lite_b_addr[$];     // writes taken at the port, B not yet raised
  logic [31:0]     xfer_offset, xfer_length;
  bit              r_waiting;
  bit              b_waiting;
  bit              header_valid;       // FwRcmdHeader read, SQE dword 0 not yet
  int unsigned     header_tag, header_sqid;
  bit              head_known;         // EvtXferDone read and not yet removed
  hnv_event_t      head_event;

  function automatic bit is_reg(logic [31:0] addr, bit [11:0] offset);
    return {addr[31:2], 2'b00} == FwBase + 32'(offset);
  endfunction

  function automatic void fw_write_taken(logic [31:0] addr, logic [31:0] data);
    hnv_fw_tag_dir_reg_t ctrl;
    xrsp_xfer xfer;
    if (is_reg(addr, FwXferOffset)) xfer_offset = data;
    if (is_reg(addr, FwXferLength)) xfer_length = data;
    if (!is_reg(addr, FwXferCtrl)) return;
    ctrl = data;
    xfer = new();
    xfer.tag = ctrl.tag;
    xfer.offset = longint'(xfer_offset[19:0] & OffsetMask);
    xfer.length = longint'(xfer_length[20:0] & LengthMask);
    xfer.serial = next_serial++;
    xfer.firmware = 1;
    xfer.host_bound = !ctrl.to_device;
    fw_sent++;
    if (!fw_waiting.exists(xfer.tag)) fw_waiting[xfer.tag] = new();
    fw_waiting[xfer.tag].q.push_back(xfer);
    if (routed_tag.exists(xfer.tag)) begin
      xfer.routed = routed_tag[xfer.tag];
      if (!fw_of_cmd.exists(xfer.routed.id)) fw_of_cmd[xfer.routed.id] = new();
      fw_of_cmd[xfer.routed.id].q.push_back(xfer);
    end else if (tags.exists(xfer.tag) && tags[xfer.tag].key != '1) begin
      tags[xfer.tag].firmware.push_back(xfer);
    end
  endfunction

  function automatic void rcmd_read(logic [31:0] addr, logic [31:0] data);
    int unsigned key;
    if (is_reg(addr, FwRcmdHeader)) begin
      header_valid = data[31];
      header_tag = data[9:0];
      header_sqid = data[23:16];
      return;
    end
    if (!is_reg(addr, FwRcmdSqe) || !header_valid) return;
    header_valid = 0;
    key = cmd_key(header_sqid, data[31:16]);
    if (cmd_live.exists(key) && cmd_live[key].routed) routed_tag[header_tag] = cmd_live[key];
    else routed_tag.delete(header_tag);
  endfunction

  // The read returns the queue as it stood in the cycle it was taken, the
  // cycle before RVALID rises, and an event pushed in that cycle is not in
  // it. Every B of the transfer must therefore come before that cycle.
  function automatic void event_read(logic [31:0] addr, hnv_event_t value);
    xrsp_xfer xfer;
    bit take;
    int unsigned status;
    take = is_reg(addr, FwEvtTake);
    if (!take && !is_reg(addr, FwEvtData)) return;
    if (value.code != EvtXferDone) begin
      head_known = 0;
      return;
    end
    if (head_known && value == head_event) begin
      if (take) head_known = 0;
      return;
    end
    head_known = !take;
    head_event = value;
    status = value.arg[17:16];
    if (!fw_waiting.exists(value.arg[9:0]) || fw_waiting[value.arg[9:0]].q.size() == 0) begin
      tb_error($sformatf("EvtXferDone for tag %0d status %0d with no firmware transfer waiting",
                         value.arg[9:0], status));
      return;
    end
    xfer = fw_waiting[value.arg[9:0]].q.pop_front();
    xfer.answered = 1;
    xfer.answer_cycle = cycle;
    fw_done_read++;
    if (!xfer.host_bound) return;
    fw_done_host++;
    if (xfer.writes != 0) begin
      fw_done_with_writes++;
      if (status != XferOk) fw_done_error++;
      if (xfer.writes_open == 0 && cycle - xfer.last_b < fw_done_closest)
        fw_done_closest = cycle - xfer.last_b;
      // Had the event been raised at the last W beat, this read would have come before the B
      if (xfer.writes_open == 0 && cycle - xfer.last_b < xfer.last_b - xfer.last_w)
        fw_done_early++;
    end
    if (xfer.writes_open != 0 || (xfer.writes != 0 && xfer.last_b + 1 >= cycle))
      tb_error($sformatf({"%s: EvtXferDone of tag %0d firmware transfer at offset %0d length ",
                          "%0d, status %0d, read in cycle %0d before the B of its host writes ",
                          "(%0d of %0d without B, latest B in cycle %0d)"},
                         xfer.routed != null ? xfer.routed.describe() : "firmware", xfer.tag,
                         xfer.offset, xfer.length, status, cycle - 1, xfer.writes_open,
                         xfer.writes, xfer.last_b));
  endfunction

  function automatic void fw_reset();
    fw_waiting.delete();
    fw_of_cmd.delete();
    routed_tag.delete();
    lite_aw_addr.delete();
    lite_w_data.delete();
    lite_ar_addr.delete();
    lite_b_addr.delete();
    xfer_offset = '0;
    xfer_length = '0;
    r_waiting = 0;
    b_waiting = 0;
    header_valid = 0;
    head_known = 0;
  endfunction

  function automatic void fw_cycle();
    if (reg_req_i.aw_valid && reg_rsp_i.aw_ready) lite_aw_addr.push_back(reg_req_i.aw_addr);
    if (reg_req_i.w_valid && reg_rsp_i.w_ready) lite_w_data.push_back(reg_req_i.w_data);
    while (lite_aw_addr.size() > 0 && lite_w_data.size() > 0) begin
      lite_b_addr.push_back(lite_aw_addr[0]);
      fw_write_taken(lite_aw_addr.pop_front(), lite_w_data.pop_front());
    end
    if (reg_req_i.ar_valid && reg_rsp_i.ar_ready) lite_ar_addr.push_back(reg_req_i.ar_addr);

    // A FwEvtPop is taken in the cycle before its BVALID rises
    if (reg_rsp_i.b_valid && !b_waiting && lite_b_addr.size() > 0)
      if (is_reg(lite_b_addr.pop_front(), FwEvtPop)) head_known = 0;
    b_waiting = reg_rsp_i.b_valid && !reg_req_i.b_ready;

    if (reg_rsp_i.r_valid && !r_waiting && lite_ar_addr.size() > 0) begin
      rcmd_read(lite_ar_addr[0], reg_rsp_i.r_data);
      event_read(lite_ar_addr[0], reg_rsp_i.r_data);
    end
    r_waiting = reg_rsp_i.r_valid && !reg_req_i.r_ready;
    if (reg_rsp_i.r_valid && reg_req_i.r_ready && lite_ar_addr.size() > 0)
      void'(lite_ar_addr.pop_front());
  endfunction

  // CYCLE

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags.delete();
      key_tags.delete();
      by_id.delete();
      w_order.delete();
      w_beats.delete();
      abort_seen = 0;
      fw_reset();
    end else begin
      if (be_req_i.abort_all && !abort_seen)
        foreach (tags[tag])
          foreach (tags[tag].open[i])
            if (tags[tag].open[i].writes_open != 0) tags[tag].open[i].waits_at_abort = 1;
      abort_seen = be_req_i.abort_all;

      if (be_req_i.cmd_valid && be_rsp_i.cmd_ready) take_command(be_req_i.cmd);
      if (be_rsp_i.xreq_valid && be_req_i.xreq_ready) take_request(be_rsp_i.xreq);

      if (host_req_i.aw_valid && host_rsp_i.aw_ready) begin
        xrsp_write write;
        write = new();
        write.id = host_req_i.aw.id;
        write.addr = host_req_i.aw.addr;
        write.len = host_req_i.aw.len;
        write.data = host_req_i.aw.id < HostIdCqe;
        if (write.data) by_id[write.id] = write;
        w_order.push_back(write);
      end
      if (host_req_i.w_valid && host_rsp_i.w_ready) w_beats.push_back(host_req_i.w);
      drain_w();

      // A B taken in the cycle the response is raised does not count as before it
      if (be_req_i.xrsp_valid) check_answer(be_req_i.xrsp);
      fw_cycle();
      if (host_rsp_i.b_valid && host_req_i.b_ready && host_rsp_i.b.id < HostIdCqe)
        take_b(host_rsp_i.b.id);
      if (be_req_i.xrsp_valid && be_rsp_i.xrsp_ready) close_answer(be_req_i.xrsp.tag);

      if (be_rsp_i.crsp_valid && be_req_i.crsp_ready && tags.exists(be_rsp_i.crsp.tag)) begin
        tags[be_rsp_i.crsp.tag].crsp_done = 1;
        if (idle(tags[be_rsp_i.crsp.tag])) drop_tag(be_rsp_i.crsp.tag);
      end
    end
  end

  // A test whose back-end reads or firmware transfers wrote the host and
  // whose writes were never attributed or checked has not run this check. A
  // test can also ask for a number of aborted transfers that had host writes
  // open when abort_all rose, and for a number of EvtXferDone reads checked
  // against host writes.
  final begin
    int unsigned aborted_min, done_min, waiting;
    $display("%s", $sformatf({"transfer response check: %0d host-bound responses, %0d with ",
                              "host writes, %0d aborted after writes open at abort_all, %0d ",
                              "writes attributed, %0d between twins"}, answered_count,
                             answered_with_writes, aborted_after_b, writes_attributed,
                             writes_ambiguous));
    if (writes_backend != 0 && writes_attributed == 0)
      $display("TEST FAILED (transfer response check attributed none of %0d host writes)",
               writes_backend);
    if ($value$plusargs("ABORTED_AFTER_B=%d", aborted_min) && aborted_after_b < aborted_min)
      $display("TEST FAILED (%0d aborted transfers had host writes open at abort_all, %0d wanted)",
               aborted_after_b, aborted_min);

    waiting = 0;
    foreach (fw_waiting[tag]) waiting += fw_waiting[tag].q.size();
    $display("%s", $sformatf({"firmware transfer check: %0d FwXferCtrl writes, %0d EvtXferDone ",
                              "read (%0d to the host, %0d with host writes, %0d of them with ",
                              "an error status, %0d read sooner after the last B than that B ",
                              "came after the last W beat, closest read %s cycles after the ",
                              "last B), %0d host writes of routed commands, %0d writes ",
                              "attributed, %0d between overlapping transfers, %0d transfers ",
                              "without EvtXferDone read"},
                             fw_sent, fw_done_read, fw_done_host, fw_done_with_writes,
                             fw_done_error, fw_done_early,
                             fw_done_with_writes == 0 ? "no" : $sformatf("%0d", fw_done_closest),
                             fw_writes_routed, fw_writes_attributed, fw_writes_ambiguous,
                             waiting));
    if (fw_writes_routed != 0 && (fw_writes_attributed == 0 || fw_done_with_writes == 0))
      $display("TEST FAILED (firmware transfer check: %0d host writes of routed commands, %0d %s",
               fw_writes_routed, fw_done_with_writes, "EvtXferDone reads checked against them)");
    if ($value$plusargs("XFER_DONE_MIN=%d", done_min) && fw_done_with_writes < done_min)
      $display("TEST FAILED (%0d EvtXferDone reads checked against host writes, %0d wanted)",
               fw_done_with_writes, done_min);
  end

endmodule
