// Gate-level test of the device-to-host DMA netlist and its staging macros.
`timescale 1ns / 1ps

module tb_gate_dma_c2h;

  localparam integer SegBits = 123;
  localparam integer BufArBits = 47;
  localparam integer BufRBits = 261;
  localparam integer AwBits = 92;
  localparam integer WBits = 289;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] RespSlverr = 2'b10;
  localparam [1:0] XferOk = 2'd0;
  localparam [1:0] XferHostErr = 2'd1;
  localparam [1:0] XferBufErr = 2'd2;
  localparam integer AwLead = 3;  // AW offered this many cycles ahead of W
  localparam integer AwOffersMax = 16;

  reg     [          2:0] ctrl;  // enabled, stop, reinit
  reg                     seg_valid;
  reg     [  SegBits-1:0] seg;
  wire                    seg_ready;
  wire                    buf_ar_valid;
  wire    [BufArBits-1:0] buf_ar;
  reg                     buf_ar_ready;
  reg                     buf_r_valid;
  reg     [ BufRBits-1:0] buf_r;
  wire                    buf_r_ready;
  wire                    aw_valid;
  wire    [   AwBits-1:0] aw;
  reg                     aw_ready;
  wire                    w_valid;
  wire    [    WBits-1:0] w;
  reg                     w_ready;
  reg                     b_valid;
  reg     [          9:0] b;  // ID, response
  wire                    b_ready;
  wire                    rsp_valid;
  wire    [         12:0] rsp;  // tag, status, firmware
  reg                     rsp_ready;
  wire                    idle;

  integer                 segments;
  integer                 aw_offers;
  integer                 w_bursts;
  integer                 aw_cycle                       [0:AwOffersMax-1];
  reg                     aw_open;
  reg                     w_open;
  integer                 i;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_dma_c2h dut (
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

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known({seg_ready, buf_ar_valid, buf_r_ready, aw_valid, w_valid, b_ready, rsp_valid, idle
                });
    check_low_in_reset({seg_ready, buf_ar_valid, buf_r_ready, aw_valid, w_valid, b_ready, rsp_valid
                       });
    if (out_of_reset && seg_valid && seg_ready) segments = segments + 1;
  end

  // AW AHEAD OF W
  // The W beats of the k-th write follow the k-th AW offered, and the first
  // of them is offered at least three cycles after that AW.
  always @(posedge clk) begin
    if (out_of_reset) begin
      if (aw_valid === 1'b1 && !aw_open) begin
        aw_cycle[aw_offers%AwOffersMax] = cycle;
        aw_offers = aw_offers + 1;
        aw_open = 1'b1;
      end
      if (aw_valid && aw_ready) aw_open = 1'b0;
      if (w_valid === 1'b1 && !w_open) begin
        check(w_bursts < aw_offers && cycle - aw_cycle[w_bursts%AwOffersMax] >= AwLead,
              "W less than three cycles after its AW");
        w_bursts = w_bursts + 1;
        w_open   = 1'b1;
      end
      if (w_valid && w_ready && w[0]) w_open = 1'b0;
    end
  end

  // DATA BUFFER
  // Every buffer byte differs from its neighbours and from the bytes one
  // 4 KiB page away.
  function automatic [7:0] buffer_byte(input [31:0] address);
    buffer_byte = address[7:0] ^ {address[11:8], address[15:12]} ^ 8'h5a;
  endfunction

  function automatic [SegBits-1:0] segment(
      input [9:0] tag, input [63:0] host_addr, input [31:0] buf_addr, input [12:0] length,
      input bit_bucket, input first, input last, input firmware);
    segment = {tag, host_addr, buf_addr, length, bit_bucket, first, last, firmware};
  endfunction

  task automatic send_segment(input [SegBits-1:0] word);
    begin
      seg = word;
      `GATE_OFFER(seg_valid, seg_ready, "segment not taken")
    end
  endtask

  // The buffer answers a burst of whole beats from the request's address
  // aligned down to 32 bytes. The beat numbered error_beat answers SLVERR.
  task automatic buffer_read(input [31:0] buf_addr, input [12:0] length, input integer error_beat);
    reg [31:0] first_beat;
    integer beats;
    integer beat;
    integer lane;
    begin
      first_beat = {buf_addr[31:5], 5'd0};
      beats = (buf_addr[4:0] + length + 31) / 32;
      `GATE_TAKE(buf_ar_valid, buf_ar === {2'd0, first_beat, 8'(beats - 1), 3'd5, 2'b01},
                 buf_ar_ready, "buffer read differs")
      for (beat = 0; beat < beats; beat = beat + 1) begin
        for (lane = 0; lane < 32; lane = lane + 1) begin
          buf_r[3+lane*8+:8] = buffer_byte(first_beat + 32 * beat + lane);
        end
        buf_r[260:259] = 2'd0;
        buf_r[2:1]     = beat == error_beat ? RespSlverr : RespOkay;
        buf_r[0]       = beat == beats - 1;
        `GATE_OFFER(buf_r_valid, buf_r_ready, "buffer beat not taken")
      end
    end
  endtask

  // HOST WRITE
  task automatic take_aw(input [7:0] id, input [63:0] host_addr, input [12:0] length);
    reg [63:0] first_beat;
    integer beats;
    begin
      first_beat = {host_addr[63:5], 5'd0};
      beats = (host_addr[4:0] + length + 31) / 32;
      `GATE_TAKE(aw_valid, aw === {id, first_beat, 8'(beats - 1), 3'd5, 2'b01, 7'd0}, aw_ready,
                 "host write request differs")
    end
  endtask

  // Strobes mark the request's bytes and no others, and each marked lane
  // holds the buffer byte at the same offset in the request.
  task automatic take_w(input [63:0] host_addr, input [31:0] buf_addr, input [12:0] length);
    reg [63:0] first_beat;
    reg [63:0] address;
    reg [31:0] strobes;
    reg [255:0] mask;
    reg [255:0] data;
    integer beats;
    integer beat;
    integer lane;
    begin
      first_beat = {host_addr[63:5], 5'd0};
      beats = (host_addr[4:0] + length + 31) / 32;
      for (beat = 0; beat < beats; beat = beat + 1) begin
        for (lane = 0; lane < 32; lane = lane + 1) begin
          address = first_beat + 32 * beat + lane;
          strobes[lane] = address >= host_addr && address < host_addr + length;
          mask[lane*8+:8] = {8{strobes[lane]}};
          data[lane*8+:8] = strobes[lane] ? buffer_byte(buf_addr + 32'(address - host_addr)) : 8'd0;
        end
        `GATE_TAKE(
            w_valid,
            w[32:1] === strobes && (w[288:33] & mask) === data && w[0] === (beat == beats - 1),
            w_ready, "host write beat differs")
      end
    end
  endtask

  task automatic expect_write(input [7:0] id, input [63:0] host_addr, input [31:0] buf_addr,
                              input [12:0] length);
    fork
      take_aw(id, host_addr, length);
      take_w(host_addr, buf_addr, length);
    join
  endtask

  task automatic send_b(input [7:0] id, input [1:0] response);
    begin
      b = {id, response};
      `GATE_OFFER(b_valid, b_ready, "B not taken")
    end
  endtask

  task automatic expect_response(input [12:0] expected);
    begin
      `GATE_TAKE(rsp_valid, rsp === expected, rsp_ready, "transfer response differs")
    end
  endtask

  // SEQUENCE
  initial begin
    segments     = 0;
    aw_offers    = 0;
    w_bursts     = 0;
    aw_open      = 1'b0;
    w_open       = 1'b0;
    ctrl         = 3'b100;
    seg          = {SegBits{1'b0}};
    buf_ar_ready = 1'b0;
    buf_r_valid  = 1'b0;
    buf_r        = {BufRBits{1'b0}};
    aw_ready     = 1'b0;
    w_ready      = 1'b0;
    b_valid      = 1'b0;
    b            = 10'd0;
    rsp_ready    = 1'b0;

    // SEGMENT ACROSS RESET
    // 48 bytes from host offset 1F4h are cut at the 512-byte host block.
    seg          = segment(10'd5, 64'h1_0000_01f4, 32'h2000, 13'd48, 1'b0, 1'b1, 1'b0, 1'b0);
    seg_valid    = 1'b1;
    apply_reset;
    if (segments == 0) begin
      `GATE_OFFER(seg_valid, seg_ready, "segment across reset not taken")
    end
    seg_valid = 1'b0;
    check(segments == 1, "segment across reset not taken once");

    // Both writes are staged before the host takes either, and the W beats
    // follow AW order.
    buffer_read(32'h2000, 13'd12, -1);
    buffer_read(32'h200c, 13'd36, -1);
    fork
      begin
        take_aw(8'd0, 64'h1_0000_01f4, 13'd12);
        take_aw(8'd1, 64'h1_0000_0200, 13'd36);
      end
      begin
        take_w(64'h1_0000_01f4, 32'h2000, 13'd12);
        take_w(64'h1_0000_0200, 32'h200c, 13'd36);
      end
    join

    // BIT BUCKET, THEN A 4 KIB BUFFER BOUNDARY
    // The bit bucket moves nothing. The last segment is cut where the buffer
    // crosses 3000h. The first write's W is taken while its AW waits, and
    // the second write's AW while its W waits.
    send_segment(segment(10'd5, 64'd0, 32'h2030, 13'd64, 1'b1, 1'b0, 1'b0, 1'b0));
    send_segment(segment(10'd5, 64'h3_0000_0000, 32'h2ff0, 13'd32, 1'b0, 1'b0, 1'b1, 1'b0));
    buffer_read(32'h2ff0, 13'd16, -1);
    take_w(64'h3_0000_0000, 32'h2ff0, 13'd16);
    check(aw_offers == 3 && aw_open, "AW not offered while its W was taken");
    take_aw(8'd2, 64'h3_0000_0000, 13'd16);
    buffer_read(32'h3000, 13'd16, -1);
    take_aw(8'd3, 64'h3_0000_0010, 13'd16);
    take_w(64'h3_0000_0010, 32'h3000, 13'd16);

    // B IN REVERSE ORDER
    // The response waits for the B of every write of the transfer.
    for (i = 3; i >= 0; i = i - 1) begin
      check(rsp_valid === 1'b0, "response before the last B");
      send_b(8'(i), RespOkay);
    end
    expect_response({10'd5, XferOk, 1'b0});

    // BUFFER ERROR ON A FIRMWARE TRANSFER
    // Data of a failed buffer read does not reach the host.
    send_segment(segment(10'd700, 64'h4_0000_0000, 32'h4000, 13'd64, 1'b0, 1'b1, 1'b1, 1'b1));
    buffer_read(32'h4000, 13'd64, 1);
    `GATE_QUIET(aw_valid === 1'b0 && w_valid === 1'b0, 8, "write of failed buffer data")
    expect_response({10'd700, XferBufErr, 1'b1});

    // HOST ERROR
    // Every write ID is free again, so the write takes ID 0.
    send_segment(segment(10'd9, 64'h5_0000_0040, 32'h5000, 13'd32, 1'b0, 1'b1, 1'b1, 1'b0));
    buffer_read(32'h5000, 13'd32, -1);
    expect_write(8'd0, 64'h5_0000_0040, 32'h5000, 13'd32);
    send_b(8'd0, RespSlverr);
    expect_response({10'd9, XferHostErr, 1'b0});

    `GATE_QUIET(buf_ar_valid === 1'b0 && aw_valid === 1'b0, 4, "request not expected")
    check(aw_offers == 5 && w_bursts == 5, "host writes differ");
    check(idle === 1'b1, "not idle at the end");

    finish_test;
  end

endmodule
