// Gate-level test of the command parser netlist.
`timescale 1ns / 1ps

module tb_gate_cmd_parser;

  localparam integer StagedBits = 522;  // SQE, SQID, pool
  localparam integer CtxBits = 301;  // tag, fields, route, status
  localparam integer RcmdBits = 530;  // tag, SQID, SQE
  localparam integer NsBits = 72;
  localparam integer Depth = 64;
  localparam integer FillWords = 17;
  localparam integer SqeWait = 64;  // routed-command FIFO stalls are longer than this
  localparam integer DrainWait = 400;
  localparam integer StopIdleWait = 16;  // no bound given: the drain only needs idle
  localparam integer RandomCommands = 360;
  localparam [2:0] CtrlOff = 3'b000;  // enabled, stop, reinit
  localparam [2:0] CtrlEnabled = 3'b100;
  localparam [2:0] CtrlStop = 3'b110;
  localparam [2:0] CtrlReinit = 3'b111;
  localparam [1:0] RouteHw = 2'd0;
  localparam [1:0] RouteFw = 2'd1;
  localparam [1:0] RouteError = 2'd2;
  localparam [7:0] OpcFlush = 8'h00;
  localparam [7:0] OpcWrite = 8'h01;
  localparam [7:0] OpcRead = 8'h02;
  localparam [7:0] ScInvalidField = 8'h02;
  localparam [7:0] ScAbortSqDeletion = 8'h08;
  localparam [7:0] ScInvalidNamespace = 8'h0b;
  localparam [7:0] ScPrpOffsetInvalid = 8'h13;
  localparam [7:0] ScLbaOutOfRange = 8'h80;
  localparam [31:0] NsidBroadcast = 32'hffff_ffff;
  localparam [20:0] MdtsBytes = 21'h10_0000;

  reg [2:0] ctrl;
  reg sqe_valid;
  reg [StagedBits-1:0] sqe;
  wire sqe_ready;
  reg ns_valid;
  reg [NsBits-1:0] ns;  // index, size, active, 4 KiB, route
  reg [128:0] sq_deleting;
  reg tag_valid;
  reg [9:0] tag;
  wire tag_ready;
  wire ctx_valid;
  wire [CtxBits-1:0] ctx;
  reg ctx_ready;
  wire rcmd_valid;
  wire [RcmdBits-1:0] rcmd;
  reg rcmd_ready;
  wire idle;

  // Namespace table model
  reg [63:0] ns_size[0:31];
  reg ns_active[0:31];
  reg ns_4k[0:31];
  reg ns_route[0:31];

  // Expected contexts and routed commands, in SQE order
  reg [CtxBits-1:0] expected_ctx[0:Depth-1];
  reg expected_whole[0:Depth-1];
  reg [511:0] expected_sqe[0:Depth-1];
  integer expected_head;
  integer expected_tail;
  reg [RcmdBits-1:0] routed[0:Depth-1];
  integer routed_head;
  integer routed_tail;

  // Monitors
  reg [9:0] tag_taken;
  integer tags_open;
  reg tag_handshake;
  reg ctx_held;
  reg [CtxBits-1:0] ctx_last;
  reg rcmd_held;
  reg [RcmdBits-1:0] rcmd_last;
  reg draining;
  integer sqes_taken;
  integer ctx_written;
  integer rcmd_written;
  integer outcome[0:7];  // hardware, routed, then the five errors
  integer routed_by_ns;
  integer ready_percent;
  reg rcmd_blocked;
  reg [31:0] stimulus_seed;
  reg [31:0] sink_seed;
  reg [31:0] value;
  reg [StagedBits-1:0] command;
  integer slot;
  integer i;
  integer n;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_cmd_parser dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .sqe_valid_i    (sqe_valid),
      .sqe_i          (sqe),
      .sqe_ready_o    (sqe_ready),
      .ns_valid_i     (ns_valid),
      .ns_i           (ns),
      .sq_deleting_i  (sq_deleting),
      .tag_valid_i    (tag_valid),
      .tag_i          (tag),
      .tag_ready_o    (tag_ready),
      .ctx_new_valid_o(ctx_valid),
      .ctx_new_o      (ctx),
      .ctx_new_ready_i(ctx_ready),
      .rcmd_valid_o   (rcmd_valid),
      .rcmd_o         (rcmd),
      .rcmd_ready_i   (rcmd_ready),
      .idle_o         (idle)
  );

  // PSEUDO-RANDOM STREAMS
  // The sequence and the sinks draw from streams of their own, so the
  // stimulus does not depend on the order in which a simulator runs the
  // processes of one edge.
  task automatic roll(output [31:0] result);
    begin
      stimulus_seed = xorshift(stimulus_seed);
      result        = stimulus_seed;
    end
  endtask

  // REFERENCE DECODE
  // Routing and the checks in the order of Commands and status. Bit 301 of
  // the result asks for a compare of every field, which only a hardware
  // command defines. The tag is left 0.
  function automatic [CtxBits:0] predict(input [StagedBits-1:0] staged, input deleting);
    reg [511:0] entry;
    reg [  7:0] sqid;
    reg [  1:0] pool;
    reg [  7:0] opcode;
    reg [  1:0] psdt;
    reg [ 31:0] nsid;
    reg [ 63:0] slba;
    reg [ 15:0] nlb;
    reg [ 63:0] prp1;
    reg [ 63:0] prp2;
    reg [  4:0] index;
    reg         ns_ok;
    reg         is_rw;
    reg         lba_4k;
    reg [ 31:0] length;
    reg [ 31:0] span;
    reg [ 64:0] end_block;
    reg         prp_bad;
    reg [  7:0] sc;
    reg [  1:0] route;
    reg [ 20:0] data_len;
    begin
      entry     = staged[521:10];
      sqid      = staged[9:2];
      pool      = staged[1:0];
      opcode    = entry[7:0];
      psdt      = entry[15:14];
      nsid      = entry[63:32];
      prp1      = entry[255:192];
      prp2      = entry[319:256];
      slba      = entry[383:320];
      nlb       = entry[399:384];
      index     = nsid[4:0] - 5'd1;
      ns_ok     = nsid >= 32'd1 && nsid <= 32'd32 && ns_active[index];
      is_rw     = opcode == OpcRead || opcode == OpcWrite;
      lba_4k    = ns_4k[index];
      length    = (32'(nlb) + 32'd1) << (lba_4k ? 12 : 9);
      end_block = 65'(slba) + 65'(nlb) + 65'd1;
      span      = 32'(prp1[11:0]) + length;
      prp_bad   = prp1[1:0] != 2'b00;
      if (span > 32'd8192) prp_bad = prp_bad || prp2[2:0] != 3'd0;
      else if (span > 32'd4096) prp_bad = prp_bad || prp2[11:0] != 12'd0;

      sc       = 8'h00;
      data_len = 21'd0;
      if (sqid == 8'd0 || entry[9:8] != 2'b00 || !(is_rw || opcode == OpcFlush) ||
          (opcode == OpcFlush && nsid == NsidBroadcast) || (ns_ok && ns_route[index])) begin
        route = RouteFw;
      end else begin
        route = RouteError;
        if (deleting) sc = ScAbortSqDeletion;
        else if (!ns_ok) sc = ScInvalidNamespace;
        else if (psdt == 2'b11) sc = ScInvalidField;
        else if (is_rw && length > 32'(MdtsBytes)) sc = ScInvalidField;
        else if (is_rw && end_block > 65'(ns_size[index])) sc = ScLbaOutOfRange;
        else if (is_rw && psdt == 2'b00 && prp_bad) sc = ScPrpOffsetInvalid;
        else route = RouteHw;
        if (is_rw) data_len = length[20:0];
      end

      predict = {
        route == RouteHw,
        10'd0,
        sqid,
        entry[31:16],
        opcode,
        index,
        slba,
        nlb,
        entry[414],
        lba_4k,
        psdt,
        prp2,
        prp1,
        route == RouteHw ? data_len : 21'd0,
        opcode == OpcWrite,
        pool,
        route == RouteFw,
        route,
        route == RouteError && sc != ScAbortSqDeletion,
        6'd0,
        sc
      };
    end
  endfunction

  // Tag, SQID, CID, opcode, pool, routed flag and route of a context, and
  // the status where the route is an error completion
  function automatic [CtxBits-1:0] identity(input [CtxBits-1:0] word);
    identity = word & {
      10'h3ff, 8'hff, 16'hffff, 8'hff, 5'd0, 64'd0, 16'd0, 1'b0, 1'b0, 2'd0, 128'd0, 21'd0, 1'b0,
      2'b11, 1'b1, 2'b11, word[16:15] == RouteError ? 15'h7fff : 15'h0000
    };
  endfunction

  // KNOWN OUTPUTS
  // sqe_ready_o may be high in reset (Reset in the architecture).
  always @(posedge clk) begin
    check_known({sqe_ready, tag_ready, ctx_valid, rcmd_valid, idle});
    if (ctx_valid === 1'b1) check_known(ctx);
    if (rcmd_valid === 1'b1) check_known(rcmd);
    check_low_in_reset({tag_ready, ctx_valid, rcmd_valid});
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    tag_handshake = 1'b0;
    if (out_of_reset && rst_n) begin

      // nothing in flight may read as idle
      if (!draining && (expected_head != expected_tail || routed_head != routed_tail))
        check(idle === 1'b0, "idle with a command in flight");

      // held outputs
      if (ctx_held) check(ctx_valid === 1'b1 && ctx === ctx_last, "context changed before taken");
      if (rcmd_held && ctrl == CtrlEnabled)
        check(rcmd_valid === 1'b1 && rcmd === rcmd_last, "routed command changed before taken");
      ctx_held  = ctx_valid === 1'b1 && !ctx_ready && !ctrl[0];
      ctx_last  = ctx;
      rcmd_held = rcmd_valid === 1'b1 && !rcmd_ready && !ctrl[0];
      rcmd_last = rcmd;
      if (ctrl[1]) check(rcmd_valid === 1'b0, "routed command offered under stop");

      if (sqe_valid && sqe_ready === 1'b1) begin
        {expected_whole[expected_tail%Depth], expected_ctx[expected_tail%Depth]} =
            predict(sqe, sq_deleting[sqe[9:2]]);
        expected_sqe[expected_tail%Depth] = sqe[521:10];
        expected_tail = expected_tail + 1;
        sqes_taken = sqes_taken + 1;
      end

      if (tag_valid && tag_ready === 1'b1) begin
        tag_taken     = tag;
        tags_open     = tags_open + 1;
        tag_handshake = 1'b1;
        check(tags_open == 1, "second tag taken before a context");
      end

      if (ctx_valid === 1'b1 && ctx_ready) begin
        check(tags_open == 1 && ctx[300:291] === tag_taken, "context without the tag it took");
        tags_open = 0;

        // A stop drops commands that have not taken a tag, so a context
        // written during the drain may skip some.
        if (draining)
          while (expected_head != expected_tail && identity(
              ctx
          ) !== identity(
              {tag_taken, expected_ctx[expected_head%Depth][290:0]}
          ))
          expected_head = expected_head + 1;
        if (expected_head == expected_tail) begin
          check(1'b0, "context with no SQE left");
        end else begin
          slot = expected_head % Depth;
          if (expected_whole[slot])
            check(ctx === {tag_taken, expected_ctx[slot][290:0]}, "hardware context differs");
          else
            check(identity(ctx) === identity({tag_taken, expected_ctx[slot][290:0]}),
                  "routed or error context differs");
          if (ctx !== {tag_taken, expected_ctx[slot][290:0]} && expected_whole[slot])
            $display(
                "ERROR cycle %0d: context %h, expected %h",
                cycle,
                ctx,
                {
                  tag_taken, expected_ctx[slot][290:0]
                }
            );
          if (expected_ctx[slot][16:15] == RouteFw) begin
            routed[routed_tail%Depth] = {
              tag_taken, expected_ctx[slot][290:283], expected_sqe[slot]
            };
            routed_tail = routed_tail + 1;
            outcome[1] = outcome[1] + 1;
          end else if (expected_ctx[slot][16:15] == RouteHw) begin
            outcome[0] = outcome[0] + 1;
          end else begin
            case (expected_ctx[slot][7:0])
              ScAbortSqDeletion:  outcome[2] = outcome[2] + 1;
              ScInvalidNamespace: outcome[3] = outcome[3] + 1;
              ScInvalidField:     outcome[4] = outcome[4] + 1;
              ScLbaOutOfRange:    outcome[5] = outcome[5] + 1;
              default:            outcome[6] = outcome[6] + 1;
            endcase
          end
          expected_head = expected_head + 1;
          ctx_written   = ctx_written + 1;
        end
      end

      if (rcmd_valid === 1'b1 && rcmd_ready) begin
        if (routed_head == routed_tail) begin
          check(1'b0, "routed command before its context");
        end else begin
          check(rcmd === routed[routed_head%Depth], "routed command differs");
          routed_head = routed_head + 1;
        end
        rcmd_written = rcmd_written + 1;
      end
    end
  end

  // TAG SOURCE AND SINKS
  // A tag stays offered until taken. The context and routed-command readies
  // follow ready_percent, and rcmd_blocked stands for a full FIFO.
  always @(negedge clk) begin
    sink_seed = xorshift(sink_seed);
    if (!tag_valid || tag_handshake) begin
      tag_valid = sink_seed[3:0] != 4'd0;
      tag       = sink_seed[13:4];
    end
    sink_seed  = xorshift(sink_seed);
    ctx_ready  = sink_seed[6:0] < 7'(ready_percent);
    rcmd_ready = sink_seed[14:8] < 7'(ready_percent) && !rcmd_blocked;
  end

  // STIMULUS
  task automatic program_ns(input [4:0] index, input [63:0] size, input active, input lba_4k,
                            input route);
    begin
      ns_size[index]   = size;
      ns_active[index] = active;
      ns_4k[index]     = lba_4k;
      ns_route[index]  = route;
      ns               = {index, size, active, lba_4k, route};
      ns_valid         = 1'b1;
      step;
      ns_valid = 1'b0;
    end
  endtask

  task automatic random_namespaces;
    reg [31:0] draw;
    reg [31:0] size_low;
    begin
      for (i = 6; i < 32; i = i + 1) begin
        roll(draw);
        roll(size_low);
        program_ns(i[4:0], {30'd0, draw[1:0], draw[2] ? size_low : {20'd0, size_low[11:0]}},
                   draw[5:3] != 3'd0, draw[6], draw[9:7] == 3'd0);
      end
    end
  endtask

  // An SQE with the given fields and random CID, pool and spare dwords.
  task automatic make_sqe(input [7:0] sqid, input [7:0] opcode, input [31:0] nsid,
                          input [63:0] slba, input [15:0] nlb, input [11:0] prp1_offset,
                          input [11:0] prp2_offset);
    reg [31:0] draw;
    reg [31:0] high;
    begin
      roll(draw);
      roll(high);
      command          = {StagedBits{1'b0}};
      command[7:0]     = opcode;
      command[31:16]   = draw[15:0];
      command[63:32]   = nsid;
      command[95:64]   = high;
      command[255:192] = {high, draw[31:12], prp1_offset};
      command[319:256] = {draw, high[31:12], prp2_offset};
      command[383:320] = slba;
      command[399:384] = nlb;
      command[414]     = draw[16];  // FUA
      command[447:416] = high ^ draw;
      command          = {command[511:0], sqid, draw[18:17] == 2'd3 ? 2'd2 : draw[18:17]};
    end
  endtask

  // The offer waits a random gap first. The SQE is replaced by other bits
  // once taken, so a late capture would show.
  task automatic send;
    reg [31:0] draw;
    integer waited;
    begin
      roll(draw);
      if (draw[1:0] == 2'd0) repeat (1 + draw[3:2]) step;
      sqe       = command;
      sqe_valid = 1'b1;
      settle;
      waited = 0;
      while (sqe_ready !== 1'b1 && waited < SqeWait) begin
        step;
        settle;
        waited = waited + 1;
      end
      check(sqe_ready === 1'b1, "SQE not taken");
      step;
      sqe_valid = 1'b0;
      roll(draw);
      sqe = {FillWords{draw}};
    end
  endtask

  task automatic send_rw(input [7:0] opcode, input [31:0] nsid, input [63:0] slba, input [15:0] nlb,
                         input [11:0] prp1_offset, input [11:0] prp2_offset);
    begin
      make_sqe(8'd3, opcode, nsid, slba, nlb, prp1_offset, prp2_offset);
      send;
    end
  endtask

  // Mostly well-formed commands, with every field pushed to its limits now
  // and then.
  task automatic random_sqe;
    reg [31:0] draw;
    reg [31:0] shape;
    reg [ 7:0] sqid;
    reg [ 7:0] opcode;
    reg [31:0] nsid;
    reg [63:0] slba;
    reg [15:0] nlb;
    reg [11:0] prp1_offset;
    reg [11:0] prp2_offset;
    reg [19:0] back;
    begin
      roll(draw);
      roll(shape);
      sqid = draw[3:0] == 4'd0 ? 8'd0 : 8'd1 + {1'b0, draw[10:4]};
      opcode = draw[13:11] == 3'd0 ? draw[21:14] : {6'd0, draw[13:12] == 2'd3 ? 2'd2 : draw[13:12]};
      case (shape[2:0])
        3'd0: nsid = {27'd0, shape[7:3]} + 32'd1;
        3'd1: nsid = shape[8] ? 32'd0 : (shape[9] ? NsidBroadcast : 32'd33 + {29'd0, shape[5:3]});
        default: nsid = {30'd0, shape[4:3]} + 32'd1;
      endcase
      roll(draw);
      case (draw[2:0])
        3'd0:    nlb = {draw[3] ? 16'd2047 : 16'd255} + {15'd0, draw[4]};
        3'd1:    nlb = draw[31:16];
        default: nlb = {11'd0, draw[8:4]};
      endcase
      roll(draw);
      slba = {62'd0, draw[1:0]} << 32 | {32'd0, draw[31:20], 4'd0, draw[15:0]};
      if (nsid >= 32'd1 && nsid <= 32'd32 && draw[2]) begin
        back = draw[19:4] == 16'd0 ? 20'd1 : {4'd0, draw[19:4]};
        slba = ns_size[nsid[4:0]-5'd1] - {44'd0, back} % 64'd300;
      end
      roll(draw);
      prp1_offset = 12'd0;
      if (draw[1:0] == 2'd0)
        prp1_offset = {draw[11:4], 2'b00, draw[3:2] == 2'd0 ? draw[13:12] : 2'b00};
      prp2_offset = draw[17:16] == 2'd0 ? draw[31:20] : (draw[18] ? {9'd0, draw[21:19]} : 12'd0);
      make_sqe(sqid, opcode, nsid, slba, nlb, prp1_offset, prp2_offset);
      roll(draw);
      if (draw[4:0] == 5'd0) command[19:18] = draw[6:5] == 2'd0 ? 2'd1 : draw[6:5];  // fused
      command[25:24] = draw[10:7] == 4'd0 ? draw[12:11] : 2'b00;  // PSDT
      send;
    end
  endtask

  task automatic drain;
    integer waited;
    begin
      waited = 0;
      while ((expected_head != expected_tail || routed_head != routed_tail) &&
             waited < DrainWait) begin
        step;
        waited = waited + 1;
      end
      check(expected_head == expected_tail && routed_head == routed_tail, "commands not written");
      repeat (2) step;
      check(idle === 1'b1, "not idle once every command is written");
    end
  endtask

  // SEQUENCE
  initial begin
    stimulus_seed = 32'h2545_f491;
    sink_seed     = 32'h9e37_79b9;
    for (i = 0; i < 32; i = i + 1) begin
      ns_size[i]   = 64'd0;
      ns_active[i] = 1'b0;
      ns_4k[i]     = 1'b0;
      ns_route[i]  = 1'b0;
    end
    for (i = 0; i < 8; i = i + 1) outcome[i] = 0;
    expected_head = 0;
    expected_tail = 0;
    routed_head   = 0;
    routed_tail   = 0;
    tags_open     = 0;
    tag_taken     = 10'd0;
    tag_handshake = 1'b0;
    ctx_held      = 1'b0;
    ctx_last      = {CtxBits{1'b0}};
    rcmd_held     = 1'b0;
    rcmd_last     = {RcmdBits{1'b0}};
    draining      = 1'b0;
    sqes_taken    = 0;
    ctx_written   = 0;
    rcmd_written  = 0;
    routed_by_ns  = 0;
    ready_percent = 75;
    rcmd_blocked  = 1'b0;
    ns_valid      = 1'b0;
    ns            = {NsBits{1'b0}};
    sq_deleting   = 129'd0;
    tag_valid     = 1'b0;
    tag           = 10'd0;
    ctx_ready     = 1'b0;
    rcmd_ready    = 1'b0;

    // ADMIN COMMAND ACROSS THE RELEASE
    // sqe_ready_o is high in reset, and the SQE may be taken at the first
    // edge after the release. It must be taken exactly once.
    ctrl          = CtrlEnabled;
    make_sqe(8'd0, 8'h06, 32'd1, 64'd0, 16'd0, 12'd0, 12'd0);
    sqe       = command;
    sqe_valid = 1'b1;
    apply_reset;
    if (sqes_taken == 0) send;
    sqe_valid = 1'b0;
    check(sqes_taken == 1, "SQE across the release not taken once");
    drain;

    // NAMESPACE TABLE
    // 1: 512-byte LBAs, 2: 4 KiB LBAs, 3: inactive, 4: above 2^32 LBAs,
    // 5: routed, 6: inactive with the route bit
    program_ns(5'd0, 64'd100_000, 1'b1, 1'b0, 1'b0);
    program_ns(5'd1, 64'd50_000, 1'b1, 1'b1, 1'b0);
    program_ns(5'd2, 64'd100_000, 1'b0, 1'b0, 1'b0);
    program_ns(5'd3, 64'h0000_0002_0000_0000, 1'b1, 1'b0, 1'b0);
    program_ns(5'd4, 64'd100_000, 1'b1, 1'b0, 1'b1);
    program_ns(5'd5, 64'd100_000, 1'b0, 1'b1, 1'b1);
    random_namespaces;

    // ROUTED COMMANDS
    make_sqe(8'd0, OpcRead, 32'd1, 64'd0, 16'd7, 12'd0, 12'd0);
    send;
    make_sqe(8'd4, OpcWrite, 32'd1, 64'd0, 16'd7, 12'd0, 12'd0);
    command[19:18] = 2'b01;
    send;
    make_sqe(8'd4, 8'h05, 32'd1, 64'd0, 16'd0, 12'd0, 12'd0);
    send;
    make_sqe(8'd4, OpcFlush, NsidBroadcast, 64'd0, 16'd0, 12'd0, 12'd0);
    send;
    send_rw(OpcRead, 32'd5, 64'd0, 16'd7, 12'd0, 12'd0);
    send_rw(OpcWrite, 32'd5, 64'd100_000, 16'd7, 12'd1, 12'd3);
    send_rw(OpcRead, 32'd5, 64'd0, 16'hffff, 12'd0, 12'd0);

    // NAMESPACE CHECKS
    send_rw(OpcFlush, 32'd1, 64'd0, 16'd0, 12'd0, 12'd0);
    send_rw(OpcFlush, 32'd0, 64'd0, 16'd0, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd3, 64'd0, 16'd0, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd33, 64'd0, 16'd0, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd6, 64'd0, 16'd0, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd7, 12'd0, 12'd0);
    send_rw(OpcWrite, 32'd2, 64'd0, 16'd0, 12'd0, 12'd0);

    // PSDT AND MDTS
    make_sqe(8'd3, OpcRead, 32'd1, 64'd0, 16'd0, 12'd0, 12'd0);
    command[25:24] = 2'b11;
    send;
    make_sqe(8'd3, OpcFlush, 32'd1, 64'd0, 16'd0, 12'd0, 12'd0);
    command[25:24] = 2'b11;
    send;
    make_sqe(8'd3, OpcRead, 32'd1, 64'd0, 16'd0, 12'd3, 12'd0);
    command[25:24] = 2'b01;
    send;
    send_rw(OpcRead, 32'd1, 64'd0, 16'd2047, 12'd0, 12'd8);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd2048, 12'd0, 12'd8);
    send_rw(OpcWrite, 32'd2, 64'd0, 16'd255, 12'd0, 12'd8);
    send_rw(OpcWrite, 32'd2, 64'd0, 16'd256, 12'd0, 12'd8);

    // LBA RANGE
    send_rw(OpcRead, 32'd1, 64'd99_992, 16'd7, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd1, 64'd99_992, 16'd8, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd4, 64'h0000_0001_ffff_fff0, 16'd15, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd4, 64'h0000_0001_ffff_fff0, 16'd16, 12'd0, 12'd0);
    send_rw(OpcRead, 32'd4, 64'hffff_ffff_ffff_fff0, 16'd31, 12'd0, 12'd0);
    send_rw(OpcFlush, 32'd1, 64'hffff_ffff_ffff_fff0, 16'd31, 12'd0, 12'd0);

    // PRP OFFSETS
    // One page, exactly two pages and a list, each side of each rule
    send_rw(OpcRead, 32'd1, 64'd0, 16'd7, 12'd2, 12'd0);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd7, 12'd4, 12'd8);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd7, 12'h200, 12'd8);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd7, 12'h200, 12'd0);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd15, 12'h200, 12'd8);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd15, 12'd0, 12'd4);
    send_rw(OpcRead, 32'd1, 64'd0, 16'd16, 12'd0, 12'd4);
    send_rw(OpcWrite, 32'd1, 64'd0, 16'd16, 12'd0, 12'd8);
    send_rw(OpcWrite, 32'd2, 64'd0, 16'd1, 12'hffc, 12'd8);

    // SQ BEING DELETED
    // Ahead of every other check of a hardware command, and not applied to
    // a routed one.
    drain;
    sq_deleting[77] = 1'b1;
    make_sqe(8'd77, OpcRead, 32'd0, 64'd0, 16'd0, 12'd0, 12'd0);
    send;
    make_sqe(8'd77, OpcRead, 32'd1, 64'hffff_ffff_0000_0000, 16'hffff, 12'd1, 12'd1);
    send;
    make_sqe(8'd77, 8'h09, 32'd1, 64'd0, 16'd0, 12'd0, 12'd0);
    send;
    make_sqe(8'd77, OpcRead, 32'd5, 64'd0, 16'd0, 12'd0, 12'd0);
    send;
    drain;
    sq_deleting[77] = 1'b0;

    // ROUTE BIT CLEARED AND SET AGAIN
    program_ns(5'd4, 64'd100_000, 1'b1, 1'b0, 1'b0);
    send_rw(OpcRead, 32'd5, 64'd100_000, 16'd0, 12'd0, 12'd0);
    drain;
    program_ns(5'd4, 64'd100_000, 1'b1, 1'b0, 1'b1);
    send_rw(OpcRead, 32'd5, 64'd100_000, 16'd0, 12'd0, 12'd0);
    drain;

    // RANDOM COMMANDS
    // Four SQs are being deleted in each quarter, and the namespace table is
    // loaded again between quarters while the parser is idle.
    for (n = 0; n < RandomCommands; n = n + 1) begin
      if (n % (RandomCommands / 4) == 0) begin
        drain;
        roll(value);
        sq_deleting = 129'd0;
        for (i = 0; i < 4; i = i + 1) sq_deleting[1+value[i*8+:7]] = 1'b1;
        ready_percent = 25 + 25 * (n / (RandomCommands / 4));
        if (n != 0) random_namespaces;
      end
      random_sqe;
    end
    drain;
    sq_deleting   = 129'd0;

    // ROUTED-COMMAND FIFO FULL
    // Routed commands wait at the output and hold the SQEs behind them.
    ready_percent = 100;
    rcmd_blocked  = 1'b1;
    for (i = 0; i < 2; i = i + 1) begin
      make_sqe(8'd0, 8'h18, 32'd0, 64'd0, 16'd0, 12'd0, 12'd0);
      send;
    end
    repeat (HandshakeWait) if (rcmd_valid !== 1'b1) step;
    n = ctx_written;
    `GATE_QUIET(rcmd_valid === 1'b1, 40, "routed command not held")
    check(ctx_written <= n + 1, "context passed a held routed command");
    rcmd_blocked = 1'b0;
    drain;

    // STOP IN MID-TRAFFIC
    // A routed command waits for a full FIFO with more behind it when the
    // stop comes. It is dropped, nothing is offered as a routed command
    // under the stop, and the parser goes idle without a reinit.
    rcmd_blocked = 1'b1;
    for (i = 0; i < 6; i = i + 1) begin
      make_sqe(8'd0, 8'h18, 32'd0, 64'd0, 16'd0, 12'd0, 12'd0);
      sqe       = command;
      sqe_valid = 1'b1;
      step;
    end
    sqe_valid = 1'b0;
    repeat (HandshakeWait) if (rcmd_valid !== 1'b1) step;
    check(rcmd_valid === 1'b1, "no routed command waits before the stop");
    draining = 1'b1;
    ctrl     = CtrlStop;
    n        = 0;
    settle;
    while (idle !== 1'b1 && n < StopIdleWait) begin
      step;
      settle;
      n = n + 1;
    end
    check(idle === 1'b1, "not idle under the stop");
    rcmd_blocked = 1'b0;
    `GATE_QUIET(idle === 1'b1 && rcmd_valid === 1'b0, 8, "work under the stop")

    // REINIT, THEN TRAFFIC IN ITS NEXT CYCLE
    // The namespace table is kept.
    ctrl = CtrlReinit;
    step;
    ctrl          = CtrlEnabled;
    draining      = 1'b0;
    expected_head = expected_tail;
    routed_head   = routed_tail;
    tags_open     = 0;
    check(idle === 1'b1 && ctx_valid === 1'b0 && rcmd_valid === 1'b0, "busy after reinit");
    make_sqe(8'd9, OpcRead, 32'd1, 64'd0, 16'd7, 12'd0, 12'd0);
    sqe       = command;
    sqe_valid = 1'b1;
    settle;
    check(sqe_ready === 1'b1, "SQE refused after reinit");
    step;
    sqe_valid = 1'b0;
    for (n = 0; n < 60; n = n + 1) random_sqe;
    drain;

    // RESET IN MID-TRAFFIC
    // The namespace table returns to inactive entries, so namespace 1 is
    // invalid until it is loaded again.
    for (n = 0; n < 6; n = n + 1) random_sqe;
    draining = 1'b1;
    apply_reset;
    draining      = 1'b0;
    expected_head = expected_tail;
    routed_head   = routed_tail;
    tags_open     = 0;
    ctx_held      = 1'b0;
    rcmd_held     = 1'b0;
    for (i = 0; i < 32; i = i + 1) ns_active[i] = 1'b0;
    send_rw(OpcRead, 32'd1, 64'd0, 16'd0, 12'd0, 12'd0);
    drain;
    program_ns(5'd0, 64'd100_000, 1'b1, 1'b0, 1'b0);
    program_ns(5'd1, 64'd50_000, 1'b1, 1'b1, 1'b0);
    random_namespaces;
    for (n = 0; n < 60; n = n + 1) random_sqe;
    drain;

    // COVERAGE
    $display("hardware %0d, routed %0d, SC 08h %0d, 0Bh %0d, 02h %0d, 80h %0d, 13h %0d",
             outcome[0], outcome[1], outcome[2], outcome[3], outcome[4], outcome[5], outcome[6]);
    for (i = 0; i < 7; i = i + 1) check(outcome[i] >= 2, "an outcome seen fewer than twice");
    check(ctx_written + rcmd_written > 500, "too few commands written");
    finish_test;
  end

endmodule
