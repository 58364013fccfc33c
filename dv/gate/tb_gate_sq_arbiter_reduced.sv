// Gate-level test of the SQ arbiter netlist at 33 queues.
`timescale 1ns / 1ps

module tb_gate_sq_arbiter_reduced;

  localparam integer QueuesMax = 129;
  localparam integer Queues = 33;
  localparam integer Cqs = 16;
  localparam integer Window = 8;  // no cycle given: the candidate is at most five cycles old
  localparam integer FlagLag = 48;  // SQ credit flags follow their CQ within 34 cycles at 33 CQs
  localparam integer StallBound = 80;
  localparam integer Never = 32'h7fff_ffff;
  localparam integer Reads = 16;
  localparam integer Ring = 256;
  localparam [2:0] CtrlOff = 3'b000;  // enabled, stop, reinit
  localparam [2:0] CtrlEnabled = 3'b100;
  localparam [2:0] CtrlStop = 3'b110;
  localparam [2:0] CtrlReinit = 3'b111;
  localparam integer PoolAdmin = 0;
  localparam integer PoolUrgent = 1;
  localparam integer PoolNormal = 2;
  localparam integer ClsAdmin = 0;
  localparam integer ClsUrgent = 1;
  localparam integer ClsHigh = 2;
  localparam integer ClsMedium = 3;
  localparam integer ClsLow = 4;
  localparam integer ClsAll = 5;

  reg [2:0] ctrl;
  reg wrr;
  reg [23:0] arb_cfg;  // HPW, MPW, LPW
  reg [QueuesMax-1:0] sq_ready;
  reg [257:0] sq_prio;
  reg [386:0] sq_burst;
  reg [1031:0] sq_cqid;
  reg sq_create_valid;
  reg [7:0] sq_create_qid;
  reg cq_cfg_valid;
  reg [20:0] cq_cfg;  // qid, create, size
  reg cq_head_valid;
  reg [31:0] cq_head;  // qid, head, slots freed
  wire grant_valid;
  wire [13:0] grant;  // qid, pool, count
  reg grant_ready;
  reg [14:0] ctx_ret;  // five bits per pool
  reg [14:0] stage_ret;
  reg [2:0] read_slot_ok;
  reg ctx_free_valid;
  reg [1:0] ctx_free_pool;
  reg size_ret_valid;
  reg [11:0] size_ret;  // qid, count
  reg drop_ret_valid;
  reg [11:0] drop_ret;

  // Queue state model
  reg created[0:Queues-1];
  reg halted[0:Queues-1];
  integer posted[0:Queues-1];  // not yet sized into a read
  integer shown[0:Queues-1];  // not yet fetched, as the ready vector shows
  integer ready_since[0:Queues-1];
  integer unmasked_since[0:Queues-1];
  integer halt_cycle[0:Queues-1];
  integer pointer[0:5];
  integer turn;
  integer turn_used;

  // CQ model: credit is the size less the slots held by grants and CQEs
  reg cq_live[0:Cqs-1];
  reg cq_stuck[0:Cqs-1];
  integer cq_size[0:Cqs-1];
  integer cq_held[0:Cqs-1];
  integer cq_unreleased[0:Cqs-1];
  integer cq_head_ptr[0:Cqs-1];
  integer cq_recent[0:4*Cqs-1];  // returns of the last four cycles
  integer cq_low[0:Window*Cqs-1];  // lowest safe credit per cycle
  integer credit_since[0:Cqs-1];
  integer release_next;

  // Pools
  integer ctx_size[0:2];
  integer stage_size[0:2];
  integer ctx_held[0:2];
  integer stage_held[0:2];
  integer ctx_before[0:2];
  integer stage_before[0:2];
  reg [2:0] slot_before;
  integer room_since[0:2];
  reg [2:0] slot_blocked;

  // Fetcher, staging and contexts
  reg fetch_busy;
  integer fetch_free_at;
  integer fetch_size_at;
  reg [13:0] fetch_grant;
  integer fetch_read;  // SQEs sized into the read
  integer advance_at;
  integer advance_qid;
  integer advance_count;
  reg read_live[0:Reads-1];
  integer read_qid[0:Reads-1];
  integer read_pool[0:Reads-1];
  integer read_count[0:Reads-1];
  integer read_due[0:Reads-1];
  reg read_error[0:Reads-1];
  integer reads_out[0:2];
  integer staged_qid[0:Ring-1];
  integer staged_pool[0:Ring-1];
  integer staged_head;
  integer staged_tail;
  integer done_qid[0:Ring-1];
  integer done_pool[0:Ring-1];
  integer done_due[0:Ring-1];
  integer done_head;
  integer done_tail;
  integer drop_qid[0:Ring-1];
  integer drop_count[0:Ring-1];
  integer drop_head;
  integer drop_tail;
  reg drop_sent;

  // Returns for the next cycle
  integer next_ctx[0:2];
  integer next_stage[0:2];
  reg next_size_valid;
  reg [11:0] next_size;
  reg next_drop_valid;
  reg [11:0] next_drop;
  reg next_free_valid;
  reg [1:0] next_free_pool;
  reg next_head_valid;
  reg [31:0] next_head;
  reg head_sent;

  // Monitor state
  reg valid_before;
  reg handshake_before;
  reg [13:0] grant_before;
  reg [QueuesMax-1:0] ready_before;
  reg [2:0] ctrl_before;
  reg wrr_before;
  reg [23:0] weights_before;
  integer quiet_since;
  integer grants;
  integer grants_of[0:5];
  integer lent;
  integer cut_by_pool;
  integer cut_by_credit;
  integer skipped_turns;
  integer dropped_reads;
  integer cancelled;

  // Stimulus modes
  integer post_percent;
  integer parse_percent;
  integer release_percent;
  integer error_percent;
  reg admin_posts;
  reg medium_posts;
  reg drop_with_size;
  reg [31:0] env_seed;
  reg [31:0] stimulus_seed;
  integer i;
  integer q;
  integer c;
  integer p;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_sq_arbiter_reduced dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .wrr_i            (wrr),
      .arb_cfg_i        (arb_cfg),
      .sq_ready_i       (sq_ready),
      .sq_prio_i        (sq_prio),
      .sq_burst_i       (sq_burst),
      .sq_cqid_i        (sq_cqid),
      .sq_create_valid_i(sq_create_valid),
      .sq_create_qid_i  (sq_create_qid),
      .cq_cfg_valid_i   (cq_cfg_valid),
      .cq_cfg_i         (cq_cfg),
      .cq_head_valid_i  (cq_head_valid),
      .cq_head_i        (cq_head),
      .grant_valid_o    (grant_valid),
      .grant_o          (grant),
      .grant_ready_i    (grant_ready),
      .ctx_ret_i        (ctx_ret),
      .stage_ret_i      (stage_ret),
      .read_slot_ok_i   (read_slot_ok),
      .ctx_free_valid_i (ctx_free_valid),
      .ctx_free_pool_i  (ctx_free_pool),
      .size_ret_valid_i (size_ret_valid),
      .size_ret_i       (size_ret),
      .drop_ret_valid_i (drop_ret_valid),
      .drop_ret_i       (drop_ret)
  );

  // PSEUDO-RANDOM STREAMS
  // The environment and the sequence draw from streams of their own, and
  // the sequence acts 200 ps after the falling edge, so no simulator order
  // of one edge's processes changes the stimulus.
  task automatic env_roll(output [31:0] result);
    begin
      env_seed = xorshift(env_seed);
      result   = env_seed;
    end
  endtask

  task automatic roll(output [31:0] result);
    begin
      stimulus_seed = xorshift(stimulus_seed);
      result        = stimulus_seed;
    end
  endtask

  task automatic tick;
    begin
      step;
      #0.2;
    end
  endtask

  // QUEUE PROPERTIES
  function automatic integer prio_of(input integer qid);
    prio_of = sq_prio[qid*2+:2];
  endfunction

  function automatic integer cq_of(input integer qid);
    cq_of = sq_cqid[qid*8+:8];
  endfunction

  function automatic integer burst_of(input integer qid);
    burst_of = sq_burst[qid*3+:3] > 3 ? 8 : 1 << sq_burst[qid*3+:3];
  endfunction

  function automatic integer class_of(input integer qid, input weighted);
    if (!weighted) class_of = ClsAll;
    else if (qid == 0) class_of = ClsAdmin;
    else class_of = ClsUrgent + prio_of(qid);
  endfunction

  function automatic integer pool_of(input integer qid, input weighted);
    if (qid == 0) pool_of = PoolAdmin;
    else if (weighted && prio_of(qid) == 0) pool_of = PoolUrgent;
    else pool_of = PoolNormal;
  endfunction

  function automatic integer next_class(input integer cls);
    next_class = cls == ClsLow ? ClsHigh : cls + 1;
  endfunction

  function automatic integer weight_of(input integer cls, input [23:0] weights);
    weight_of = cls == ClsHigh ? weights[23:16] : (cls == ClsMedium ? weights[15:8] : weights[7:0]);
  endfunction

  function automatic integer min2(input integer a, input integer b);
    min2 = a < b ? a : b;
  endfunction

  function automatic integer credit_of(input integer cq);
    credit_of = cq_live[cq] ? cq_size[cq] - cq_held[cq] : 0;
  endfunction

  // Credit less the returns of the last four cycles, which the arbiter may
  // not have added yet
  function automatic integer safe_credit(input integer cq);
    safe_credit = credit_of(cq) - cq_recent[cq*4] - cq_recent[cq*4+1] - cq_recent[cq*4+2] -
        cq_recent[cq*4+3];
  endfunction

  // Lowest safe credit over the window before cycle at
  function automatic integer window_credit(input integer cq, input integer at);
    integer k;
    begin
      window_credit = Never;
      for (k = 0; k < Window; k = k + 1)
      if (cq_low[cq*Window+(at-k)%Window] < window_credit)
        window_credit = cq_low[cq*Window+(at-k)%Window];
    end
  endfunction

  function automatic pool_ok(input integer pool, input integer ctx_free, input integer stage_free,
                             input slot);
    pool_ok = ctx_free > 0 && stage_free > 0 && slot;
  endfunction

  // An SQ that the arbiter must have seen as present through the window
  // before the load cycle, with its CQ credit settled in the SQ flags
  function automatic surely_present(input integer qid, input integer at, input weighted);
    surely_present = created[qid] && ready_since[qid] <= at - Window &&
        room_since[pool_of(qid, weighted)] <= at - Window &&
        (qid == 0 || credit_since[cq_of(qid)] <= at - FlagLag);
  endfunction

  function automatic surely_eligible(input integer qid, input integer at, input weighted);
    surely_eligible = surely_present(qid, at, weighted) && unmasked_since[qid] <= at - Window;
  endfunction

  function automatic class_present(input integer cls, input integer at, input weighted);
    integer k;
    begin
      class_present = 1'b0;
      for (k = 0; k < Queues; k = k + 1)
      if (class_of(k, weighted) == cls && surely_present(k, at, weighted)) class_present = 1'b1;
    end
  endfunction

  // MODEL RESET
  // Reset and reinit empty every queue, pool, credit and pointer.
  task automatic clear_model;
    integer index;
    begin
      for (index = 0; index < Queues; index = index + 1) begin
        created[index]        = 1'b0;
        halted[index]         = 1'b0;
        posted[index]         = 0;
        shown[index]          = 0;
        ready_since[index]    = Never;
        unmasked_since[index] = 0;
        halt_cycle[index]     = 0;
      end
      for (index = 0; index < 6; index = index + 1) pointer[index] = 0;
      turn      = ClsHigh;
      turn_used = 0;
      for (index = 0; index < Cqs; index = index + 1) begin
        cq_live[index]       = 1'b0;
        cq_size[index]       = 0;
        cq_held[index]       = 0;
        cq_unreleased[index] = 0;
        cq_head_ptr[index]   = 0;
        credit_since[index]  = Never;
      end
      for (index = 0; index < 4 * Cqs; index = index + 1) cq_recent[index] = 0;
      for (index = 0; index < Window * Cqs; index = index + 1) cq_low[index] = 0;
      for (index = 0; index < 3; index = index + 1) begin
        ctx_held[index]   = 0;
        stage_held[index] = 0;
        room_since[index] = Never;
        reads_out[index]  = 0;
        next_ctx[index]   = 0;
        next_stage[index] = 0;
      end
      for (index = 0; index < Reads; index = index + 1) read_live[index] = 1'b0;
      fetch_busy      = 1'b0;
      fetch_free_at   = 0;
      fetch_size_at   = 0;
      advance_at      = Never;
      staged_head     = staged_tail;
      done_head       = done_tail;
      drop_head       = drop_tail;
      next_size_valid = 1'b0;
      next_drop_valid = 1'b0;
      next_free_valid = 1'b0;
      next_head_valid = 1'b0;
      valid_before    = 1'b0;
      quiet_since     = cycle;
    end
  endtask

  // CHECKS OF A NEW GRANT
  // The grant was loaded at the end of cycle at, from the inputs of that
  // cycle and the counters before its returns.
  task automatic check_grant(input integer at);
    integer qid;
    integer pool;
    integer count;
    integer cls;
    integer expected_pool;
    integer largest;
    integer smallest;
    integer cq;
    integer k;
    integer order;
    begin
      qid = grant[13:6];
      pool = grant[5:4];
      count = grant[3:0];
      cls = class_of(qid, wrr_before);
      grants = grants + 1;
      check(qid < Queues && created[qid], "grant of an SQ that does not exist");
      check(ctrl_before == CtrlEnabled, "grant loaded while not running");
      check(ready_before[qid] === 1'b1, "grant of an SQ that was not ready");
      check(unmasked_since[qid] <= at, "SQ granted again before its fetch moved");

      // Pool of the grant
      expected_pool = pool_of(qid, wrr_before);
      if (expected_pool == PoolNormal && !wrr_before && !pool_ok(
              PoolNormal, ctx_before[PoolNormal], stage_before[PoolNormal], slot_before[PoolNormal]
          )) begin
        expected_pool = PoolUrgent;
        lent = lent + 1;
      end
      check(pool == expected_pool, "grant from the wrong pool");
      check(pool_ok(pool, ctx_before[pool], stage_before[pool], slot_before[pool]),
            "grant from a pool without room");

      // Count: the burst, cut by the pool and the unreserved CQ slots
      // No cycle given for a return to reach the credit: the window's lowest bounds it.
      largest  = min2(burst_of(qid), min2(ctx_before[pool], stage_before[pool]));
      smallest = largest;
      if (largest < burst_of(qid)) cut_by_pool = cut_by_pool + 1;
      if (qid != 0) begin
        cq       = cq_of(qid);
        largest  = min2(largest, credit_of(cq));
        smallest = min2(smallest, window_credit(cq, at));
        if (credit_of(cq) < burst_of(qid)) cut_by_credit = cut_by_credit + 1;
      end
      if (count < smallest || count > largest || count == 0)
        $display(
            "ERROR cycle %0d: grant of %0d to SQ %0d, expected %0d to %0d",
            cycle,
            count,
            qid,
            smallest,
            largest
        );
      if (count < smallest || count > largest || count == 0) errors = errors + 1;

      // Strict classes
      if (wrr_before && cls != ClsAdmin)
        check(!class_present(ClsAdmin, at, 1'b1), "grant while the admin SQ waits");
      if (wrr_before && cls != ClsAdmin && cls != ClsUrgent)
        check(!class_present(ClsUrgent, at, 1'b1), "grant while an urgent SQ waits");

      // Weighted turns
      if (wrr_before && cls >= ClsHigh) begin
        if (cls != turn) begin
          k = turn;
          while (k != cls) begin
            check(!class_present(k, at, 1'b1), "turn skipped while its class waits");
            k = next_class(k);
          end
          turn          = cls;
          turn_used     = 0;
          skipped_turns = skipped_turns + 1;
        end
        turn_used = turn_used + 1;
        if (turn_used > weight_of(cls, weights_before)) begin
          turn      = next_class(cls);
          turn_used = 0;
        end
      end

      // Ascending QID inside the class from the last grant
      order = pointer[cls];
      while (order != qid) begin
        if (class_of(order, wrr_before) == cls)
          check(!surely_eligible(order, at, wrr_before), "SQ passed over in its class");
        order = (order + 1) % Queues;
      end
      pointer[cls] = (qid + 1) % Queues;
      grants_of[cls] = grants_of[cls] + 1;

      // Reservations
      ctx_held[pool] = ctx_held[pool] + count;
      stage_held[pool] = stage_held[pool] + count;
      check(ctx_held[pool] <= ctx_size[pool] && stage_held[pool] <= stage_size[pool],
            "pool overbooked");
      if (qid != 0) begin
        cq_held[cq] = cq_held[cq] + count;
        check(cq_live[cq] && cq_held[cq] <= cq_size[cq], "CQ slots overbooked");
      end
      unmasked_since[qid] = Never;
    end
  endtask

  // MONITOR AND ENVIRONMENT
  // Inputs presented in a cycle are applied to the model at its closing
  // edge, and the environment then prepares the inputs of the next cycle.
  always @(posedge clk) begin : monitor
    integer        qid;
    integer        pool;
    integer        count;
    integer        cq;
    integer        unused;
    integer        slot;
    integer        k;
    reg     [31:0] draw;
    reg            new_grant;
    integer        cq_index;
    integer        pool_index;

    check_known({grant_valid, grant_valid === 1'b1 ? grant : 14'd0});
    check_low_in_reset(grant_valid);
    if (!rst_n) begin
      clear_model;
    end else if (out_of_reset) begin

      // GRANT OUTPUT
      new_grant = grant_valid === 1'b1 && (!valid_before || handshake_before);
      if (valid_before && !handshake_before && !ctrl_before[0])
        check(grant_valid === 1'b1 && grant === grant_before, "grant changed before taken");
      if (ctrl_before[0]) check(grant_valid === 1'b0, "grant kept through reinit");
      if (new_grant && !ctrl_before[0]) check_grant(cycle - 1);
      if (grant_valid === 1'b1 || fetch_busy || ctrl != CtrlEnabled) quiet_since = cycle;

      // STALL
      // No bound given for an idle arbiter: 80 quiet cycles with an eligible SQ fail.
      if (cycle - quiet_since == StallBound)
        for (k = 0; k < Queues; k = k + 1)
        check(!surely_eligible(k, cycle - StallBound + Window, wrr),
              "eligible SQ left without a grant");

      // INPUTS OF THIS CYCLE
      for (pool_index = 0; pool_index < 3; pool_index = pool_index + 1) begin
        ctx_before[pool_index]   = ctx_size[pool_index] - ctx_held[pool_index];
        stage_before[pool_index] = stage_size[pool_index] - stage_held[pool_index];
        ctx_held[pool_index]     = ctx_held[pool_index] - ctx_ret[pool_index*5+:5];
        stage_held[pool_index]   = stage_held[pool_index] - stage_ret[pool_index*5+:5];
      end
      if (ctx_free_valid) ctx_held[ctx_free_pool] = ctx_held[ctx_free_pool] - 1;
      for (cq_index = 0; cq_index < Cqs; cq_index = cq_index + 1) begin
        for (k = 3; k > 0; k = k - 1) cq_recent[cq_index*4+k] = cq_recent[cq_index*4+k-1];
        cq_recent[cq_index*4] = 0;
      end
      if (size_ret_valid && size_ret[11:4] != 8'd0) begin
        cq = cq_of(size_ret[11:4]);
        cq_held[cq] = cq_held[cq] - size_ret[3:0];
        cq_recent[cq*4] = cq_recent[cq*4] + size_ret[3:0];
      end
      if (drop_ret_valid && drop_ret[11:4] != 8'd0) begin
        cq = cq_of(drop_ret[11:4]);
        cq_held[cq] = cq_held[cq] - drop_ret[3:0];
        cq_recent[cq*4] = cq_recent[cq*4] + drop_ret[3:0];
      end
      if (cq_head_valid && cq_head[31:24] != 8'd0) begin
        cq = cq_head[31:24];
        cq_held[cq] = cq_held[cq] - cq_head[11:0];
        cq_recent[cq*4] = cq_recent[cq*4] + cq_head[11:0];
      end
      if (cq_cfg_valid && cq_cfg[20:13] != 8'd0) begin
        cq = cq_cfg[20:13];
        cq_live[cq] = cq_cfg[12];
        cq_size[cq] = cq_cfg[12] ? cq_cfg[11:0] : 0;
        cq_held[cq] = 0;
        cq_unreleased[cq] = 0;
        cq_head_ptr[cq] = 0;
      end
      for (cq_index = 0; cq_index < Cqs; cq_index = cq_index + 1) begin
        cq_low[cq_index*Window+cycle%Window] = safe_credit(cq_index);
        if (safe_credit(cq_index) < 1 || !cq_live[cq_index]) credit_since[cq_index] = Never;
        else if (credit_since[cq_index] == Never) credit_since[cq_index] = cycle;
      end
      for (k = 0; k < Queues; k = k + 1) begin
        if (sq_ready[k] !== 1'b1) ready_since[k] = Never;
        else if (ready_since[k] == Never) ready_since[k] = cycle;
      end
      for (pool_index = 0; pool_index < 3; pool_index = pool_index + 1) begin
        if (!pool_ok(
                pool_index,
                ctx_before[pool_index],
                stage_before[pool_index],
                read_slot_ok[pool_index]
            ) && !(pool_index == PoolNormal && !wrr && pool_ok(
                PoolUrgent,
                ctx_before[PoolUrgent],
                stage_before[PoolUrgent],
                read_slot_ok[PoolUrgent]
            )))
          room_since[pool_index] = Never;
        else if (room_since[pool_index] == Never) room_since[pool_index] = cycle;
      end
      slot_before      = read_slot_ok;
      valid_before     = grant_valid === 1'b1;
      handshake_before = grant_valid === 1'b1 && grant_ready;
      grant_before     = grant;
      ready_before     = sq_ready;
      ctrl_before      = ctrl;
      wrr_before       = wrr;
      weights_before   = arb_cfg;

      if (ctrl[0]) begin
        clear_model;
        if (grant_valid === 1'b1) valid_before = 1'b0;
      end else begin

        // FETCHER
        // A grant is sized three cycles after its handshake and the fetcher
        // takes grants again F cycles after it, sending the fetch advance in
        // that cycle. The ready vector shows it two cycles later.
        if (grant_valid === 1'b1 && grant_ready) begin
          env_roll(draw);
          fetch_busy    = 1'b1;
          fetch_grant   = grant;
          fetch_size_at = cycle + 3;
          fetch_free_at = cycle + 5 + draw[1:0];
          reads_out[grant[5:4]] = reads_out[grant[5:4]] + 1;
        end
        if (fetch_busy && cycle == fetch_size_at) begin
          qid   = fetch_grant[13:6];
          pool  = fetch_grant[5:4];
          count = fetch_grant[3:0];
          env_roll(draw);
          fetch_read = halted[qid] || !created[qid] ? 0 : min2(count, posted[qid]);
          if (draw[2:0] == 3'd0 && fetch_read > 1) fetch_read = 1 + draw[7:4] % (fetch_read - 1);
          unused           = count - fetch_read;
          posted[qid]      = posted[qid] - fetch_read;
          next_ctx[pool]   = next_ctx[pool] + unused;
          next_stage[pool] = next_stage[pool] + unused;
          if (unused != 0 && qid != 0) begin
            next_size_valid = 1'b1;
            next_size       = {qid[7:0], unused[3:0]};
          end
          if (fetch_read == 0) begin
            reads_out[pool] = reads_out[pool] - 1;
            cancelled = cancelled + 1;
          end else begin
            slot = 0;
            while (slot < Reads - 1 && read_live[slot]) slot = slot + 1;
            read_live[slot]  = 1'b1;
            read_qid[slot]   = qid;
            read_pool[slot]  = pool;
            read_count[slot] = fetch_read;
            read_due[slot]   = cycle + 10 + draw[12:8];
            read_error[slot] = draw[22:16] < 7'(error_percent);
          end
        end
        if (fetch_busy && cycle + 1 == fetch_free_at) begin
          fetch_busy    = 1'b0;
          advance_at    = cycle + 2;
          advance_qid   = fetch_grant[13:6];
          advance_count = fetch_read;
        end
        if (cycle == advance_at) begin
          shown[advance_qid] = shown[advance_qid] - advance_count;
          unmasked_since[advance_qid] = cycle + 1;
          advance_at = Never;
        end

        // READ RETURNS
        // A failed read halts its SQ at the head, and every later read of
        // the SQ is dropped too. Each drop returns its reservations.
        for (slot = 0; slot < Reads; slot = slot + 1) begin
          if (read_live[slot] && read_due[slot] <= cycle) begin
            qid = read_qid[slot];
            pool = read_pool[slot];
            read_live[slot] = 1'b0;
            reads_out[pool] = reads_out[pool] - 1;
            if (read_error[slot] || halted[qid]) begin
              if (!halted[qid]) dropped_reads = dropped_reads + 1;
              halted[qid]      = 1'b1;
              halt_cycle[qid]  = cycle;
              posted[qid]      = posted[qid] + read_count[slot];
              shown[qid]       = shown[qid] + read_count[slot];
              next_ctx[pool]   = next_ctx[pool] + read_count[slot];
              next_stage[pool] = next_stage[pool] + read_count[slot];
              if (qid != 0) begin
                drop_qid[drop_tail%Ring]   = qid;
                drop_count[drop_tail%Ring] = read_count[slot];
                drop_tail                  = drop_tail + 1;
              end
            end else begin
              for (k = 0; k < read_count[slot]; k = k + 1) begin
                staged_qid[staged_tail%Ring] = qid;
                staged_pool[staged_tail%Ring] = pool;
                staged_tail = staged_tail + 1;
              end
            end
          end
        end
        // A drop can be held back to meet a size return in one cycle.
        if (drop_head != drop_tail && !drop_sent && (!drop_with_size || next_size_valid)) begin
          next_drop_valid = 1'b1;
          next_drop       = {drop_qid[drop_head%Ring][7:0], drop_count[drop_head%Ring][3:0]};
          drop_head       = drop_head + 1;
        end
        drop_sent = next_drop_valid;

        // RESUME
        // An SQ resumes once every read of it has returned.
        for (k = 0; k < Queues; k = k + 1) begin
          if (halted[k] && cycle > halt_cycle[k] + 24) begin
            halted[k] = 1'b0;
            for (slot = 0; slot < Reads; slot = slot + 1)
            if (read_live[slot] && read_qid[slot] == k) halted[k] = 1'b1;
            if (fetch_busy && fetch_grant[13:6] == k) halted[k] = 1'b1;
          end
        end

        // PARSER AND COMPLETIONS
        // The parser takes one SQE a cycle and returns its staging slot.
        // The context returns when its CQE is acknowledged, and its CQ slot
        // when the host writes the CQ head.
        env_roll(draw);
        if (staged_head != staged_tail && draw[6:0] < 7'(parse_percent)) begin
          qid = staged_qid[staged_head%Ring];
          pool = staged_pool[staged_head%Ring];
          staged_head = staged_head + 1;
          next_stage[pool] = next_stage[pool] + 1;
          done_qid[done_tail%Ring] = qid;
          done_pool[done_tail%Ring] = pool;
          done_due[done_tail%Ring] = cycle + 8 + draw[12:8];
          done_tail = done_tail + 1;
        end
        if (done_head != done_tail && done_due[done_head%Ring] <= cycle) begin
          qid             = done_qid[done_head%Ring];
          next_free_valid = 1'b1;
          next_free_pool  = done_pool[done_head%Ring];
          done_head       = done_head + 1;
          if (qid != 0) cq_unreleased[cq_of(qid)] = cq_unreleased[cq_of(qid)] + 1;
        end
        if (!head_sent && draw[22:16] < 7'(release_percent)) begin
          cq = release_next;
          release_next = release_next % (Cqs - 1) + 1;
          if (cq_live[cq] && !cq_stuck[cq] && cq_unreleased[cq] != 0) begin
            count             = cq_unreleased[cq];
            cq_head_ptr[cq]   = (cq_head_ptr[cq] + count) % (cq_size[cq] + 1);
            next_head_valid   = 1'b1;
            next_head         = {cq[7:0], cq_head_ptr[cq][11:0], count[11:0]};
            cq_unreleased[cq] = 0;
          end
        end
        head_sent = next_head_valid;

        // DOORBELLS
        env_roll(draw);
        qid = draw[15:8] % Queues;
        if (draw[6:0] < 7'(post_percent) && created[qid] && (qid != 0 || admin_posts) && (class_of(
                qid, 1'b1
            ) != ClsMedium || medium_posts) && shown[qid] < 48) begin
          posted[qid] = posted[qid] + 1 + draw[19:16];
          shown[qid]  = shown[qid] + 1 + draw[19:16];
        end
      end
    end
  end

  // INPUT DRIVERS
  always @(negedge clk) begin : driver
    integer index;
    for (index = 0; index < Queues; index = index + 1)
    sq_ready[index] = created[index] && !halted[index] && shown[index] > 0 && ctrl == CtrlEnabled;
    grant_ready = !fetch_busy;
    for (index = 0; index < 3; index = index + 1) begin
      ctx_ret[index*5+:5]   = next_ctx[index];
      stage_ret[index*5+:5] = next_stage[index];
      next_ctx[index]       = 0;
      next_stage[index]     = 0;
    end
    read_slot_ok[PoolAdmin] = reads_out[0] + reads_out[1] + reads_out[2] < 8 && !slot_blocked[0];
    read_slot_ok[PoolUrgent] = reads_out[0] + reads_out[1] + reads_out[2] < 8 &&
        reads_out[1] + reads_out[2] < 7 && !slot_blocked[1];
    read_slot_ok[PoolNormal] = reads_out[0] + reads_out[1] + reads_out[2] < 8 &&
        reads_out[1] + reads_out[2] < 7 && reads_out[2] < 6 && !slot_blocked[2];
    ctx_free_valid = next_free_valid;
    ctx_free_pool = next_free_pool;
    size_ret_valid = next_size_valid;
    size_ret = next_size;
    drop_ret_valid = next_drop_valid;
    drop_ret = next_drop;
    cq_head_valid = next_head_valid;
    cq_head = next_head;
    next_free_valid = 1'b0;
    next_size_valid = 1'b0;
    next_drop_valid = 1'b0;
    next_head_valid = 1'b0;
  end

  // SEQUENCE TASKS
  task automatic configure_sq(input integer qid, input integer prio, input integer burst,
                              input integer cq);
    begin
      sq_prio[qid*2+:2]  = prio;
      sq_burst[qid*3+:3] = burst;
      sq_cqid[qid*8+:8]  = cq;
    end
  endtask

  task automatic create_cq(input integer cq, input integer size);
    begin
      cq_cfg       = {cq[7:0], 1'b1, size[11:0]};
      cq_cfg_valid = 1'b1;
      tick;
      cq_cfg_valid = 1'b0;
    end
  endtask

  task automatic delete_cq(input integer cq);
    begin
      cq_cfg       = {cq[7:0], 1'b0, 12'd0};
      cq_cfg_valid = 1'b1;
      tick;
      cq_cfg_valid = 1'b0;
    end
  endtask

  task automatic create_sq(input integer qid);
    begin
      sq_create_qid   = qid;
      sq_create_valid = 1'b1;
      tick;
      sq_create_valid = 1'b0;
      created[qid]    = 1'b1;
    end
  endtask

  // Admin CQ and eight I/O CQs of 32 entries, CQ 8 of 16, and every SQ
  task automatic create_queues;
    begin
      create_cq(0, 3);
      for (c = 1; c < 9; c = c + 1) create_cq(c, c == 8 ? 15 : 31);
      for (q = 0; q < Queues; q = q + 1) create_sq(q);
    end
  endtask

  task automatic run_cycles(input integer cycles);
    repeat (cycles) tick;
  endtask

  // Doorbells stop, SQEs not yet sized leave the ready vector, and every
  // reservation comes back. A dropped read puts its SQEs back, so they are
  // taken out again until nothing is left in flight.
  function automatic in_flight(input integer unused);
    integer index;
    begin
      in_flight = grant_valid !== 1'b0 || fetch_busy || staged_head != staged_tail ||
          done_head != done_tail || reads_out[0] + reads_out[1] + reads_out[2] != 0 ||
          drop_head != drop_tail;
      for (index = 0; index < Queues; index = index + 1)
      if (halted[index] || posted[index] != 0) in_flight = 1'b1;
    end
  endfunction

  task automatic quiesce;
    integer waited;
    begin
      post_percent  = 0;
      parse_percent = 100;
      waited        = 0;
      while (in_flight(
          0
      ) && waited < 600) begin
        for (q = 0; q < Queues; q = q + 1) begin
          shown[q]  = shown[q] - posted[q];
          posted[q] = 0;
        end
        tick;
        waited = waited + 1;
      end
      run_cycles(8);
      for (p = 0; p < 3; p = p + 1)
      check(ctx_held[p] == 0 && stage_held[p] == 0, "reservations not returned");
    end
  endtask

  // SEQUENCE
  initial begin
    env_seed      = 32'h1b87_3593;
    stimulus_seed = 32'hcc9e_2d51;
    ctx_size[0]   = 8;
    ctx_size[1]   = 16;
    ctx_size[2]   = 1000;
    stage_size[0] = 8;
    stage_size[1] = 16;
    stage_size[2] = 104;
    staged_tail   = 0;
    done_tail     = 0;
    drop_tail     = 0;
    clear_model;
    grants = 0;
    for (i = 0; i < 6; i = i + 1) grants_of[i] = 0;
    lent          = 0;
    cut_by_pool   = 0;
    cut_by_credit = 0;
    skipped_turns = 0;
    dropped_reads = 0;
    cancelled     = 0;
    release_next  = 1;
    drop_sent     = 1'b0;
    head_sent     = 1'b0;
    for (i = 0; i < Cqs; i = i + 1) cq_stuck[i] = 1'b0;
    post_percent    = 0;
    parse_percent   = 100;
    release_percent = 60;
    error_percent   = 0;
    admin_posts     = 1'b1;
    medium_posts    = 1'b1;
    drop_with_size  = 1'b0;
    slot_blocked    = 3'b000;
    ctrl            = CtrlOff;
    wrr             = 1'b0;
    arb_cfg         = {8'd2, 8'd1, 8'd0};
    sq_ready        = {QueuesMax{1'b0}};
    sq_prio         = 258'd0;
    sq_burst        = 387'd0;
    sq_cqid         = 1032'd0;
    sq_create_valid = 1'b0;
    sq_create_qid   = 8'd0;
    cq_cfg_valid    = 1'b0;
    cq_cfg          = 21'd0;
    grant_ready     = 1'b1;

    // QUEUES
    // SQs 1 to 3 urgent, 4 to 13 high, 14 to 23 medium and 24 to 32 low,
    // on CQs 1 to 8, with burst fields 0 to 4, the last capped at eight
    configure_sq(0, 0, 3, 0);
    for (q = 1; q < Queues; q = q + 1)
    configure_sq(q, q < 4 ? 0 : (q < 14 ? 1 : (q < 24 ? 2 : 3)), q % 5, 1 + (q - 1) % 8);
    apply_reset;
    #0.2;
    create_queues;
    ctrl = CtrlEnabled;

    // ROUND ROBIN
    // Random doorbells, then a parser that takes little so the staging
    // slots of the normal pool run out, and normal read slots held by the
    // host. In both the I/O SQs borrow the urgent pool.
    post_percent = 30;
    error_percent = 4;
    run_cycles(700);
    parse_percent = 2;
    post_percent  = 60;
    run_cycles(300);
    parse_percent = 100;
    run_cycles(100);
    slot_blocked = 3'b100;
    run_cycles(150);
    slot_blocked = 3'b000;
    run_cycles(100);

    // STOP AND REINIT IN MID-TRAFFIC
    ctrl = CtrlStop;
    run_cycles(12);
    ctrl = CtrlReinit;
    tick;
    ctrl = CtrlOff;
    check(grant_valid === 1'b0, "grant after reinit");

    // WEIGHTED ROUND ROBIN
    // Weights 3, 2 and 1 grants per turn, the urgent SQs posting now and
    // then, and CQ 7 left unserviced by the host for a while
    wrr = 1'b1;
    tick;
    create_queues;
    ctrl = CtrlEnabled;
    post_percent = 40;
    run_cycles(700);
    cq_stuck[7] = 1'b1;
    run_cycles(400);
    cq_stuck[7] = 1'b0;
    run_cycles(200);

    // URGENT AND ADMIN AGAINST A LOADED NORMAL POOL
    admin_posts   = 1'b0;
    parse_percent = 3;
    run_cycles(250);
    admin_posts   = 1'b1;
    parse_percent = 100;
    run_cycles(150);

    // NEW WEIGHTS
    // The medium class runs dry for a while, so its turns are skipped.
    quiesce;
    arb_cfg = {8'd0, 8'd3, 8'd1};
    post_percent = 50;
    run_cycles(250);
    medium_posts = 1'b0;
    for (q = 14; q < 24; q = q + 1) begin
      shown[q]  = shown[q] - posted[q];
      posted[q] = 0;
    end
    run_cycles(250);
    medium_posts = 1'b1;

    // CQ DELETE AND CREATE
    // SQs 8, 16, 24 and 32 of CQ 8 are deleted, and CQ 8 comes back with
    // four entries, which cuts each of their grants to three SQEs.
    for (q = 8; q < Queues; q = q + 8) created[q] = 1'b0;
    quiesce;
    for (q = 8; q < Queues; q = q + 8) begin
      posted[q] = 0;
      shown[q]  = 0;
    end
    delete_cq(8);
    run_cycles(4);
    create_cq(8, 3);
    for (q = 8; q < Queues; q = q + 8) create_sq(q);
    post_percent = 50;
    run_cycles(400);

    // EVERY CQ RUN DRY
    // The host releases no CQ slot, so the credits run out. An SQ whose CQ
    // still has a slot by the model keeps being granted, so a return that
    // the arbiter lost shows as a stall or an SQ passed over.
    // Drops wait for a size return here, so the two meet in one cycle.
    for (c = 1; c < 9; c = c + 1) cq_stuck[c] = 1'b1;
    error_percent  = 24;
    drop_with_size = 1'b1;
    run_cycles(600);
    for (c = 1; c < 9; c = c + 1) cq_stuck[c] = 1'b0;
    error_percent = 4;
    drop_with_size = 1'b0;

    // RESET IN MID-TRAFFIC
    ctrl = CtrlOff;
    apply_reset;
    #0.2;
    wrr = 1'b0;
    create_queues;
    ctrl = CtrlEnabled;
    run_cycles(300);
    quiesce;

    $display("%0d grants: admin %0d, urgent %0d, high %0d, medium %0d, low %0d, round robin %0d",
             grants, grants_of[0], grants_of[1], grants_of[2], grants_of[3], grants_of[4],
             grants_of[5]);
    $display(
        "lent %0d, cut by pool %0d, cut by credit %0d, turns skipped %0d, drops %0d, empty %0d",
        lent, cut_by_pool, cut_by_credit, skipped_turns, dropped_reads, cancelled);
    for (i = 0; i < 6; i = i + 1) check(grants_of[i] > 0, "a class never granted");
    check(lent > 0 && cut_by_pool > 0 && cut_by_credit > 0 && skipped_turns > 0,
          "a pool, credit or turn case never seen");
    check(dropped_reads > 0 && cancelled > 0, "no dropped read or empty grant");
    finish_test;
  end

endmodule
