// Gate-level test of the completion engine netlist at 33 queues and its RAM macros.
`timescale 1ns / 1ps

module tb_gate_cpl_engine_reduced;

  localparam integer CplBits = 83;
  localparam integer AxBits = 92;
  localparam integer WBits = 289;
  localparam integer InfoBits = 73;
  localparam integer Queues = 129;  // port width, 33 of them used
  localparam integer Records = 32;
  localparam [7:0] HostIdCqe = 8'd64;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] PoolAdmin = 2'd0;
  localparam [1:0] PoolUrgent = 2'd1;
  localparam [1:0] PoolNormal = 2'd2;
  localparam [2:0] CtrlEnabled = 3'b100;  // enabled, stop, reinit
  localparam [11:0] HeadPoison = 12'hbad;  // SQ head input outside its answer cycle
  localparam integer QuietCycles = 40;
  localparam integer BDelay = 8;  // B held back after each W

  // ORDER BOUNDS
  // The architecture names the stages but gives no cycle count, so the order
  // is checked and each bound allows about twice the stages.
  localparam integer IssueBound = 16;  // add, request vector (2), picker (2), R0, S1
  localparam integer AwBound = 12;  // S2, S3, S4, issue FIFO, AW and W register

  reg     [         2:0] ctrl;
  reg                    cpl_valid;
  reg     [ CplBits-1:0] cpl;  // tag, SQID, CID, status, DW0, pool
  wire                   cpl_ready;
  reg     [Queues*8-1:0] sq_cqid;
  reg                    cq_cfg_valid;
  reg     [        20:0] cq_cfg;  // qid, create, size
  reg                    cq_head_valid;
  reg     [        31:0] cq_head;  // qid, head, freed
  reg                    tail_rd_valid;
  reg     [         7:0] tail_rd_qid;
  wire    [        11:0] tail_rd;
  wire                   head_rd_valid;
  wire    [         7:0] head_rd_qid;
  reg     [        11:0] head_rd;
  wire                   lookup_valid;
  wire    [         7:0] lookup_qid;
  reg                    info_valid;
  reg     [InfoBits-1:0] info;  // base, vector, IEN
  wire                   aw_valid;
  wire    [  AxBits-1:0] aw;
  reg                    aw_ready;
  wire                   w_valid;
  wire    [   WBits-1:0] w;
  reg                    w_ready;
  reg                    b_valid;
  reg     [         9:0] b;
  wire                   b_ready;
  wire                   done_valid;
  wire    [        19:0] done;  // tag, SQID, pool
  wire                   credit_valid;
  wire    [         7:0] credit_vector;
  wire                   evt_valid;
  wire    [        31:0] evt;
  reg                    evt_ready;
  wire                   idle;

  // Queue state model
  reg                    cq_created                                [ 0:Queues-1];
  reg                    cq_readable                               [ 0:Queues-1];
  reg     [        63:0] cq_base                                   [ 0:Queues-1];
  reg     [         7:0] cq_vector                                 [ 0:Queues-1];
  reg                    cq_ien                                    [ 0:Queues-1];
  reg     [        11:0] cq_size                                   [ 0:Queues-1];
  reg     [        11:0] cq_tail                                   [ 0:Queues-1];
  reg                    cq_phase                                  [ 0:Queues-1];
  reg     [        11:0] cq_head_copy                              [ 0:Queues-1];
  integer                cq_ready_cycle                            [ 0:Queues-1];
  integer                cq_issue_cycle                            [ 0:Queues-1];
  reg                    lookup_q;
  reg     [         7:0] lookup_qid_q;
  reg                    lookup_d;
  reg     [         7:0] lookup_qid_d;
  reg                    head_rd_q;
  reg     [        11:0] head_answer;
  reg                    tail_pending;
  reg     [        11:0] tail_expected;
  reg     [         7:0] tail_pending_qid;
  integer                tail_turn;

  // Completions sent, by record
  reg     [         9:0] rec_tag                                   [0:Records-1];
  reg     [         7:0] rec_sqid                                  [0:Records-1];
  reg     [        15:0] rec_cid                                   [0:Records-1];
  reg     [        14:0] rec_status                                [0:Records-1];
  reg     [        31:0] rec_dw0                                   [0:Records-1];
  reg     [         1:0] rec_pool                                  [0:Records-1];
  reg                    rec_dropped                               [0:Records-1];
  integer                rec_cycle                                 [0:Records-1];
  integer                rec_state                                 [0:Records-1];
  integer                rec_dones                                 [0:Records-1];
  integer                records;
  integer                offered;

  // CQEs issued, in issue order
  reg     [         7:0] issue_cq                                  [0:Records-1];
  reg     [        11:0] issue_slot                                [0:Records-1];
  reg                    issue_phase                               [0:Records-1];
  reg     [         7:0] issue_sq                                  [0:Records-1];
  reg     [        11:0] issue_sqhd                                [0:Records-1];
  integer                issue_cycle                               [0:Records-1];
  integer                issue_ready                               [0:Records-1];
  integer                issue_rec                                 [0:Records-1];
  integer                issues;
  integer                written;
  integer                acknowledged;
  integer                last_w_cycle;
  integer                aw_rise;
  reg                    aw_valid_q;
  reg                    aw_taken_q;
  reg                    b_taken_q;
  integer                b_index_q;
  integer                credits;
  integer                dropped_dones;
  integer                dropped;
  integer                i;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_cpl_engine_reduced dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .cpl_valid_i       (cpl_valid),
      .cpl_i             (cpl),
      .cpl_ready_o       (cpl_ready),
      .sq_cqid_i         (sq_cqid),
      .cq_cfg_valid_i    (cq_cfg_valid),
      .cq_cfg_i          (cq_cfg),
      .cq_head_valid_i   (cq_head_valid),
      .cq_head_i         (cq_head),
      .cq_tail_rd_valid_i(tail_rd_valid),
      .cq_tail_rd_qid_i  (tail_rd_qid),
      .cq_tail_rd_o      (tail_rd),
      .sq_head_rd_valid_o(head_rd_valid),
      .sq_head_rd_qid_o  (head_rd_qid),
      .sq_head_rd_i      (head_rd),
      .cq_lookup_valid_o (lookup_valid),
      .cq_lookup_qid_o   (lookup_qid),
      .cq_info_valid_i   (info_valid),
      .cq_info_i         (info),
      .aw_valid_o        (aw_valid),
      .aw_o              (aw),
      .aw_ready_i        (aw_ready),
      .w_valid_o         (w_valid),
      .w_o               (w),
      .w_ready_i         (w_ready),
      .b_valid_i         (b_valid),
      .b_i               (b),
      .b_ready_o         (b_ready),
      .cqe_done_valid_o  (done_valid),
      .cqe_done_o        (done),
      .credit_valid_o    (credit_valid),
      .credit_vector_o   (credit_vector),
      .evt_valid_o       (evt_valid),
      .evt_o             (evt),
      .evt_ready_i       (evt_ready),
      .idle_o            (idle)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known({
                cpl_ready,
                head_rd_valid,
                lookup_valid,
                aw_valid,
                w_valid,
                b_ready,
                done_valid,
                credit_valid,
                evt_valid,
                idle
                });
    check_low_in_reset({
                       cpl_ready,
                       head_rd_valid,
                       lookup_valid,
                       aw_valid,
                       w_valid,
                       b_ready,
                       done_valid,
                       credit_valid,
                       evt_valid
                       });
  end

  // PACKED WORDS
  function automatic [127:0] cqe_word(input [14:0] status, input phase, input [15:0] cid,
                                      input [7:0] sqid, input [11:0] sqhd, input [31:0] dw0);
    cqe_word = {status, phase, cid, 8'd0, sqid, 4'd0, sqhd, 32'd0, dw0};
  endfunction

  function automatic [AxBits-1:0] cqe_aw(input [63:0] address);
    cqe_aw = {HostIdCqe, address, 8'd0, 3'd5, 2'b01, 4'd0, 3'd0};
  endfunction

  function automatic integer find_cid(input [15:0] cid);
    integer k;
    begin
      find_cid = -1;
      for (k = 0; k < records; k = k + 1) if (rec_cid[k] == cid) find_cid = k;
    end
  endfunction

  function automatic integer find_tag(input [9:0] tag);
    integer k;
    begin
      find_tag = -1;
      for (k = 0; k < records; k = k + 1) if (rec_tag[k] == tag) find_tag = k;
    end
  endfunction

  function automatic [11:0] next_slot(input [7:0] qid, input [11:0] slot);
    next_slot = slot == cq_size[qid] ? 12'd0 : slot + 12'd1;
  endfunction

  // One slot always stays empty.
  function automatic room(input [7:0] qid);
    room = cq_created[qid] && next_slot(qid, cq_tail[qid]) != cq_head_copy[qid];
  endfunction

  function automatic integer later(input integer first, input integer second);
    later = first > second ? first : second;
  endfunction

  // QUEUE STATE AND CQ MODEL
  // The monitor samples at the clock edge. A CQE is issued in the cycle of
  // its CQ lookup and takes the slot after the issued tail, which must be
  // free by the head as it stood at the start of that cycle, so a head event
  // of the same cycle is applied after the issue.
  always @(posedge clk) begin
    if (out_of_reset) begin
      if (issues > 0 && issue_cycle[issues-1] == cycle - 1) begin
        check(head_rd_valid === 1'b1, "no SQ head read one cycle after issue");
        if (head_rd_valid === 1'b1) begin
          head_rd_q            = 1'b1;
          issue_sq[issues-1]   = head_rd_qid;
          issue_sqhd[issues-1] = 12'h100 + 12'(issues * 37);
          head_answer          = issue_sqhd[issues-1];
        end
      end else begin
        check(head_rd_valid === 1'b0, "SQ head read without a CQE issue");
      end

      lookup_q     = lookup_valid === 1'b1;
      lookup_qid_q = lookup_qid;
      if (lookup_q) begin
        if (!cq_created[lookup_qid]) begin
          $display("ERROR cycle %0d: lookup of CQ %0d, which was never created", cycle, lookup_qid);
          errors = errors + 1;
        end else begin
          check(cycle >= cq_issue_cycle[lookup_qid] + 2, "two CQEs of one CQ in adjacent cycles");
          if (!room(lookup_qid)) begin
            $display(
                "ERROR cycle %0d: CQE issued on CQ %0d without a free slot (tail %0d head %0d)",
                cycle, lookup_qid, cq_tail[lookup_qid], cq_head_copy[lookup_qid]);
            errors = errors + 1;
          end
          issue_cq[issues] = lookup_qid;
          issue_slot[issues] = cq_tail[lookup_qid];
          issue_phase[issues] = cq_phase[lookup_qid];
          issue_cycle[issues] = cycle;
          issue_ready[issues] = issues > 0 ?
              later(cq_ready_cycle[lookup_qid], issue_cycle[issues-1]) : cq_ready_cycle[lookup_qid];
          issue_rec[issues] = -1;
          issues = issues + 1;
          if (cq_tail[lookup_qid] == cq_size[lookup_qid])
            cq_phase[lookup_qid] = !cq_phase[lookup_qid];
          cq_tail[lookup_qid] = next_slot(lookup_qid, cq_tail[lookup_qid]);
          cq_ready_cycle[lookup_qid] = cycle;
          cq_issue_cycle[lookup_qid] = cycle;
        end
      end

      if (cq_head_valid) begin
        cq_head_copy[cq_head[31:24]]   = cq_head[23:12];
        cq_ready_cycle[cq_head[31:24]] = later(cq_ready_cycle[cq_head[31:24]], cycle);
      end

      if (tail_pending) begin
        if (tail_rd !== tail_expected) begin
          $display("ERROR cycle %0d: issued tail of CQ %0d read as %h, expected %h", cycle,
                   tail_pending_qid, tail_rd, tail_expected);
          errors = errors + 1;
        end
      end
      tail_pending     = tail_rd_valid && cq_readable[tail_rd_qid];
      tail_pending_qid = tail_rd_qid;
      tail_expected    = cq_tail[tail_rd_qid];
    end
  end

  // CQ lookups are answered in the second cycle and SQ head reads in the next.
  always @(negedge clk) begin
    info_valid = lookup_d;
    info         = lookup_d ? {cq_base[lookup_qid_d], cq_vector[lookup_qid_d], cq_ien[lookup_qid_d]}
                            : {InfoBits{1'b0}};
    lookup_d = lookup_q;
    lookup_qid_d = lookup_qid_q;
    head_rd = head_rd_q ? head_answer : HeadPoison;
    head_rd_q = 1'b0;
  end

  // The issued tail of each created CQ is read in turn, as the doorbell
  // check does.
  always @(negedge clk) begin
    tail_turn = tail_turn + 1;
    case (tail_turn % 3)
      0: tail_rd_qid = 8'd0;
      1: tail_rd_qid = 8'd5;
      default: tail_rd_qid = 8'd32;
    endcase
    tail_rd_valid = out_of_reset && cq_readable[tail_rd_qid];
  end

  // HOST B, CQE DONE AND CREDIT
  // Both follow the B handshake by exactly one cycle. A CQE done without a
  // B is allowed once for a completion whose CQ never existed.
  always @(posedge clk) begin
    if (out_of_reset) begin
      check(evt_valid === 1'b0, "firmware event raised");
      check(aw_valid === 1'b0 || written < issues, "CQE write without a CQE issued");
      if (aw_valid === 1'b1 && (aw_valid_q !== 1'b1 || aw_taken_q)) aw_rise = cycle;
      aw_valid_q = aw_valid;
      aw_taken_q = aw_valid === 1'b1 && aw_ready;

      if (b_taken_q) begin
        if (done_valid !== 1'b1 ||
            done !== {rec_tag[b_index_q], rec_sqid[b_index_q], rec_pool[b_index_q]}) begin
          $display("ERROR cycle %0d: CQE done valid %b %h after the B, expected %h", cycle,
                   done_valid, done, {rec_tag[b_index_q], rec_sqid[b_index_q], rec_pool[b_index_q]
                   });
          errors = errors + 1;
        end else begin
          rec_dones[b_index_q] = rec_dones[b_index_q] + 1;
          rec_state[b_index_q] = 3;
        end
        if (cq_ien[issue_cq[acknowledged-1]]) begin
          if (credit_valid !== 1'b1 || credit_vector !== cq_vector[issue_cq[acknowledged-1]]) begin
            $display("ERROR cycle %0d: credit valid %b vector %0d after the B, expected vector %0d",
                     cycle, credit_valid, credit_vector, cq_vector[issue_cq[acknowledged-1]]);
            errors = errors + 1;
          end
        end else begin
          check(credit_valid === 1'b0, "credit for a CQ without interrupts");
        end
        if (credit_valid === 1'b1) credits = credits + 1;
      end else begin
        check(credit_valid === 1'b0, "credit without a CQE B");
        if (done_valid === 1'b1) begin
          dropped = find_tag(done[19:10]);
          if (dropped < 0 || !rec_dropped[dropped] || rec_dones[dropped] != 0 ||
              rec_state[dropped] == 0 ||
              done !== {rec_tag[dropped], rec_sqid[dropped], rec_pool[dropped]}) begin
            $display("ERROR cycle %0d: CQE done %h without a B", cycle, done);
            errors = errors + 1;
          end else begin
            rec_dones[dropped] = 1;
            dropped_dones      = dropped_dones + 1;
            $display("cycle %0d: CQE done for tag %0d of SQ %0d, whose CQ was never created",
                     cycle, rec_tag[dropped], rec_sqid[dropped]);
          end
        end
      end

      b_taken_q = b_valid && b_ready === 1'b1;
      if (b_taken_q) begin
        b_index_q    = issue_rec[acknowledged];
        acknowledged = acknowledged + 1;
      end

      if (cpl_valid && cpl_ready === 1'b1) begin
        check(rec_state[offered] == 0, "completion taken twice");
        rec_cycle[offered] = cycle;
        rec_state[offered] = 1;
      end
    end
  end

  // STIMULUS TASKS
  task automatic create_cq(input [7:0] qid, input [11:0] size, input [63:0] base,
                           input [7:0] vector, input ien);
    begin
      cq_created[qid]     = 1'b1;
      cq_base[qid]        = base;
      cq_vector[qid]      = vector;
      cq_ien[qid]         = ien;
      cq_size[qid]        = size;
      cq_tail[qid]        = 12'd0;
      cq_phase[qid]       = 1'b1;
      cq_head_copy[qid]   = 12'd0;
      cq_ready_cycle[qid] = cycle;
      cq_cfg              = {qid, 1'b1, size};
      cq_cfg_valid        = 1'b1;
      step;
      cq_cfg_valid = 1'b0;
    end
  endtask

  // The freed count is the head's advance modulo the entries.
  task automatic head_event(input [7:0] qid, input [11:0] head);
    reg [11:0] freed;
    begin
      freed = head - cq_head_copy[qid];
      if (head < cq_head_copy[qid]) freed = freed + cq_size[qid] + 12'd1;
      cq_head = {qid, head, freed};
      cq_head_valid = 1'b1;
      step;
      cq_head_valid = 1'b0;
    end
  endtask

  task automatic add_record(input [9:0] tag, input [7:0] sqid, input [15:0] cid,
                            input [14:0] status, input [31:0] dw0, input [1:0] pool);
    begin
      rec_tag[records]     = tag;
      rec_sqid[records]    = sqid;
      rec_cid[records]     = cid;
      rec_status[records]  = status;
      rec_dw0[records]     = dw0;
      rec_pool[records]    = pool;
      rec_dropped[records] = !cq_created[sq_cqid[sqid*8+:8]];
      rec_cycle[records]   = -1;
      rec_state[records]   = 0;
      rec_dones[records]   = 0;
      offered              = records;
      records              = records + 1;
      cpl                  = {tag, sqid, cid, status, dw0, pool};
    end
  endtask

  task automatic complete(input [9:0] tag, input [7:0] sqid, input [15:0] cid, input [14:0] status,
                          input [31:0] dw0, input [1:0] pool);
    begin
      add_record(tag, sqid, cid, status, dw0, pool);
      `GATE_OFFER(cpl_valid, cpl_ready, "completion not taken")
    end
  endtask

  // Takes the AW and then the W of the oldest CQE issued and not yet
  // written, each held two cycles before ready. The order of two CQEs of
  // one CQ is free, so the W is matched to its completion by CID.
  task automatic take_cqe;
    integer n;
    integer k;
    integer waited;
    integer ready_cycle;
    reg [127:0] entry;
    reg [127:0] expected;
    reg [31:0] strobes;
    begin
      n      = written;
      waited = 0;
      while (aw_valid !== 1'b1 && waited < IssueBound + AwBound + 8) begin
        step;
        waited = waited + 1;
      end
      if (aw_valid !== 1'b1 || n >= issues) begin
        $display("ERROR cycle %0d: no CQE write (issued %0d, written %0d)", cycle, issues, n);
        errors = errors + 1;
      end else begin
        // An AW that rose after the last edge has not been sampled yet.
        if (aw_valid_q !== 1'b1) aw_rise = cycle;
        check(aw_rise > issue_cycle[n] + 2, "CQE AW before its SQ head answer");
        if (aw_rise > later(issue_cycle[n], last_w_cycle) + AwBound) begin
          $display("ERROR cycle %0d: CQE AW %0d cycles after its issue", cycle,
                   aw_rise - issue_cycle[n]);
          errors = errors + 1;
        end
        `GATE_TAKE(aw_valid, aw === cqe_aw(cq_base[issue_cq[n]] + 64'(issue_slot[n]) * 16),
                   aw_ready, "CQE AW differs")

        repeat (HandshakeWait) if (w_valid !== 1'b1) step;
        entry    = issue_slot[n][0] ? w[161+:128] : w[33+:128];
        strobes  = issue_slot[n][0] ? 32'hffff_0000 : 32'h0000_ffff;
        expected = {128{1'bx}};
        k        = find_cid(entry[111:96]);
        if (k < 0 || rec_state[k] != 1 || rec_dropped[k]) begin
          $display("ERROR cycle %0d: CQE %h in slot %0d matches no completion waiting", cycle,
                   entry, issue_slot[n]);
          errors = errors + 1;
        end else begin
          issue_rec[n] = k;
          rec_state[k] = 2;
          expected = cqe_word(rec_status[k], issue_phase[n], rec_cid[k], rec_sqid[k], issue_sqhd[n],
                              rec_dw0[k]);
          if (sq_cqid[rec_sqid[k]*8+:8] != issue_cq[n] || issue_sq[n] != rec_sqid[k]) begin
            $display("ERROR cycle %0d: CQE of SQ %0d issued on CQ %0d with a head read of SQ %0d",
                     cycle, rec_sqid[k], issue_cq[n], issue_sq[n]);
            errors = errors + 1;
          end
          check(issue_cycle[n] > rec_cycle[k], "CQE issued before its completion");
          ready_cycle = later(issue_ready[n], rec_cycle[k]);
          if (issue_cycle[n] > ready_cycle + IssueBound) begin
            $display("ERROR cycle %0d: CQE of CQ %0d issued %0d cycles after it could be", cycle,
                     issue_cq[n], issue_cycle[n] - ready_cycle);
            errors = errors + 1;
          end
          if (entry !== expected) begin
            $display("ERROR cycle %0d: CQE %h in slot %0d, expected %h", cycle, entry,
                     issue_slot[n], expected);
            errors = errors + 1;
          end
        end
        `GATE_TAKE(w_valid,
                   (issue_slot[n][0] ? w[161+:128] : w[33+:128]) === expected &&
                     w[32:1] === strobes && w[0] === 1'b1,
                   w_ready, "CQE W differs")
        last_w_cycle = cycle - 1;
        written      = written + 1;
      end
    end
  endtask

  // The B is held back for a few cycles, in which the engine must neither
  // credit nor report the CQE nor claim to be idle.
  task automatic give_b;
    begin
      repeat (BDelay) begin
        check(idle === 1'b0, "idle with a CQE B owed");
        step;
      end
      b = {HostIdCqe, RespOkay};
      `GATE_OFFER(b_valid, b_ready, "CQE B not taken")
      step;
    end
  endtask

  task automatic cqe(input [9:0] tag, input [7:0] sqid, input [15:0] cid, input [14:0] status,
                     input [31:0] dw0, input [1:0] pool);
    begin
      complete(tag, sqid, cid, status, dw0, pool);
      take_cqe;
      give_b;
    end
  endtask

  // Nothing is written while a CQ is full or has no queue.
  task automatic expect_no_write(input integer cycles);
    integer earlier;
    begin
      earlier = issues;
      `GATE_QUIET(aw_valid === 1'b0 && w_valid === 1'b0, cycles, "CQE write not expected")
      check(issues == earlier, "CQE issued while none could be");
    end
  endtask

  // SEQUENCE
  initial begin
    for (i = 0; i < Queues; i = i + 1) begin
      cq_created[i]     = 1'b0;
      cq_readable[i]    = 1'b0;
      cq_base[i]        = 64'd0;
      cq_vector[i]      = 8'd0;
      cq_ien[i]         = 1'b0;
      cq_size[i]        = 12'd0;
      cq_tail[i]        = 12'd0;
      cq_phase[i]       = 1'b1;
      cq_head_copy[i]   = 12'd0;
      cq_ready_cycle[i] = 0;
      cq_issue_cycle[i] = -2;
    end
    records          = 0;
    offered          = 0;
    issues           = 0;
    written          = 0;
    acknowledged     = 0;
    last_w_cycle     = 0;
    aw_rise          = 0;
    aw_valid_q       = 1'b0;
    aw_taken_q       = 1'b0;
    b_taken_q        = 1'b0;
    b_index_q        = 0;
    credits          = 0;
    dropped_dones    = 0;
    lookup_q         = 1'b0;
    lookup_qid_q     = 8'd0;
    lookup_d         = 1'b0;
    lookup_qid_d     = 8'd0;
    head_rd_q        = 1'b0;
    head_answer      = 12'd0;
    tail_pending     = 1'b0;
    tail_expected    = 12'd0;
    tail_turn        = 0;

    // SQ 0 is the admin SQ, SQs 7 and 8 share CQ 5, SQ 32 has CQ 32 and
    // SQ 3 names CQ 20, which is never created.
    sq_cqid          = {Queues * 8{1'b0}};
    sq_cqid[7*8+:8]  = 8'd5;
    sq_cqid[8*8+:8]  = 8'd5;
    sq_cqid[32*8+:8] = 8'd32;
    sq_cqid[3*8+:8]  = 8'd20;
    ctrl             = 3'b000;
    cq_cfg_valid     = 1'b0;
    cq_cfg           = 21'd0;
    cq_head_valid    = 1'b0;
    cq_head          = 32'd0;
    tail_rd_valid    = 1'b0;
    tail_rd_qid      = 8'd0;
    head_rd          = HeadPoison;
    info_valid       = 1'b0;
    info             = {InfoBits{1'b0}};
    aw_ready         = 1'b0;
    w_ready          = 1'b0;
    b_valid          = 1'b0;
    b                = 10'd0;
    evt_ready        = 1'b0;

    // NO CQ ACROSS THE RELEASE
    // A completion for a CQ that was never created is offered across the
    // release and may be taken at the first edge after it. It must be taken
    // once and leave no CQE write, lookup or credit.
    add_record(10'd700, 8'd3, 16'h0bad, 15'd0, 32'd0, PoolNormal);
    cpl_valid = 1'b1;
    apply_reset;
    if (rec_state[0] == 0) begin
      `GATE_OFFER(cpl_valid, cpl_ready, "completion across reset not taken")
    end
    cpl_valid = 1'b0;
    check(rec_state[0] == 1, "completion across reset not taken once");
    expect_no_write(QuietCycles);

    // ADMIN CQ
    // Two entries on vector 0, so one CQE fills it.
    create_cq(8'd0, 12'd1, 64'h0000_0000_0004_2000, 8'd0, 1'b1);
    ctrl = CtrlEnabled;
    step;
    cq_readable[0] = 1'b1;
    cqe(10'd1, 8'd0, 16'h0001, 15'd0, 32'h0000_0011, PoolAdmin);

    // I/O CQS
    // CQ 5 has four entries on vector 9. CQ 32, the last queue at this size,
    // has eight entries and interrupts off, so its CQEs are not credited.
    create_cq(8'd5, 12'd3, 64'h0000_00ab_cdef_3000, 8'd9, 1'b1);
    create_cq(8'd32, 12'd7, 64'h8000_0001_ffff_f000, 8'd128, 1'b0);
    step;
    cq_readable[5]  = 1'b1;
    cq_readable[32] = 1'b1;

    // FIRST CQE
    cqe(10'd10, 8'd7, 16'h1234, 15'd0, 32'd0, PoolNormal);

    // TWO CQS AT ONCE
    // Both AWs are taken before either B. The statuses carry DNR, M, CRD,
    // SCT and SC in their CQE places.
    complete(10'd11, 8'd8, 16'h2001, {1'b1, 1'b0, 2'd0, 3'd0, 8'h80}, 32'd0, PoolNormal);
    complete(10'd1023, 8'd32, 16'hffff, {1'b0, 1'b1, 2'd1, 3'd2, 8'h81}, 32'h89ab_cdef, PoolUrgent);
    take_cqe;
    take_cqe;
    give_b;
    give_b;

    // CQ 5 FULL
    // Slots 0 to 2 are used and the head is at 0, so the next CQE waits for
    // a head event. CQ 32 goes on meanwhile, and a completion for CQ 20
    // still produces nothing.
    cqe(10'd12, 8'd7, 16'h3003, 15'd0, 32'd0, PoolNormal);
    complete(10'd13, 8'd8, 16'h4004, 15'd0, 32'd0, PoolNormal);
    expect_no_write(QuietCycles);
    cqe(10'd14, 8'd32, 16'h5005, 15'd0, 32'd0, PoolUrgent);
    complete(10'd15, 8'd3, 16'h0bee, 15'd0, 32'd0, PoolNormal);
    expect_no_write(QuietCycles);
    head_event(8'd5, 12'd2);
    take_cqe;
    give_b;

    // WRAP
    // The tail wraps to slot 0 and the phase tag flips to 0. With the head
    // at 2 the CQ is full again after slot 0.
    cqe(10'd16, 8'd7, 16'h6006, 15'd0, 32'd0, PoolNormal);
    complete(10'd17, 8'd8, 16'h7007, 15'd0, 32'd0, PoolNormal);
    expect_no_write(QuietCycles / 2);
    head_event(8'd5, 12'd1);
    take_cqe;
    give_b;

    // SECOND WRAP
    // Two completions wait on CQ 5 together and fill slots 2 and 3 with
    // phase 0. After the head moves to 0 the next CQE takes slot 0 with
    // phase 1 again.
    complete(10'd18, 8'd7, 16'h8008, 15'd0, 32'd0, PoolNormal);
    complete(10'd19, 8'd8, 16'h9009, 15'd0, 32'd0, PoolNormal);
    take_cqe;
    take_cqe;
    give_b;
    give_b;
    complete(10'd20, 8'd7, 16'ha00a, 15'd0, 32'd0, PoolNormal);
    expect_no_write(QuietCycles / 2);
    head_event(8'd5, 12'd0);
    take_cqe;
    give_b;

    // END
    repeat (QuietCycles) step;
    check(issues == 12 && written == 12 && acknowledged == 12, "CQE count differs");
    check(credits == 10, "credit count differs");
    for (i = 0; i < records; i = i + 1) begin
      if (rec_dropped[i]) check(rec_state[i] == 1, "completion of CQ 20 written");
      else check(rec_state[i] == 3 && rec_dones[i] == 1, "completion not done once");
    end
    $display("cycle %0d: %0d of 2 completions of CQ 20 reported done", cycle, dropped_dones);
    check(idle === 1'b1, "not idle at the end");
    finish_test;
  end

endmodule
