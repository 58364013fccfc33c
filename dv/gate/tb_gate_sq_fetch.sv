// Gate-level test of the SQ fetcher netlist and its SQE staging macro.
`timescale 1ns / 1ps

module tb_gate_sq_fetch;

  localparam integer InfoBits = 108;
  localparam integer ArBits = 92;
  localparam integer RBits = 267;
  localparam integer SqeBits = 512;
  localparam integer StagedBits = 522;
  localparam integer MaxSqes = 8;
  localparam [1:0] PoolAdmin = 2'd0;
  localparam [1:0] PoolUrgent = 2'd1;
  localparam [1:0] PoolNormal = 2'd2;
  localparam [7:0] HostIdSqe = 8'd64;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] RespSlverr = 2'b10;
  localparam [7:0] EvtSqeFetchError = 8'h03;

  reg     [           2:0] ctrl;  // enabled, stop, reinit
  reg                      grant_valid;
  reg     [          13:0] grant;  // qid, pool, count
  wire                     grant_ready;
  wire    [           2:0] read_slot_ok;
  wire                     lookup_valid;
  wire    [           7:0] lookup_qid;
  reg                      info_valid;
  reg     [  InfoBits-1:0] info;
  wire                     fetch_adv_valid;
  wire    [          11:0] fetch_adv;  // qid, count
  wire                     head_adv_valid;
  wire    [          11:0] head_adv;
  wire                     halt_valid;
  wire    [          19:0] halt;  // qid, slot
  wire    [         128:0] drop_busy;
  wire    [          14:0] ctx_ret;  // five bits per pool
  wire    [          14:0] stage_ret;
  wire                     size_ret_valid;
  wire    [          11:0] size_ret;
  wire                     count_inc_valid;
  wire    [          11:0] count_inc;
  wire                     count_dec_valid;
  wire    [          11:0] count_dec;
  wire                     ar_valid;
  wire    [    ArBits-1:0] ar;
  reg                      ar_ready;
  reg                      r_valid;
  reg     [     RBits-1:0] r;
  wire                     r_ready;
  wire                     sqe_valid;
  wire    [StagedBits-1:0] sqe;
  reg                      sqe_ready;
  wire                     evt_valid;
  wire    [          31:0] evt;
  reg                      evt_ready;
  wire                     idle;

  // Queue state answer and the sums of the one-cycle outputs
  reg     [  InfoBits-1:0] next_info;
  reg                      lookup_q;
  reg     [           7:0] lookup_qid_q;
  reg                      lookup_d;
  integer                  fetch_sum                      [0:255];
  integer                  head_sum                       [0:255];
  integer                  size_sum                       [0:255];
  integer                  inc_sum                        [0:255];
  integer                  dec_sum                        [0:255];
  integer                  ctx_sum                        [  0:2];
  integer                  stage_sum                      [  0:2];
  integer                  ctx_returns                    [  0:2];
  integer                  stage_returns                  [  0:2];
  integer                  ctx_last                       [  0:2];
  integer                  stage_last                     [  0:2];
  integer                  ctx_cycle                      [  0:2];
  integer                  stage_cycle                    [  0:2];
  integer                  ctx_mark;
  integer                  stage_mark;
  integer                  size_mark;
  integer                  dec_mark;
  integer                  size_returns;
  reg     [          11:0] size_last;
  integer                  dec_returns;
  integer                  dec_cycle;
  integer                  ar_cycle;
  integer                  last_beat_cycle;
  reg                      ar_valid_q;
  integer                  halts;
  integer                  grants;
  reg     [          19:0] last_halt;
  integer                  i;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_sq_fetch dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .grant_valid_i       (grant_valid),
      .grant_i             (grant),
      .grant_ready_o       (grant_ready),
      .read_slot_ok_o      (read_slot_ok),
      .sq_lookup_valid_o   (lookup_valid),
      .sq_lookup_qid_o     (lookup_qid),
      .sq_info_valid_i     (info_valid),
      .sq_info_i           (info),
      .fetch_adv_valid_o   (fetch_adv_valid),
      .fetch_adv_o         (fetch_adv),
      .head_adv_valid_o    (head_adv_valid),
      .head_adv_o          (head_adv),
      .sq_halt_valid_o     (halt_valid),
      .sq_halt_o           (halt),
      .sq_drop_busy_o      (drop_busy),
      .sq_grant_busy_o     (),
      .ctx_ret_o           (ctx_ret),
      .stage_ret_o         (stage_ret),
      .size_ret_valid_o    (size_ret_valid),
      .size_ret_o          (size_ret),
      .sq_count_inc_valid_o(count_inc_valid),
      .sq_count_inc_o      (count_inc),
      .sq_count_dec_valid_o(count_dec_valid),
      .sq_count_dec_o      (count_dec),
      .ar_valid_o          (ar_valid),
      .ar_o                (ar),
      .ar_ready_i          (ar_ready),
      .r_valid_i           (r_valid),
      .r_i                 (r),
      .r_ready_o           (r_ready),
      .sqe_valid_o         (sqe_valid),
      .sqe_o               (sqe),
      .sqe_ready_i         (sqe_ready),
      .evt_valid_o         (evt_valid),
      .evt_o               (evt),
      .evt_ready_i         (evt_ready),
      .idle_o              (idle)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known({
                grant_ready,
                read_slot_ok,
                lookup_valid,
                fetch_adv_valid,
                head_adv_valid,
                halt_valid,
                drop_busy,
                ctx_ret,
                stage_ret,
                size_ret_valid,
                count_inc_valid,
                count_dec_valid,
                ar_valid,
                r_ready,
                sqe_valid,
                evt_valid,
                idle
                });
    check_low_in_reset({
                       lookup_valid,
                       fetch_adv_valid,
                       head_adv_valid,
                       halt_valid,
                       size_ret_valid,
                       count_inc_valid,
                       count_dec_valid,
                       ar_valid,
                       r_ready,
                       sqe_valid,
                       evt_valid
                       });
  end

  // QUEUE STATE
  // A lookup in cycle n is answered in cycle n + 2 with the SQ the sequence
  // set up for its grant.
  always @(posedge clk) begin
    lookup_q     = out_of_reset && lookup_valid === 1'b1;
    lookup_qid_q = lookup_qid;
  end

  always @(negedge clk) begin
    info_valid = lookup_d;
    info       = lookup_d ? next_info : {InfoBits{1'b0}};
    lookup_d   = lookup_q;
    if (lookup_q) check(lookup_qid_q === next_info[107:100], "lookup of another SQ");
  end

  // ONE-CYCLE OUTPUTS
  always @(posedge clk) begin
    if (out_of_reset) begin
      if (fetch_adv_valid) fetch_sum[fetch_adv[11:4]] = fetch_sum[fetch_adv[11:4]] + fetch_adv[3:0];
      if (head_adv_valid) head_sum[head_adv[11:4]] = head_sum[head_adv[11:4]] + head_adv[3:0];
      if (size_ret_valid) begin
        size_sum[size_ret[11:4]] = size_sum[size_ret[11:4]] + size_ret[3:0];
        size_returns             = size_returns + 1;
        size_last                = size_ret;
      end
      if (count_inc_valid) inc_sum[count_inc[11:4]] = inc_sum[count_inc[11:4]] + count_inc[3:0];
      if (count_dec_valid) begin
        dec_sum[count_dec[11:4]] = dec_sum[count_dec[11:4]] + count_dec[3:0];
        dec_returns              = dec_returns + 1;
        dec_cycle                = cycle;
      end
      for (i = 0; i < 3; i = i + 1) begin
        ctx_sum[i]   = ctx_sum[i] + ctx_ret[i*5+:5];
        stage_sum[i] = stage_sum[i] + stage_ret[i*5+:5];
        if (ctx_ret[i*5+:5] != 5'd0) begin
          ctx_returns[i] = ctx_returns[i] + 1;
          ctx_last[i]    = ctx_ret[i*5+:5];
          ctx_cycle[i]   = cycle;
        end
        if (stage_ret[i*5+:5] != 5'd0) begin
          stage_returns[i] = stage_returns[i] + 1;
          stage_last[i]    = stage_ret[i*5+:5];
          stage_cycle[i]   = cycle;
        end
      end
      if (ar_valid && !ar_valid_q) ar_cycle = cycle;
      ar_valid_q = ar_valid;
      if (r_valid && r_ready && r[0]) last_beat_cycle = cycle;
      if (grant_valid && grant_ready) grants = grants + 1;
      if (halt_valid) begin
        halts     = halts + 1;
        last_halt = halt;
      end
    end
  end

  // SQE CONTENTS
  function automatic [SqeBits-1:0] sqe_word(input [7:0] qid, input [11:0] slot);
    integer word;
    begin
      for (word = 0; word < 16; word = word + 1) begin
        sqe_word[word*32+:32] = {qid, slot, word[3:0], 8'h5a};
      end
    end
  endfunction

  function automatic [InfoBits-1:0] sq_info(input [7:0] qid, input [63:0] base, input [11:0] size,
                                            input [11:0] tail, input [11:0] fetch_ptr);
    sq_info = {qid, base, size, tail, fetch_ptr};
  endfunction

  // GRANT AND READ
  // The read covers count SQEs from slot, ARLEN 2 x count - 1.
  task automatic grant_read(input [7:0] qid, input [1:0] pool, input [3:0] granted,
                            input [InfoBits-1:0] answer, input [11:0] slot, input [3:0] count);
    reg [63:0] address;
    begin
      next_info = answer;
      grant     = {qid, pool, granted};
      `GATE_OFFER(grant_valid, grant_ready, "grant not taken")
      address = answer[99:36] + 64'(slot) * 64;
      `GATE_TAKE(ar_valid, ar === {HostIdSqe, address, 8'(2 * count - 1), 3'd5, 2'b01, 7'd0},
                 ar_ready, "SQE read differs")
    end
  endtask

  // Two beats carry one SQE, low half first. The beat numbered error_beat
  // answers SLVERR, and -1 marks none.
  task automatic send_beats(input [7:0] qid, input [11:0] slot, input [3:0] count,
                            input integer error_beat);
    integer beat;
    reg [SqeBits-1:0] entry;
    begin
      for (beat = 0; beat < 2 * count; beat = beat + 1) begin
        entry = sqe_word(qid, slot + 12'(beat / 2));
        r = {
          HostIdSqe,
          beat[0] ? entry[511:256] : entry[255:0],
          beat == error_beat ? RespSlverr : RespOkay,
          beat == 2 * count - 1
        };
        check(sqe_valid === 1'b0, "SQE staged before the last beat");
        `GATE_OFFER(r_valid, r_ready, "R beat not taken")
      end
    end
  endtask

  // Each SQE returns its staging slot when the parser takes it, and the sum
  // shows on stage_ret_o in the next cycle. Its context stays taken until
  // the CQE's B.
  task automatic expect_sqes(input [7:0] qid, input [1:0] pool, input [11:0] slot,
                             input [3:0] count);
    integer entry;
    integer earlier;
    integer contexts;
    begin
      contexts = ctx_sum[pool];
      for (entry = 0; entry < count; entry = entry + 1) begin
        earlier = stage_sum[pool];
        `GATE_TAKE(sqe_valid, sqe === {sqe_word(qid, slot + 12'(entry)), qid, pool}, sqe_ready,
                   "staged SQE differs")
        check(stage_sum[pool] == earlier, "staging slot returned before its SQE was taken");
        step;
        check(stage_sum[pool] == earlier + 1 && stage_last[pool] == 1,
              "staging slot not returned in the next cycle");
      end
      check(ctx_sum[pool] == contexts, "context returned when its SQE was taken");
    end
  endtask

  // RESERVATION RETURNS
  task automatic mark_returns(input [1:0] pool);
    begin
      ctx_mark   = ctx_returns[pool];
      stage_mark = stage_returns[pool];
      size_mark  = size_returns;
      dec_mark   = dec_returns;
    end
  endtask

  // The unused part of a grant returns its contexts, staging slots and CQ
  // slots at the sizing, each in one cycle. The sizing comes before the AR
  // issue, so the sums show no later than the AR's first cycle. The drop
  // port does not carry it. The admin SQ holds no CQ slots, so whether its
  // unused part shows on size_ret_o is free.
  task automatic expect_unused(input [7:0] qid, input [1:0] pool, input integer unused, input read);
    begin
      check(ctx_returns[pool] == ctx_mark + 1 && ctx_last[pool] == unused,
            "unused contexts not returned in one cycle");
      check(stage_returns[pool] == stage_mark + 1 && stage_last[pool] == unused,
            "unused staging slots not returned in one cycle");
      if (qid != 8'd0)
        check(size_returns == size_mark + 1 && size_last === {qid, 4'(unused)},
              "unused CQ slots not returned in one cycle");
      if (read)
        check(ctx_cycle[pool] <= ar_cycle && stage_cycle[pool] <= ar_cycle,
              "unused part returned after the AR");
      check(dec_returns == dec_mark, "unused part returned on the drop port");
    end
  endtask

  task automatic expect_sums(input [7:0] qid, input integer fetched, input integer headed,
                             input integer counted);
    begin
      check(fetch_sum[qid] == fetched, "fetch advance differs");
      check(head_sum[qid] == headed, "head advance differs");
      check(inc_sum[qid] == counted, "SQ count increment differs");
    end
  endtask

  // SEQUENCE
  initial begin
    for (i = 0; i < 256; i = i + 1) begin
      fetch_sum[i] = 0;
      head_sum[i]  = 0;
      size_sum[i]  = 0;
      inc_sum[i]   = 0;
      dec_sum[i]   = 0;
    end
    for (i = 0; i < 3; i = i + 1) begin
      ctx_sum[i]       = 0;
      stage_sum[i]     = 0;
      ctx_returns[i]   = 0;
      stage_returns[i] = 0;
      ctx_last[i]      = 0;
      stage_last[i]    = 0;
      ctx_cycle[i]     = 0;
      stage_cycle[i]   = 0;
    end
    size_returns    = 0;
    size_last       = 12'd0;
    dec_returns     = 0;
    dec_cycle       = 0;
    ar_cycle        = 0;
    last_beat_cycle = 0;
    ar_valid_q      = 1'b0;
    mark_returns(PoolNormal);
    halts       = 0;
    grants      = 0;
    last_halt   = 20'd0;
    lookup_q    = 1'b0;
    lookup_d    = 1'b0;
    next_info   = sq_info(8'd3, 64'h1_2345_6000, 12'd15, 12'd6, 12'd0);
    ctrl        = 3'b100;
    info_valid  = 1'b0;
    info        = {InfoBits{1'b0}};
    ar_ready    = 1'b0;
    r_valid     = 1'b0;
    r           = {RBits{1'b0}};
    sqe_ready   = 1'b0;
    evt_ready   = 1'b0;

    // CUT BY THE POSTED SQES
    // A grant of eight on SQ 3 is offered across the release of reset, and
    // may be taken at the first edge after it. Six SQEs are posted, so two
    // contexts, staging slots and CQ slots return.
    grant       = {8'd3, PoolNormal, 4'd8};
    grant_valid = 1'b1;
    apply_reset;
    check(read_slot_ok === 3'b111, "read slot taken after reset");
    if (grants == 0) begin
      `GATE_OFFER(grant_valid, grant_ready, "grant across reset not taken")
    end
    grant_valid = 1'b0;
    check(grants == 1, "grant across reset not taken once");
    `GATE_TAKE(ar_valid, ar === {HostIdSqe, 64'h1_2345_6000, 8'd11, 3'd5, 2'b01, 7'd0}, ar_ready,
               "SQE read of SQ 3 differs")
    expect_unused(8'd3, PoolNormal, 2, 1'b1);
    check(ctx_sum[PoolNormal] == 2 && stage_sum[PoolNormal] == 2, "unused reservation differs");
    check(size_sum[3] == 2, "unused CQ slots differ");
    send_beats(8'd3, 12'd0, 4'd6, -1);
    expect_sqes(8'd3, PoolNormal, 12'd0, 4'd6);
    expect_sums(8'd3, 6, 6, 6);

    // CUT AT THE PAGE END, WITH SLVERR
    // Slots 62 and 63 of a 128-entry SQ end its first 4 KiB page. The error
    // halts the SQ at the read's first slot and drops both SQEs. Their
    // contexts and staging slots return in one cycle after the last beat, and
    // their CQ slots on the drop port alone.
    mark_returns(PoolUrgent);
    grant_read(8'd9, PoolUrgent, 4'd4, sq_info(8'd9, 64'h40_0000_0000, 12'd127, 12'd70, 12'd62),
               12'd62, 4'd2);
    expect_unused(8'd9, PoolUrgent, 2, 1'b1);
    check(ctx_sum[PoolUrgent] == 2 && size_sum[9] == 2, "unused reservation differs");
    send_beats(8'd9, 12'd62, 4'd2, 1);
    `GATE_TAKE(evt_valid, evt === {EvtSqeFetchError, 8'd9, 4'd0, 12'd62}, evt_ready,
               "fetch error event differs")
    check(halts == 1 && last_halt === {8'd9, 12'd62}, "halt differs");
    `GATE_QUIET(sqe_valid === 1'b0, 8, "SQE of a failed read staged")
    check(ctx_sum[PoolUrgent] == 4 && dec_sum[9] == 2, "dropped SQEs not returned");
    check(
        ctx_returns[PoolUrgent] == ctx_mark + 2 && ctx_last[PoolUrgent] == 2 &&
          stage_returns[PoolUrgent] == stage_mark + 2 && stage_last[PoolUrgent] == 2,
        "dropped read not returned in one cycle");
    check(ctx_cycle[PoolUrgent] > last_beat_cycle && stage_cycle[PoolUrgent] > last_beat_cycle,
          "dropped read returned before its last beat");
    check(dec_returns == dec_mark + 1 && dec_cycle > last_beat_cycle,
          "dropped CQ slots not returned after last beat");
    check(size_returns == size_mark + 1 && size_sum[9] == 2, "dropped CQ slots on size_ret_o");
    expect_sums(8'd9, 2, 0, 2);

    // CUT AT THE QUEUE END
    // Four SQEs are posted across the wrap of the admin SQ. The read stops
    // at slot 15.
    mark_returns(PoolAdmin);
    grant_read(8'd0, PoolAdmin, 4'd8, sq_info(8'd0, 64'h8_2000, 12'd15, 12'd2, 12'd14), 12'd14,
               4'd2);
    expect_unused(8'd0, PoolAdmin, 6, 1'b1);
    check(ctx_sum[PoolAdmin] == 6 && stage_sum[PoolAdmin] == 6, "unused reservation differs");
    send_beats(8'd0, 12'd14, 4'd2, -1);
    expect_sqes(8'd0, PoolAdmin, 12'd14, 4'd2);
    expect_sums(8'd0, 2, 2, 2);

    // NOTHING POSTED
    // The whole grant returns and no read is issued.
    mark_returns(PoolNormal);
    next_info = sq_info(8'd5, 64'h9_0000_0000, 12'd63, 12'd4, 12'd4);
    grant     = {8'd5, PoolNormal, 4'd3};
    `GATE_OFFER(grant_valid, grant_ready, "grant of an empty SQ not taken")
    `GATE_QUIET(ar_valid === 1'b0, 12, "read of an empty SQ")
    expect_unused(8'd5, PoolNormal, 3, 1'b0);
    check(ctx_sum[PoolNormal] == 5 && size_sum[5] == 3, "cancelled grant not returned");
    expect_sums(8'd5, 0, 0, 0);

    // RESERVATIONS AT THE END
    // Every staging slot of the four grants has come back once its SQE was
    // taken or dropped.
    repeat (4) step;
    check(stage_sum[PoolAdmin] == 8 && stage_sum[PoolUrgent] == 4 && stage_sum[PoolNormal] == 11,
          "staging slots not returned");
    check(drop_busy === 129'd0 && read_slot_ok === 3'b111, "read slot still taken");
    check(idle === 1'b1, "not idle at the end");

    finish_test;
  end

endmodule
