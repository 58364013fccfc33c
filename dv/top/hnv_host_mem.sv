// Host memory on the 256-bit host port, with the checks that need the address map.
module hnv_host_mem
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
  import hnv_ref_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hnv_host_req_t req_i,
    output hnv_host_rsp_t rsp_o
);

  tb_burst     reads[$];
  tb_burst     writes[$];      // AW accepted, W beats pending
  tb_burst     bresps[$];
  hnv_host_w_t wbeats[$];
  tb_burst     r_current;
  bit [63:0]   rd_id_busy;
  bit [63:0]   wr_id_busy;
  bit          sqe_ar_busy;
  bit          desc_gap;          // R idle after a descriptor beat, to see RREADY
  bit          desc_blocked;      // a descriptor beat waits in the skid entry
  int unsigned desc_since_rise;   // descriptor beats taken since RREADY rose
  bit          fail_going;        // the beats of a failed SQE read but its last go
  bit          fail_counting;     // descriptor beats ahead of its last beat are counted
  int unsigned fail_desc;         // descriptor beats taken since then
  tb_random    stream = new("host memory");

  // REQUEST CHECKS

  function automatic void check_shape(string kind, hnv_host_ax_t ax);
    longint unsigned last;
    if (ax.size != AxiSizeBeat || ax.burst != AxiBurstIncr || ax.cache != 0 || ax.prot != 0)
      tb_error($sformatf("host %s id %0d: size %0d burst %0d cache %0d prot %0d", kind, ax.id,
                         ax.size, ax.burst, ax.cache, ax.prot));
    if (ax.len > 15)
      tb_error($sformatf("host %s id %0d addr %h: %0d beats, more than 512 bytes", kind, ax.id,
                         ax.addr, ax.len + 1));
    last = (ax.addr & ~64'd31) + 32 * ax.len;
    if ((last >> 12) != (ax.addr >> 12))
      tb_error($sformatf("host %s id %0d addr %h len %0d crosses 4 KiB", kind, ax.id, ax.addr,
                         ax.len));
    if (ax.id < HostIdSqe && (last >> 9) != (ax.addr >> 9))
      tb_error($sformatf("host data %s id %0d addr %h len %0d crosses a 512-byte block", kind,
                         ax.id, ax.addr, ax.len));
  endfunction

  // Returns 1 for a read of a halted SQ, whose data the block drops
  function automatic bit check_sqe_read(hnv_host_ax_t ax);
    int q;
    int unsigned slot, count, avail;
    if (!sq_by_page.exists(ax.addr >> 12)) begin
      tb_error($sformatf("SQE read at %h outside every SQ", ax.addr));
      return 0;
    end
    q = sq_by_page[ax.addr>>12];
    if (ax.addr[5:0] != 0 || ax.len[0] != 1'b1) begin
      tb_error($sformatf("SQE read of SQ %0d at %h len %0d is not whole SQEs", q, ax.addr, ax.len));
      return 0;
    end
    slot = int'((ax.addr - sqs[q].base) / SqeBytes);
    count = (ax.len + 1) / 2;
    check_sqe_read_stopped(q, slot);
    if (slot + count > sqs[q].entries)
      tb_error($sformatf("SQE read of SQ %0d crosses the queue end", q));
    if (count > HnvDefaultCfg.sqe_per_fetch)
      tb_error($sformatf("SQE read of SQ %0d takes %0d SQEs", q, count));
    if (sqe_read_dropped(q, slot, count)) return 1;
    avail = ring_dist(sqs[q].next_fetch, sq_db_tail(q), sqs[q].entries);
    if (slot != sqs[q].next_fetch)
      tb_error($sformatf("SQE read of SQ %0d starts at slot %0d, expected %0d", q, slot,
                         sqs[q].next_fetch));
    else if (count > avail)
      tb_error($sformatf("SQE read of SQ %0d slot %0d takes %0d SQEs, only %0d posted", q, slot,
                         count, avail));
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned s;
      s = (slot + i) % sqs[q].entries;
      if (sqs[q].slot_cmd.exists(s)) begin
        if (sqs[q].slot_cmd[s].state != CmdSubmitted)
          tb_error($sformatf("SQ %0d slot %0d fetched twice (%s)", q, s,
                             sqs[q].slot_cmd[s].describe()));
        sqs[q].slot_cmd[s].state = CmdFetched;
        sqs[q].slot_cmd[s].fetch_cycle = cycle;
      end
    end
    sqs[q].next_fetch = (slot + count) % sqs[q].entries;
    sqe_fetched[q] += count;
    sqe_reads[q]++;
    tb_info($sformatf("SQE read of SQ %0d slots %0d+%0d, tail %0d", q, slot, count, sq_db_tail(q)));
    return 0;
  endfunction

  function automatic void check_desc_read(hnv_host_ax_t ax);
    tb_cmd cmd;
    if (!list_page_owner.exists(ax.addr >> 12)) begin
      tb_error($sformatf("descriptor read at %h outside every list", ax.addr));
      return;
    end
    cmd = list_page_owner[ax.addr>>12];
    if (cmd.desc_cycle == 0) cmd.desc_cycle = cycle;
    tb_info($sformatf("descriptor read at %h len %0d for %s", ax.addr, ax.len, cmd.describe()));
    if (ax.addr[2:0] != 0 ||
        (ax.addr & ~64'd31) + 32 * (ax.len + 1) > (ax.addr & ~64'd511) + 512)
      tb_error($sformatf("descriptor read at %h len %0d not qword aligned or past 512 bytes",
                         ax.addr, ax.len));
    if (cmd.state != CmdFetched)
      tb_error($sformatf("%s: descriptor read at %h in state %s", cmd.describe(), ax.addr,
                         cmd.state.name()));
  endfunction

  function automatic void check_data_read(hnv_host_ax_t ax);
    tb_cmd cmd;
    longint unsigned page, lo, hi, last;
    page = ax.addr >> 12;
    if (!data_page_owner.exists(page)) begin
      tb_error($sformatf("data read at %h outside every command", ax.addr));
      return;
    end
    cmd = data_page_owner[page];
    be_bind_by_data(cmd);
    if (!cmd.is_write || !cmd.exp_data || cmd.state != CmdFetched ||
        !(cmd.be_seen || cmd.fw_moves_data)) begin
      tb_error($sformatf("%s: unexpected data read at %h (state %s, back end %0d)", cmd.describe(),
                         ax.addr, cmd.state.name(), cmd.be_seen));
      return;
    end
    lo = (page << 12) + cmd.page_lo[page];
    hi = (page << 12) + cmd.page_hi[page];
    last = (ax.addr & ~64'd31) + 32 * ax.len + 31;
    if (ax.addr < (lo & ~64'd31) || ax.addr >= hi || last > ((hi + 31) & ~64'd31) - 1)
      tb_error($sformatf("%s: data read %h len %0d outside %h..%h", cmd.describe(), ax.addr,
                         ax.len, lo, hi));
  endfunction

  // Checked on the knobs, not the draw, so a setting past the limit always fails
  function automatic void check_latency(string kind, tb_burst burst, int unsigned longest);
    if (longest > HostLatencyLimit)
      tb_error($sformatf("host %s id %0d at %h may be answered after %0d cycles, limit %0d", kind,
                         burst.id, burst.addr, longest, HostLatencyLimit));
  endfunction

  function automatic void accept_ar(hnv_host_ax_t ax);
    tb_burst burst;
    longint unsigned last;
    int unsigned longest;
    bit dropped;
    check_shape("read", ax);
    dropped = 0;
    if (ax.id == HostIdSqe) dropped = check_sqe_read(ax);
    else if (ax.id == HostIdDesc) check_desc_read(ax);
    else if (ax.id < HostIdSqe) begin
      check_data_read(ax);
      if (rd_id_busy[ax.id[5:0]]) tb_error($sformatf("data read ID %0d reused while open", ax.id));
      rd_id_busy[ax.id[5:0]] = 1;
      host_reads_open++;
    end else tb_error($sformatf("host read with ID %0d", ax.id));
    burst = new();
    burst.id = ax.id;
    burst.addr = ax.addr;
    burst.len = ax.len;
    burst.beat = 0;
    burst.due = cycle + stream.urange(host_rd_lat_min, host_rd_lat_max);
    longest = host_rd_lat_max;
    last = (ax.addr & ~64'd31) + 32 * ax.len + 32;
    burst.resp = err_lookup(0, 0, ax.addr, last);
    if (ax.id == HostIdSqe && sq_by_page.exists(ax.addr >> 12)) begin
      burst.cq = sq_by_page[ax.addr>>12];
      burst.slot = int'((ax.addr - sqs[burst.cq].base) / SqeBytes);
      burst.sq_known = 1;
      burst.sq_dropped = dropped;
      if (host_sqe_slow_sq < 0 || host_sqe_slow_sq == int'(burst.cq)) begin
        burst.due += host_sqe_rd_lat_extra;
        longest += host_sqe_rd_lat_extra;
      end
      if (check_resume_order && !dropped && sqe_resume_armed[burst.cq] &&
          sqe_reads_open_sq(burst.cq) != 0)
        tb_error($sformatf("SQE read of SQ %0d after its resume with %0d older reads open",
                           burst.cq, sqe_reads_open_sq(burst.cq)));

      // The resume waits for every read of the SQ issued before the halt,
      // whatever the test sets
      if (!dropped && sqe_resume_armed[burst.cq] && sqe_ar_open[burst.cq].size() != 0 &&
          sqe_ar_open[burst.cq][0] < sq_halt_stamp[burst.cq])
        tb_error($sformatf({"SQE read of SQ %0d after its resume while its read taken at %0d, ",
                            "before the halt at %0d, is open"}, burst.cq,
                           sqe_ar_open[burst.cq][0], sq_halt_stamp[burst.cq]));
      if (!dropped && sqe_resume_armed[burst.cq]) resume_reads_checked++;
      if (!dropped) sqe_resume_armed[burst.cq] = 0;
      sqe_ar_open[burst.cq].push_back(cycle);
    end
    if (ax.id == HostIdDesc) begin
      burst.due += host_desc_rd_lat_extra;
      longest += host_desc_rd_lat_extra;
      desc_reads_open++;
    end
    check_latency("read", burst, longest);

    // A held descriptor read waits for its release, which its test passes before the end
    if (ax.id == HostIdDesc && burst.due < host_desc_rd_release) burst.due = host_desc_rd_release;
    reads.push_back(burst);
  endfunction

  function automatic void accept_aw(hnv_host_ax_t ax);
    tb_burst burst;
    tb_cmd cmd;
    int q;
    longint unsigned page;
    check_shape("write", ax);
    burst = new();
    burst.id = ax.id;
    burst.addr = ax.addr;
    burst.len = ax.len;
    burst.beat = 0;
    burst.aw_cycle = cycle;
    burst.resp = err_lookup(0, 1, ax.addr, (ax.addr & ~64'd31) + 32 * ax.len + 32);
    if (ax.id == HostIdCqe) begin
      burst.is_cqe = 1;
      if (!cq_by_page.exists(ax.addr >> 12)) begin
        tb_error($sformatf("CQE write at %h outside every CQ", ax.addr));
      end else begin
        q = cq_by_page[ax.addr>>12];
        burst.cq = q;
        burst.slot = int'((ax.addr - cqs[q].base) / CqeBytes);
        burst.phase = cqs[q].dut_phase;
        if (ax.addr[3:0] != 0 || ax.len != 0)
          tb_error($sformatf("CQE write to CQ %0d at %h len %0d", q, ax.addr, ax.len));
        if (!cqs[q].valid) tb_error($sformatf("CQE write to deleted CQ %0d", q));
        if (burst.slot != cqs[q].dut_tail)
          tb_error($sformatf("CQE write to CQ %0d slot %0d, expected slot %0d", q, burst.slot,
                             cqs[q].dut_tail));
        if (ring_dist(cq_db_head(q), burst.slot, cqs[q].entries) >= cqs[q].entries - 1)
          tb_error($sformatf("CQE write to CQ %0d slot %0d not released (head doorbell %0d)", q,
                             burst.slot, cq_db_head(q)));
        cqs[q].dut_tail = (burst.slot + 1) % cqs[q].entries;
        if (cqs[q].dut_tail == 0) cqs[q].dut_phase = !cqs[q].dut_phase;
      end
    end else if (ax.id < HostIdCqe) begin
      if (wr_id_busy[ax.id[5:0]]) tb_error($sformatf("data write ID %0d reused before its B", ax.id));
      wr_id_busy[ax.id[5:0]] = 1;
      page = ax.addr >> 12;
      if (!data_page_owner.exists(page)) begin
        tb_error($sformatf("data write at %h outside every command", ax.addr));
      end else begin
        cmd = data_page_owner[page];
        be_bind_by_data(cmd);
        if (!cmd.is_read || !cmd.exp_data || cmd.state != CmdFetched ||
            !(cmd.be_seen || cmd.fw_moves_data))
          tb_error($sformatf("%s: unexpected data write at %h (state %s, back end %0d)",
                             cmd.describe(), ax.addr, cmd.state.name(), cmd.be_seen));
        burst.cmd = cmd;
        cmd.data_aw_open++;
        host_writes_open++;
        tb_info($sformatf("data write id %0d at %h len %0d for cmd %0d", ax.id, ax.addr, ax.len,
                          cmd.id));
      end
    end else begin
      tb_error($sformatf("host write with ID %0d", ax.id));
    end
    writes.push_back(burst);
  endfunction

  // W BEATS

  function automatic void apply_cqe(tb_burst burst, hnv_host_w_t w);
    hnv_cqe_t cqe;
    tb_cmd cmd;
    int unsigned off, key;
    off = burst.addr[4:0];
    if (w.strb != (32'hffff << off))
      tb_error($sformatf("CQE write strobes %h at %h", w.strb, burst.addr));
    cqe = w.data[8*off+:128];
    wr_bytes(SpHost, burst.addr, {128'b0, cqe}, CqeBytes);
    if (cqe.phase != burst.phase)
      tb_error($sformatf("CQE in CQ %0d slot %0d has phase %0d, expected %0d", burst.cq,
                         burst.slot, cqe.phase, burst.phase));
    else if (burst.slot == 0 && !burst.phase) cover_hit(CovCqPhaseWrap);
    key = cmd_key(cqe.sqid, cqe.cid);
    if (!cmd_live.exists(key)) begin
      tb_error($sformatf("CQE for no outstanding command (sq %0d cid %0d) in CQ %0d", cqe.sqid,
                         cqe.cid, burst.cq));
      return;
    end
    cmd = cmd_live[key];
    burst.cmd = cmd;
    if (cmd.state == CmdCqeWritten || cmd.state == CmdDone) begin
      tb_error($sformatf("%s: second CQE", cmd.describe()));
      return;
    end
    if (cmd.state != CmdFetched)
      tb_error($sformatf("%s: CQE before its SQE was fetched", cmd.describe()));
    if (sqs[cmd.sqid].cqid != burst.cq)
      tb_error($sformatf("%s: CQE in CQ %0d, SQ maps to CQ %0d", cmd.describe(), burst.cq,
                         sqs[cmd.sqid].cqid));
    tb_info($sformatf("CQE in CQ %0d slot %0d: %s slot %0d SQHD %0d status %0h", burst.cq,
                      burst.slot, cmd.describe(), cmd.slot, cqe.sqhd, cqe.status));
    hnv_ref_model::check_cqe(cmd, cqe, burst.aw_cycle);
    check_cqe_after_crsp(cmd, burst.aw_cycle);
    cover_cqe(cmd, cqe);
    cmd.cqe = cqe;
    cmd.cqe_cycle = cycle;
    cmd.cqe_aw_cycle = burst.aw_cycle;
    cmd.state = CmdCqeWritten;
    cqs[burst.cq].arrived++;
  endfunction

  function automatic void apply_data(tb_burst burst, hnv_host_w_t w, longint unsigned addr);
    longint unsigned line, page;
    int unsigned lo, hi, byte_in_page;
    line = addr & ~64'd31;
    if (burst.beat == 0 && (w.strb & ((32'd1 << addr[4:0]) - 1)) != 0)
      tb_error($sformatf("data write at %h has strobes %h below its address", addr, w.strb));
    if (burst.cmd != null) begin
      page = line >> 12;
      lo = burst.cmd.page_lo.exists(page) ? burst.cmd.page_lo[page] : 0;
      hi = burst.cmd.page_hi.exists(page) ? burst.cmd.page_hi[page] : 0;
      for (int b = 0; b < 32; b++) begin
        byte_in_page = int'(line & 4095) + b;
        if (w.strb[b] && (byte_in_page < lo || byte_in_page >= hi)) begin
          tb_error($sformatf("%s: data write to %h outside its range %0d..%0d of the page",
                             burst.cmd.describe(), line + b, lo, hi));
          break;
        end
      end
    end
    line_wr(SpHost, line, w.data, w.strb);
  endfunction

  function automatic void drain_w();
    tb_burst burst;
    hnv_host_w_t w;
    while (writes.size() > 0 && wbeats.size() > 0) begin
      burst = writes[0];
      w = wbeats.pop_front();
      if (w.last != (burst.beat == burst.len))
        tb_error($sformatf("host W id %0d beat %0d of %0d with WLAST %0d", burst.id, burst.beat,
                           burst.len + 1, w.last));
      if (burst.is_cqe) apply_cqe(burst, w);
      else apply_data(burst, w, beat_addr(burst, burst.beat));
      burst.beat++;
      if (burst.beat > burst.len) begin
        void'(writes.pop_front());
        burst.due = cycle + (burst.is_cqe ? stream.urange(host_cqe_b_lat_min, host_cqe_b_lat_max) :
                                            stream.urange(host_b_lat_min, host_b_lat_max));
        check_latency("write", burst, burst.is_cqe ? host_cqe_b_lat_max : host_b_lat_max);
        bresps.push_back(burst);
      end
    end
  endfunction

  // STAGED R ORDER
  // Descriptor beats go one at a time with an idle cycle after each, so that
  // the beat taken last is known to sit in the skid entry of the block's R
  // slice when RREADY is low in that idle cycle, behind a beat that the
  // descriptor prefetch refused. No descriptor beat goes then until RREADY
  // is high again. A failed SQE read, and every SQE read behind it, waits
  // until host_fail_release is set and RREADY is high. Its beats then go but
  // the last, which waits until host_fail_last_after is set and RREADY is
  // high, and then for that many descriptor beats.

  function automatic tb_burst oldest(int unsigned id);
    foreach (reads[i]) if (reads[i].id == id) return reads[i];
    return null;
  endfunction

  function automatic bit next_r_staged(output hnv_host_r_t beat);
    tb_burst pick, sqe, desc;
    bit desc_taken, moving;
    beat = '0;
    pick = null;
    desc_taken = rsp_o.r_valid && rsp_o.r.id == HostIdDesc;
    if (desc_gap && !req_i.r_ready) begin
      desc_blocked = 1;
      host_desc_refusals++;
      host_desc_run = desc_since_rise;
      desc_since_rise = 0;
    end else if (desc_blocked && req_i.r_ready) begin
      desc_blocked = 0;
    end
    desc_gap = desc_taken;
    moving = !desc_blocked && req_i.r_ready;

    // failed SQE read
    sqe = oldest(HostIdSqe);
    if (sqe != null && !sqe.resp[1]) sqe = null;
    if (sqe == null) begin
      fail_going = 0;
      fail_counting = 0;
    end
    if (sqe != null && !fail_going && host_fail_release && moving) fail_going = 1;
    if (sqe != null && fail_going && !fail_counting && sqe.beat == sqe.len &&
        host_fail_last_after >= 0 && moving) begin
      fail_counting = 1;
      fail_desc = 0;
    end
    host_fail_state = (sqe == null) ? 0 : !fail_going ? 1 : !fail_counting ? 2 : 3;

    desc = oldest(HostIdDesc);
    if (desc != null && (desc.due > cycle + 1 || desc_taken || desc_blocked)) desc = null;
    if (sqe != null && fail_going && sqe.beat < sqe.len) pick = sqe;
    else if (fail_counting && (fail_desc >= host_fail_last_after || desc_blocked)) pick = sqe;
    else if (r_current != null && r_current != sqe && r_current.id != HostIdDesc &&
             r_current.beat != 0)
      pick = r_current;
    else if (desc != null) pick = desc;
    else
      foreach (reads[i])
        if (reads[i].id != HostIdDesc && reads[i].due <= cycle + 1 &&
            reads[i] == oldest(reads[i].id) && !(reads[i].id == HostIdSqe && sqe != null)) begin
          pick = reads[i];
          break;
        end
    if (pick == null) return 0;
    r_current = pick;
    beat.id = pick.id[7:0];
    beat.data = line_rd(SpHost, beat_addr(pick, pick.beat) & ~64'd31);
    beat.resp = pick.resp;
    beat.last = pick.beat == pick.len;
    return 1;
  endfunction

  // RESPONSES

  // The failed read halts its SQ, and the later reads of the SQ are dropped
  function automatic void sqe_error_seen(tb_burst burst);
    if (!burst.sq_known || burst.sq_dropped || sq_halted[burst.cq]) return;
    sq_halt_begin(burst.cq, burst.slot);
    foreach (reads[i])
      if (reads[i] != burst && reads[i].sq_known && reads[i].cq == burst.cq)
        reads[i].sq_dropped = 1;
  endfunction

  function automatic void sqe_data_seen(tb_burst burst);
    int unsigned slot;
    if (!sqs[burst.cq].valid) return;
    for (int unsigned i = 0; i < (burst.len + 1) / 2; i++) begin
      slot = (burst.slot + i) % sqs[burst.cq].entries;
      if (sqs[burst.cq].slot_cmd.exists(slot) && sqs[burst.cq].slot_cmd[slot].state == CmdFetched)
        sqs[burst.cq].slot_cmd[slot].sqe_data_cycle = cycle;
    end
  endfunction

  function automatic void b_done(tb_burst burst);
    if (burst.id < HostIdCqe) begin
      wr_id_busy[burst.id[5:0]] = 0;
      if (burst.cmd != null) host_writes_open--;
    end
    if (burst.is_cqe) begin
      if (burst.cmd != null) burst.cmd.note_cqe_b(cycle);
      if (burst.resp != AxiRespOkay && cqe_error_stamp[burst.cq] == 0) begin
        cqe_error_stamp[burst.cq] = cycle;
        cqe_error_tail[burst.cq] = cqs[burst.cq].dut_tail;
      end
      // CQEs of a halted CQ raise no interrupt, even with an OKAY B
      if (burst.cmd != null && cqs[burst.cq].ien && burst.resp == AxiRespOkay &&
          cqe_error_stamp[burst.cq] == 0) begin
        vec_credit[cqs[burst.cq].vector].push_back(cycle);
        if (cqs[burst.cq].vector != 0)
          credit_log.push_back('{stamp: cycle, vector: cqs[burst.cq].vector});
        tb_info($sformatf("CQE B for CQ %0d credits vector %0d", burst.cq, cqs[burst.cq].vector));
      end
    end else if (burst.cmd != null) begin
      if (burst.cmd.data_aw_open == 0) tb_error("data B count underflow");
      else burst.cmd.data_aw_open--;
      burst.cmd.last_data_b = cycle;
      if (burst.resp != AxiRespOkay) burst.cmd.data_b_error = 1;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    tb_burst burst;
    hnv_host_r_t beat;
    bit send;
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      bresps.delete();
      wbeats.delete();
      r_current = null;
      desc_gap = 0;
      desc_blocked = 0;
      desc_since_rise = 0;
      fail_going = 0;
      fail_counting = 0;
      host_fail_state = 0;
      sqe_ar_busy = 0;
      rd_id_busy = '0;
      wr_id_busy = '0;
      foreach (sqe_ar_open[q]) sqe_ar_open[q].delete();
      desc_reads_open = 0;
      host_w_owed = 0;
      host_cqe_b_owed = 0;
      host_reads_open = 0;
      host_writes_open = 0;
      host_model_held = 0;
      rsp_o <= '0;
    end else begin
      if (dump_request)
        $display("%s", $sformatf({"  host memory: %0d reads, %0d writes without data, %0d B ",
                                  "pending, %0d data reads open, R valid %0d id %0d ready %0d, ",
                                  "B valid %0d ready %0d"}, reads.size(), writes.size(),
                                 bresps.size(), host_reads_open, rsp_o.r_valid, rsp_o.r.id,
                                 req_i.r_ready, rsp_o.b_valid, req_i.b_ready));

      if (sqe_ar_log && req_i.ar_valid && req_i.ar.id == HostIdSqe && !sqe_ar_busy)
        sqe_ar_rises.push_back('{stamp: cycle, addr: req_i.ar.addr});
      sqe_ar_busy = req_i.ar_valid && !rsp_o.ar_ready;

      // handshakes of the cycle that ends now
      if (req_i.ar_valid && rsp_o.ar_ready) accept_ar(req_i.ar);
      if (req_i.aw_valid && rsp_o.aw_ready) accept_aw(req_i.aw);
      if (req_i.w_valid && rsp_o.w_ready) wbeats.push_back(req_i.w);
      if (req_i.w_valid && rsp_o.w_ready && !(writes.size() > 0 && writes[0].is_cqe))
        host_data_bytes += $countones(req_i.w.strb);
      if (rsp_o.r_valid && req_i.r_ready && rsp_o.r.id < HostIdSqe) host_data_bytes += BeatBytes;
      drain_w();
      if (rsp_o.r_valid && req_i.r_ready || rsp_o.b_valid && req_i.b_ready) last_host_rsp = cycle;
      if (rsp_o.r_valid && req_i.r_ready && rsp_o.r.id == HostIdDesc) begin
        last_desc_rsp = cycle;
        host_desc_beats++;
        desc_since_rise++;
        if (fail_counting) fail_desc++;
      end
      if (rsp_o.r_valid && req_i.r_ready) begin
        if (r_current.id == HostIdSqe && r_current.beat == 0 && rsp_o.r.resp[1])
          sqe_error_seen(r_current);
        if (r_current.id == HostIdSqe && rsp_o.r.last && rsp_o.r.resp[1]) sqe_error_last = cycle;
        r_current.beat++;
        if (r_current.beat > r_current.len) begin
          if (r_current.id == HostIdDesc) tb_info($sformatf("descriptor data at %h", r_current.addr));
          if (r_current.id == HostIdDesc && desc_reads_open > 0) desc_reads_open--;
          if (r_current.id == HostIdSqe) begin
            sqe_data_seen(r_current);
            if (r_current.sq_known && sqe_ar_open[r_current.cq].size() == 0)
              tb_error($sformatf("SQE read of SQ %0d returned with none open", r_current.cq));
            else if (r_current.sq_known) void'(sqe_ar_open[r_current.cq].pop_front());
          end
          if (r_current.id < HostIdSqe) begin
            rd_id_busy[r_current.id[5:0]] = 0;
            host_reads_open--;
          end
          drop_burst(reads, r_current);
          r_current = null;
        end
      end
      if (rsp_o.b_valid && req_i.b_ready) begin
        b_done(bresps[0]);
        void'(bresps.pop_front());
      end

      // R for the next cycle
      if (host_desc_rd_hold)
        foreach (reads[i])
          if (reads[i].id == HostIdDesc && reads[i].beat == 0) reads[i].due = cycle + 2;
      host_desc_waiting = 0;
      if (host_r_staged)
        foreach (reads[i])
          if (reads[i].id == HostIdDesc) host_desc_waiting += reads[i].len + 1 - reads[i].beat;
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        if (host_r_staged) send = next_r_staged(beat);
        else
          send = next_r(reads, r_current, SpHost, host_reorder, host_interleave, host_resp_gap_pct,
                        stream, beat);
        rsp_o.r_valid <= send;
        if (send) rsp_o.r <= beat;
      end

      // B for the next cycle
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        burst = next_b(bresps, host_reorder, host_resp_gap_pct, stream);
        rsp_o.b_valid <= burst != null;
        if (burst != null) rsp_o.b <= '{burst.id[HostIdW-1:0], burst.resp};
      end

      host_model_held = reads.size() + writes.size() + bresps.size() + wbeats.size();
      host_w_owed = writes.size();
      host_cqe_b_owed = 0;
      foreach (writes[i]) if (writes[i].is_cqe) host_cqe_b_owed++;
      foreach (bresps[i]) if (bresps[i].is_cqe) host_cqe_b_owed++;

      rsp_o.ar_ready <= stream.chance(host_ready_pct) && !host_ar_hold;
      rsp_o.aw_ready <= stream.chance(host_ready_pct);
      rsp_o.w_ready <= (writes.size() > 0 || host_w_before_aw) && wbeats.size() < 32 &&
          stream.chance(host_ready_pct);
    end
  end

  final
    $display("%s", $sformatf({"SQE read stop check: %0d reads checked, %0d halts, %0d reads ",
                              "dropped after them (latest %0d cycles after the error beat), %0d ",
                              "SQ deletions, %0d reads after a Delete SQ write (latest %0d ",
                              "cycles after its B)"}, stop_reads_checked, stop_halts,
                             stop_dropped_reads, stop_dropped_latest, stop_deletes,
                             stop_deleting_reads, stop_deleting_latest));

  function automatic int unsigned outstanding();
    return reads.size() + writes.size() + bresps.size();
  endfunction

endmodule
