// Unit testbench of the device-to-host DMA against host and buffer memory models.
module tb_dma_c2h;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned WriteIds = Cfg.host_writes_out;
  localparam int unsigned Watchdog = 20000;
  localparam bit BitBuckets = 1'b1;
  localparam string WriteSide = "host";
  localparam string ArName = "buffer read";
  localparam string AwName = "host write";

  `include "tb_dma_segments.svh"

  // DUT
  logic         buf_ar_valid;
  hnv_buf_ax_t  buf_ar;
  logic         buf_ar_ready;
  logic         buf_r_valid;
  hnv_buf_r_t   buf_r;
  logic         buf_r_ready;
  logic         aw_valid;
  hnv_host_ax_t aw;
  logic         aw_ready;
  logic         w_valid;
  hnv_host_w_t  w;
  logic         w_ready;
  logic         b_valid;
  hnv_host_b_t  b;
  logic         b_ready;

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

  // Expected host bytes of a segment, and the buffer lines it reads
  function automatic void add_expected(input hnv_seg_t sg, input int id);
    int unsigned length;
    length = int'(sg.length);
    if (!sg.bit_bucket) begin
      for (int unsigned k = 0; k < length; k++) begin
        longint unsigned line;
        int unsigned lane;
        line = (sg.host_addr + 64'(k)) >> 5;
        lane = 32'((sg.host_addr + 64'(k)) & 31);
        if (!exp_mask.exists(line)) begin
          exp_mask[line] = '0;
          exp_data[line] = '0;
          wr_mask[line]  = '0;
          xfer_lines[id].push_back(line);
        end
        exp_mask[line][lane] = 1'b1;
        exp_data[line][lane*8+:8] = buf_byte(sg.buf_addr + k);
        host_owner[line] = id;
      end
    end
    for (int unsigned k = 0; k < length; k += 32) buf_owner[{32'd0, sg.buf_addr+k}>>5] = id;
    buf_owner[{32'd0, sg.buf_addr+length-1}>>5] = id;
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
  bit          w_in_burst;

  task automatic clear_models();
    buf_bursts.delete();
    host_aws.delete();
    host_bs.delete();
    buf_beat = 0;
    host_w_beat = 0;
    w_in_burst = 0;
    id_open.delete();
    clear_segments();
  endtask

  function automatic void check_stopped_models();
  endfunction

  // SHORT SEGMENTS FOR THE DRAIN
  int unsigned drain_r_beats;
  bit          r_refused;

  // Every segment starts at a lower lane in the buffer than on the host and
  // ends one beat further on the host, so the lane shift flushes every job.
  task automatic make_flush_xfer();
    int          id;
    int          nseg;
    int unsigned tag;
    xfer_t       x;
    nseg = pick(1, 4);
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
    tag_owner[tag].push_back(id);
    for (int s = 0; s < nseg; s++) begin
      hnv_seg_t    sg;
      int unsigned buf_lane;
      int unsigned host_lane;
      int unsigned length;
      do begin
        buf_lane  = 4 * pick(0, 3);
        host_lane = 4 * pick(4, 7);
        length    = 4 * pick(1, 24);
      end while ((host_lane + length - 1) / 32 != (buf_lane + length - 1) / 32 + 1);
      buf_cursor = (buf_cursor + 32'd31) & ~32'd31;
      sg = '0;
      sg.tag = TagW'(tag);
      sg.host_addr = host_cursor + 64'(host_lane);
      sg.buf_addr = buf_cursor + buf_lane;
      sg.length = SegLenW'(length);
      sg.first = (s == 0);
      sg.last = (s == nseg - 1);
      sg.firmware = x.firmware;
      add_expected(sg, id);
      host_cursor = host_cursor + 64'd512;
      buf_cursor  = sg.buf_addr + length;
      seg_queue.push_back(sg);
      seg_xfer_queue.push_back(id);
    end
    xfers_made++;
  endtask

  task automatic make_flush_traffic();
    while (xfers_made < num_xfers && open_xfers() < int'(max_inflight)
           && seg_queue.size() < 64 && !ctrl.stop) begin
      make_flush_xfer();
    end
  endtask

  // Four stops, each raised just after the shift refused an R beat to flush
  // a job, with the buffer answering every cycle
  task automatic drain_flush_stops();
    for (int round = 1; round <= 4; round++) begin
      while (xfers_made <= round * num_xfers / 5) @(posedge clk);
      r_refused = 0;
      while (!r_refused) @(posedge clk);
      drain_r_beats = 0;
      ctrl.stop <= 1'b1;
      foreach (xfers[i]) if (!xfers[i].done) xfers[i].stopped = 1;
      while (!(seg_queue.size() == 0 && open_xfers() == 0 && !seg_valid)) @(posedge clk);
      repeat (3) @(posedge clk);
      if (!idle) fail("not idle after every transfer answered at stop");
      if (drain_r_beats == 0) fail("no buffer R beat during the stop");
      $display("stop %0d: %0d buffer R beats taken during the stop", round, drain_r_beats);
      ctrl.reinit <= 1'b1;
      ctrl.stop   <= 1'b0;
      @(posedge clk);
      ctrl.reinit <= 1'b0;
      clear_models();
    end
  endtask

  // RESPONSE AFTER THE LAST B
  // A transfer response may be raised only when every host write of its
  // transfer had its B taken in an earlier cycle. The check runs in the first
  // cycle the response is valid, before the B of that cycle is counted.
  int unsigned last_b_cycle   [int];
  bit          rsp_raised     [int];
  bit          rsp_held;
  int unsigned stop_cycle;
  int unsigned late_b_answers;
  int unsigned late_b_gap_min;

  function automatic void check_rsp_after_b(input hnv_xfer_rsp_t answer);
    int id;
    if (!tag_owner.exists(int'(answer.tag))) return;
    id = tag_owner[int'(answer.tag)][0];
    rsp_raised[id] = 1;
    if (xfers[id].writes_open != 0)
      fail($sformatf(
           "tag %0d response valid with %0d host writes open", answer.tag, xfers[id].writes_open));
    if (ctrl.stop && last_b_cycle.exists(id) && last_b_cycle[id] >= stop_cycle) begin
      late_b_answers++;
      if (late_b_gap_min == 0 || cycle - last_b_cycle[id] < late_b_gap_min)
        late_b_gap_min = cycle - last_b_cycle[id];
    end
  endfunction

  // STOP WITH LATE HOST B
  // Every host B comes 1,500 cycles after its last W beat, and the stop is
  // raised while at least 16 writes wait for theirs.
  task automatic stop_with_late_b();
    while (!(xfers_made > num_xfers / 2 && host_bs.size() >= 16)) @(posedge clk);
    stop_cycle = cycle;
    ctrl.stop <= 1'b1;
    foreach (xfers[i]) if (!xfers[i].done) xfers[i].stopped = 1;
    while (!(seg_queue.size() == 0 && open_xfers() == 0 && !seg_valid)) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!idle) fail("not idle after every transfer answered at stop");
    $display("stop in cycle %0d: %0d answers after a B of the stop, the closest %0d cycles after",
             stop_cycle, late_b_answers, late_b_gap_min);
    if (late_b_answers == 0) fail("no transfer answered in the stop waited for a B");
    ctrl.reinit <= 1'b1;
    ctrl.stop   <= 1'b0;
    @(posedge clk);
    ctrl.reinit <= 1'b0;
    clear_models();
    num_xfers = xfers_made + 40;
  endtask

  // W BEAT CHECK
  task automatic check_w(input hnv_host_w_t beat);
    host_aw_t head;
    if (host_aws.size() == 0) begin
      fail("W beat without an AW");
      return;
    end
    head = host_aws[0];
    if (!check_w_bytes(beat.data, beat.strb, (head.ax.addr >> 5) + 64'(host_w_beat))) return;
    if (beat.last != (host_w_beat == int'(head.ax.len))) fail("WLAST misplaced");
    if (host_w_beat == int'(head.ax.len)) begin
      host_b_t hb;
      hb.id   = head.ax.id;
      hb.xfer = head.id;
      hb.due  = cycle + (fixed_delay ? host_delay : pick(0, host_delay));
      hb.resp = (($urandom % 100) < host_err_pct) ? (($urandom % 2) != 0 ? 2'b10 : 2'b11) : 2'b00;
      host_bs.push_back(hb);
      void'(host_aws.pop_front());
      host_w_beat = 0;
    end else begin
      host_w_beat++;
    end
  endtask

  // CYCLE LOOP
  always @(posedge clk) begin
    cycle++;
    seg_fire = seg_valid && seg_ready;
    ar_fire  = buf_ar_valid && buf_ar_ready;
    r_fire   = buf_r_valid && buf_r_ready;
    aw_fire  = aw_valid && aw_ready;
    w_fire   = w_valid && w_ready;
    b_fire   = b_valid && b_ready;
    rsp_fire = rsp_valid && rsp_ready;
    check_reset(seg_fire || ar_fire || aw_fire || w_fire || b_fire || rsp_fire, {
                seg_ready, buf_ar_valid, buf_r_ready, aw_valid, w_valid, b_ready, rsp_valid});

    if (rst_n) begin
      check_stop(buf_ar_valid, ar_fire, aw_valid, aw_fire);
      if (seg_fire) take_segment();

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
        bb.due = cycle + pick(0, buf_delay);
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
      // Every R beat offered during the stop is taken at once
      if (ctrl.stop && buf_r_valid && !buf_r_ready) fail("buffer R beat waited during the stop");
      if (!ctrl.stop && buf_r_valid && !buf_r_ready) r_refused = 1;
      if (ctrl.stop && r_fire) drain_r_beats++;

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
        if (ha.id >= 0 && rsp_raised.exists(ha.id))
          fail($sformatf("host AW to %0h after the response of its transfer", aw.addr));
        host_aws.push_back(ha);
      end
      // The whole payload is staged before the AW, so a burst never pauses
      if (w_in_burst && !w_valid) fail("host W paused inside a burst");
      if (w_fire) w_in_burst = !w.last;
      if (w_fire) begin
        check_w(w);
        count_w_beat();
      end
      if (rsp_valid && !rsp_held) check_rsp_after_b(rsp);
      rsp_held = rsp_valid && !rsp_fire;
      if (b_fire) begin
        host_b_t hb;
        hb = host_bs[b_index];
        host_bs.delete(b_index);
        id_open[int'(hb.id)] = 0;
        if (hb.xfer >= 0) begin
          last_b_cycle[hb.xfer] = cycle;
          xfers[hb.xfer].writes_open--;
          if (hb.resp != 2'b00) xfers[hb.xfer].host_err = 1;
        end
      end
      if (rsp_fire) check_rsp(rsp);
      if (mode == "drain_flush") make_flush_traffic();
      else make_traffic();
    end

    // DRIVES
    drive_segment();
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

    if (!rst_n) begin
      buf_r_valid <= 1'b0;
      b_valid <= 1'b0;
      hold_segment_in_reset();
    end
  end

  // SEQUENCE
  initial begin
    set_knobs();
    if (mode == "drain_flush") begin
      ready_pct = 100;
      seg_gap_pct = 0;
      buf_delay = 0;
      host_err_pct = 0;
      buf_err_pct = 0;
      bucket_pct = 0;
    end
    if (mode == "stop_late_b") begin
      num_xfers = 120;
      ready_pct = 100;
      host_delay = 1500;
      fixed_delay = 1;
      host_err_pct = 0;
      buf_err_pct = 0;
    end
    buf_ar_ready = 0;
    buf_r_valid = 0;
    buf_r = '0;
    aw_ready = 0;
    w_ready = 0;
    b_valid = 0;
    b = '0;
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    last_progress = cycle;
    fork
      if (mode == "drain_flush") drain_flush_stops();
      else if (mode == "stop_late_b") stop_with_late_b();
      else stop_or_reset();
    join_none
    finish_test();
  end

endmodule
