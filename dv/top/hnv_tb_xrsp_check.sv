// Transfer responses of host-bound transfers against the B of their host writes.
module hnv_tb_xrsp_check
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input hnv_host_req_t host_req_i,
    input hnv_host_rsp_t host_rsp_i,
    input hnv_be_req_t   be_req_i,
    input hnv_be_rsp_t   be_rsp_i
);

  class xrsp_xfer;
    int unsigned     tag;
    longint unsigned offset;
    longint unsigned length;
    bit              answered;        // response valid seen
    longint unsigned answer_cycle;
    int unsigned     writes_open;     // AW taken, B not yet taken
    int unsigned     writes;
    bit              waits_at_abort;  // writes without B when abort_all rose
  endclass

  class xrsp_tag;
    longint unsigned key;
    bit              host_bound;
    bit              crsp_done;
    xrsp_xfer        open[$];         // oldest first, as the responses come
    xrsp_xfer        closed[$];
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
    tags[request.tag].open.push_back(xfer);
  endfunction

  // ATTRIBUTION
  // The first byte of a data write, from its first strobe, names the command
  // by the host page and the data offset by the command's segments. The
  // transfer is the newest one of a tag with the command's back-end fields
  // that covers that offset. A refused request can overlap a later one at the
  // same offset, and never moves data.

  function automatic xrsp_xfer newest_cover(xrsp_tag entry, longint unsigned offset);
    for (int i = entry.open.size() - 1; i >= 0; i--)
      if (offset >= entry.open[i].offset && offset < entry.open[i].offset + entry.open[i].length)
        return entry.open[i];
    for (int i = entry.closed.size() - 1; i >= 0; i--)
      if (offset >= entry.closed[i].offset &&
          offset < entry.closed[i].offset + entry.closed[i].length)
        return entry.closed[i];
    return null;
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
    if (cmd.routed || !cmd.be_seen) return;
    writes_backend++;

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

    if (key_tags.exists(cmd.be_hash))
      foreach (key_tags[cmd.be_hash][i]) begin
        xrsp_xfer xfer;
        xfer = newest_cover(tags[key_tags[cmd.be_hash][i]], offset);
        if (xfer != null && tags[key_tags[cmd.be_hash][i]].host_bound) found.push_back(xfer);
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

  function automatic void close_answer(int unsigned tag);
    xrsp_tag entry;
    if (!tags.exists(tag) || tags[tag].open.size() == 0) return;
    entry = tags[tag];
    entry.closed.push_back(entry.open.pop_front());
    if (entry.crsp_done && entry.open.size() == 0) drop_tag(tag);
  endfunction

  function automatic void take_b(int unsigned id);
    xrsp_write write;
    if (!by_id.exists(id)) return;
    write = by_id[id];
    by_id.delete(id);
    if (write.xfer != null) write.xfer.writes_open--;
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
      if (host_rsp_i.b_valid && host_req_i.b_ready && host_rsp_i.b.id < HostIdCqe)
        take_b(host_rsp_i.b.id);
      if (be_req_i.xrsp_valid && be_rsp_i.xrsp_ready) close_answer(be_req_i.xrsp.tag);

      if (be_rsp_i.crsp_valid && be_req_i.crsp_ready && tags.exists(be_rsp_i.crsp.tag)) begin
        tags[be_rsp_i.crsp.tag].crsp_done = 1;
        if (tags[be_rsp_i.crsp.tag].open.size() == 0) drop_tag(be_rsp_i.crsp.tag);
      end
    end
  end

  // A test whose back-end reads wrote the host and whose writes were never
  // attributed has not run this check. A test can also ask for a number of
  // aborted transfers that had host writes open when abort_all rose.
  final begin
    int unsigned aborted_min;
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
  end

endmodule
