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
        count_w_beat();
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
