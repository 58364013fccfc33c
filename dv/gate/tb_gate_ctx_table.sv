// Gate-level test of the context table netlist and its RAM macros.
`timescale 1ns / 1ps

module tb_gate_ctx_table;

  localparam integer FieldBits = 274;
  localparam integer NewBits = 301;
  localparam integer EvBits = 105;
  localparam integer CplBits = 83;
  localparam integer ResponseWait = 32;
  localparam [1:0] PoolAdmin = 2'd0;
  localparam [1:0] PoolNormal = 2'd2;
  localparam [1:0] RouteHw = 2'd0;
  localparam [1:0] RouteFw = 2'd1;
  localparam [1:0] RouteError = 2'd2;
  localparam integer SrcDesc = 0;
  localparam integer SrcDispatch = 1;
  localparam integer SrcFirmware = 2;
  localparam integer ClientDesc = 0;
  localparam integer ClientWalk = 1;
  localparam integer ClientDispatch = 2;
  localparam [3:0] CtxEvDescReady = 4'd1;
  localparam [3:0] CtxEvCmdIssued = 4'd3;
  localparam [3:0] CtxEvXferStart = 4'd4;
  localparam [3:0] CtxEvXferDone = 4'd5;
  localparam [3:0] CtxEvCmdRsp = 4'd6;
  localparam [3:0] CtxEvFwCpl = 4'd7;
  localparam [7:0] OpWrite = 8'h01;
  localparam [7:0] OpRead = 8'h02;
  localparam [7:0] OpIdentify = 8'h06;

  reg     [          2:0] ctrl;  // enabled, stop, reinit
  wire                    tag_valid;
  wire    [          9:0] tag;
  reg                     tag_ready;
  reg                     new_valid;
  reg     [  NewBits-1:0] new_ctx;
  wire                    new_ready;
  reg     [          2:0] fld_req_valid;
  reg     [         29:0] fld_req_tag;
  wire    [          2:0] fld_req_ready;
  wire    [          2:0] fld_rsp_valid;
  wire    [FieldBits-1:0] fld_rsp;
  reg     [          2:0] ev_valid;
  reg     [ 3*EvBits-1:0] ev;
  wire    [          2:0] ev_ready;
  wire    [          2:0] ev_rsp_valid;
  wire    [         11:0] ev_rsp;  // tag, ok, descriptors ready
  wire                    hw_cmd_valid;
  wire    [          9:0] hw_cmd_tag;
  reg                     hw_cmd_ready;
  wire                    done_valid;
  wire    [          9:0] done_tag;
  reg                     done_ready;
  wire                    cpl_valid;
  wire    [  CplBits-1:0] cpl;
  reg                     cpl_ready;
  reg                     cqe_done_valid;
  reg     [         19:0] cqe_done;  // tag, SQID, pool
  wire                    free_valid;
  wire    [          1:0] free_pool;
  reg                     inc_valid;
  reg     [         11:0] inc;  // SQID, count
  reg                     dec_valid;
  reg     [         11:0] dec;
  wire    [        128:0] sq_idle;
  wire                    idle;

  reg     [          9:0] tag_read;
  reg     [          9:0] tag_write;
  reg     [          9:0] tag_admin;
  integer                 tags_taken;
  reg     [          9:0] last_tag;
  integer                 responses;
  reg     [         11:0] last_response;
  integer                 frees                                 [0:3];
  integer                 cqes_pending;
  integer                 done_cycles;
  integer                 dones;
  integer                 done_mark;
  integer                 i;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_ctx_table dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .tag_valid_o         (tag_valid),
      .tag_o               (tag),
      .tag_ready_i         (tag_ready),
      .ctx_new_valid_i     (new_valid),
      .ctx_new_i           (new_ctx),
      .ctx_new_ready_o     (new_ready),
      .fld_req_valid_i     (fld_req_valid),
      .fld_req_tag_i       (fld_req_tag),
      .fld_req_ready_o     (fld_req_ready),
      .fld_rsp_valid_o     (fld_rsp_valid),
      .fld_rsp_o           (fld_rsp),
      .ev_valid_i          (ev_valid),
      .ev_i                (ev),
      .ev_ready_o          (ev_ready),
      .ev_rsp_valid_o      (ev_rsp_valid),
      .ev_rsp_o            (ev_rsp),
      .hw_cmd_valid_o      (hw_cmd_valid),
      .hw_cmd_tag_o        (hw_cmd_tag),
      .hw_cmd_ready_i      (hw_cmd_ready),
      .data_done_valid_o   (done_valid),
      .data_done_tag_o     (done_tag),
      .data_done_ready_i   (done_ready),
      .cpl_valid_o         (cpl_valid),
      .cpl_o               (cpl),
      .cpl_ready_i         (cpl_ready),
      .cqe_done_valid_i    (cqe_done_valid),
      .cqe_done_i          (cqe_done),
      .ctx_free_valid_o    (free_valid),
      .ctx_free_pool_o     (free_pool),
      .sq_count_inc_valid_i(inc_valid),
      .sq_count_inc_i      (inc),
      .sq_count_dec_valid_i(dec_valid),
      .sq_count_dec_i      (dec),
      .sq_idle_o           (sq_idle),
      .idle_o              (idle)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known({
                tag_valid,
                new_ready,
                fld_req_ready,
                fld_rsp_valid,
                ev_ready,
                ev_rsp_valid,
                hw_cmd_valid,
                done_valid,
                cpl_valid,
                free_valid,
                sq_idle,
                idle
                });
    // tag_valid_o alone may be high in reset
    check_low_in_reset({
                       new_ready,
                       fld_req_ready,
                       fld_rsp_valid,
                       ev_ready,
                       ev_rsp_valid,
                       hw_cmd_valid,
                       done_valid,
                       cpl_valid,
                       free_valid
                       });
  end

  // ONE-CYCLE OUTPUTS
  always @(posedge clk) begin
    if (out_of_reset) begin
      if (tag_valid && tag_ready) begin
        tags_taken = tags_taken + 1;
        last_tag   = tag;
      end
      if (ev_rsp_valid !== 3'd0) begin
        check(ev_rsp_valid === 3'b010, "event answer to another source");
        responses     = responses + 1;
        last_response = ev_rsp;
      end
      if (cqe_done_valid) cqes_pending = cqes_pending + 1;
      if (free_valid) begin
        check(cqes_pending > 0, "context freed before its CQE's B");
        cqes_pending     = cqes_pending - 1;
        frees[free_pool] = frees[free_pool] + 1;
      end
      if (done_valid === 1'b1) begin
        done_cycles = done_cycles + 1;
        if (done_ready) dones = dones + 1;
      end
    end
  end

  // PACKED WORDS
  function automatic [FieldBits-1:0] command_fields(
      input [7:0] sqid, input [15:0] cid, input [7:0] opcode, input [20:0] data_len,
      input to_device, input [1:0] pool, input routed);
    command_fields = {
      sqid,
      cid,
      opcode,
      5'd4,
      64'h1_2345_6789,
      16'd7,
      1'b1,
      1'b1,
      2'b00,
      64'd0,
      64'h2_0000_0000,
      data_len,
      to_device,
      pool,
      routed
    };
  endfunction

  function automatic [EvBits-1:0] context_event(
      input [9:0] tag, input [3:0] op, input [19:0] offset, input [20:0] length,
      input [1:0] xfer_status, input [14:0] status, input [31:0] dw0);
    context_event = {tag, op, offset, length, xfer_status, status, dw0, 1'b0};
  endfunction

  // SQID, CID, pool and the routed flag are kept in the state RAM and read
  // as 0.
  function automatic [FieldBits-1:0] stored_fields(input [FieldBits-1:0] fields);
    stored_fields = {24'd0, fields[249:3], 3'd0};
  endfunction

  // HANDSHAKES
  task automatic take_tag(output [9:0] taken);
    begin
      repeat (HandshakeWait) if (tag_valid !== 1'b1) step;
      check(tag_valid === 1'b1, "no free tag");
      tag_ready = 1'b1;
      step;
      tag_ready = 1'b0;
      taken     = last_tag;
    end
  endtask

  task automatic new_context(input [9:0] tag, input [FieldBits-1:0] fields, input [1:0] route,
                             input [14:0] status);
    begin
      new_ctx = {tag, fields, route, status};
      `GATE_OFFER(new_valid, new_ready, "new context not taken")
    end
  endtask

  task automatic send_event(input integer source, input [EvBits-1:0] word);
    begin
      ev[source*EvBits+:EvBits] = word;
      `GATE_OFFER(ev_valid[source], ev_ready[source], "context event not taken")
    end
  endtask

  // The answer of a transfer start names the tag, whether the transfer is
  // accepted and whether the descriptors are in the pool.
  task automatic start_transfer(input [9:0] tag, input [19:0] offset, input [20:0] length, input ok,
                                input desc_ready);
    integer earlier;
    begin
      earlier = responses;
      send_event(SrcDispatch, context_event(tag, CtxEvXferStart, offset, length, 2'd0, 15'd0, 32'd0
                 ));
      repeat (ResponseWait) if (responses == earlier) step;
      check(responses == earlier + 1 && last_response === {tag, ok, desc_ready},
            "transfer start answer differs");
    end
  endtask

  // A field read is answered two cycles after its handshake.
  task automatic read_fields(input integer client, input [9:0] tag, input [FieldBits-1:0] expected);
    begin
      fld_req_tag[client*10+:10] = tag;
      `GATE_OFFER(fld_req_valid[client], fld_req_ready[client], "field read not taken")
      check(fld_rsp_valid === 3'd0, "field read answered after one cycle");
      step;
      check(fld_rsp_valid === 3'd1 << client, "field read not answered after two cycles");
      check(fld_rsp === stored_fields(expected), "fields differ");
    end
  endtask

  task automatic expect_completion(input [CplBits-1:0] expected);
    begin
      `GATE_TAKE(cpl_valid, cpl === expected, cpl_ready, "completion differs")
    end
  endtask

  task automatic cqe_written(input [9:0] tag, input [7:0] sqid, input [1:0] pool);
    integer earlier;
    begin
      earlier        = frees[pool];
      cqe_done       = {tag, sqid, pool};
      cqe_done_valid = 1'b1;
      step;
      cqe_done_valid = 1'b0;
      repeat (ResponseWait) if (frees[pool] == earlier) step;
      check(frees[pool] == earlier + 1, "context not freed to its pool");
    end
  endtask

  // SEQUENCE
  initial begin
    tags_taken    = 0;
    last_tag      = 10'd0;
    responses     = 0;
    last_response = 12'd0;
    for (i = 0; i < 4; i = i + 1) frees[i] = 0;
    cqes_pending   = 0;
    done_cycles    = 0;
    dones          = 0;
    ctrl           = 3'b100;
    new_valid      = 1'b0;
    new_ctx        = {NewBits{1'b0}};
    fld_req_valid  = 3'd0;
    fld_req_tag    = 30'd0;
    ev_valid       = 3'd0;
    ev             = {3 * EvBits{1'b0}};
    hw_cmd_ready   = 1'b0;
    done_ready     = 1'b0;
    cpl_ready      = 1'b0;
    cqe_done_valid = 1'b0;
    cqe_done       = 20'd0;
    inc_valid      = 1'b0;
    inc            = 12'd0;
    dec_valid      = 1'b0;
    dec            = 12'd0;

    // TAG ACROSS RESET
    // The parser asks for a tag across the release of reset, and tag 0 is
    // taken at the first edge after it.
    tag_ready      = 1'b1;
    apply_reset;
    tag_ready = 1'b0;
    tag_read  = last_tag;
    check(tags_taken == 1 && tag_read === 10'd0, "tag 0 not taken in the first cycle");
    check(sq_idle === {129{1'b1}}, "SQ not idle after reset");

    // SQ 3 IS SIZED FOR THREE COMMANDS
    inc       = {8'd3, 4'd3};
    inc_valid = 1'b1;
    step;
    inc_valid = 1'b0;
    `GATE_QUIET(1'b1, 4, "")
    check(sq_idle === ~(129'd1 << 3), "SQ 3 idle with commands");

    // HARDWARE READ
    // A 4 KiB Read goes to the descriptor prefetch.
    new_context(tag_read, command_fields(8'd3, 16'h1234, OpRead, 21'd4096, 1'b0, PoolNormal, 1'b0),
                RouteHw, 15'd0);
    `GATE_TAKE(hw_cmd_valid, hw_cmd_tag === tag_read, hw_cmd_ready, "hardware command differs")
    read_fields(ClientDesc, tag_read, command_fields(
                8'd3, 16'h1234, OpRead, 21'd4096, 1'b0, PoolNormal, 1'b0));
    take_tag(tag_write);
    check(tag_write === 10'd1, "second tag is not tag 1");

    // TRANSFER CHECKS
    // Refused ahead of the descriptors, then ahead of the command request,
    // then out of order and past the data length.
    start_transfer(tag_read, 20'd0, 21'd2048, 1'b0, 1'b0);
    send_event(SrcDesc, context_event(tag_read, CtxEvDescReady, 20'd0, 21'd0, 2'd0, 15'd0, 32'd0));
    start_transfer(tag_read, 20'd0, 21'd2048, 1'b0, 1'b1);
    send_event(SrcDispatch, context_event(tag_read, CtxEvCmdIssued, 20'd0, 21'd0, 2'd0, 15'd0, 32'd0
               ));
    start_transfer(tag_read, 20'd0, 21'd2048, 1'b1, 1'b1);
    start_transfer(tag_read, 20'd0, 21'd2048, 1'b0, 1'b1);
    start_transfer(tag_read, 20'd2048, 21'd2048, 1'b1, 1'b1);
    start_transfer(tag_read, 20'd4096, 21'd4, 1'b0, 1'b1);

    // COMMAND RESPONSE WHILE A TRANSFER IS OPEN
    // Unrecovered Read Error, SCT 2 and SC 81h, is kept until the second
    // transfer is answered. The data phase then ends and the completion
    // follows in either order.
    send_event(SrcDispatch, context_event(tag_read, CtxEvXferDone, 20'd0, 21'd0, 2'd0, 15'd0, 32'd0
               ));
    send_event(SrcDispatch, context_event(
               tag_read, CtxEvCmdRsp, 20'd0, 21'd0, 2'd0, {4'd0, 3'd2, 8'h81}, 32'd0));
    `GATE_QUIET(cpl_valid === 1'b0 && done_valid === 1'b0, 8, "completion with a transfer open")
    send_event(SrcDispatch, context_event(tag_read, CtxEvXferDone, 20'd0, 21'd0, 2'd0, 15'd0, 32'd0
               ));
    fork
      begin
        `GATE_TAKE(done_valid, done_tag === tag_read, done_ready, "data phase end differs")
      end
      expect_completion({tag_read, 8'd3, 16'h1234, 15'h0281, 32'd0, PoolNormal});
    join
    `GATE_QUIET(done_valid === 1'b0, 4, "data phase ended twice")
    cqe_written(tag_read, 8'd3, PoolNormal);
    check(sq_idle[3] === 1'b0, "SQ 3 idle with commands");

    // ERROR COMPLETION
    // Invalid Namespace or Format with DNR completes without the prefetch
    // and without a data phase end, which waits here on a low ready.
    done_mark = done_cycles;
    new_context(tag_write, command_fields(8'd3, 16'h0042, OpWrite, 21'd512, 1'b1, PoolNormal, 1'b0),
                RouteError, 15'h400b);
    read_fields(ClientWalk, tag_write, command_fields(
                8'd3, 16'h0042, OpWrite, 21'd512, 1'b1, PoolNormal, 1'b0));
    expect_completion({tag_write, 8'd3, 16'h0042, 15'h400b, 32'd0, PoolNormal});
    check(hw_cmd_valid === 1'b0, "error command sent to the prefetch");
    cqe_written(tag_write, 8'd3, PoolNormal);
    `GATE_QUIET(1'b1, 8, "")
    check(done_cycles == done_mark, "data phase end of an error command");

    // THIRD COMMAND OF SQ 3 DROPPED
    dec       = {8'd3, 4'd1};
    dec_valid = 1'b1;
    step;
    dec_valid = 1'b0;
    `GATE_QUIET(1'b1, 4, "")
    check(sq_idle === {129{1'b1}}, "SQ 3 not idle after its last command");

    // ROUTED ADMIN COMMAND
    // The firmware completion carries DW0 and its own DNR and CRD. A second
    // one for the same tag is ignored.
    done_mark = done_cycles;
    take_tag(tag_admin);
    check(tag_admin === 10'd2, "returned tag handed out before tag 2");
    inc       = {8'd0, 4'd1};
    inc_valid = 1'b1;
    step;
    inc_valid = 1'b0;
    new_context(tag_admin, command_fields(8'd0, 16'h0007, OpIdentify, 21'd0, 1'b0, PoolAdmin, 1'b1),
                RouteFw, 15'd0);
    read_fields(ClientDispatch, tag_admin, command_fields(
                8'd0, 16'h0007, OpIdentify, 21'd0, 1'b0, PoolAdmin, 1'b1));
    send_event(
        SrcFirmware, context_event(
        tag_admin, CtxEvFwCpl, 20'd0, 21'd0, 2'd0, {1'b1, 1'b0, 2'b01, 3'd1, 8'h0a}, 32'hcafe_f00d
        ));
    expect_completion(
        {tag_admin, 8'd0, 16'h0007, {1'b1, 1'b0, 2'b01, 3'd1, 8'h0a}, 32'hcafe_f00d, PoolAdmin});
    send_event(SrcFirmware, context_event(tag_admin, CtxEvFwCpl, 20'd0, 21'd0, 2'd0, 15'd0, 32'd1));
    `GATE_QUIET(cpl_valid === 1'b0 && hw_cmd_valid === 1'b0, 8, "second firmware completion taken")
    cqe_written(tag_admin, 8'd0, PoolAdmin);

    // END
    `GATE_QUIET(1'b1, 8, "")
    check(done_cycles == done_mark, "data phase end of a routed command");
    check(responses == 6 && frees[PoolAdmin] == 1 && frees[PoolNormal] == 2,
          "answers or frees differ");
    check(dones == 1, "data phase ends differ");
    check(sq_idle === {129{1'b1}} && idle === 1'b1, "not idle at the end");

    // TAG AFTER REINIT
    // Tags 0 to 2 are free again, and the allocator restarts at tag 0 in the
    // cycle after the pulse.
    ctrl = 3'b110;
    step;
    ctrl = 3'b111;
    step;
    ctrl      = 3'b000;
    tag_ready = 1'b1;
    step;
    tag_ready = 1'b0;
    check(tags_taken == 4 && last_tag === 10'd0, "tag 0 not taken after reinit");

    finish_test;
  end

endmodule
