// Flash back end with its media and transfer scheduling.
module hnv_backend_model
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  hnv_be_req_t req_i,
    output hnv_be_rsp_t rsp_o
);

  localparam longint unsigned BufSpan = 64'h8000_0000;

  class be_xfer;
    int unsigned     number;
    longint unsigned offset;
    longint unsigned length;
    longint unsigned buf_addr;
    longint unsigned error_addr;
    bit              has_error;
    bit              breach;
    longint unsigned offered;
    longint unsigned taken;
  endclass

  class be_cmd;
    int unsigned     tag;
    tb_cmd           cmd;         // null while its twins are not told apart
    be_twin_tag      twin;
    longint unsigned key;
    bit              moved_clean;  // transfers made before the bind carry no fault
    bit              is_write;
    int unsigned     nsid;
    longint unsigned media_base;
    longint unsigned data_len;
    longint unsigned next_offset;
    be_xfer          open[$];
    be_xfer          done[$];
    int unsigned     xfers;
    longint unsigned due;
    bit              failed;
    bit              aborted;
    bit              crsp_sent;
    bit              crsp_taken;  // early response taken, done at the last transfer response
    bit              stray;
  endclass

  be_cmd           live[int unsigned];
  be_xfer          xreq_pending;
  be_cmd           xreq_owner;
  be_cmd           crsp_pending;
  longint unsigned buf_next;
  int unsigned     xfer_number;
  bit              abort_seen;
  tb_random        stream = new("back end");

  // COMMAND INTAKE

  // Twins fetched when the request comes, with the request's FUA, less
  // those already bound to a tag
  function automatic void twins_of(hnv_be_cmd_t request, longint unsigned key, bit is_rw,
                                   ref tb_cmd twins[$]);
    twins.delete();
    if (!be_expect.exists(key)) return;
    foreach (be_expect[key].q[i]) begin
      if (be_expect[key].q[i].state != CmdFetched) continue;
      if (is_rw && be_expect[key].q[i].sqe.cdw12[30] != request.fua) continue;
      twins.push_back(be_expect[key].q[i]);
    end
  endfunction

  function automatic void accept_cmd(hnv_be_cmd_t request);
    be_cmd entry;
    be_twin_tag twin;
    tb_cmd twins[$];
    longint unsigned key;
    int unsigned taken;
    bit is_rw;
    if (live.exists(request.tag)) begin
      tb_error($sformatf("back-end command with tag %0d already open", request.tag));
      return;
    end
    is_rw = request.opcode == OpcRead || request.opcode == OpcWrite;
    key = be_key(request.opcode, request.nsid, request.slba, request.nlb);
    twins_of(request, key, is_rw, twins);

    // twins held by tags not yet bound
    taken = 0;
    foreach (be_unbound[tag])
      if (be_unbound[tag].key == key && be_unbound[tag].fua == request.fua) taken++;
    if (twins.size() <= taken) begin
      tb_error($sformatf("back-end command not expected: opc %02h ns %0d slba %0d nlb %0d fua %0d",
                         request.opcode, request.nsid, request.slba, request.nlb, request.fua));
      return;
    end
    be_credit[key]++;
    twin = new();
    twin.tag = request.tag;
    twin.key = key;
    twin.fua = request.fua;
    twin.stamp = cycle;
    foreach (twins[i]) if (!twins[i].be_seen) twin.twins.push_back(twins[i]);
    if (twin.twins.size() == 1) begin
      twin.bound = twin.twins[0];
      be_unbound[request.tag] = twin;
      be_bind(twin, twin.twins[0]);
    end else begin
      be_unbound[request.tag] = twin;
      tb_info($sformatf("back-end command tag %0d: one of %0d twins", request.tag,
                        twin.twins.size()));
    end
    if (is_rw && request.lba_4k != ns_table[request.nsid-1].lba_4k)
      tb_error($sformatf("back-end tag %0d: LBA size flag %0d", request.tag, request.lba_4k));

    entry = new();
    entry.tag = request.tag;
    entry.twin = twin;
    entry.key = key;
    entry.cmd = twin.bound;
    entry.is_write = request.opcode == OpcWrite;
    entry.nsid = request.nsid;
    entry.data_len = is_rw ? longint'(request.nlb + 1) * lba_bytes(request.nsid) : 0;
    entry.media_base = media_addr(request.nsid, request.slba * lba_bytes(request.nsid));
    entry.next_offset = 0;
    entry.due = cycle + stream.urange(be_lat_min, be_lat_max);
    if (entry.due < be_due_at) entry.due = be_due_at;
    entry.aborted = abort_seen;
    live[request.tag] = entry;
    if (entry.cmd != null)
      tb_info($sformatf("back-end command tag %0d: %s", request.tag, entry.cmd.describe()));
  endfunction

  // The command of a tag once it is bound. A buffer error of a command bound
  // after its first transfers moves to the first byte it still moves, or,
  // with none left, to its command response, which gives the same status.
  function automatic tb_cmd owner(be_cmd entry);
    if (entry.cmd == null && entry.twin != null && entry.twin.bound != null) begin
      entry.cmd = entry.twin.bound;
      if (entry.cmd.buf_error && entry.next_offset > 0) begin
        entry.cmd.buf_error = 0;
        foreach (entry.cmd.segs[i])
          if (!entry.cmd.segs[i].bit_bucket && !entry.cmd.buf_error &&
              entry.cmd.segs[i].offset + entry.cmd.segs[i].len > entry.next_offset) begin
            entry.cmd.buf_error = 1;
            entry.cmd.buf_error_offset = (entry.cmd.segs[i].offset > entry.next_offset) ?
                entry.cmd.segs[i].offset : entry.next_offset;
          end
        if (!entry.cmd.buf_error) entry.moved_clean = 1;
      end
    end
    return entry.cmd;
  endfunction

  // TRANSFERS

  function automatic longint unsigned buf_alloc(longint unsigned length);
    longint unsigned addr;
    if (buf_next + length + 64 > BufSpan) buf_next = 0;
    addr = buf_next + (be_buf_unaligned ? 4 * stream.urange(0, 7) : 0);
    buf_next = (addr + length + 31) & ~64'd31;
    return addr;
  endfunction

  // A transfer request that breaks one rule. It moves no data and leaves the
  // command where it was.
  function automatic be_xfer make_breach(be_cmd entry);
    be_xfer xfer;
    longint unsigned remaining;
    remaining = entry.data_len - entry.next_offset;
    xfer = new();
    xfer.breach = 1;
    xfer.has_error = 0;
    xfer.number = xfer_number++;
    xfer.offset = entry.next_offset;
    xfer.length = (remaining > 512) ? 512 : remaining;
    xfer.buf_addr = buf_alloc(xfer.length + 8);
    case (be_breach_kind)
      0: xfer.length = 0;
      1: xfer.length = 6;
      2: xfer.buf_addr += 2;
      3: xfer.offset += 512;
      4: xfer.length = remaining + 512;
      default: xfer.offset += 2;
    endcase
    tb_info($sformatf("back end tag %0d breach %0d: offset %0d length %0d buffer %h", entry.tag,
                      be_breach_kind, xfer.offset, xfer.length, xfer.buf_addr));
    be_breach_tag = int'(entry.tag);
    be_breach_kind = -1;
    return xfer;
  endfunction

  function automatic be_xfer make_xfer(be_cmd entry);
    be_xfer xfer;
    tb_cmd cmd;
    longint unsigned remaining, length;
    if (be_breach_kind >= 0) return make_breach(entry);
    cmd = owner(entry);
    remaining = entry.data_len - entry.next_offset;
    length = (be_xfer_max == 0) ? remaining : 4 * stream.urange(be_xfer_min / 4, be_xfer_max / 4);
    if (length == 0) length = 4;
    if (cmd == null && length > 512) length = 512;
    if (length > remaining) length = remaining;
    xfer = new();
    xfer.has_error = 0;
    xfer.number = xfer_number++;
    xfer.offset = entry.next_offset;
    xfer.length = length;
    xfer.buf_addr = buf_alloc(length);
    entry.next_offset += length;
    xfer.offered = cycle;
    tb_info($sformatf("back end tag %0d transfer offset %0d length %0d buffer %h", entry.tag,
                      xfer.offset, length, xfer.buf_addr));
    if (!entry.is_write)
      mem_copy(SpBuffer, xfer.buf_addr, SpMedia, entry.media_base + xfer.offset, length);
    buf_regions[xfer.number] = '{lo: xfer.buf_addr, hi: xfer.buf_addr + length,
                                 to_device: entry.is_write, tag: entry.tag};
    if (cmd != null && cmd.buf_error && cmd.buf_error_offset >= xfer.offset &&
        cmd.buf_error_offset < xfer.offset + length) begin
      xfer.error_addr = xfer.buf_addr + cmd.buf_error_offset - xfer.offset;
      xfer.has_error = 1;
      buf_errs.push_back('{lo: xfer.error_addr, hi: xfer.error_addr + 4, resp: buf_err_resp,
                           on_read: 1, on_write: 1});
    end
    return xfer;
  endfunction

  function automatic void drop_error(be_xfer xfer);
    if (!xfer.has_error) return;
    foreach (buf_errs[i])
      if (buf_errs[i].lo == xfer.error_addr) begin
        buf_errs.delete(i);
        return;
      end
  endfunction

  function automatic void xfer_response(hnv_be_xfer_rsp_t xrsp);
    be_cmd entry;
    be_xfer xfer;
    if (!live.exists(xrsp.tag) || live[xrsp.tag].open.size() == 0) begin
      tb_error($sformatf("transfer response for tag %0d with no open transfer", xrsp.tag));
      return;
    end
    entry = live[xrsp.tag];
    xfer = entry.open.pop_front();
    if (entry.twin != null && entry.twin.open > 0) entry.twin.open--;
    tb_info($sformatf("back end tag %0d transfer response %0d, taken for offset %0d", xrsp.tag,
                      xrsp.status, xfer.offset));
    if (xfer_log_on && !xfer.breach && !entry.stray && owner(entry) != null)
      xfer_log.push_back('{cmd: entry.cmd, offset: xfer.offset, length: xfer.length,
                           offered: xfer.offered, taken: xfer.taken, answered: cycle});
    if (xfer.breach) begin
      if (xrsp.status != XferAborted)
        tb_error($sformatf("tag %0d: transfer that broke a rule answered with status %0d", xrsp.tag,
                           xrsp.status));
      return;
    end
    if (entry.stray) begin
      if (xrsp.status != XferAborted)
        tb_error($sformatf("stray transfer request answered with status %0d", xrsp.status));
      live.delete(xrsp.tag);
      be_stray_tag = -1;
      return;
    end
    if (xrsp.status == XferOk && !entry.aborted && owner(entry) == null && entry.twin != null)
      be_eliminate(entry.twin, xfer.offset, xfer.length);
    if (xrsp.status != XferOk) entry.failed = 1;
    if (entry.is_write) begin
      entry.done.push_back(xfer);
    end else begin
      buf_regions.delete(xfer.number);
      mem_free(SpBuffer, xfer.buf_addr, xfer.length);
      drop_error(xfer);
    end
    if (entry.open.size() == 0 && (entry.next_offset == entry.data_len || entry.aborted))
      entry.due = cycle + stream.urange(be_crsp_lat_min, be_crsp_lat_max);
    if (entry.crsp_taken && entry.open.size() == 0) command_done(entry);
  endfunction

  function automatic void command_done(be_cmd entry);
    bit success;
    success = !entry.failed && !entry.aborted && owner(entry) != null && entry.cmd.be_sc == 0 &&
        !entry.moved_clean;
    foreach (entry.done[i]) begin
      if (success)
        mem_copy(SpMedia, entry.media_base + entry.done[i].offset, SpBuffer,
                 entry.done[i].buf_addr, entry.done[i].length);
      buf_regions.delete(entry.done[i].number);
      mem_free(SpBuffer, entry.done[i].buf_addr, entry.done[i].length);
    end
    foreach (entry.done[d]) drop_error(entry.done[d]);
    live.delete(entry.tag);
  endfunction

  // A transfer request for a tag that has no command, held from reset on
  function automatic void offer_stray();
    be_cmd entry;
    entry = new();
    entry.tag = be_stray_tag;
    entry.stray = 1;
    entry.data_len = 512;
    entry.next_offset = 512;
    entry.crsp_sent = 1;
    live[entry.tag] = entry;
    xreq_owner = entry;
    xreq_pending = new();
    xreq_pending.number = xfer_number++;
    xreq_pending.offset = 0;
    xreq_pending.length = 512;
    xreq_pending.buf_addr = 0;
    rsp_o.xreq_valid <= 1'b1;
    rsp_o.xreq.tag <= TagW'(be_stray_tag);
    rsp_o.xreq.offset <= '0;
    rsp_o.xreq.length <= XferLenW'(512);
    rsp_o.xreq.buf_addr <= '0;
  endfunction

  // SCHEDULING

  // A tag not yet bound moves data only while no other unbound tag of its
  // twins has a transfer open, so the host can tell which command it serves.
  function automatic bit twin_busy(be_cmd entry);
    if (owner(entry) != null || entry.twin == null) return 0;
    foreach (live[tag])
      if (live[tag] != entry && live[tag].twin != null && live[tag].cmd == null &&
          live[tag].twin.bound == null && live[tag].key == entry.key &&
          (live[tag].twin.open > 0 || xreq_owner == live[tag]))
        return 1;
    return 0;
  endfunction

  // The command that a command response answers. A tag still unbound there
  // moved no data the host saw, and it can take any twin left only if every
  // one of them would get the same response.
  function automatic tb_cmd crsp_owner(be_cmd entry);
    if (owner(entry) != null || entry.aborted || entry.twin == null) return entry.cmd;
    if (entry.twin.twins.size() == 0 || !be_twins_alike(entry.twin)) begin
      tb_error($sformatf("back-end tag %0d answered with %0d twins left that it cannot tell apart",
                         entry.tag, entry.twin.twins.size()));
      return null;
    end
    be_bind(entry.twin, entry.twin.twins[0]);
    return owner(entry);
  endfunction

  function automatic be_cmd next_xfer_owner();
    be_cmd ready[$];
    foreach (live[tag]) begin
      be_cmd entry;
      entry = live[tag];
      if (!entry.aborted && entry.next_offset < entry.data_len && entry.due <= cycle + 1 &&
          entry.open.size() < be_xfer_open_max && !twin_busy(entry))
        ready.push_back(entry);
    end
    if (ready.size() == 0) return null;
    return be_reorder ? ready[stream.pick(ready.size())] : ready[0];
  endfunction

  function automatic be_cmd next_crsp();
    be_cmd ready[$];
    foreach (live[tag]) begin
      be_cmd entry;
      entry = live[tag];
      if (!entry.crsp_sent && (entry.open.size() == 0 || be_crsp_early && owner(entry) != null) &&
          (entry.next_offset == entry.data_len || entry.aborted) && entry.due <= cycle + 1 &&
          !(xreq_owner == entry && xreq_pending != null))
        ready.push_back(entry);
    end
    if (ready.size() == 0) return null;
    return be_reorder ? ready[stream.pick(ready.size())] : ready[0];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    be_cmd entry;
    if (!rst_ni) begin
      live.delete();
      xreq_pending = null;
      xreq_owner = null;
      crsp_pending = null;
      abort_seen = 0;
      rsp_o <= '0;
      if (be_stray_tag >= 0) offer_stray();
    end else begin
      if (req_i.abort_all && !abort_seen) begin
        foreach (live[tag]) live[tag].aborted = 1;
      end
      abort_seen = req_i.abort_all;
      be_abort_all = req_i.abort_all;

      // handshakes
      if (req_i.cmd_valid && rsp_o.cmd_ready) accept_cmd(req_i.cmd);
      if (rsp_o.xreq_valid && req_i.xreq_ready) begin
        if (be_crsp_early && xreq_owner.next_offset == xreq_owner.data_len)
          xreq_owner.due = cycle + stream.urange(be_crsp_lat_min, be_crsp_lat_max);
        xreq_pending.taken = cycle;
        xreq_owner.open.push_back(xreq_pending);
        if (xreq_owner.twin != null) xreq_owner.twin.open++;
        xreq_pending = null;
        xreq_owner = null;
      end
      if (req_i.xrsp_valid && rsp_o.xrsp_ready) xfer_response(req_i.xrsp);
      if (rsp_o.crsp_valid && req_i.crsp_ready) begin
        last_be_crsp = cycle;
        be_crsp_done[crsp_pending.key].push_back(cycle);
        if (crsp_pending.cmd != null) crsp_pending.cmd.be_crsp_cycle = cycle;
        if (crsp_pending.open.size() != 0) begin
          be_crsp_early_count++;
          crsp_pending.crsp_taken = 1;
        end else begin
          command_done(crsp_pending);
        end
        crsp_pending = null;
      end

      // transfer request for the next cycle
      if (xreq_pending == null && be_stray_now && be_stray_tag >= 0 &&
          !live.exists(be_stray_tag)) begin
        be_stray_now = 0;
        offer_stray();
      end
      if (xreq_pending == null) begin
        entry = next_xfer_owner();
        if (entry != null) begin
          xreq_owner = entry;
          xreq_pending = make_xfer(entry);
        end
      end
      rsp_o.xreq_valid <= xreq_pending != null;
      if (xreq_pending != null) begin
        rsp_o.xreq.tag <= xreq_owner.tag[TagW-1:0];
        rsp_o.xreq.offset <= xreq_pending.offset[XferOffW-1:0];
        rsp_o.xreq.length <= xreq_pending.length[XferLenW-1:0];
        rsp_o.xreq.buf_addr <= xreq_pending.buf_addr[BufAddrW-1:0];
      end

      // command response for the next cycle
      if (crsp_pending == null) begin
        entry = next_crsp();
        if (entry != null) begin
          crsp_pending = entry;
          entry.crsp_sent = 1;
          void'(crsp_owner(entry));
        end
      end
      rsp_o.crsp_valid <= crsp_pending != null;
      if (crsp_pending != null) begin
        rsp_o.crsp.tag <= crsp_pending.tag[TagW-1:0];
        if (crsp_pending.aborted || crsp_pending.cmd == null) begin
          rsp_o.crsp.sct <= SctGeneric;
          rsp_o.crsp.sc <= crsp_pending.aborted ? 8'h07 : ScInternalError;
        end else if (crsp_pending.moved_clean) begin
          rsp_o.crsp.sct <= SctGeneric;
          rsp_o.crsp.sc <= ScInternalError;
        end else begin
          rsp_o.crsp.sct <= crsp_pending.cmd.be_sct;
          rsp_o.crsp.sc <= crsp_pending.cmd.be_sc;
        end
      end

      if (dump_request)
        foreach (live[tag])
          $display("  back end tag %0d (%s): offset %0d of %0d, %0d open, aborted %0d, response sent %0d",
                   tag, live[tag].stray ? "stray" : live[tag].cmd == null ? "twin" : live[tag].cmd.describe(), live[tag].next_offset,
                   live[tag].data_len, live[tag].open.size(), live[tag].aborted,
                   live[tag].crsp_sent);
      be_open_commands = live.num() - (be_stray_tag >= 0 && live.exists(be_stray_tag));
      be_open_xfers = 0;
      foreach (live[tag]) be_open_xfers += live[tag].open.size();
      rsp_o.cmd_ready <= stream.chance(be_cmd_ready_pct);
      rsp_o.xrsp_ready <= stream.chance(be_xrsp_ready_pct);
    end
  end

  function automatic int unsigned open_commands();
    return live.num();
  endfunction

endmodule
