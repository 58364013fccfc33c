// Unit testbench of the host-to-device DMA against host and buffer memory models.
module tb_dma_h2c;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned ReadIds = Cfg.host_reads_out;
  localparam int unsigned Watchdog = 20000;

  // TEST KNOBS
  string       mode;
  int unsigned num_xfers;
  int unsigned max_inflight;
  int unsigned ready_pct;
  int unsigned seg_gap_pct;
  int unsigned host_delay;
  int unsigned buf_b_delay;
  int unsigned host_err_pct;
  int unsigned buf_err_pct;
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
  logic          ar_valid;
  hnv_host_ax_t  ar;
  logic          ar_ready;
  logic          r_valid;
  hnv_host_r_t   r;
  logic          r_ready;
  logic          buf_aw_valid;
  hnv_buf_ax_t   buf_aw;
  logic          buf_aw_ready;
  logic          buf_w_valid;
  hnv_buf_w_t    buf_w;
  logic          buf_w_ready;
  logic          buf_b_valid;
  hnv_buf_b_t    buf_b;
  logic          buf_b_ready;
  logic          rsp_valid;
  hnv_xfer_rsp_t rsp;
  logic          rsp_ready;
  logic          idle;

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

  // TRANSFER MODEL
  typedef struct {
    int unsigned tag;
    bit          firmware;
    int          segs_total;
    int          segs_sent;
    int          writes_open;  // buffer AW accepted, B not yet sent
    bit          host_err;
    bit          buf_err;
    bit          stopped;
    bit          done;
  } xfer_t;

  xfer_t                   xfers         [$];
  int                      tag_owner     [int unsigned];
  hnv_seg_t                seg_queue     [$];
  int                      seg_xfer_queue[$];
  longint unsigned         host_cursor;
  logic            [ 31:0] buf_cursor;

  // Expected buffer memory by 32-byte line
  logic            [255:0] exp_data      [longint unsigned];
  logic            [ 31:0] exp_mask      [longint unsigned];
  logic            [ 31:0] wr_mask       [longint unsigned];
  int                      buf_owner     [longint unsigned];
  int                      host_owner    [longint unsigned];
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
      line = {32'd0, buf_a + k} >> 5;
      lane = (buf_a + k) & 31;
      if (!exp_mask.exists(line)) begin
        exp_mask[line] = '0;
        exp_data[line] = '0;
        wr_mask[line]  = '0;
        xfer_lines[id].push_back(line);
      end
      exp_mask[line][lane] = 1'b1;
      exp_data[line][lane*8+:8] = host_byte(host + 64'(k));
      buf_owner[line] = id;
    end
    for (longint unsigned k = 0; k < 64'(length); k += 32) host_owner[(host+k)>>5] = id;
    host_owner[(host+64'(length)-1)>>5] = id;
  endfunction

  // One transfer: segments with host ranges in fresh pages, buffer contiguous
  task automatic make_xfer();
    int id;
    int nseg;
    int unsigned tag;
    xfer_t x;
    logic [31:0] buf_a;
    nseg = full_segments ? 32 : pick(1, 6);
    do tag = $urandom % Cfg.num_ctx; while (tag_owner.exists(tag));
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
    tag_owner[tag] = id;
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
      sg.first = (s == 0);
      sg.last = (s == nseg - 1);
      sg.firmware = x.firmware;
      add_expected(sg.host_addr, buf_a, length, id);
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

  // THROUGHPUT
  int unsigned w_beats;
  int unsigned first_w;
  int unsigned last_w;

  task automatic clear_models();
    host_reads.delete();
    buf_aws.delete();
    buf_bs.delete();
    seg_queue.delete();
    seg_xfer_queue.delete();
    tag_owner.delete();
    buf_w_beat = 0;
    id_open.delete();
    foreach (xfers[i]) xfers[i].done = 1;
    xfers_done = xfers_made;
  endtask

  // CHECKS ON A TRANSFER RESPONSE
  task automatic check_rsp(input hnv_xfer_rsp_t rs);
    int id;
    if (!tag_owner.exists(int'(rs.tag))) begin
      fail($sformatf("response for tag %0d with no open transfer", rs.tag));
      return;
    end
    id = tag_owner[int'(rs.tag)];
    if (xfers[id].segs_sent != xfers[id].segs_total) begin
      fail($sformatf("tag %0d answered before its last segment", rs.tag));
    end
    if (xfers[id].writes_open != 0) begin
      fail($sformatf(
           "tag %0d answered with %0d buffer writes unacknowledged", rs.tag, xfers[id].writes_open
           ));
    end
    if (rs.firmware != xfers[id].firmware) fail($sformatf("tag %0d firmware flag", rs.tag));
    case (rs.status)
      XferOk: begin
        if (xfers[id].host_err || xfers[id].buf_err) begin
          fail($sformatf("tag %0d OK despite an injected error", rs.tag));
        end
        foreach (xfer_lines[id][i]) begin
          longint unsigned line;
          line = xfer_lines[id][i];
          if (wr_mask[line] != exp_mask[line]) begin
            fail($sformatf(
                 "tag %0d OK but line %0h written %h expected %h",
                 rs.tag,
                 line,
                 wr_mask[line],
                 exp_mask[line]
                 ));
            break;
          end
        end
      end
      XferHostErr: if (!xfers[id].host_err) fail($sformatf("tag %0d spurious host error", rs.tag));
      XferBufErr: if (!xfers[id].buf_err) fail($sformatf("tag %0d spurious buffer error", rs.tag));
      default: if (!xfers[id].stopped) fail($sformatf("tag %0d aborted without a stop", rs.tag));
    endcase
    status_seen[rs.status]++;
    xfers[id].done = 1;
    xfers_done++;
    tag_owner.delete(int'(rs.tag));
    last_progress = cycle;
  endtask

  // W BEAT CHECK
  task automatic check_w(input hnv_buf_w_t beat);
    buf_aw_t head;
    longint unsigned line;
    if (buf_aws.size() == 0) begin
      fail("buffer W beat without an AW");
      return;
    end
    head = buf_aws[0];
    line = (64'(head.ax.addr) >> 5) + 64'(buf_w_beat);
    for (int lane = 0; lane < 32; lane++) begin
      if (beat.strb[lane]) begin
        if (!exp_mask.exists(line) || !exp_mask[line][lane]) begin
          fail($sformatf("write to unexpected buffer byte %0h", (line << 5) + 64'(lane)));
          return;
        end
        if (wr_mask[line][lane]) begin
          fail($sformatf("buffer byte %0h written twice", (line << 5) + 64'(lane)));
        end
        if (beat.data[lane*8+:8] != exp_data[line][lane*8+:8]) begin
          fail($sformatf(
               "buffer byte %0h is %02h expected %02h",
               (line << 5) + 64'(lane),
               beat.data[lane*8+:8],
               exp_data[line][lane*8+:8]
               ));
        end
        wr_mask[line][lane] = 1'b1;
      end
    end
    if (beat.last != (buf_w_beat == int'(head.ax.len))) fail("buffer WLAST misplaced");
    if (buf_w_beat == int'(head.ax.len)) begin
      buf_b_t bb;
      bb.xfer = head.xfer;
      bb.due  = cycle + pick(0, buf_b_delay);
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

  always @(posedge clk) begin
    cycle++;
    seg_fire = seg_valid && seg_ready;
    ar_fire  = ar_valid && ar_ready;
    r_fire   = r_valid && r_ready;
    aw_fire  = buf_aw_valid && buf_aw_ready;
    w_fire   = buf_w_valid && buf_w_ready;
    b_fire   = buf_b_valid && buf_b_ready;
    rsp_fire = rsp_valid && rsp_ready;

    if (!rst_n && (seg_fire || ar_fire || aw_fire || w_fire || b_fire || rsp_fire)) begin
      fail("handshake while in reset");
    end

    // The first edge in reset is not checked. At time zero the flops see no falling
    // reset and clear only on that edge.
    handshake_outputs = {
      seg_ready, ar_valid, r_ready, buf_aw_valid, buf_w_valid, buf_b_ready, rsp_valid
    };
    if (!rst_n && reset_edges > 0 && handshake_outputs != '0) begin
      fail($sformatf("ready or valid high in reset (%b)", handshake_outputs));
    end
    reset_edges = rst_n ? 0 : reset_edges + 1;

    if (rst_n) begin
      // New requests once stop has been seen for a cycle. A request whose
      // valid rises in the first cycle of the stop was launched before it.
      if (stop_q && ar_valid && !ar_valid_seen) fail("host read issued after stop");
      if (stop_q && buf_aw_valid && !aw_valid_seen) fail("buffer write issued after stop");
      ar_valid_seen = ar_valid && !ar_fire;
      aw_valid_seen = buf_aw_valid && !aw_fire;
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

      // Host reads
      if (ar_fire) begin
        host_read_t hr;
        if (ar.addr[4:0] != 0) fail("host AR not beat aligned");
        if (ar.size != AxiSizeBeat || ar.burst != AxiBurstIncr) fail("host AR type");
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
        if (($urandom % 100) < host_err_pct) begin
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
        longint unsigned line;
        if (buf_aw.addr[4:0] != 0) fail("buffer AW not beat aligned");
        if (buf_aw.size != AxiSizeBeat || buf_aw.burst != AxiBurstIncr) fail("buffer AW type");
        if (buf_aw.id != 0) fail("buffer AW ID not 0");
        if ((buf_aw.addr >> 12) != ((buf_aw.addr + 32 * buf_aw.len) >> 12)) begin
          fail("buffer AW crosses 4 KiB");
        end
        line = 64'(buf_aw.addr) >> 5;
        ba.ax = buf_aw;
        ba.xfer = buf_owner.exists(line) ? buf_owner[line] : -1;
        if (ba.xfer < 0) fail($sformatf("buffer AW to %0h outside every segment", buf_aw.addr));
        else xfers[ba.xfer].writes_open++;
        buf_aws.push_back(ba);
      end
      if (w_fire) begin
        check_w(buf_w);
        w_beats++;
        if (w_beats == 1) first_w = cycle;
        last_w = cycle;
        last_progress = cycle;
      end
      if (b_fire) begin
        buf_b_t bb;
        bb = buf_bs.pop_front();
        if (bb.xfer >= 0) begin
          xfers[bb.xfer].writes_open--;
          if (bb.resp != 2'b00) xfers[bb.xfer].buf_err = 1;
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

    // The models reset with the DUT, a segment may wait for the release
    if (!rst_n) begin
      r_valid <= 1'b0;
      buf_b_valid <= 1'b0;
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
    host_delay = 300;
    buf_b_delay = 40;
    host_err_pct = 2;
    buf_err_pct = 2;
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
      host_delay = 0;
      buf_b_delay = 0;
      host_err_pct = 0;
      buf_err_pct = 0;
      full_segments = 1;
      aligned_only = (mode == "throughput");
    end
    if (mode == "latency") begin
      // 128 KiB transfers against a host that answers after 1 us
      num_xfers = 16;
      max_inflight = 8;
      ready_pct = 100;
      seg_gap_pct = 0;
      host_delay = 480;
      fixed_delay = 1;
      buf_b_delay = 0;
      host_err_pct = 0;
      buf_err_pct = 0;
      full_segments = 1;
      aligned_only = 1;
    end
    if (mode == "sweep") begin
      num_xfers = 256;
      sweep = 1;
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
    ar_ready = 0;
    r_valid = 0;
    r = '0;
    buf_aw_ready = 0;
    buf_w_ready = 0;
    buf_b_valid = 0;
    buf_b = '0;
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
          if (host_reads.size() != 0) fail("host reads still owed data while idle");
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
      $display("THROUGHPUT %s: %0d buffer W beats in %0d cycles = %0.3f beats per cycle", mode,
               w_beats, last_w - first_w + 1, real'(w_beats) / real'(last_w - first_w + 1));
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
