// Unit testbench of the device-to-host DMA against host and buffer memory models.
module tb_dma_c2h;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned WriteIds = Cfg.host_writes_out;
  localparam int unsigned Watchdog = 20000;

  // TEST KNOBS
  string       mode;
  int unsigned num_xfers;
  int unsigned max_inflight;
  int unsigned ready_pct;
  int unsigned seg_gap_pct;
  int unsigned host_b_delay;
  int unsigned buf_latency;
  int unsigned host_err_pct;
  int unsigned buf_err_pct;
  int unsigned bucket_pct;
  int unsigned shared_tags;  // tags shared by open transfers, 0 for a tag each
  bit          aligned_only;
  bit          full_segments;
  bit          fixed_delay;
  bit          sweep;
  int unsigned sweep_index;

  logic        clk;
  logic        rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  hnv_ctrl_t     ctrl;
  logic          seg_valid;
  hnv_seg_t      seg;
  logic          seg_ready;
  logic          buf_ar_valid;
  hnv_buf_ax_t   buf_ar;
  logic          buf_ar_ready;
  logic          buf_r_valid;
  hnv_buf_r_t    buf_r;
  logic          buf_r_ready;
  logic          aw_valid;
  hnv_host_ax_t  aw;
  logic          aw_ready;
  logic          w_valid;
  hnv_host_w_t   w;
  logic          w_ready;
  logic          b_valid;
  hnv_host_b_t   b;
  logic          b_ready;
  logic          rsp_valid;
  hnv_xfer_rsp_t rsp;
  logic          rsp_ready;
  logic          idle;

  hnv_dma_c2h #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .seg_valid_i   (seg_valid),
      .seg_i         (seg),
      .seg_ready_o   (seg_ready),
      .buf_ar_valid_o(buf_ar_valid),
      .buf_ar_o      (buf_ar),
      .buf_ar_ready_i(buf_ar_ready),
      .buf_r_valid_i (buf_r_valid),
      .buf_r_i       (buf_r),
      .buf_r_ready_o (buf_r_ready),
      .aw_valid_o    (aw_valid),
      .aw_o          (aw),
      .aw_ready_i    (aw_ready),
      .w_valid_o     (w_valid),
      .w_o           (w),
      .w_ready_i     (w_ready),
      .b_valid_i     (b_valid),
      .b_i           (b),
      .b_ready_o     (b_ready),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .rsp_ready_i   (rsp_ready),
      .idle_o        (idle)
  );

  // REFERENCE DATA
  // Buffer contents are a hash of the byte address, so any misplaced byte shows.
  function automatic logic [7:0] buf_byte(input logic [31:0] addr);
    logic [31:0] mixed;
    mixed = (addr ^ 32'h5bd1_e995) * 32'h9e37_79b1;
    return mixed[31:24] ^ mixed[15:8];
  endfunction

  // TRANSFER MODEL
  typedef struct {
    int unsigned tag;
    bit          firmware;
    int          segs_total;
    int          segs_sent;
    int          writes_open;  // AW accepted, B not yet sent
    bit          host_err;
    bit          buf_err;
    bit          stopped;
    bit          done;
  } xfer_t;

  xfer_t                   xfers         [$];
  int                      tag_owner     [int unsigned]     [$];  // open transfers, oldest first
  hnv_seg_t                seg_queue     [$];
  int                      seg_xfer_queue[$];
  longint unsigned         host_cursor;
  logic            [ 31:0] buf_cursor;

  // Expected host memory by 32-byte line
  logic            [255:0] exp_data      [longint unsigned];
  logic            [ 31:0] exp_mask      [longint unsigned];
  logic            [ 31:0] wr_mask       [longint unsigned];
  int                      host_owner    [longint unsigned];
  int                      buf_owner     [longint unsigned];
  longint unsigned         xfer_lines    [int]              [$];

  int unsigned             status_seen   [4];
  int unsigned             xfers_made;
  int unsigned             xfers_done;
  int unsigned             cycle;
  int unsigned             last_progress;
  int unsigned             errors;

  task automatic fail(input string msg);
    errors++;
    if (errors < 10) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  function automatic int unsigned pick(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic void add_expected(input longint unsigned host, input logic [31:0] buf_a,
                                       input int unsigned length, input int id);
    for (int unsigned k = 0; k < length; k++) begin
      longint unsigned line;
      int unsigned lane;
      line = (host + 64'(k)) >> 5;
      lane = 32'((host + 64'(k)) & 31);
      if (!exp_mask.exists(line)) begin
        exp_mask[line] = '0;
        exp_data[line] = '0;
        wr_mask[line]  = '0;
        xfer_lines[id].push_back(line);
      end
      exp_mask[line][lane] = 1'b1;
      exp_data[line][lane*8+:8] = buf_byte(buf_a + k);
      host_owner[line] = id;
    end
  endfunction

  // One transfer: segments with host ranges in fresh pages, buffer contiguous
  task automatic make_xfer();
    int id;
    int nseg;
    int unsigned tag;
    xfer_t x;
    logic [31:0] buf_a;
    nseg = full_segments ? 32 : pick(1, 6);
    if (shared_tags != 0) tag = $urandom % shared_tags;
    else do tag = $urandom % Cfg.num_ctx; while (tag_owner.exists(tag));
    id = xfers.size();
    x.tag = tag;
    x.firmware = ($urandom % 4) == 0;
    x.segs_total = nseg;
    x.segs_sent = 0;
    x.writes_open = 0;
    x.host_err = 0;
    x.buf_err = 0;
    x.stopped = 0;
    x.done = 0;
    xfers.push_back(x);
    tag_owner[tag].push_back(id);
    buf_cursor = ((buf_cursor + 32'd127) & ~32'd63) + 32'd64;
    buf_a = aligned_only ? buf_cursor : buf_cursor + 4 * pick(0, 31);
    // The sweep walks the first segment through every dword of a 512-byte
    // block, and pairs every host lane with every buffer lane.
    if (sweep) begin
      nseg = 2;
      xfers[id].segs_total = 2;
      buf_a = buf_cursor + 4 * ((sweep_index / 8) % 8) + 32 * pick(0, 3);
    end
    for (int s = 0; s < nseg; s++) begin
      hnv_seg_t sg;
      int unsigned length;
      int unsigned offset;
      bit crosses;
      crosses = !aligned_only && !full_segments && ($urandom % 8 == 0);
      if (full_segments) begin
        length = 4096;
      end else begin
        case ($urandom % 4)
          0: length = 4 * pick(1, 8);
          1: length = 4 * pick(1, 128);
          default: length = 4 * pick(1, 1024);
        endcase
      end
      offset = 0;
      if (!aligned_only) begin
        offset = crosses ? 4 * pick(0, 1023) : 4 * pick(0, (4096 - length) / 4);
      end
      if (sweep) begin
        crosses = 0;
        offset  = (s == 0) ? 4 * (sweep_index % 128) + 512 * pick(0, 7) : 0;
        length  = (s == 0) ? 4096 - offset : 4 * pick(1, 1024);
      end
      sg = '0;
      sg.tag = TagW'(tag);
      sg.host_addr = host_cursor + 64'(offset);
      sg.buf_addr = buf_a;
      sg.length = SegLenW'(length);
      sg.bit_bucket = !full_segments && ($urandom % 100) < bucket_pct;
      sg.first = (s == 0);
      sg.last = (s == nseg - 1);
      sg.firmware = x.firmware;
      if (!sg.bit_bucket) add_expected(sg.host_addr, buf_a, length, id);
      for (int unsigned k = 0; k < length; k += 32) buf_owner[{32'd0, buf_a+k}>>5] = id;
      buf_owner[{32'd0, buf_a+length-1}>>5] = id;
      host_cursor = (((sg.host_addr + 64'(length)) >> 12) + 1 + 64'($urandom % 2)) << 12;
      buf_a = buf_a + length;
      seg_queue.push_back(sg);
      seg_xfer_queue.push_back(id);
    end
    buf_cursor = buf_a;
    sweep_index++;
    xfers_made++;
  endtask

  function automatic int open_xfers();
    return xfers_made - xfers_done;
  endfunction

  // BUFFER READ MODEL
  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
    int unsigned due;
    int unsigned err_beat;  // beat with an error response, or beats for none
  } buf_burst_t;

  buf_burst_t  buf_bursts[$];
  int unsigned buf_beat;

  // HOST WRITE MODEL
  typedef struct {
    hnv_host_ax_t ax;
    int           id;
  } host_aw_t;

  typedef struct {
    logic [7:0]  id;
    logic [1:0]  resp;
    int unsigned due;
    int          xfer;
  } host_b_t;

  host_aw_t    host_aws    [$];
  int unsigned host_w_beat;
  host_b_t     host_bs     [$];
  bit          id_open     [int];
  int          b_index;

  // THROUGHPUT
  int unsigned w_beats;
  int unsigned first_w;
  int unsigned last_w;

  task automatic clear_models();
    buf_bursts.delete();
    host_aws.delete();
    host_bs.delete();
    seg_queue.delete();
    seg_xfer_queue.delete();
    tag_owner.delete();
    buf_beat = 0;
    host_w_beat = 0;
    w_in_burst = 0;
    id_open.delete();
    foreach (xfers[i]) xfers[i].done = 1;
    xfers_done = xfers_made;
  endtask

  // CHECKS ON A TRANSFER RESPONSE
  // The response names no transfer, so like the back end it is taken for the
  // oldest open transfer of its tag.
  task automatic check_rsp(input hnv_xfer_rsp_t r);
    int id;
    if (!tag_owner.exists(int'(r.tag))) begin
      fail($sformatf("response for tag %0d with no open transfer", r.tag));
      return;
    end
    id = tag_owner[int'(r.tag)][0];
    if (xfers[id].segs_sent != xfers[id].segs_total) begin
      fail($sformatf("tag %0d answered before its last segment", r.tag));
    end
    if (xfers[id].writes_open != 0) begin
      fail($sformatf(
           "tag %0d answered with %0d host writes unacknowledged", r.tag, xfers[id].writes_open));
    end
    if (r.firmware != xfers[id].firmware) fail($sformatf("tag %0d firmware flag", r.tag));
    case (r.status)
      XferOk: begin
        if (xfers[id].host_err || xfers[id].buf_err) begin
          fail($sformatf("tag %0d OK despite an injected error", r.tag));
        end
        foreach (xfer_lines[id][i]) begin
          longint unsigned line;
          line = xfer_lines[id][i];
          if (wr_mask[line] != exp_mask[line]) begin
            fail($sformatf(
                 "tag %0d OK but line %0h written %h expected %h",
                 r.tag,
                 line,
                 wr_mask[line],
                 exp_mask[line]
                 ));
            break;
          end
        end
      end
      XferHostErr: if (!xfers[id].host_err) fail($sformatf("tag %0d spurious host error", r.tag));
      XferBufErr: if (!xfers[id].buf_err) fail($sformatf("tag %0d spurious buffer error", r.tag));
      default: if (!xfers[id].stopped) fail($sformatf("tag %0d aborted without a stop", r.tag));
    endcase
    status_seen[r.status]++;
    xfers[id].done = 1;
    xfers_done++;
    void'(tag_owner[int'(r.tag)].pop_front());
    if (tag_owner[int'(r.tag)].size() == 0) tag_owner.delete(int'(r.tag));
    last_progress = cycle;
  endtask

  // W BEAT CHECK
  task automatic check_w(input hnv_host_w_t beat);
    host_aw_t head;
    longint unsigned line;
    if (host_aws.size() == 0) begin
      fail("W beat without an AW");
      return;
    end
    head = host_aws[0];
    line = (head.ax.addr >> 5) + 64'(host_w_beat);
    for (int lane = 0; lane < 32; lane++) begin
      if (beat.strb[lane]) begin
        if (!exp_mask.exists(line) || !exp_mask[line][lane]) begin
          fail($sformatf("write to unexpected byte %0h", (line << 5) + 64'(lane)));
          return;
        end
        if (wr_mask[line][lane]) begin
          fail($sformatf("byte %0h written twice", (line << 5) + 64'(lane)));
        end
        if (beat.data[lane*8+:8] != exp_data[line][lane*8+:8]) begin
          fail($sformatf(
               "byte %0h is %02h expected %02h",
               (line << 5) + 64'(lane),
               beat.data[lane*8+:8],
               exp_data[line][lane*8+:8]
               ));
        end
        wr_mask[line][lane] = 1'b1;
      end
    end
    if (beat.last != (host_w_beat == int'(head.ax.len))) fail("WLAST misplaced");
    if (host_w_beat == int'(head.ax.len)) begin
      host_b_t hb;
      hb.id   = head.ax.id;
      hb.xfer = head.id;
      hb.due  = cycle + (fixed_delay ? host_b_delay : pick(0, host_b_delay));
      hb.resp = (($urandom % 100) < host_err_pct) ? (($urandom % 2) != 0 ? 2'b10 : 2'b11) : 2'b00;
      host_bs.push_back(hb);
      void'(host_aws.pop_front());
      host_w_beat = 0;
    end else begin
      host_w_beat++;
    end
  endtask

  // CYCLE LOOP
  bit seg_fire;
  bit ar_fire;
  bit r_fire;
  bit aw_fire;
  bit w_fire;
  bit b_fire;
  bit rsp_fire;
  bit ar_valid_seen;
  bit aw_valid_seen;
  bit stop_q;
  int unsigned reset_edges;
  logic [6:0] handshake_outputs;  // readies and valids driven by the DUT
  bit w_in_burst;

  always @(posedge clk) begin
    cycle++;
    seg_fire = seg_valid && seg_ready;
    ar_fire  = buf_ar_valid && buf_ar_ready;
    r_fire   = buf_r_valid && buf_r_ready;
    aw_fire  = aw_valid && aw_ready;
    w_fire   = w_valid && w_ready;
    b_fire   = b_valid && b_ready;
    rsp_fire = rsp_valid && rsp_ready;

    if (!rst_n && (seg_fire || ar_fire || aw_fire || w_fire || b_fire || rsp_fire)) begin
      fail("handshake while in reset");
    end

    // The first edge in reset is not checked. At time zero the flops see no falling
    // reset and clear only on that edge.
    handshake_outputs = {
      seg_ready, buf_ar_valid, buf_r_ready, aw_valid, w_valid, b_ready, rsp_valid
    };
    if (!rst_n && reset_edges > 0 && handshake_outputs != '0) begin
      fail($sformatf("ready or valid high in reset (%b)", handshake_outputs));
    end
    reset_edges = rst_n ? 0 : reset_edges + 1;

    if (rst_n) begin
      // New requests once stop has been seen for a cycle. A request whose
      // valid rises in the first cycle of the stop was launched before it.
      if (stop_q && buf_ar_valid && !ar_valid_seen) fail("buffer read issued after stop");
      if (stop_q && aw_valid && !aw_valid_seen) fail("host write issued after stop");
      ar_valid_seen = buf_ar_valid && !ar_fire;
      aw_valid_seen = aw_valid && !aw_fire;
      stop_q = ctrl.stop;

      // Segments
      if (seg_fire) begin
        int id;
        id = seg_xfer_queue.pop_front();
        void'(seg_queue.pop_front());
        xfers[id].segs_sent++;
        if (ctrl.stop) xfers[id].stopped = 1;
        last_progress = cycle;
      end

      // Buffer reads
      if (ar_fire) begin
        buf_burst_t bb;
        if (buf_ar.addr[4:0] != 0) fail("buffer AR not beat aligned");
        if (buf_ar.size != AxiSizeBeat || buf_ar.burst != AxiBurstIncr) fail("buffer AR type");
        if ((buf_ar.addr >> 12) != ((buf_ar.addr + 32 * buf_ar.len) >> 12)) begin
          fail("buffer AR crosses 4 KiB");
        end
        bb.addr = buf_ar.addr;
        bb.beats = int'(buf_ar.len) + 1;
        bb.due = cycle + pick(0, buf_latency);
        bb.err_beat = bb.beats;
        if (($urandom % 100) < buf_err_pct) begin
          bb.err_beat = pick(0, bb.beats - 1);
          if (buf_owner.exists(64'(bb.addr) >> 5)) begin
            xfers[buf_owner[64'(bb.addr)>>5]].buf_err = 1;
          end else begin
            fail("buffer AR outside every transfer");
          end
        end
        buf_bursts.push_back(bb);
      end
      if (r_fire) begin
        if (buf_beat + 1 == buf_bursts[0].beats) begin
          void'(buf_bursts.pop_front());
          buf_beat = 0;
        end else begin
          buf_beat++;
        end
      end

      // Host writes
      if (aw_fire) begin
        host_aw_t ha;
        longint unsigned line;
        if (aw.addr[4:0] != 0) fail("host AW not beat aligned");
        if (aw.size != AxiSizeBeat || aw.burst != AxiBurstIncr) fail("host AW type");
        if (aw.len > 15) fail("host AW longer than 16 beats");
        if ((aw.addr >> 9) != ((aw.addr + 32 * aw.len) >> 9)) fail("host AW leaves its block");
        if (int'(aw.id) >= WriteIds) fail("host AW ID out of range");
        else if (id_open[int'(aw.id)]) fail($sformatf("host AW ID %0d reused before B", aw.id));
        else id_open[int'(aw.id)] = 1;
        line  = aw.addr >> 5;
        ha.ax = aw;
        ha.id = host_owner.exists(line) ? host_owner[line] : -1;
        if (ha.id < 0) fail($sformatf("host AW to %0h outside every segment", aw.addr));
        else xfers[ha.id].writes_open++;
        host_aws.push_back(ha);
      end
      // The whole payload is staged before the AW, so a burst never pauses
      if (w_in_burst && !w_valid) fail("host W paused inside a burst");
      if (w_fire) w_in_burst = !w.last;
      if (w_fire) begin
        check_w(w);
        w_beats++;
        if (w_beats == 1) first_w = cycle;
        last_w = cycle;
        last_progress = cycle;
      end
      if (b_fire) begin
        host_b_t hb;
        hb = host_bs[b_index];
        host_bs.delete(b_index);
        id_open[int'(hb.id)] = 0;
        if (hb.xfer >= 0) begin
          xfers[hb.xfer].writes_open--;
          if (hb.resp != 2'b00) xfers[hb.xfer].host_err = 1;
        end
      end
      if (rsp_fire) check_rsp(rsp);

      // Traffic generation
      while (xfers_made < num_xfers && open_xfers() < int'(max_inflight)
             && seg_queue.size() < 64 && !ctrl.stop) begin
        make_xfer();
      end
    end

    // DRIVES
    if (!(seg_valid && !seg_fire)) begin
      seg_valid <= 1'b0;
      if (seg_queue.size() > 0 && ($urandom % 100) >= seg_gap_pct) begin
        seg_valid <= 1'b1;
        seg <= seg_queue[0];
      end
    end
    buf_ar_ready <= ($urandom % 100) < ready_pct;
    aw_ready <= ($urandom % 100) < ready_pct;
    // Like the host port, pass W only behind an accepted AW
    w_ready <= host_aws.size() > 0 && ($urandom % 100) < ready_pct;
    rsp_ready <= ($urandom % 100) < ready_pct;

    if (!(buf_r_valid && !r_fire)) begin
      buf_r_valid <= 1'b0;
      if (buf_bursts.size() > 0 && int'(cycle) >= int'(buf_bursts[0].due)
          && ($urandom % 100) < ready_pct) begin
        logic [31:0] base;
        hnv_buf_r_t beat;
        base = buf_bursts[0].addr + 32 * buf_beat;
        beat = '0;
        for (int lane = 0; lane < 32; lane++) beat.data[lane*8+:8] = buf_byte(base + lane);
        beat.resp = (buf_beat == buf_bursts[0].err_beat) ? 2'b10 : 2'b00;
        beat.last = (buf_beat + 1 == buf_bursts[0].beats);
        buf_r_valid <= 1'b1;
        buf_r <= beat;
      end
    end

    if (!(b_valid && !b_fire)) begin
      b_valid <= 1'b0;
      if (host_bs.size() > 0) begin
        int choice;
        choice = $urandom % host_bs.size();
        if (int'(cycle) >= int'(host_bs[choice].due) && ($urandom % 100) < ready_pct) begin
          b_valid <= 1'b1;
          b.id <= host_bs[choice].id;
          b.resp <= host_bs[choice].resp;
          b_index <= choice;
        end
      end
    end

    // The models reset with the DUT, a segment may wait for the release
    if (!rst_n) begin
      buf_r_valid <= 1'b0;
      b_valid <= 1'b0;
      seg_valid <= seg_queue.size() > 0;
      if (seg_queue.size() > 0) seg <= seg_queue[0];
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    num_xfers = 400;
    max_inflight = 24;
    ready_pct = 70;
    seg_gap_pct = 30;
    host_b_delay = 300;
    buf_latency = 40;
    host_err_pct = 2;
    buf_err_pct = 2;
    bucket_pct = 15;
    shared_tags = 0;
    aligned_only = 0;
    full_segments = 0;
    fixed_delay = 0;
    sweep = 0;
    sweep_index = 0;
    if (mode == "throughput" || mode == "throughput_offset") begin
      num_xfers = 24;
      max_inflight = 8;
      ready_pct = 100;
      seg_gap_pct = 0;
      host_b_delay = 0;
      buf_latency = 0;
      host_err_pct = 0;
      buf_err_pct = 0;
      bucket_pct = 0;
      full_segments = 1;
      aligned_only = (mode == "throughput");
    end
    if (mode == "latency") begin
      // 128 KiB transfers against a host that acknowledges writes after 1 us
      num_xfers = 16;
      max_inflight = 8;
      ready_pct = 100;
      seg_gap_pct = 0;
      host_b_delay = 480;
      fixed_delay = 1;
      buf_latency = 0;
      host_err_pct = 0;
      buf_err_pct = 0;
      bucket_pct = 0;
      full_segments = 1;
      aligned_only = 1;
    end
    if (mode == "sweep") begin
      num_xfers = 256;
      sweep = 1;
      bucket_pct = 0;
      host_err_pct = 0;
      buf_err_pct = 0;
    end
    // Several open transfers per tag, whose responses must keep their order
    // although a later transfer (a short one or bit buckets) often finishes first
    if (mode == "tag_order") begin
      num_xfers = 300;
      shared_tags = 2;
      bucket_pct = 40;
      host_err_pct = 0;
      buf_err_pct = 0;
    end
    if (mode == "stop" || mode == "reset") begin
      num_xfers = 300;
    end
    void'($value$plusargs("xfers=%d", num_xfers));

    host_cursor = 64'h0000_00ff_fff0_0000;
    buf_cursor = 32'h1000_0000;
    ctrl = '0;
    seg_valid = 0;
    seg = '0;
    buf_ar_ready = 0;
    buf_r_valid = 0;
    buf_r = '0;
    aw_ready = 0;
    w_ready = 0;
    b_valid = 0;
    b = '0;
    rsp_ready = 0;
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    last_progress = cycle;

    fork
      begin
        // Stop or reset in mid traffic
        if (mode == "stop") begin
          while (xfers_made <= num_xfers / 2) @(posedge clk);
          repeat (pick(0, 200)) @(posedge clk);
          ctrl.stop <= 1'b1;
          foreach (xfers[i]) if (!xfers[i].done) xfers[i].stopped = 1;
          while (!(seg_queue.size() == 0 && open_xfers() == 0 && !seg_valid)) @(posedge clk);
          repeat (3) @(posedge clk);
          if (!idle) fail("not idle after every transfer answered at stop");
          ctrl.reinit <= 1'b1;
          ctrl.stop   <= 1'b0;
          @(posedge clk);
          ctrl.reinit <= 1'b0;
          clear_models();
          num_xfers = xfers_made + 100;
        end else if (mode == "reset") begin
          while (xfers_made <= num_xfers / 2) @(posedge clk);
          repeat (pick(0, 200)) @(posedge clk);
          rst_n <= 1'b0;
          @(posedge clk);
          clear_models();
          seg_gap_pct = 0;
          make_xfer();
          repeat (3) @(posedge clk);
          // The segment is already valid in the first cycle after reset
          if (!seg_valid) fail("segment not presented before reset release");
          rst_n <= 1'b1;
          num_xfers = xfers_made + 100;
        end
      end
    join_none

    while (!(xfers_made >= num_xfers && open_xfers() == 0 && seg_queue.size() == 0)) begin
      @(posedge clk);
      if (cycle - last_progress > Watchdog) begin
        fail($sformatf("watchdog: no progress, %0d transfers open", open_xfers()));
        break;
      end
    end
    repeat (10) @(posedge clk);
    if (!idle) fail("DUT not idle at the end");
    if (mode == "throughput" || mode == "throughput_offset" || mode == "latency") begin
      $display("THROUGHPUT %s: %0d W beats in %0d cycles = %0.3f beats per cycle", mode, w_beats,
               last_w - first_w + 1, real'(w_beats) / real'(last_w - first_w + 1));
      if (real'(w_beats) / real'(last_w - first_w + 1) < 0.88) fail("below 0.88 beats per cycle");
    end
    $display(
        "%0d transfers, %0d W beats, %0d cycles, responses ok %0d host error %0d buffer error %0d aborted %0d",
        xfers_made, w_beats, cycle, status_seen[0], status_seen[1], status_seen[2], status_seen[3]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
