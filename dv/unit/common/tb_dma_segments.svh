  // TEST KNOBS
  string       mode;
  int unsigned num_xfers;
  int unsigned max_inflight;
  int unsigned ready_pct;
  int unsigned seg_gap_pct;
  int unsigned host_delay;  // host B (device to host) or R (host to device)
  int unsigned buf_delay;  // buffer R (device to host) or B (host to device)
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

  // SEGMENT AND RESPONSE PORTS
  hnv_ctrl_t     ctrl;
  logic          seg_valid;
  hnv_seg_t      seg;
  logic          seg_ready;
  logic          rsp_valid;
  hnv_xfer_rsp_t rsp;
  logic          rsp_ready;
  logic          idle;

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

  // Expected destination memory by 32-byte line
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

  // THROUGHPUT
  int unsigned             w_beats;
  int unsigned             first_w;
  int unsigned             last_w;

  function automatic void fail(input string msg);
    errors++;
    if (errors < 10) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic int unsigned pick(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic int open_xfers();
    return xfers_made - xfers_done;
  endfunction

  // One transfer: segments with host ranges in fresh pages, buffer contiguous
  task automatic make_xfer();
    int                 id;
    int                 nseg;
    int unsigned        tag;
    xfer_t              x;
    logic        [31:0] buf_a;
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
      hnv_seg_t    sg;
      int unsigned length;
      int unsigned offset;
      bit          crosses;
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
      // Only data going to the host may skip host memory
      sg.bit_bucket = BitBuckets && !full_segments && ($urandom % 100) < bucket_pct;
      sg.first = (s == 0);
      sg.last = (s == nseg - 1);
      sg.firmware = x.firmware;
      add_expected(sg, id);
      host_cursor = (((sg.host_addr + 64'(length)) >> 12) + 1 + 64'($urandom % 2)) << 12;
      buf_a = buf_a + length;
      seg_queue.push_back(sg);
      seg_xfer_queue.push_back(id);
    end
    buf_cursor = buf_a;
    sweep_index++;
    xfers_made++;
  endtask

  // CHECKS ON A TRANSFER RESPONSE
  // The response names no transfer, so like the back end it is taken for the
  // oldest open transfer of its tag.
  task automatic check_rsp(input hnv_xfer_rsp_t answer);
    int id;
    if (!tag_owner.exists(int'(answer.tag))) begin
      fail($sformatf("response for tag %0d with no open transfer", answer.tag));
      return;
    end
    id = tag_owner[int'(answer.tag)][0];
    if (xfers[id].segs_sent != xfers[id].segs_total) begin
      fail($sformatf("tag %0d answered before its last segment", answer.tag));
    end
    if (xfers[id].writes_open != 0) begin
      fail($sformatf(
           "tag %0d answered with %0d %s writes unacknowledged",
           answer.tag,
           xfers[id].writes_open,
           WriteSide
           ));
    end
    if (answer.firmware != xfers[id].firmware) begin
      fail($sformatf("tag %0d firmware flag", answer.tag));
    end
    case (answer.status)
      XferOk: begin
        if (xfers[id].host_err || xfers[id].buf_err) begin
          fail($sformatf("tag %0d OK despite an injected error", answer.tag));
        end
        foreach (xfer_lines[id][i]) begin
          longint unsigned line;
          line = xfer_lines[id][i];
          if (wr_mask[line] != exp_mask[line]) begin
            fail($sformatf(
                 "tag %0d OK but line %0h written %h expected %h",
                 answer.tag,
                 line,
                 wr_mask[line],
                 exp_mask[line]
                 ));
            break;
          end
        end
      end
      XferHostErr: begin
        if (!xfers[id].host_err) fail($sformatf("tag %0d spurious host error", answer.tag));
      end
      XferBufErr: begin
        if (!xfers[id].buf_err) fail($sformatf("tag %0d spurious buffer error", answer.tag));
      end
      default: begin
        if (!xfers[id].stopped) fail($sformatf("tag %0d aborted without a stop", answer.tag));
      end
    endcase
    status_seen[answer.status]++;
    xfers[id].done = 1;
    xfers_done++;
    void'(tag_owner[int'(answer.tag)].pop_front());
    if (tag_owner[int'(answer.tag)].size() == 0) tag_owner.delete(int'(answer.tag));
    last_progress = cycle;
  endtask

  // W BEAT BYTES
  // A byte outside every segment ends the check of the beat, and the caller
  // drops the beat.
  function automatic bit check_w_bytes(input logic [255:0] data, input logic [31:0] strb,
                                       input longint unsigned line);
    for (int lane = 0; lane < 32; lane++) begin
      if (strb[lane]) begin
        if (!exp_mask.exists(line) || !exp_mask[line][lane]) begin
          fail($sformatf("write to unexpected %s byte %0h", WriteSide, (line << 5) + 64'(lane)));
          return 1'b0;
        end
        if (wr_mask[line][lane]) begin
          fail($sformatf("%s byte %0h written twice", WriteSide, (line << 5) + 64'(lane)));
        end
        if (data[lane*8+:8] != exp_data[line][lane*8+:8]) begin
          fail($sformatf(
               "%s byte %0h is %02h expected %02h",
               WriteSide,
               (line << 5) + 64'(lane),
               data[lane*8+:8],
               exp_data[line][lane*8+:8]
               ));
        end
        wr_mask[line][lane] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  // CYCLE CHECKS
  bit          seg_fire;
  bit          ar_fire;
  bit          r_fire;
  bit          aw_fire;
  bit          w_fire;
  bit          b_fire;
  bit          rsp_fire;
  bit          stop_q;
  bit          ar_valid_seen;
  bit          aw_valid_seen;
  int unsigned reset_edges;

  // The first edge in reset is not checked. At time zero the flops see no
  // falling reset and clear only on that edge.
  task automatic check_reset(input bit fired, input logic [6:0] handshake_outputs);
    if (!rst_n && fired) fail("handshake while in reset");
    if (!rst_n && reset_edges > 0 && handshake_outputs != '0) begin
      fail($sformatf("ready or valid high in reset (%b)", handshake_outputs));
    end
    reset_edges = rst_n ? 0 : reset_edges + 1;
  endtask

  // New requests once stop has been seen for a cycle. A request whose valid
  // rises in the first cycle of the stop was launched before it.
  task automatic check_stop(input bit ar_valid_now, input bit ar_fired, input bit aw_valid_now,
                            input bit aw_fired);
    if (stop_q && ar_valid_now && !ar_valid_seen) fail($sformatf("%s issued after stop", ArName));
    if (stop_q && aw_valid_now && !aw_valid_seen) fail($sformatf("%s issued after stop", AwName));
    ar_valid_seen = ar_valid_now && !ar_fired;
    aw_valid_seen = aw_valid_now && !aw_fired;
    stop_q = ctrl.stop;
  endtask

  task automatic take_segment();
    int id;
    id = seg_xfer_queue.pop_front();
    void'(seg_queue.pop_front());
    xfers[id].segs_sent++;
    if (ctrl.stop) xfers[id].stopped = 1;
    last_progress = cycle;
  endtask

  task automatic count_w_beat();
    w_beats++;
    if (w_beats == 1) first_w = cycle;
    last_w = cycle;
    last_progress = cycle;
  endtask

  task automatic make_traffic();
    while (xfers_made < num_xfers && open_xfers() < int'(max_inflight)
           && seg_queue.size() < 64 && !ctrl.stop) begin
      make_xfer();
    end
  endtask

  task automatic drive_segment();
    if (!(seg_valid && !seg_fire)) begin
      seg_valid <= 1'b0;
      if (seg_queue.size() > 0 && ($urandom % 100) >= seg_gap_pct) begin
        seg_valid <= 1'b1;
        seg <= seg_queue[0];
      end
    end
  endtask

  // The models reset with the DUT, a segment may wait for the release
  task automatic hold_segment_in_reset();
    seg_valid <= seg_queue.size() > 0;
    if (seg_queue.size() > 0) seg <= seg_queue[0];
  endtask

  // SEQUENCE STEPS
  task automatic set_knobs();
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    num_xfers = 400;
    max_inflight = 24;
    ready_pct = 70;
    seg_gap_pct = 30;
    host_delay = 300;
    buf_delay = 40;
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
      host_delay = 0;
      buf_delay = 0;
      host_err_pct = 0;
      buf_err_pct = 0;
      bucket_pct = 0;
      full_segments = 1;
      aligned_only = (mode == "throughput");
    end

    // 128 KiB transfers against a host that answers after 1 us
    if (mode == "latency") begin
      num_xfers = 16;
      max_inflight = 8;
      ready_pct = 100;
      seg_gap_pct = 0;
      host_delay = 480;
      fixed_delay = 1;
      buf_delay = 0;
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
    rsp_ready = 0;
  endtask

  // Stop or reset in mid traffic, then 100 more transfers
  task automatic stop_or_reset();
    if (mode == "stop") begin
      while (xfers_made <= num_xfers / 2) @(posedge clk);
      repeat (pick(0, 200)) @(posedge clk);
      ctrl.stop <= 1'b1;
      foreach (xfers[i]) if (!xfers[i].done) xfers[i].stopped = 1;
      while (!(seg_queue.size() == 0 && open_xfers() == 0 && !seg_valid)) @(posedge clk);
      repeat (3) @(posedge clk);
      if (!idle) fail("not idle after every transfer answered at stop");
      check_stopped_models();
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
  endtask

  task automatic clear_segments();
    seg_queue.delete();
    seg_xfer_queue.delete();
    tag_owner.delete();
    foreach (xfers[i]) xfers[i].done = 1;
    xfers_done = xfers_made;
  endtask

  task automatic finish_test();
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
      $display("THROUGHPUT %s: %0d %s W beats in %0d cycles = %0.3f beats per cycle", mode, w_beats,
               WriteSide, last_w - first_w + 1, real'(w_beats) / real'(last_w - first_w + 1));
      if (real'(w_beats) / real'(last_w - first_w + 1) < 0.88) fail("below 0.88 beats per cycle");
    end
    $display(
        "%0d transfers, %0d W beats, %0d cycles, responses ok %0d host error %0d buffer error %0d aborted %0d",
        xfers_made, w_beats, cycle, status_seen[0], status_seen[1], status_seen[2], status_seen[3]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask
