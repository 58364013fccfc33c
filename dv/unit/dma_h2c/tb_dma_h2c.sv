// Unit testbench of the host-to-device DMA against host and buffer memory models.
module tb_dma_h2c;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned ReadIds = Cfg.host_reads_out;
  localparam int unsigned Watchdog = 20000;
  localparam bit BitBuckets = 1'b0;
  localparam string WriteSide = "buffer";
  localparam string ArName = "host read";
  localparam string AwName = "buffer write";

  `include "tb_dma_segments.svh"

  // DUT
  logic         ar_valid;
  hnv_host_ax_t ar;
  logic         ar_ready;
  logic         r_valid;
  hnv_host_r_t  r;
  logic         r_ready;
  logic         buf_aw_valid;
  hnv_buf_ax_t  buf_aw;
  logic         buf_aw_ready;
  logic         buf_w_valid;
  hnv_buf_w_t   buf_w;
  logic         buf_w_ready;
  logic         buf_b_valid;
  hnv_buf_b_t   buf_b;
  logic         buf_b_ready;

  hnv_dma_h2c #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .seg_valid_i   (seg_valid),
      .seg_i         (seg),
      .seg_ready_o   (seg_ready),
      .ar_valid_o    (ar_valid),
      .ar_o          (ar),
      .ar_ready_i    (ar_ready),
      .r_valid_i     (r_valid),
      .r_i           (r),
      .r_ready_o     (r_ready),
      .buf_aw_valid_o(buf_aw_valid),
      .buf_aw_o      (buf_aw),
      .buf_aw_ready_i(buf_aw_ready),
      .buf_w_valid_o (buf_w_valid),
      .buf_w_o       (buf_w),
      .buf_w_ready_i (buf_w_ready),
      .buf_b_valid_i (buf_b_valid),
      .buf_b_i       (buf_b),
      .buf_b_ready_o (buf_b_ready),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .rsp_ready_i   (rsp_ready),
      .idle_o        (idle)
  );

  // REFERENCE DATA
  // Host memory contents are a hash of the byte address, so any misplaced byte shows.
  function automatic logic [7:0] host_byte(input longint unsigned addr);
    logic [31:0] mixed;
    mixed = (addr[31:0] ^ (addr[63:32] * 32'h0101_0101) ^ 32'h5bd1_e995) * 32'h9e37_79b1;
    return mixed[31:24] ^ mixed[15:8];
  endfunction

  // Expected buffer bytes of a segment, and the host lines it reads
  function automatic void add_expected(input hnv_seg_t sg, input int id);
    int unsigned length;
    length = int'(sg.length);
    for (int unsigned k = 0; k < length; k++) begin
      longint unsigned line;
      int unsigned lane;
      line = {32'd0, sg.buf_addr + k} >> 5;
      lane = (sg.buf_addr + k) & 31;
      if (!exp_mask.exists(line)) begin
        exp_mask[line] = '0;
        exp_data[line] = '0;
        wr_mask[line]  = '0;
        xfer_lines[id].push_back(line);
      end
      exp_mask[line][lane] = 1'b1;
      exp_data[line][lane*8+:8] = host_byte(sg.host_addr + 64'(k));
      buf_owner[line] = id;
    end
    for (longint unsigned k = 0; k < 64'(length); k += 32) host_owner[(sg.host_addr+k)>>5] = id;
    host_owner[(sg.host_addr+64'(length)-1)>>5] = id;
    add_requests(sg.host_addr, sg.buf_addr, length);
  endfunction

  // EXPECTED DATA REQUESTS
  // A segment is cut where the segment ends, at a 512-byte host block or at a
  // 4 KiB buffer page, whichever comes first. Each request is one host read
  // and one buffer write burst over the beats that hold its bytes.
  typedef struct {
    longint unsigned host_addr;
    logic [31:0]     buf_addr;
    int unsigned     length;
  } request_t;

  request_t        host_requests[longint unsigned][$];  // by host beat address
  request_t        buf_requests [longint unsigned][$];  // by buffer beat address
  logic     [31:0] failed_mask  [longint unsigned];  // buffer bytes of failed host reads
  int unsigned     buf_writes_open;
  int unsigned     count_host_requests;
  int unsigned     count_buf_requests;
  int unsigned     count_failed_reads;

  function automatic void add_requests(input longint unsigned host_addr,
                                       input logic [31:0] buf_addr, input int unsigned length);
    longint unsigned done = 0;
    while (done < 64'(length)) begin
      request_t        request;
      longint unsigned host_now = host_addr + done;
      longint unsigned buf_now = 64'(buf_addr) + done;
      longint unsigned block_end = (((host_now >> 9) + 1) << 9) - host_addr;
      longint unsigned page_end = (((buf_now >> 12) + 1) << 12) - 64'(buf_addr);
      longint unsigned stop = 64'(length);
      if (block_end < stop) stop = block_end;
      if (page_end < stop) stop = page_end;
      request.host_addr = host_now;
      request.buf_addr = 32'(buf_now);
      request.length = int'(stop - done);
      host_requests[host_now>>5].push_back(request);
      buf_requests[buf_now>>5].push_back(request);
      done = stop;
    end
  endfunction

  function automatic int unsigned beats_of(input longint unsigned addr, input int unsigned length);
    return int'(((addr + 64'(length) - 1) >> 5) - (addr >> 5)) + 1;
  endfunction

  // Takes the request that a host read or a buffer burst stands for, or
  // reports that none does.
  function automatic bit take_request(input bit host_side, input longint unsigned addr,
                                      input int unsigned beats, output request_t request);
    longint unsigned key = addr >> 5;
    request_t candidates[$];
    if (host_side && host_requests.exists(key)) candidates = host_requests[key];
    if (!host_side && buf_requests.exists(key)) candidates = buf_requests[key];
    foreach (candidates[i]) begin
      longint unsigned start = host_side ? candidates[i].host_addr : 64'(candidates[i].buf_addr);
      if (beats_of(start, candidates[i].length) == beats) begin
        request = candidates[i];
        candidates.delete(i);
        if (host_side) count_host_requests++;
        else count_buf_requests++;
        if (host_side) host_requests[key] = candidates;
        else buf_requests[key] = candidates;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void mark_failed(input request_t request);
    count_failed_reads++;
    for (int unsigned k = 0; k < request.length; k++) begin
      longint unsigned byte_addr = 64'(request.buf_addr) + 64'(k);
      if (!failed_mask.exists(byte_addr >> 5)) failed_mask[byte_addr>>5] = '0;
      failed_mask[byte_addr>>5][byte_addr[4:0]] = 1'b1;
    end
  endfunction

  // HOST READ MODEL
  // Reads are answered in any order once due, with beats of different IDs
  // interleaved.
  typedef struct {
    logic [7:0]      id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    int unsigned     due;
    int unsigned     err_beat;
  } host_read_t;

  host_read_t host_reads[$];
  int         due_reads [$];
  bit         id_open   [int];
  int         r_index;

  // BUFFER WRITE MODEL
  typedef struct {
    hnv_buf_ax_t ax;
    int          xfer;
  } buf_aw_t;

  typedef struct {
    logic [1:0]  resp;
    int unsigned due;
    int          xfer;
  } buf_b_t;

  buf_aw_t     buf_aws    [$];
  int unsigned buf_w_beat;
  buf_b_t      buf_bs     [$];

  task automatic clear_models();
    host_reads.delete();
    host_requests.delete();
    buf_requests.delete();
    failed_mask.delete();
    buf_writes_open = 0;
    buf_aws.delete();
    buf_bs.delete();
    buf_w_beat = 0;
    id_open.delete();
    clear_segments();
  endtask

  function automatic void check_stopped_models();
    if (host_reads.size() != 0) fail("host reads still owed data while idle");
  endfunction

  // W BEAT CHECK
  task automatic check_w(input hnv_buf_w_t beat);
    buf_aw_t head;
    if (buf_aws.size() == 0) begin
      fail("buffer W beat without an AW");
      return;
    end
    head = buf_aws[0];
    begin
      longint unsigned line = (64'(head.ax.addr) >> 5) + 64'(buf_w_beat);
      if (failed_mask.exists(line) && (failed_mask[line] & beat.strb) != '0)
        fail($sformatf("buffer line %0h written with data of a failed host read", line));
    end
    if (!check_w_bytes(beat.data, beat.strb, (64'(head.ax.addr) >> 5) + 64'(buf_w_beat))) return;
    if (beat.last != (buf_w_beat == int'(head.ax.len))) fail("buffer WLAST misplaced");
    if (buf_w_beat == int'(head.ax.len)) begin
      buf_b_t bb;
      bb.xfer = head.xfer;
      bb.due  = cycle + pick(0, buf_delay);
      bb.resp = (($urandom % 100) < buf_err_pct) ? 2'b10 : 2'b00;
      if (buf_bs.size() > 0 && bb.due < buf_bs[$].due) bb.due = buf_bs[$].due;
      buf_bs.push_back(bb);
      void'(buf_aws.pop_front());
      buf_w_beat = 0;
    end else begin
      buf_w_beat++;
    end
  endtask

  // CYCLE LOOP
  always @(posedge clk) begin
    cycle++;
    seg_fire = seg_valid && seg_ready;
    ar_fire  = ar_valid && ar_ready;
    r_fire   = r_valid && r_ready;
    aw_fire  = buf_aw_valid && buf_aw_ready;
    w_fire   = buf_w_valid && buf_w_ready;
    b_fire   = buf_b_valid && buf_b_ready;
    rsp_fire = rsp_valid && rsp_ready;
    check_reset(seg_fire || ar_fire || aw_fire || w_fire || b_fire || rsp_fire, {
                seg_ready, ar_valid, r_ready, buf_aw_valid, buf_w_valid, buf_b_ready, rsp_valid});

    if (rst_n) begin
      check_stop(ar_valid, ar_fire, buf_aw_valid, aw_fire);
      if (seg_fire) take_segment();

      // Host reads
      if (ar_fire) begin
        host_read_t hr;
        request_t   hr_request;
        if (ar.addr[4:0] != 0) fail("host AR not beat aligned");
        if (ar.size != AxiSizeBeat || ar.burst != AxiBurstIncr) fail("host AR type");
        if (ar.cache != 0 || ar.prot != 0) fail("host AR cache or prot not 0");
        if (ar.len > 15) fail("host AR longer than 16 beats");
        if ((ar.addr >> 9) != ((ar.addr + 32 * ar.len) >> 9)) fail("host AR leaves its block");
        if (int'(ar.id) >= ReadIds) fail("host AR ID out of range");
        else if (id_open[int'(ar.id)])
          fail($sformatf("host AR ID %0d reused before its data", ar.id));
        else id_open[int'(ar.id)] = 1;
        hr.id = ar.id;
        hr.addr = ar.addr;
        hr.beats = int'(ar.len) + 1;
        hr.sent = 0;
        hr.due = cycle + (fixed_delay ? host_delay : pick(0, host_delay));
        hr.err_beat = hr.beats;
        if (!take_request(1'b1, ar.addr, hr.beats, hr_request)) begin
          fail($sformatf("host AR %0h of %0d beats is not a request of any segment", ar.addr,
                         hr.beats));
          hr_request.length = 0;
        end
        if (($urandom % 100) < host_err_pct) begin
          if (hr_request.length != 0) mark_failed(hr_request);
          hr.err_beat = pick(0, hr.beats - 1);
          if (host_owner.exists(ar.addr >> 5)) xfers[host_owner[ar.addr>>5]].host_err = 1;
          else fail($sformatf("host AR to %0h outside every segment", ar.addr));
        end
        host_reads.push_back(hr);
      end
      if (r_fire) begin
        host_reads[r_index].sent++;
        if (host_reads[r_index].sent == host_reads[r_index].beats) begin
          id_open[int'(host_reads[r_index].id)] = 0;
          host_reads.delete(r_index);
        end
      end

      // Buffer writes
      if (aw_fire) begin
        buf_aw_t ba;
        request_t aw_request;
        longint unsigned line;
        if (buf_aw.addr[4:0] != 0) fail("buffer AW not beat aligned");
        if (buf_aw.size != AxiSizeBeat || buf_aw.burst != AxiBurstIncr) fail("buffer AW type");
        if (buf_aw.id != 0) fail("buffer AW ID not 0");
        if ((buf_aw.addr >> 12) != ((buf_aw.addr + 32 * buf_aw.len) >> 12)) begin
          fail("buffer AW crosses 4 KiB");
        end
        if (buf_aw.len > 16) fail("buffer AW longer than 17 beats");
        if (!take_request(1'b0, 64'(buf_aw.addr), int'(buf_aw.len) + 1, aw_request)) begin
          fail($sformatf("buffer AW %0h of %0d beats is not a request of any segment",
                         buf_aw.addr, int'(buf_aw.len) + 1));
        end
        buf_writes_open++;
        if (buf_writes_open > 16) fail("more than 16 buffer writes outstanding");
        line = 64'(buf_aw.addr) >> 5;
        ba.ax = buf_aw;
        ba.xfer = buf_owner.exists(line) ? buf_owner[line] : -1;
        if (ba.xfer < 0) fail($sformatf("buffer AW to %0h outside every segment", buf_aw.addr));
        else xfers[ba.xfer].writes_open++;
        buf_aws.push_back(ba);
      end
      if (w_fire) begin
        check_w(buf_w);
        count_w_beat();
      end
      if (b_fire) begin
        buf_b_t bb;
        bb = buf_bs.pop_front();
        buf_writes_open--;
        if (bb.xfer >= 0) begin
          xfers[bb.xfer].writes_open--;
          if (bb.resp != 2'b00) xfers[bb.xfer].buf_err = 1;
        end
      end
      if (rsp_fire) check_rsp(rsp);
      make_traffic();
    end

    // DRIVES
    drive_segment();
    ar_ready <= ($urandom % 100) < ready_pct;
    buf_aw_ready <= ($urandom % 100) < ready_pct;
    buf_w_ready <= buf_aws.size() > 0 && ($urandom % 100) < ready_pct;
    rsp_ready <= ($urandom % 100) < ready_pct;

    if (!(r_valid && !r_fire)) begin
      r_valid <= 1'b0;
      due_reads.delete();
      foreach (host_reads[i]) if (int'(cycle) >= int'(host_reads[i].due)) due_reads.push_back(i);
      if (due_reads.size() > 0 && ($urandom % 100) < ready_pct) begin
        int choice;
        // Zero-latency runs answer in order, the others pick any due read
        choice = (host_delay == 0) ? due_reads[0] : due_reads[$urandom%due_reads.size()];
        begin
          hnv_host_r_t beat;
          longint unsigned base;
          base = host_reads[choice].addr + 32 * host_reads[choice].sent;
          beat = '0;
          beat.id = host_reads[choice].id;
          for (int lane = 0; lane < 32; lane++) beat.data[lane*8+:8] = host_byte(base + 64'(lane));
          beat.resp = (host_reads[choice].sent == host_reads[choice].err_beat) ?
              (($urandom % 2) != 0 ? 2'b10 : 2'b11) : 2'b00;
          beat.last = (host_reads[choice].sent + 1 == host_reads[choice].beats);
          r_valid <= 1'b1;
          r <= beat;
          r_index <= choice;
        end
      end
    end

    if (!(buf_b_valid && !b_fire)) begin
      buf_b_valid <= 1'b0;
      if (buf_bs.size() > 0 && int'(cycle) >= int'(buf_bs[0].due)
          && ($urandom % 100) < ready_pct) begin
        buf_b_valid <= 1'b1;
        buf_b.id <= '0;
        buf_b.resp <= buf_bs[0].resp;
      end
    end

    if (!rst_n) begin
      r_valid <= 1'b0;
      buf_b_valid <= 1'b0;
      hold_segment_in_reset();
    end
  end

  final
    $display("requests matched: %0d host reads, %0d buffer writes, %0d failed host reads",
             count_host_requests, count_buf_requests, count_failed_reads);

  // SEQUENCE
  initial begin
    set_knobs();
    ar_ready = 0;
    r_valid = 0;
    r = '0;
    buf_aw_ready = 0;
    buf_w_ready = 0;
    buf_b_valid = 0;
    buf_b = '0;
    buf_writes_open = 0;
    count_host_requests = 0;
    count_buf_requests = 0;
    count_failed_reads = 0;
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    last_progress = cycle;
    fork
      stop_or_reset();
    join_none
    finish_test();
  end

endmodule
