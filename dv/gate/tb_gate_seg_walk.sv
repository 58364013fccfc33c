// Gate-level test of the segment walker netlist and its cursor RAM macros.
`timescale 1ns / 1ps

module tb_gate_seg_walk;

  localparam integer XferBits = 85;
  localparam integer FieldBits = 274;
  localparam integer SegBits = 123;
  localparam integer DescBits = 128;
  localparam [1:0] PsdtPrp = 2'b00;
  localparam [1:0] PsdtSglBuf = 2'b01;
  localparam [3:0] SglDataBlock = 4'h0;
  localparam [3:0] SglBitBucket = 4'h1;
  localparam [3:0] SglLastSegment = 4'h3;
  localparam [7:0] OpRead = 8'h02;

  reg  [          2:0] ctrl;  // enabled, stop, reinit
  reg                  xfer_valid;
  reg  [ XferBits-1:0] xfer;
  wire                 xfer_ready;
  wire                 fld_req_valid;
  wire [          9:0] fld_req_tag;
  reg                  fld_req_ready;
  reg                  fld_rsp_valid;
  reg  [FieldBits-1:0] fld_rsp;
  wire                 desc_rd_valid;
  wire [         17:0] desc_rd;  // tag, index
  reg                  desc_rd_ready;
  reg                  desc_rsp_valid;
  reg  [ DescBits-1:0] desc_rsp;
  wire                 c2h_seg_valid;
  wire [  SegBits-1:0] c2h_seg;
  reg                  c2h_seg_ready;
  wire                 h2c_seg_valid;
  wire [  SegBits-1:0] h2c_seg;
  reg                  h2c_seg_ready;
  wire                 idle;

  reg  [FieldBits-1:0] sgl_fields;
  reg  [ DescBits-1:0] sgl_block;
  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_seg_walk dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctrl_i          (ctrl),
      .xfer_valid_i    (xfer_valid),
      .xfer_i          (xfer),
      .xfer_ready_o    (xfer_ready),
      .fld_req_valid_o (fld_req_valid),
      .fld_req_tag_o   (fld_req_tag),
      .fld_req_ready_i (fld_req_ready),
      .fld_rsp_valid_i (fld_rsp_valid),
      .fld_rsp_i       (fld_rsp),
      .desc_rd_valid_o (desc_rd_valid),
      .desc_rd_o       (desc_rd),
      .desc_rd_ready_i (desc_rd_ready),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_i      (desc_rsp),
      .c2h_seg_valid_o (c2h_seg_valid),
      .c2h_seg_o       (c2h_seg),
      .c2h_seg_ready_i (c2h_seg_ready),
      .h2c_seg_valid_o (h2c_seg_valid),
      .h2c_seg_o       (h2c_seg),
      .h2c_seg_ready_i (h2c_seg_ready),
      .idle_o          (idle)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known({xfer_ready, fld_req_valid, desc_rd_valid, c2h_seg_valid, h2c_seg_valid, idle});
    check_low_in_reset({fld_req_valid, desc_rd_valid, c2h_seg_valid, h2c_seg_valid});
    check_low_until_running(xfer_ready);
  end

  // Only the pointer type, the data pointer and the data length steer the walk
  function automatic [FieldBits-1:0] walk_fields(input [1:0] psdt, input [63:0] prp1,
                                                 input [63:0] prp2, input [20:0] data_len);
    walk_fields = fields_word(OpRead, 5'd0, 64'd0, 16'd0, psdt, prp1, prp2, data_len, 1'b0);
  endfunction

  function automatic [DescBits-1:0] sgl_descriptor(input [3:0] sgl_type, input [31:0] length,
                                                   input [63:0] address);
    sgl_descriptor = {sgl_type, 4'd0, 24'd0, length, address};
  endfunction

  // TRANSFER AND FIELD READ
  // The field read is answered two cycles after its handshake, as the
  // context field port does.
  task automatic send_transfer(input [XferBits-1:0] word, input [FieldBits-1:0] fields);
    begin
      xfer = word;
      `GATE_OFFER(xfer_valid, xfer_ready, "transfer not taken")
      `GATE_TAKE(fld_req_valid, fld_req_tag === word[84:75], fld_req_ready,
                 "field read tag differs")
      step;
      fld_rsp_valid = 1'b1;
      fld_rsp       = fields;
      step;
      fld_rsp_valid = 1'b0;
    end
  endtask

  task automatic answer_descriptor(input [17:0] request, input [DescBits-1:0] answer);
    begin
      `GATE_TAKE(desc_rd_valid, desc_rd === request, desc_rd_ready, "descriptor read differs")
      step;
      desc_rsp_valid = 1'b1;
      desc_rsp       = answer;
      step;
      desc_rsp_valid = 1'b0;
      desc_rsp       = {DescBits{1'b0}};
    end
  endtask

  // The segment fields follow hnv_seg_t, most significant first.
  task automatic expect_segment(input to_device, input [9:0] tag, input [63:0] host_addr,
                                input [31:0] buf_addr, input [12:0] length, input bit_bucket,
                                input first, input last, input firmware);
    reg [SegBits-1:0] expected;
    begin
      expected = {tag, host_addr, buf_addr, length, bit_bucket, first, last, firmware};
      if (to_device) begin
        `GATE_TAKE(h2c_seg_valid, h2c_seg === expected && c2h_seg_valid === 1'b0, h2c_seg_ready,
                   "host-to-device segment differs")
      end else begin
        `GATE_TAKE(c2h_seg_valid, c2h_seg === expected && h2c_seg_valid === 1'b0, c2h_seg_ready,
                   "device-to-host segment differs")
      end
    end
  endtask

  // SEQUENCE
  initial begin
    ctrl           = 3'b000;
    xfer_valid     = 1'b0;
    xfer           = {XferBits{1'b0}};
    fld_req_ready  = 1'b0;
    fld_rsp_valid  = 1'b0;
    fld_rsp        = {FieldBits{1'b0}};
    desc_rd_ready  = 1'b0;
    desc_rsp_valid = 1'b0;
    desc_rsp       = {DescBits{1'b0}};
    c2h_seg_ready  = 1'b0;
    h2c_seg_ready  = 1'b0;

    // PRP1 WITH AN OFFSET AND EXACTLY TWO PAGES
    // The transfer is offered across the release of reset. The 4 KiB read is
    // cut at the end of the PRP1 page and ends in PRP2.
    xfer_valid     = 1'b1;
    xfer           = xfer_word(10'd3, 20'd0, 21'd4096, 32'h0000_2000, 1'b0, 1'b0);
    apply_reset;
    ctrl = 3'b100;
    check(idle === 1'b1, "not idle after reset");
    send_transfer(xfer, walk_fields(PsdtPrp, 64'h1_0000_0004, 64'h2_3456_7000, 21'd4096));
    expect_segment(1'b0, 10'd3, 64'h1_0000_0004, 32'h2000, 13'd4092, 1'b0, 1'b1, 1'b0, 1'b0);
    expect_segment(1'b0, 10'd3, 64'h2_3456_7000, 32'h2ffc, 13'd4, 1'b0, 1'b0, 1'b1, 1'b0);

    // PRP LIST
    // A write transfer of the last two pages of 12 KiB reads list entries
    // 0 and 1 from the pool.
    send_transfer(xfer_word(10'd517, 20'd4096, 21'd8192, 32'h4_0000, 1'b1, 1'b0), walk_fields(
                  PsdtPrp, 64'h3_0000_0000, 64'h3_0000_8000, 21'd12288));
    answer_descriptor({10'd517, 8'd0}, {64'd0, 64'h5_0000_1000});
    expect_segment(1'b1, 10'd517, 64'h5_0000_1000, 32'h4_0000, 13'd4096, 1'b0, 1'b1, 1'b0, 1'b0);
    answer_descriptor({10'd517, 8'd1}, {64'd0, 64'h5_0000_a000});
    expect_segment(1'b1, 10'd517, 64'h5_0000_a000, 32'h4_1000, 13'd4096, 1'b0, 1'b0, 1'b1, 1'b0);

    // SGL SEGMENT IN TWO TRANSFERS
    // The first transfer crosses a 4 KiB host boundary inside the data block
    // and leaves its cursor in the RAM. The second one reads it back.
    sgl_fields = walk_fields(PsdtSglBuf, 64'h6_0000_0000, {SglLastSegment, 28'd0, 32'd16}, 21'd512);
    sgl_block = sgl_descriptor(SglDataBlock, 32'd512, 64'h7_0000_0f80);
    send_transfer(xfer_word(10'd1000, 20'd0, 21'd256, 32'h8_0000, 1'b0, 1'b0), sgl_fields);
    answer_descriptor({10'd1000, 8'd0}, sgl_block);
    expect_segment(1'b0, 10'd1000, 64'h7_0000_0f80, 32'h8_0000, 13'd128, 1'b0, 1'b1, 1'b0, 1'b0);
    expect_segment(1'b0, 10'd1000, 64'h7_0000_1000, 32'h8_0080, 13'd128, 1'b0, 1'b0, 1'b1, 1'b0);
    send_transfer(xfer_word(10'd1000, 20'd256, 21'd256, 32'h8_0100, 1'b0, 1'b0), sgl_fields);
    answer_descriptor({10'd1000, 8'd0}, sgl_block);
    expect_segment(1'b0, 10'd1000, 64'h7_0000_1080, 32'h8_0100, 13'd256, 1'b0, 1'b1, 1'b1, 1'b0);

    // BIT BUCKET IN THE SQE
    // No pool read, and the segment has a zero host address.
    send_transfer(xfer_word(10'd42, 20'd0, 21'd1024, 32'hc_0000, 1'b0, 1'b0), walk_fields(
                  PsdtSglBuf, 64'h9_0000_0200, {SglBitBucket, 28'd0, 32'd1024}, 21'd1024));
    expect_segment(1'b0, 10'd42, 64'd0, 32'hc_0000, 13'd1024, 1'b1, 1'b1, 1'b1, 1'b0);

    // FIRMWARE TRANSFER OF TWO PAGES
    // A firmware transfer asks the pool for its second page even when PRP2
    // is that page. The pool answers with the direct flag (bit 127).
    send_transfer(xfer_word(10'd600, 20'd0, 21'd4096, 32'h10_0000, 1'b1, 1'b1), walk_fields(
                  PsdtPrp, 64'ha_0000_0800, 64'hb_0000_3000, 21'd4096));
    expect_segment(1'b1, 10'd600, 64'ha_0000_0800, 32'h10_0000, 13'd2048, 1'b0, 1'b1, 1'b0, 1'b1);
    answer_descriptor({10'd600, 8'd0}, {1'b1, 127'd0});
    expect_segment(1'b1, 10'd600, 64'hb_0000_3000, 32'h10_0800, 13'd2048, 1'b0, 1'b0, 1'b1, 1'b1);

    `GATE_QUIET(desc_rd_valid === 1'b0, 4, "descriptor read not expected")
    check(idle === 1'b1, "not idle at the end");

    finish_test;
  end

endmodule
