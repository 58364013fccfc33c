// Gate-level test of the host-to-device DMA netlist on pseudo-random traffic.
`timescale 1ns / 1ps

module tb_gate_dma_h2c;

  localparam integer SegBits = 123;
  localparam integer ArBits = 92;
  localparam integer RBits = 267;
  localparam integer BufAwBits = 47;
  localparam integer BufWBits = 289;
  localparam integer RspBits = 13;
  localparam integer ReadIds = 64;
  localparam integer BufWritesMax = 16;
  localparam integer TransfersMax = 256;
  localparam integer SegmentsMax = 1024;
  localparam integer RequestsMax = 4096;
  localparam integer WriteQueue = 64;
  localparam integer QuietCycles = 8;
  localparam [31:0] Seed = 32'h2c0f_1a37;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] XferOk = 2'd0;
  localparam [1:0] XferHostErr = 2'd1;
  localparam [1:0] XferBufErr = 2'd2;
  localparam [1:0] XferAborted = 2'd3;
  localparam [2:0] CtrlEnabled = 3'b100;  // enabled, stop, reinit
  localparam [2:0] CtrlStop = 3'b110;
  localparam [2:0] CtrlReinit = 3'b111;
  localparam [2:0] CtrlOff = 3'b000;

  reg  [          2:0] ctrl;
  reg                  seg_valid;
  reg  [  SegBits-1:0] seg;
  wire                 seg_ready;
  wire                 ar_valid;
  wire [   ArBits-1:0] ar;
  reg                  ar_ready;
  reg                  r_valid;
  reg  [    RBits-1:0] r;
  wire                 r_ready;
  wire                 buf_aw_valid;
  wire [BufAwBits-1:0] buf_aw;
  reg                  buf_aw_ready;
  wire                 buf_w_valid;
  wire [ BufWBits-1:0] buf_w;
  reg                  buf_w_ready;
  reg                  buf_b_valid;
  reg  [          3:0] buf_b;  // ID, response
  wire                 buf_b_ready;
  wire                 rsp_valid;
  wire [  RspBits-1:0] rsp;  // tag, status, firmware
  reg                  rsp_ready;
  wire                 idle;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_dma_h2c dut (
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

  // RANDOM SOURCE
  // One xorshift generator, called only from the driver, so that both
  // simulators see the same stimulus.
  reg [31:0] rng;

  function integer rand_below(input integer range);
    begin
      rng = xorshift(rng);
      rand_below = (range > 0) ? rng % range : 0;
    end
  endfunction

  // Every host byte differs from its neighbours and from the bytes one
  // 512-byte block away.
  function automatic [7:0] host_byte(input [63:0] address);
    host_byte = address[7:0] ^ {address[12:9], address[16:13]} ^ address[40:33] ^ 8'ha5;
  endfunction

  // TRAFFIC MODEL
  // Transfers are cut into segments and the segments into the requests the
  // split must produce, ahead of the traffic.
  integer xfer_count;
  integer answered;
  integer oldest_open;  // no older transfer is open
  reg [9:0] xfer_tag[0:TransfersMax-1];
  reg xfer_firmware[0:TransfersMax-1];
  integer xfer_segs[0:TransfersMax-1];
  integer xfer_first_req[0:TransfersMax-1];
  integer xfer_reqs[0:TransfersMax-1];
  integer xfer_segs_taken[0:TransfersMax-1];
  reg xfer_stopped[0:TransfersMax-1];
  reg xfer_answered[0:TransfersMax-1];

  integer seg_count;
  integer seg_next;  // next segment to offer
  reg [122:0] seg_word[0:SegmentsMax-1];
  integer seg_xfer[0:SegmentsMax-1];

  integer req_count;
  integer req_next_ar;  // request the next AR must carry
  reg [63:0] req_host[0:RequestsMax-1];
  reg [31:0] req_buf[0:RequestsMax-1];
  integer req_length[0:RequestsMax-1];
  reg req_read_done[0:RequestsMax-1];
  reg req_host_err[0:RequestsMax-1];
  reg req_written[0:RequestsMax-1];  // bound to a buffer write
  reg req_b_done[0:RequestsMax-1];
  reg req_b_err[0:RequestsMax-1];

  reg [63:0] host_page;
  reg [31:0] buf_cursor;

  function automatic integer beats_of(input [63:0] address, input integer length);
    beats_of = ((address + length - 1) >> 5) - (address >> 5) + 1;
  endfunction

  // A piece ends at the segment end, the next 512-byte host block or the
  // next 4 KiB buffer page, whichever comes first.
  task automatic add_requests(input [63:0] host, input [31:0] buffer, input integer length);
    integer done;
    integer stop;
    integer block_end;
    integer page_end;
    begin
      done = 0;
      while (done < length) begin
        block_end = done + 512 - ((host + done) & 511);
        page_end = done + 4096 - ((buffer + done) & 4095);
        stop = length;
        if (block_end < stop) stop = block_end;
        if (page_end < stop) stop = page_end;
        req_host[req_count]      = host + done;
        req_buf[req_count]       = buffer + done;
        req_length[req_count]    = stop - done;
        req_read_done[req_count] = 1'b0;
        req_host_err[req_count]  = 1'b0;
        req_written[req_count]   = 1'b0;
        req_b_done[req_count]    = 1'b0;
        req_b_err[req_count]     = 1'b0;
        req_count                = req_count + 1;
        done                     = stop;
      end
    end
  endtask

  // Host ranges sit in fresh pages above 4 GiB. The buffer side of a transfer
  // is contiguous from a random dword.
  task automatic create_transfer(input integer largest);
    integer x;
    integer s;
    integer length;
    integer offset;
    integer size;
    reg [63:0] host;
    reg [31:0] buffer;
    begin
      x = xfer_count;
      // Half of the transfers share four tags, to check the order of responses
      if (rand_below(2) == 0) xfer_tag[x] = 10'(rand_below(4));
      else xfer_tag[x] = 10'(16 + rand_below(1000));
      xfer_firmware[x] = rand_below(4) == 0;
      xfer_segs[x] = 1 + rand_below(3);
      xfer_first_req[x] = req_count;
      xfer_segs_taken[x] = 0;
      xfer_stopped[x] = 1'b0;
      xfer_answered[x] = 1'b0;
      buffer = buf_cursor + 4 * rand_below(64);
      for (s = 0; s < xfer_segs[x]; s = s + 1) begin
        size = rand_below(3);
        case (size)
          0: length = 4 * (1 + rand_below(16));
          1: length = 4 * (1 + rand_below(256));
          default: length = 4 * (1 + rand_below(largest / 4));
        endcase
        offset = 4 * rand_below((4096 - length) / 4 + 1);
        host_page = host_page + 1 + rand_below(2);
        host = {host_page, 12'd0} + offset;
        seg_word[seg_count] = {
          xfer_tag[x],
          host,
          buffer,
          13'(length),
          1'b0,
          s == 0,
          s == xfer_segs[x] - 1,
          xfer_firmware[x]
        };
        seg_xfer[seg_count] = x;
        seg_count = seg_count + 1;
        add_requests(host, buffer, length);
        buffer = buffer + length;
      end
      xfer_reqs[x] = req_count - xfer_first_req[x];
      buf_cursor   = (buffer + 63) & ~32'd31;
      xfer_count   = xfer_count + 1;
    end
  endtask

  // HOST READS BY ID
  reg             read_active                         [   0:ReadIds-1];
  integer         read_req                            [   0:ReadIds-1];
  integer         read_beats                          [   0:ReadIds-1];
  integer         read_sent                           [   0:ReadIds-1];
  integer         read_due                            [   0:ReadIds-1];
  integer         read_err_beat                       [   0:ReadIds-1];
  integer         reads_open;

  // BUFFER WRITES IN AW ORDER
  // A write is bound to its request at its first W beat, by the strobes,
  // because two short requests can start in the same buffer beat.
  reg     [ 31:0] write_addr                          [0:WriteQueue-1];
  integer         write_beats                         [0:WriteQueue-1];
  integer         write_req                           [0:WriteQueue-1];
  reg             write_aw_taken                      [0:WriteQueue-1];
  reg             write_w_done                        [0:WriteQueue-1];
  integer         write_offered;
  integer         write_w;
  integer         write_b;
  integer         write_beat;
  integer         writes_open;  // AW taken, B not yet
  reg             aw_open;

  // DRIVER AND MONITOR STATE
  integer         ready_percent;
  integer         valid_percent;
  integer         latency_max;
  integer         host_err_percent;
  integer         buf_err_percent;
  integer         largest_segment;
  integer         stop_age;
  reg             seg_fire;
  reg             ar_fire;
  integer         ar_fire_id;
  reg             r_fire;
  reg             b_fire;
  reg             rsp_shown;
  integer         r_id;
  reg             ar_held;
  reg     [ 91:0] ar_last;
  reg             aw_held;
  reg     [ 46:0] aw_last;
  reg             w_held;
  reg     [288:0] w_last;
  reg             rsp_held;
  reg     [ 12:0] rsp_last;
  reg             ar_valid_q;
  reg             aw_valid_q;
  integer         i;
  integer         responses_by_status                 [           0:3];

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known(
        {seg_ready, ar_valid, r_ready, buf_aw_valid, buf_w_valid, buf_b_ready, rsp_valid, idle});
    check_low_in_reset(
        {seg_ready, ar_valid, r_ready, buf_aw_valid, buf_w_valid, buf_b_ready, rsp_valid});
    check_low_until_running({seg_ready, r_ready, buf_b_ready});
  end

  // MONITOR
  always @(posedge clk) begin
    seg_fire = 1'b0;
    ar_fire  = 1'b0;
    r_fire   = 1'b0;
    b_fire   = 1'b0;
    if (out_of_reset) begin
      stop_age = ctrl[1] ? stop_age + 1 : 0;
      if (ctrl[1]) mark_stopped;
      check_held;
      if (seg_valid && seg_ready === 1'b1) take_segment;
      if (ar_valid === 1'b1 && ar_ready) take_ar;
      if (r_valid && r_ready === 1'b1) take_r;
      if (buf_aw_valid === 1'b1 && !aw_open) offer_aw;
      if (buf_aw_valid === 1'b1 && buf_aw_ready) take_aw;
      if (buf_w_valid === 1'b1 && buf_w_ready) take_w;
      if (buf_b_valid && buf_b_ready === 1'b1) take_b;
      if (rsp_valid === 1'b1 && !rsp_shown) show_response;
      if (rsp_valid === 1'b1 && rsp_ready) rsp_shown = 1'b0;

      // No valid rises at an edge where stop is high
      if (stop_age >= 2 && ar_valid === 1'b1 && !ar_valid_q) check(0, "host read started in stop");
      if (stop_age >= 2 && buf_aw_valid === 1'b1 && !aw_valid_q) begin
        check(0, "buffer write started in stop");
      end
    end
    ar_valid_q = ar_valid === 1'b1;
    aw_valid_q = buf_aw_valid === 1'b1;
  end

  task automatic mark_stopped;
    integer x;
    for (x = oldest_open; x < xfer_count; x = x + 1) begin
      if (!xfer_answered[x]) xfer_stopped[x] = 1'b1;
    end
  endtask

  // A valid that was not taken stays up with the same payload.
  task automatic check_held;
    begin
      if (ar_held) check(ar_valid === 1'b1 && ar === ar_last, "host read changed before taken");
      if (aw_held)
        check(buf_aw_valid === 1'b1 && buf_aw === aw_last, "buffer write changed before taken");
      if (w_held) check(buf_w_valid === 1'b1 && buf_w === w_last, "W beat changed before taken");
      if (rsp_held)
        check(rsp_valid === 1'b1 && rsp === rsp_last, "transfer response changed before taken");
      ar_held  = ar_valid === 1'b1 && !ar_ready && !ctrl[0];
      ar_last  = ar;
      aw_held  = buf_aw_valid === 1'b1 && !buf_aw_ready && !ctrl[0];
      aw_last  = buf_aw;
      w_held   = buf_w_valid === 1'b1 && !buf_w_ready && !ctrl[0];
      w_last   = buf_w;
      rsp_held = rsp_valid === 1'b1 && !rsp_ready && !ctrl[0];
      rsp_last = rsp;
    end
  endtask

  task automatic take_segment;
    integer x;
    begin
      seg_fire = 1'b1;
      x = seg_xfer[seg_next];
      xfer_segs_taken[x] = xfer_segs_taken[x] + 1;
      seg_next = seg_next + 1;
    end
  endtask

  // Host reads carry the requests in split order.
  task automatic take_ar;
    reg [91:0] expected;
    integer id;
    begin
      id = ar[91:84];
      if (req_next_ar >= req_count) begin
        check(0, "host read without a request");
      end else begin
        expected = {
          ar[91:84],
          req_host[req_next_ar] & ~64'd31,
          8'(beats_of(req_host[req_next_ar], req_length[req_next_ar]) - 1),
          3'd5,
          2'b01,
          4'd0,
          3'd0
        };
        check(ar === expected, "host read differs from the next request");
        check(id < ReadIds && !read_active[id%ReadIds], "host read ID busy or out of range");
        id                = id % ReadIds;
        read_active[id]   = 1'b1;
        read_req[id]      = req_next_ar;
        read_beats[id]    = ar[19:12] + 1;
        read_sent[id]     = 0;
        read_due[id]      = cycle;
        read_err_beat[id] = -1;
        reads_open        = reads_open + 1;
        ar_fire           = 1'b1;
        ar_fire_id        = id;
        req_next_ar       = req_next_ar + 1;
      end
    end
  endtask

  task automatic take_r;
    begin
      r_fire = 1'b1;
      if (r[2]) req_host_err[read_req[r_id]] = 1'b1;
      read_sent[r_id] = read_sent[r_id] + 1;
      if (read_sent[r_id] == read_beats[r_id]) begin
        read_active[r_id] = 1'b0;
        req_read_done[read_req[r_id]] = 1'b1;
        reads_open = reads_open - 1;
      end
    end
  endtask

  // The AW must be the buffer burst of a request whose host data has all
  // arrived without error.
  task automatic offer_aw;
    integer k;
    integer found;
    begin
      aw_open = 1'b1;
      write_addr[write_offered%WriteQueue] = buf_aw[44:13];
      write_beats[write_offered%WriteQueue] = buf_aw[12:5] + 1;
      write_req[write_offered%WriteQueue] = -1;
      write_aw_taken[write_offered%WriteQueue] = 1'b0;
      write_w_done[write_offered%WriteQueue] = 1'b0;
      write_offered = write_offered + 1;
      check(buf_aw[46:45] === 2'd0 && buf_aw[4:0] === {3'd5, 2'b01} && buf_aw[17:13] === 5'd0,
            "buffer write ID, size, burst or alignment");
      found = 0;
      for (k = 0; k < req_count; k = k + 1) begin
        if (!req_written[k] && (req_buf[k] & ~32'd31) == buf_aw[44:13] && beats_of(
                req_buf[k], req_length[k]
            ) == buf_aw[12:5] + 1 && req_read_done[k] && !req_host_err[k]) begin
          found = 1;
        end
      end
      check(found == 1, "buffer write for no complete request");
    end
  endtask

  task automatic take_aw;
    begin
      aw_open = 1'b0;
      write_aw_taken[(write_offered-1)%WriteQueue] = 1'b1;
      writes_open = writes_open + 1;
      check(writes_open <= BufWritesMax, "more than 16 buffer writes outstanding");
    end
  endtask

  function automatic [31:0] first_strobes(input [31:0] buffer, input integer length);
    integer lane;
    reg [31:0] address;
    begin
      for (lane = 0; lane < 32; lane = lane + 1) begin
        address = {buffer[31:5], 5'd0} + lane;
        first_strobes[lane] = address >= buffer && address < buffer + length;
      end
    end
  endfunction

  // Strobes mark the request's bytes and no others, and each marked lane
  // holds the host byte at the same offset in the request.
  task automatic take_w;
    integer slot;
    integer k;
    integer request;
    integer lane;
    reg [31:0] address;
    reg [31:0] strobes;
    reg data_ok;
    begin
      slot = write_w % WriteQueue;
      if (write_w >= write_offered) begin
        check(0, "W beat ahead of its AW");
      end else begin
        if (write_beat == 0) begin
          for (k = 0; k < req_count; k = k + 1) begin
            if (!req_written[k] && (req_buf[k] & ~32'd31) == write_addr[slot] && beats_of(
                    req_buf[k], req_length[k]
                ) == write_beats[slot] && first_strobes(
                    req_buf[k], req_length[k]
                ) === buf_w[32:1]) begin
              write_req[slot] = k;
            end
          end
          check(write_req[slot] >= 0, "first W beat matches no request");
          if (write_req[slot] >= 0) begin
            req_written[write_req[slot]] = 1'b1;
            check(req_read_done[write_req[slot]] && !req_host_err[write_req[slot]],
                  "buffer data from a failed or missing host read");
          end
        end
        request = write_req[slot];
        if (request >= 0) begin
          data_ok = 1'b1;
          for (lane = 0; lane < 32; lane = lane + 1) begin
            address = write_addr[slot] + 32 * write_beat + lane;
            strobes[lane] = address >= req_buf[request] &&
                address < req_buf[request] + req_length[request];
            if (strobes[lane] && buf_w[33+lane*8+:8] !== host_byte(
                    req_host[request] + (address - req_buf[request])
                ))
              data_ok = 1'b0;
          end
          check(buf_w[32:1] === strobes, "W strobes differ");
          check(data_ok, "W data differs from host memory");
        end
        check(buf_w[0] === (write_beat == write_beats[slot] - 1), "WLAST misplaced");
        if (write_beat == write_beats[slot] - 1) begin
          write_w_done[slot] = 1'b1;
          write_w = write_w + 1;
          write_beat = 0;
        end else begin
          write_beat = write_beat + 1;
        end
      end
    end
  endtask

  task automatic take_b;
    integer slot;
    begin
      b_fire = 1'b1;
      slot   = write_b % WriteQueue;
      if (write_req[slot] >= 0) begin
        req_b_done[write_req[slot]] = 1'b1;
        req_b_err[write_req[slot]]  = buf_b[1];
      end
      write_b = write_b + 1;
      writes_open = writes_open - 1;
    end
  endtask

  // The response belongs to the oldest open transfer of its tag. It comes
  // after the last segment and after the B of every buffer write of the
  // transfer. OK means every byte was written and acknowledged without
  // error, and any other status names an error that the transfer met.
  task automatic show_response;
    integer x;
    integer found;
    integer k;
    integer other;
    integer slot;
    reg host_err;
    reg buf_err;
    reg complete;
    reg pending;
    begin
      rsp_shown = 1'b1;
      found = -1;
      for (x = xfer_count - 1; x >= 0; x = x - 1) begin
        if (!xfer_answered[x] && xfer_tag[x] == rsp[12:3] && xfer_segs_taken[x] != 0) found = x;
      end
      if (found < 0) begin
        check(0, "response for no open transfer");
      end else begin
        x = found;
        xfer_answered[x] = 1'b1;
        answered = answered + 1;
        if (^rsp[2:1] !== 1'bx) responses_by_status[rsp[2:1]] = responses_by_status[rsp[2:1]] + 1;
        check(xfer_segs_taken[x] == xfer_segs[x], "response before the last segment");
        check(rsp[0] === xfer_firmware[x], "response firmware flag differs");
        host_err = 1'b0;
        buf_err  = 1'b0;
        complete = 1'b1;
        pending  = 1'b0;
        for (k = xfer_first_req[x]; k < xfer_first_req[x] + xfer_reqs[x]; k = k + 1) begin
          host_err = host_err | req_host_err[k];
          buf_err  = buf_err | req_b_err[k];
          complete = complete & req_b_done[k];
          if (req_written[k] && !req_b_done[k]) pending = 1'b1;
        end
        for (k = write_w; k < write_offered; k = k + 1) begin
          slot = k % WriteQueue;
          for (
              other = xfer_first_req[x]; other < xfer_first_req[x] + xfer_reqs[x]; other = other + 1
          ) begin
            if ((req_buf[other] & ~32'd31) == write_addr[slot] && !req_written[other]) begin
              pending = 1'b1;
            end
          end
        end
        check(!pending, "response before the B of a buffer write");
        case (rsp[2:1])
          XferOk: check(complete && !host_err && !buf_err, "OK for a transfer that failed");
          XferHostErr: check(host_err, "host error without a host error response");
          XferBufErr: check(buf_err, "buffer error without a buffer error response");
          default: check(xfer_stopped[x], "aborted without a stop");
        endcase
      end
      while (oldest_open < xfer_count && xfer_answered[oldest_open]) begin
        oldest_open = oldest_open + 1;
      end
    end
  endtask

  // DRIVER
  // Called once a cycle after the falling edge. Each valid is held until its
  // handshake, and every ready is drawn afresh.
  // The draws of a cycle come first and in a fixed order, so that no draw
  // hides behind a short-circuit operator.
  task automatic drive(input creating);
    integer id;
    integer k;
    integer lane;
    integer roll_create;
    integer roll_segment;
    integer roll_r;
    integer roll_id;
    integer roll_decerr;
    integer roll_b;
    integer roll_b_err;
    reg [63:0] address;
    begin
      roll_create  = rand_below(100);
      roll_segment = rand_below(100);
      roll_r       = rand_below(100);
      roll_id      = rand_below(ReadIds);
      roll_decerr  = rand_below(2);
      roll_b       = rand_below(100);
      roll_b_err   = rand_below(100);

      // Segments, a transfer at a time
      if (seg_fire || !seg_valid) begin
        seg_valid = 1'b0;
        if (seg_next == seg_count && creating && xfer_count < TransfersMax - 1 &&
            roll_create < valid_percent) begin
          create_transfer(largest_segment);
        end
        if (seg_next < seg_count && roll_segment < valid_percent) begin
          seg       = seg_word[seg_next];
          seg_valid = 1'b1;
        end
      end

      // Latency and error of a new host read
      if (ar_fire) begin
        read_due[ar_fire_id] = cycle + rand_below(latency_max + 1);
        if (rand_below(100) < host_err_percent) begin
          read_err_beat[ar_fire_id] = rand_below(read_beats[ar_fire_id]);
        end
      end
      ar_ready = rand_below(100) < ready_percent;

      // R beats of any due read, interleaved across IDs
      if (r_fire || !r_valid) begin
        r_valid = 1'b0;
        if (reads_open != 0 && roll_r < valid_percent) begin
          id = roll_id;
          for (k = 0; k < ReadIds && !r_valid; k = k + 1) begin
            if (read_active[(id+k)%ReadIds] && read_due[(id+k)%ReadIds] <= cycle) begin
              r_id    = (id + k) % ReadIds;
              r_valid = 1'b1;
            end
          end
          if (r_valid) begin
            address = (req_host[read_req[r_id]] & ~64'd31) + 32 * read_sent[r_id];
            for (lane = 0; lane < 32; lane = lane + 1) begin
              r[3+lane*8+:8] = host_byte(address + lane);
            end
            r[266:259] = r_id;
            r[2:1] = read_sent[r_id] == read_err_beat[r_id] ? {1'b1, 1'(roll_decerr)} : RespOkay;
            r[0] = read_sent[r_id] == read_beats[r_id] - 1;
          end
        end
      end

      buf_aw_ready = rand_below(100) < ready_percent;
      buf_w_ready  = rand_below(100) < ready_percent;
      rsp_ready    = rand_below(100) < ready_percent;

      // B in AW order, once the AW and the last W beat are taken
      if (b_fire || !buf_b_valid) begin
        buf_b_valid = 1'b0;
        k = write_b % WriteQueue;
        if (write_b < write_w && write_aw_taken[k] && write_w_done[k] && roll_b < valid_percent)
        begin
          buf_b_valid = 1'b1;
          buf_b = {2'd0, roll_b_err < buf_err_percent ? 2'b10 : RespOkay};
        end
      end
      settle;
    end
  endtask

  task automatic run_cycles(input integer cycles, input creating);
    repeat (cycles) begin
      step;
      drive(creating);
    end
  endtask

  // Runs until every transfer made so far has been answered.
  task automatic drain;
    begin
      while (answered < xfer_count || reads_open != 0 || write_b < write_offered ||
             seg_next < seg_count) begin
        step;
        drive(1'b0);
      end
    end
  endtask

  task automatic traffic(input integer transfers, input integer ready, input integer valid,
                         input integer latency, input integer host_err, input integer buf_err);
    integer target;
    begin
      ready_percent    = ready;
      valid_percent    = valid;
      latency_max      = latency;
      host_err_percent = host_err;
      buf_err_percent  = buf_err;
      target           = xfer_count + transfers;
      while (xfer_count < target) run_cycles(1, 1'b1);
    end
  endtask

  // No cycle is given for idle, so it is checked a few cycles after the last response
  task automatic check_idle(input [8*48-1:0] what);
    begin
      run_cycles(QuietCycles, 1'b0);
      check(idle === 1'b1, what);
      check(ar_valid === 1'b0 && buf_aw_valid === 1'b0 && buf_w_valid === 1'b0,
            "request while idle");
    end
  endtask

  // SEQUENCE
  initial begin
    rng              = Seed;
    ctrl             = CtrlOff;
    seg_valid        = 1'b0;
    seg              = {SegBits{1'b0}};
    ar_ready         = 1'b0;
    r_valid          = 1'b0;
    r                = {RBits{1'b0}};
    buf_aw_ready     = 1'b0;
    buf_w_ready      = 1'b0;
    buf_b_valid      = 1'b0;
    buf_b            = 4'd0;
    rsp_ready        = 1'b0;
    xfer_count       = 0;
    answered         = 0;
    oldest_open      = 0;
    seg_count        = 0;
    seg_next         = 0;
    req_count        = 0;
    req_next_ar      = 0;
    host_page        = 64'h0001_2340_0000;
    buf_cursor       = 32'h0010_0000;
    reads_open       = 0;
    write_offered    = 0;
    write_w          = 0;
    write_b          = 0;
    write_beat       = 0;
    writes_open      = 0;
    aw_open          = 1'b0;
    stop_age         = 0;
    seg_fire         = 1'b0;
    ar_fire          = 1'b0;
    r_fire           = 1'b0;
    b_fire           = 1'b0;
    rsp_shown        = 1'b0;
    r_id             = 0;
    ar_held          = 1'b0;
    aw_held          = 1'b0;
    w_held           = 1'b0;
    rsp_held         = 1'b0;
    ar_valid_q       = 1'b0;
    aw_valid_q       = 1'b0;
    largest_segment  = 4096;
    ready_percent    = 100;
    valid_percent    = 100;
    latency_max      = 0;
    host_err_percent = 0;
    buf_err_percent  = 0;
    for (i = 0; i < ReadIds; i = i + 1) read_active[i] = 1'b0;
    for (i = 0; i < 4; i = i + 1) responses_by_status[i] = 0;

    // FIRST SEGMENT ACROSS RESET
    create_transfer(largest_segment);
    seg       = seg_word[0];
    seg_valid = 1'b1;
    ctrl      = CtrlEnabled;
    apply_reset;
    drive(1'b0);

    // NORMAL FLOW
    // Fast host, then host and buffer errors, then back-pressure on every
    // handshake with reordered host data.
    traffic(24, 95, 95, 0, 0, 0);
    drain;
    traffic(24, 80, 80, 24, 8, 6);
    drain;
    traffic(24, 30, 40, 48, 6, 6);
    drain;
    check(responses_by_status[XferHostErr] != 0 && responses_by_status[XferBufErr] != 0,
          "no host or buffer error response");
    check_idle("not idle after the traffic");

    // STOP IN MID-TRAFFIC
    // Every transfer is answered, queued requests are dropped, and no host
    // read or buffer write starts.
    traffic(12, 90, 90, 32, 0, 0);
    ctrl = CtrlStop;
    drain;
    check(responses_by_status[XferAborted] != 0, "no aborted transfer in the stop");
    check_idle("not idle after the stop");
    ctrl = CtrlReinit;
    run_cycles(1, 1'b0);
    req_next_ar = req_count;

    // SEGMENT IN THE FIRST CYCLE AFTER REINIT
    ctrl = CtrlEnabled;
    create_transfer(512);
    seg       = seg_word[seg_next];
    seg_valid = 1'b1;
    traffic(8, 60, 70, 16, 4, 4);
    drain;
    check_idle("not idle at the end");
    check(answered == xfer_count, "transfers left unanswered");

    $display(
        "transfers %0d, requests %0d, responses OK %0d, host error %0d, buffer error %0d, aborted %0d",
        xfer_count, req_count, responses_by_status[0], responses_by_status[1],
        responses_by_status[2], responses_by_status[3]);
    finish_test;
  end

endmodule
