// SQ arbiter: round robin, weighted classes, pool and CQ slot reservations, urgent latency.
module tb_sq_arbiter;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int NumQ = Cfg.num_queues;
  localparam int Watchdog = 600000;
  localparam int UrgentBound = 40;
  localparam int NumCq = 16;  // CQs in use, SQ q maps to CQ q mod NumCq unless a phase says otherwise
  localparam int StuckCq = 5;
  localparam int StuckSq = 9;
  localparam longint CreditLag = 5;  // cycles for a returned slot to reach the grant check

  localparam int PoolSizeCtx[NumPools] = '{
      Cfg.admin_ctx,
      Cfg.urgent_ctx,
      Cfg.num_ctx - Cfg.admin_ctx - Cfg.urgent_ctx
  };
  localparam int PoolSizeStage[NumPools] = '{
      Cfg.admin_stage,
      Cfg.urgent_stage,
      Cfg.sqe_stage_entries - Cfg.admin_stage - Cfg.urgent_stage
  };

  typedef struct {
    longint due;
    hnv_pool_e pool;
    int count;
    int cq;
    int sq;
  } release_t;

  typedef struct {
    longint due;
    hnv_pool_e pool;
    int qid;
    int count;
  } drop_t;

  logic clk;
  logic rst_n;
  hnv_ctrl_t ctrl;
  logic wrr;
  hnv_arb_cfg_t arb_cfg;
  logic [NumQueuesMax-1:0] sq_ready;
  hnv_qprio_e [NumQueuesMax-1:0] sq_prio;
  logic [NumQueuesMax-1:0][2:0] sq_burst;
  logic grant_valid;
  hnv_grant_t grant;
  logic grant_ready;
  logic [NumPools-1:0][CreditW-1:0] ctx_ret;
  logic [NumPools-1:0][CreditW-1:0] stage_ret;
  logic ctx_free_valid;
  hnv_pool_e ctx_free_pool;
  logic [NumQueuesMax-1:0][QidW-1:0] sq_cqid;
  logic sq_create_valid;
  logic [QidW-1:0] sq_create_qid;
  logic cq_cfg_valid;
  hnv_cq_cfg_t cq_cfg;
  logic cq_head_valid;
  hnv_cq_head_t cq_head;
  logic size_ret_valid;
  hnv_sq_adv_t size_ret;
  logic drop_ret_valid;
  hnv_sq_adv_t drop_ret;

  // MODEL STATE
  int pending[NumQ];
  longint cycle;
  longint quiet_until;  // queues were emptied by the testbench itself
  int busy_left;
  hnv_grant_t taken;
  int fetch_min;
  int fetch_max;
  int life_min;
  int life_max;
  bit refill;
  int refill_pct;
  release_t stage_releases[$];
  release_t ctx_releases[$];
  int ctx_out[NumPools];  // reserved by grants and not yet returned
  int stage_out[NumPools];
  int last_ret_ctx[NumPools];
  int last_ret_stage[NumPools];
  int prev_ret_ctx[NumPools];
  int prev_ret_stage[NumPools];
  bit prev_valid;
  bit prev_hs;
  int grants[$];
  int errors;
  int urgent_qid;
  longint urgent_start;
  int urgent_worst;
  int urgent_samples;
  bit urgent_armed;

  // CQ MODEL
  // The credit of a CQ is derived from the slots the host has not released
  // (used) and the SQEs granted whose CQE is not yet written (in flight).
  int cq_of[NumQ];
  int cq_entries[NumQ];  // usable slots, entries minus one
  bit cq_on[NumQ];
  bit cq_stuck[NumQ];  // host never advances the head
  int cq_used[NumQ];
  int cq_inflight[NumQ];
  longint cq_gain_cycle[NumQ];
  int cq_peak[NumQ];
  drop_t drops[$];
  int drop_pct;
  longint last_drop;
  int credit_grants;  // grants cut short by the CQ credit
  int stuck_grants;
  int other_grants;
  int sq_inflight[NumQ];  // SQEs granted and not yet completed or returned
  bit sq_gone[NumQ];  // deleted by the testbench, no doorbells
  int meet_count;  // grants that met a slot return on the same CQ
  int head_meet_same;  // charges that met a head event on their CQ in one cycle
  int head_meet_before;  // head event in the cycle before the charge
  int head_meet_after;  // head event in the cycle after the charge
  bit charge_before;
  bit head_before;
  logic [QidW-1:0] charge_cqid_before;
  logic [QidW-1:0] head_cqid_before;
  int admin_grants;

  int miss_count;  // candidates refused for CQ credit at the grant check
  int lent_grants;  // round-robin grants from the urgent reserve
  int
      dbg_present,
      dbg_recent,
      dbg_elig,
      dbg_b,
      dbg_e,
      dbg_ok,
      dbg_pool;  // candidates refused for CQ credit at the grant check

  // CLOCK AND DUT
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hnv_sq_arbiter #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .wrr_i            (wrr),
      .arb_cfg_i        (arb_cfg),
      .sq_ready_i       (sq_ready),
      .sq_prio_i        (sq_prio),
      .sq_burst_i       (sq_burst),
      .grant_valid_o    (grant_valid),
      .grant_o          (grant),
      .grant_ready_i    (grant_ready),
      .read_slot_ok_i   ('1),
      .ctx_ret_i        (ctx_ret),
      .stage_ret_i      (stage_ret),
      .ctx_free_valid_i (ctx_free_valid),
      .ctx_free_pool_i  (ctx_free_pool),
      .sq_cqid_i        (sq_cqid),
      .sq_create_valid_i(sq_create_valid),
      .sq_create_qid_i  (sq_create_qid),
      .cq_cfg_valid_i   (cq_cfg_valid),
      .cq_cfg_i         (cq_cfg),
      .cq_head_valid_i  (cq_head_valid),
      .cq_head_i        (cq_head),
      .size_ret_valid_i (size_ret_valid),
      .size_ret_i       (size_ret),
      .drop_ret_valid_i (drop_ret_valid),
      .drop_ret_i       (drop_ret)
  );

  // HELPERS

  string phase;

  task automatic fail(input string msg);
    $display("ERROR %0t %s: %s", $time, phase, msg);
    errors++;
  endtask

  function automatic hnv_pool_e pool_of(input int q);
    if (q == 0) return PoolAdmin;
    if (wrr && sq_prio[q] == QprioUrgent) return PoolUrgent;
    return PoolNormal;
  endfunction

  function automatic int burst_of(input int q);
    int b;
    b = int'(sq_burst[q]);
    if (b > 3) b = 3;
    return 1 << b;
  endfunction

  function automatic int credit_of(input int c);
    return cq_entries[c] - cq_used[c] - cq_inflight[c];
  endfunction

  // CQ create and delete events as the queue state sends them, one per cycle.
  // The admin CQ keeps no credit, so the model leaves it out.
  task automatic cq_config(input int c, input bit on, input int entries);
    if (on && cq_inflight[c] != 0) fail($sformatf("CQ %0d created with SQEs in flight", c));
    if (!on && !cq_on[c]) return;
    cq_forget(c);
    cq_on[c] = on;
    cq_entries[c] = entries;
    cq_cfg_valid = 1'b1;
    cq_cfg = '{qid: QidW'(c), create: on, size: QPtrW'(entries)};
    @(negedge clk);
    cq_cfg_valid = 1'b0;
  endtask

  // Reinit and reset clear the CQ copies without an event.
  function automatic void cq_forget(input int c);
    cq_on[c] = 0;
    cq_entries[c] = 0;
    cq_used[c] = 0;
    cq_inflight[c] = 0;
  endfunction

  // An SQ moves to another CQ only by a delete and a create, which the queue
  // state reports with an SQ create event.
  task automatic map_sq(input int q, input int c);
    cq_of[q] = c;
    sq_cqid[q] = QidW'(c);
    sq_create_valid = 1'b1;
    sq_create_qid = QidW'(q);
    @(negedge clk);
    sq_create_valid = 1'b0;
  endtask

  // I/O SQs never use the admin CQ.
  function automatic int io_cq(input int q, input bit random_map);
    if (q == 0) return 0;
    return random_map ? $urandom_range(1, NumCq - 1) : 1 + (q - 1) % (NumCq - 1);
  endfunction

  task automatic clear_model();
    foreach (pending[q]) begin
      pending[q] = 0;
      sq_inflight[q] = 0;
      sq_gone[q] = 0;
    end
    foreach (cq_used[c]) begin
      cq_used[c] = 0;
      cq_inflight[c] = 0;
      cq_stuck[c] = 0;
      cq_gain_cycle[c] = 0;
    end
    drops.delete();
    foreach (ctx_out[p]) begin
      ctx_out[p] = 0;
      stage_out[p] = 0;
      last_ret_ctx[p] = 0;
      last_ret_stage[p] = 0;
      prev_ret_ctx[p] = 0;
      prev_ret_stage[p] = 0;
    end
    stage_releases.delete();
    ctx_releases.delete();
    busy_left = 0;
    prev_valid = 0;
    prev_hs = 0;
    grants.delete();
  endtask

  // QUEUES, FETCHER AND CONTEXT TABLE MODELS

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      grant_ready <= 1'b0;
      ctx_ret <= '0;
      stage_ret <= '0;
      ctx_free_valid <= 1'b0;
      sq_ready <= '0;
      cq_head_valid <= 1'b0;
      size_ret_valid <= 1'b0;
      drop_ret_valid <= 1'b0;
    end else begin
      int ret_ctx  [NumPools];
      int ret_stage[NumPools];

      // Ledger of reservations, with returns as the arbiter counts them
      // The arbiter sized a new grant one edge ago, so the returns of that
      // edge and of this one are added after its sizing
      for (int p = 0; p < NumPools && !ctrl.reinit; p++) begin
        ctx_out[p] -= int'(ctx_ret[p]);
        stage_out[p] -= int'(stage_ret[p]);
        last_ret_ctx[p]   = prev_ret_ctx[p] + int'(ctx_ret[p]);
        last_ret_stage[p] = prev_ret_stage[p] + int'(stage_ret[p]);
        prev_ret_ctx[p]   = int'(ctx_ret[p]);
        prev_ret_stage[p] = int'(stage_ret[p]);
      end
      if (ctx_free_valid && !ctrl.reinit) begin
        ctx_out[ctx_free_pool]--;
        last_ret_ctx[ctx_free_pool]++;
        prev_ret_ctx[ctx_free_pool]++;
      end
      cq_head_valid  <= 1'b0;
      size_ret_valid <= 1'b0;
      drop_ret_valid <= 1'b0;

      // A newly loaded grant
      if (grant_valid && (!prev_valid || prev_hs) && !ctrl.reinit) begin
        int q;
        int exp_count;
        hnv_pool_e p;
        q = int'(grant.qid);
        p = pool_of(q);
        if (!wrr && p == PoolNormal && grant.pool == PoolUrgent) begin
          p = PoolUrgent;
          lent_grants++;
        end
        if (pending[q] == 0 && cycle > quiet_until) begin
          fail($sformatf("grant of queue %0d with nothing posted", q));
        end
        if (grant.pool != p) fail("grant pool");
        exp_count = burst_of(q);
        if (grant.count == 0 || int'(grant.count) > exp_count) fail("grant count out of range");

        // CQ slots: the model credit can only run ahead of the arbiter's.
        // The admin SQ is not gated by CQ credit.
        if (q == 0) begin
          admin_grants++;
        end else if (!cq_on[cq_of[q]]) begin
          fail($sformatf("grant of SQ %0d whose CQ %0d does not exist", q, cq_of[q]));
        end else if (int'(grant.count) > credit_of(cq_of[q])) begin
          fail($sformatf(
               "grant of %0d to SQ %0d, CQ %0d has credit %0d",
               grant.count,
               q,
               cq_of[q],
               credit_of(
                   cq_of[q]
               )
               ));
        end
        if (q != 0 && int'(grant.count) < exp_count && credit_of(cq_of[q]) < exp_count) begin
          credit_grants++;
        end
        if (q != 0) cq_inflight[cq_of[q]] += int'(grant.count);
        sq_inflight[q] += int'(grant.count);
        if (sq_gone[q] && cycle > quiet_until) fail($sformatf("grant of deleted SQ %0d", q));
        if (cq_used[cq_of[q]] + cq_inflight[cq_of[q]] > cq_peak[cq_of[q]]) begin
          cq_peak[cq_of[q]] = cq_used[cq_of[q]] + cq_inflight[cq_of[q]];
        end
        if (q == StuckSq) stuck_grants++;
        else other_grants++;

        ctx_out[p] += int'(grant.count);
        stage_out[p] += int'(grant.count);
        if (ctx_out[p] > PoolSizeCtx[p] || stage_out[p] > PoolSizeStage[p]) begin
          fail($sformatf(
               "pool %0d overbooked: contexts %0d staging %0d", p, ctx_out[p], stage_out[p]));
        end
        if (int'(grant.count) < exp_count &&
            PoolSizeCtx[p] - ctx_out[p] > last_ret_ctx[p] &&
            PoolSizeStage[p] - stage_out[p] > last_ret_stage[p] &&
            (q == 0 || credit_of(
                cq_of[q]
            ) + int'(grant.count) >= exp_count &&
                cycle > cq_gain_cycle[cq_of[q]] + CreditLag)) begin
          fail($sformatf(
               "grant of %0d below burst %0d with the pool not short", grant.count, exp_count));
        end
        grants.push_back(q);
        if (urgent_armed && q == urgent_qid) begin
          int wait_cycles;
          wait_cycles  = int'(cycle - urgent_start);
          urgent_armed = 0;
          urgent_samples++;
          if (wait_cycles > urgent_worst) urgent_worst = wait_cycles;
        end
      end
      prev_valid = grant_valid;
      prev_hs = grant_valid && grant_ready;

      foreach (ret_ctx[p]) begin
        ret_ctx[p]   = 0;
        ret_stage[p] = 0;
      end

      // Fetcher: one grant at a time, fetch pointer advanced before ready.
      // It is reinitialized together with the arbiter.
      if (ctrl.reinit) begin
        busy_left = 0;
        grant_ready <= 1'b1;
      end else if (grant_valid && grant_ready) begin
        taken = grant;
        busy_left = $urandom_range(fetch_min, fetch_max);
        grant_ready <= 1'b0;
      end else if (busy_left > 1) begin
        busy_left--;
      end else if (busy_left == 1) begin
        int q;
        int n;
        busy_left = 0;
        q = int'(taken.qid);
        n = pending[q] < int'(taken.count) ? pending[q] : int'(taken.count);
        pending[q] -= n;
        ret_ctx[taken.pool] += int'(taken.count) - n;
        ret_stage[taken.pool] += int'(taken.count) - n;
        if (int'(taken.count) > n) begin
          size_ret_valid <= 1'b1;
          size_ret <= '{qid: QidW'(q), count: SqeBurstW'(int'(taken.count) - n)};
          if (q != 0) cq_inflight[cq_of[q]] -= int'(taken.count) - n;
          sq_inflight[q] -= int'(taken.count) - n;
          cq_gain_cycle[cq_of[q]] = cycle;
        end
        // A read that fails gives its SQEs back when its beats drain
        if (n != 0 && $urandom_range(99) < drop_pct) begin
          drops.push_back('{due: cycle + longint'($urandom_range(1, 30)), pool: taken.pool,
                          qid: q, count: n});
        end else if (n != 0) begin
          stage_releases.push_back('{due: cycle + longint'($urandom_range(2, 20)),
                                   pool: taken.pool, count: n, cq: cq_of[q], sq: q});
          for (int i = 0; i < n; i++) begin
            int life;
            life = (taken.pool == PoolNormal) ? $urandom_range(life_min, life_max) :
                $urandom_range(20, 400);
            ctx_releases.push_back('{due: cycle + longint'(life), pool: taken.pool, count: 1,
                                   cq: cq_of[q], sq: q});
          end
        end
        grant_ready <= 1'b1;
      end else begin
        grant_ready <= 1'b1;
      end

      // A dropped read ends at its last beat and has at least two, so drops
      // are never on consecutive cycles
      if (drops.size() != 0 && drops[0].due <= cycle && cycle > last_drop + 1) begin
        drop_t d;
        d = drops.pop_front();
        last_drop = cycle;
        ret_ctx[d.pool] += d.count;
        ret_stage[d.pool] += d.count;
        if (!sq_gone[d.qid]) pending[d.qid] += d.count;
        drop_ret_valid <= 1'b1;
        drop_ret <= '{qid: QidW'(d.qid), count: SqeBurstW'(d.count)};
        if (d.qid != 0) cq_inflight[cq_of[d.qid]] -= d.count;
        sq_inflight[d.qid] -= d.count;
        cq_gain_cycle[cq_of[d.qid]] = cycle;
      end

      // Parser takes staged SQEs
      if (stage_releases.size() != 0 && stage_releases[0].due <= cycle) begin
        release_t r;
        r = stage_releases.pop_front();
        ret_stage[r.pool] += r.count;
      end

      // Contexts come back one per cycle, in any order, each once its CQE
      // has found a free slot
      ctx_free_valid <= 1'b0;
      foreach (ctx_releases[i]) begin
        if (ctx_releases[i].due <= cycle && (ctx_releases[i].sq == 0 ||
            cq_used[ctx_releases[i].cq] < cq_entries[ctx_releases[i].cq])) begin
          ctx_free_valid <= 1'b1;
          ctx_free_pool  <= ctx_releases[i].pool;
          if (ctx_releases[i].sq != 0) begin
            cq_used[ctx_releases[i].cq]++;
            cq_inflight[ctx_releases[i].cq]--;
          end
          sq_inflight[ctx_releases[i].sq]--;
          ctx_releases.delete(i);
          break;
        end
      end

      // Host releases CQ slots of one CQ per cycle
      begin
        int c;
        c = $urandom_range(NumQ - 1);
        for (int i = 0; i < NumQ && !(cq_on[c] && !cq_stuck[c] && cq_used[c] != 0); i++) begin
          c = (c + 1) % NumQ;
        end
        if (cq_on[c] && !cq_stuck[c] && cq_used[c] != 0 && $urandom_range(3) != 0) begin
          int k;
          k = $urandom_range(1, cq_used[c]);
          cq_used[c] -= k;
          cq_head_valid <= 1'b1;
          cq_head <= '{qid: QidW'(c), head: QPtrW'($urandom), freed: QPtrW'(k)};
          cq_gain_cycle[c] = cycle;
        end else if ($urandom_range(15) == 0) begin
          // Admin CQ head doorbells, which the credit ignores
          cq_head_valid <= 1'b1;
          cq_head <= '{qid: '0, head: QPtrW'($urandom), freed: QPtrW'($urandom_range(1, 7))};
        end
      end

      for (int c = 0; c < NumQ; c++) begin
        if (cq_inflight[c] < 0 || credit_of(c) < 0 || (cq_on[c] && credit_of(c) > cq_entries[c]))
          fail($sformatf("CQ %0d model: used %0d in flight %0d", c, cq_used[c], cq_inflight[c]));
      end

      for (int p = 0; p < NumPools; p++) begin
        ctx_ret[p]   <= CreditW'(ret_ctx[p]);
        stage_ret[p] <= CreditW'(ret_stage[p]);
      end

      // Host doorbells, then the registered non-empty vector
      if (refill) begin
        for (int q = 0; q < NumQ; q++) begin
          if (q != urgent_qid && !sq_gone[q] && !((q == 0 || q == 77) && phase == "urgent") &&
              !(q == StuckSq && phase == "stuck CQ") && $urandom_range(
                  999
              ) < refill_pct) begin
            pending[q] += 1 + $urandom_range(9);
          end
        end
      end
      for (int q = 0; q < NumQ; q++) sq_ready[q] <= pending[q] != 0;
    end
  end

  // A grant that meets a slot return on its own CQ, seen between edges
  always @(negedge clk) begin
    if (rst_n && u_dut.charge && (cq_head_valid && cq_head.qid == u_dut.e_cqid_q ||
                                  u_dut.u_cq_credit.return_valid_q &&
                                  u_dut.u_cq_credit.return_cqid_q == u_dut.e_cqid_q)) begin
      meet_count++;
    end
    // A head event on the CQ of the charge one cycle before or after it
    if (rst_n && u_dut.charge && cq_head_valid && cq_head.qid == u_dut.e_cqid_q) head_meet_same++;
    if (rst_n && charge_before && cq_head_valid && cq_head.qid == charge_cqid_before) begin
      head_meet_after++;
    end
    if (rst_n && u_dut.charge && head_before && head_cqid_before == u_dut.e_cqid_q) begin
      head_meet_before++;
    end
    charge_before = rst_n && u_dut.charge;
    charge_cqid_before = u_dut.e_cqid_q;
    head_before = rst_n && cq_head_valid;
    head_cqid_before = cq_head.qid;
    if (rst_n && u_dut.miss) miss_count++;
  end

  // PHASES

  task automatic setup(input bit weighted, input int hpw, input int mpw, input int lpw);
    wrr = weighted;
    arb_cfg = '{hpw: 8'(hpw), mpw: 8'(mpw), lpw: 8'(lpw)};
  endtask

  task automatic settle();
    int timeout;
    refill = 0;
    foreach (pending[q]) pending[q] = 0;
    quiet_until = cycle + 20;
    timeout = 0;
    // A dropped read posts its SQEs again, so pending is part of the wait
    while ((grant_valid || busy_left != 0 || stage_releases.size() != 0 ||
            ctx_releases.size() != 0 || drops.size() != 0 || pending.sum() != 0) &&
           timeout < 200000) begin
      @(posedge clk);
      timeout++;
    end
    repeat (10) @(posedge clk);
    grants.delete();
    for (int c = 0; c < NumQ; c++) begin
      if (cq_inflight[c] != 0)
        fail($sformatf("CQ %0d: %0d SQEs still in flight", c, cq_inflight[c]));
    end
  endtask

  // Every CQ goes away for a few cycles and comes back with a new size
  task automatic recreate_cqs(input int small_cqs, input int small_max);
    @(negedge clk);
    for (int c = 0; c < NumQ; c++) cq_config(c, 1'b0, 0);
    repeat (3) @(negedge clk);
    for (int c = 0; c < NumCq; c++) begin
      cq_config(c, 1'b1, (c < small_cqs) ? $urandom_range(1, small_max) : $urandom_range(
                1000, Cfg.queue_entries_max - 1));
    end
    foreach (cq_peak[c]) cq_peak[c] = 0;
  endtask

  task automatic map_all(input bit random_map);
    @(negedge clk);
    for (int q = 0; q < NumQ; q++) map_sq(q, io_cq(q, random_map));
  endtask

  // Round robin over every queue, pools never short
  task automatic phase_round_robin();
    setup(1'b0, 0, 0, 0);
    for (int q = 0; q < NumQ; q++) begin
      sq_prio[q]  = hnv_qprio_e'($urandom_range(3));
      sq_burst[q] = 3'($urandom_range(7));
      pending[q]  = 1000000;
    end
    life_min = 5;
    life_max = 20;
    while (grants.size() < 3 * NumQ) @(posedge clk);
    for (int i = 1; i < grants.size(); i++) begin
      if (grants[i] != (grants[i-1] + 1) % NumQ) begin
        fail($sformatf("round robin: %0d after %0d", grants[i], grants[i-1]));
        break;
      end
    end
    settle();
  endtask

  // Class pattern per round, and round robin by QID inside each class over
  // the SQs that have a class
  task automatic check_turns(input int class_of_q[NumQ], input int hpw, input int mpw,
                             input int lpw);
    int last_in_class[4];
    string pattern;
    string expected;
    expected = "";
    for (int i = 0; i <= hpw; i++) expected = {expected, "H"};
    for (int i = 0; i <= mpw; i++) expected = {expected, "M"};
    for (int i = 0; i <= lpw; i++) expected = {expected, "L"};
    pattern = "";
    foreach (last_in_class[c]) last_in_class[c] = -1;
    foreach (grants[i]) begin
      int c;
      c = class_of_q[grants[i]];
      if (c == 0) begin
        fail($sformatf("grant of SQ %0d outside the loaded classes", grants[i]));
        continue;
      end
      pattern = {pattern, c == 1 ? "H" : c == 2 ? "M" : "L"};
      if (last_in_class[c] >= 0) begin
        int next;
        next = last_in_class[c];
        do next = (next + 1) % NumQ; while (class_of_q[next] != c);
        if (grants[i] != next)
          fail($sformatf("class %0d: %0d after %0d", c, grants[i], last_in_class[c]));
      end
      last_in_class[c] = grants[i];
    end
    // The first grants may start inside a round
    begin
      int start;
      int bad;
      start = 0;
      while (start < pattern.len() && pattern.substr(
          start, start + expected.len() - 1
      ) != expected)
      start++;
      bad = 0;
      for (int i = start; i + expected.len() <= pattern.len(); i += expected.len()) begin
        if (pattern.substr(i, i + expected.len() - 1) != expected) bad++;
      end
      if (start > expected.len() || bad != 0) begin
        fail($sformatf("weighted pattern %s, expected rounds of %s", pattern.substr(0, 60), expected
             ));
      end
    end
  endtask

  // Round robin lends the urgent reserve to I/O SQs, so every context but the
  // admin reserve can be in use at once
  task automatic phase_rr_capacity();
    int peak;
    setup(1'b0, 0, 0, 0);
    for (int q = 1; q < NumQ; q++) begin
      sq_prio[q]  = hnv_qprio_e'($urandom_range(3));
      sq_burst[q] = 3'($urandom_range(7));
    end
    refill = 1;
    refill_pct = 100;
    fetch_min = 1;
    fetch_max = 6;
    life_min = 20000;
    life_max = 40000;
    lent_grants = 0;
    peak = 0;
    repeat (8000) begin
      @(posedge clk);
      if (ctx_out[PoolNormal] + ctx_out[PoolUrgent] > peak) begin
        peak = ctx_out[PoolNormal] + ctx_out[PoolUrgent];
      end
    end
    $display("round robin capacity: %0d I/O contexts in use at the peak, %0d grants lent", peak,
             lent_grants);
    if (peak != PoolSizeCtx[PoolNormal] + PoolSizeCtx[PoolUrgent]) begin
      fail("round robin did not use the urgent reserve");
    end
    settle();
    fetch_min = 3;
    fetch_max = 3;
    life_min  = 5;
    life_max  = 20;
  endtask

  // Weighted classes over every I/O queue
  task automatic phase_weighted(input int hpw, input int mpw, input int lpw);
    int class_of_q[NumQ];
    setup(1'b1, hpw, mpw, lpw);
    class_of_q[0] = 0;
    for (int q = 1; q < NumQ; q++) begin
      sq_prio[q] = hnv_qprio_e'(1 + $urandom_range(2));
      sq_burst[q] = 3'd0;
      pending[q] = 1000000;
      class_of_q[q] = int'(sq_prio[q]);
    end
    life_min = 5;
    life_max = 20;
    while (grants.size() < 400) @(posedge clk);
    check_turns(class_of_q, hpw, mpw, lpw);
    settle();
  endtask

  // Classes of one, two and three SQs keep their whole turns while their SQs
  // wait out their own recent grants
  task automatic phase_weighted_few(input int hpw, input int mpw, input int lpw);
    int class_of_q[NumQ];
    int members[$];
    setup(1'b1, hpw, mpw, lpw);
    foreach (class_of_q[q]) class_of_q[q] = 0;
    members = '{5, 17, 40, 3, 60, 100};
    foreach (members[i]) begin
      int c;
      c = (i == 0) ? 1 : (i < 3) ? 2 : 3;
      sq_prio[members[i]] = hnv_qprio_e'(c);
      sq_burst[members[i]] = 3'd0;
      pending[members[i]] = 1000000;
      class_of_q[members[i]] = c;
    end
    fetch_min = 6;
    fetch_max = 12;
    life_min  = 5;
    life_max  = 20;
    while (grants.size() < 300) @(posedge clk);
    check_turns(class_of_q, hpw, mpw, lpw);
    settle();
    fetch_min = 3;
    fetch_max = 3;
  endtask

  // Random load with pools running short, then an urgent queue under full load
  task automatic phase_random();
    map_all(1'b1);
    recreate_cqs(6, 24);
    drop_pct = 5;
    credit_grants = 0;
    setup(1'b1, $urandom_range(7), $urandom_range(7), $urandom_range(7));
    for (int q = 1; q < NumQ; q++) begin
      sq_prio[q]  = hnv_qprio_e'($urandom_range(3));
      sq_burst[q] = 3'($urandom_range(7));
    end
    urgent_qid = -1;
    refill = 1;
    refill_pct = 20;
    fetch_min = 1;
    fetch_max = 12;
    life_min = 50;
    life_max = 3000;
    repeat (20000) @(posedge clk);
    settle();
    drop_pct = 0;
    for (int c = 0; c < NumQ; c++) begin
      if (cq_on[c] && cq_peak[c] > cq_entries[c]) fail($sformatf("CQ %0d overbooked", c));
    end
    $display("random: %0d grants cut short by a CQ credit", credit_grants);
    if (credit_grants == 0) fail("no grant was limited by a CQ credit");
    map_all(1'b0);
    recreate_cqs(0, 0);
  endtask

  // One CQ that the host never services must not stop the other queues
  task automatic phase_stuck();
    int held;
    setup(1'b0, 0, 0, 0);
    @(negedge clk);
    for (int q = 0; q < NumQ; q++) begin
      sq_prio[q]  = hnv_qprio_e'($urandom_range(3));
      sq_burst[q] = 3'($urandom_range(7));
      map_sq(q, (q == StuckSq) ? StuckCq : (io_cq(q, 0) == StuckCq) ? StuckCq + 1 : io_cq(q, 0));
    end
    cq_config(StuckCq, 1'b0, 0);
    cq_stuck[StuckCq] = 1;
    refill = 1;
    refill_pct = 20;
    fetch_min = 1;
    fetch_max = 8;
    life_min = 50;
    life_max = 400;
    // Eight per grant, so the stuck SQ fills its CQ within the window below
    sq_burst[StuckSq] = 3'd3;
    pending[StuckSq] = 1063;
    stuck_grants = 0;
    repeat (500) @(posedge clk);
    if (stuck_grants != 0) fail("grant of an SQ whose CQ does not exist");

    // 64-entry CQ, never serviced
    @(negedge clk);
    cq_config(StuckCq, 1'b1, 63);
    cq_peak[StuckCq] = 0;
    repeat (4000) @(posedge clk);
    other_grants = 0;
    repeat (4000) @(posedge clk);
    held = cq_used[StuckCq] + cq_inflight[StuckCq];
    $display(
        "stuck CQ: %0d slots held, %0d grants to SQ %0d, %0d grants to other SQs in 4000 cycles",
        held, stuck_grants, StuckSq, other_grants);
    if (cq_peak[StuckCq] > 63) fail("stuck CQ overbooked");
    if (held != 63) fail("stuck CQ did not fill");
    if (other_grants < 200) fail("other queues stopped behind the stuck CQ");

    // The host comes back
    cq_stuck[StuckCq] = 0;
    begin
      int timeout;
      timeout = 0;
      while (pending[StuckSq] != 0 && timeout < 200000) begin
        @(posedge clk);
        timeout++;
      end
      if (pending[StuckSq] != 0) fail("stuck SQ did not drain");
    end
    settle();

    // Delete the CQ, then create it again with 8 entries
    @(negedge clk);
    cq_config(StuckCq, 1'b0, 0);
    pending[StuckSq] = 50;
    stuck_grants = 0;
    refill = 1;
    repeat (500) @(posedge clk);
    if (stuck_grants != 0) fail("grant of an SQ whose CQ was deleted");
    @(negedge clk);
    cq_stuck[StuckCq] = 1;
    cq_config(StuckCq, 1'b1, 7);
    cq_peak[StuckCq] = 0;
    repeat (3000) @(posedge clk);
    if (cq_peak[StuckCq] != 7) fail($sformatf("recreated CQ reached %0d of 7", cq_peak[StuckCq]));
    cq_stuck[StuckCq] = 0;
    while (pending[StuckSq] != 0) @(posedge clk);
    settle();
    map_all(1'b0);
  endtask

  // Grants and slot returns meet on two small CQs that every SQ shares
  task automatic phase_credit_meet();
    setup(1'b0, 0, 0, 0);
    @(negedge clk);
    for (int c = 0; c < NumQ; c++) cq_config(c, 1'b0, 0);
    repeat (3) @(negedge clk);
    cq_config(1, 1'b1, 3);
    cq_config(2, 1'b1, 4);
    for (int q = 0; q < NumQ; q++) begin
      map_sq(q, q == 0 ? 0 : 1 + q % 2);
      sq_burst[q] = 3'($urandom_range(3));
    end
    foreach (cq_peak[c]) cq_peak[c] = 0;
    meet_count = 0;
    refill = 1;
    refill_pct = 50;
    fetch_min = 1;
    fetch_max = 4;
    life_min = 1;
    life_max = 12;
    drop_pct = 10;
    repeat (20000) @(posedge clk);
    settle();
    drop_pct = 0;
    if (cq_peak[1] > 3 || cq_peak[2] > 4) fail("small CQ overbooked");
    $display(
        "credit meet: %0d charges met a slot return, head events in the same cycle %0d, before %0d, after %0d",
        meet_count, head_meet_same, head_meet_before, head_meet_after);
    if (meet_count < 20) fail("too few grants met a slot return");
    if (head_meet_same == 0 || head_meet_before == 0 || head_meet_after == 0) begin
      fail("a charge never met a head event of its CQ in one of the three cycles");
    end
    map_all(1'b0);
    recreate_cqs(0, 0);
  endtask

  // SQs, and sometimes their CQ, are deleted and created again on other CQs
  // while the rest keep running
  task automatic phase_map_churn();
    setup(1'b1, 2, 1, 0);
    for (int q = 1; q < NumQ; q++) begin
      sq_prio[q]  = hnv_qprio_e'($urandom_range(3));
      sq_burst[q] = 3'($urandom_range(7));
    end
    refill = 1;
    refill_pct = 30;
    fetch_min = 1;
    fetch_max = 10;
    life_min = 20;
    life_max = 600;
    miss_count = 0;
    for (int round = 0; round < 40; round++) begin
      int victims [$];
      int c;
      int timeout;
      bit cq_too;
      c = $urandom_range(1, NumCq - 1);
      cq_too = round % 3 == 0;
      repeat ($urandom_range(50, 400)) @(posedge clk);
      @(negedge clk);
      for (int q = 0; q < NumQ; q++) begin
        if (cq_of[q] == c && (cq_too || victims.size() == 0)) victims.push_back(q);
      end
      foreach (victims[i]) begin
        sq_gone[victims[i]] = 1;
        pending[victims[i]] = 0;
      end
      quiet_until = cycle + 20;

      // A grant loaded before the deletion may still be fetched, and queue
      // commands are 32 cycles apart
      repeat (32) @(negedge clk);
      timeout = 0;
      while (timeout < 50000) begin
        int left;
        left = 0;
        foreach (victims[i]) left += sq_inflight[victims[i]];
        if (left == 0) break;
        @(negedge clk);
        timeout++;
      end
      if (timeout == 50000) fail($sformatf("SQs of CQ %0d did not drain", c));
      if (cq_too) begin
        cq_config(c, 1'b0, 0);
        repeat ($urandom_range(1, 4)) @(negedge clk);
        cq_config(c, 1'b1, $urandom_range(1, 64));
        cq_peak[c] = 0;
      end
      foreach (victims[i]) begin
        map_sq(victims[i], $urandom_range(1, NumCq - 1));
        if (victims[i] != 0) sq_prio[victims[i]] = hnv_qprio_e'($urandom_range(3));
      end
      repeat ($urandom_range(0, 5)) @(negedge clk);
      foreach (victims[i]) sq_gone[victims[i]] = 0;
    end
    settle();
    for (int c = 0; c < NumQ; c++) begin
      if (cq_on[c] && cq_peak[c] > cq_entries[c]) fail($sformatf("CQ %0d overbooked", c));
    end
    $display("map churn: %0d candidates refused for CQ credit", miss_count);
    map_all(1'b0);
    recreate_cqs(0, 0);
  endtask

  // Grants of one SQ seen so far
  function automatic int grants_of(input int q);
    int count;
    count = 0;
    foreach (grants[i]) if (grants[i] == q) count++;
    return count;
  endfunction

  task automatic wait_grants(input int q, input int count, input int limit, input string what);
    int waited;
    waited = 0;
    while (grants_of(
        q
    ) < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (grants_of(q) < count) begin
      fail($sformatf("%s: %0d of %0d grants of SQ %0d", what, grants_of(q), count, q));
    end
  endtask

  // The one credit of a CQ is taken by a grant whose read fails, whose read
  // is cut short, or which is cancelled by the SQ's deletion. Each time the
  // credit must come back and the SQ must be granted again.
  task automatic phase_credit_returns();
    localparam int Sq = 33;
    localparam int Cq = 20;
    setup(1'b0, 0, 0, 0);
    refill = 0;
    fetch_min = 3;
    fetch_max = 3;
    life_min = 5;
    life_max = 20;
    @(negedge clk);
    map_sq(Sq, Cq);
    cq_config(Cq, 1'b1, 1);
    sq_burst[Sq] = 3'd3;
    grants.delete();

    // Read errors: every read drops, so each grant waits for the drain
    drop_pct = 100;
    pending[Sq] = 1;
    wait_grants(Sq, 4, 4000, "read error return");
    drop_pct = 0;
    settle();

    // Cut read: eight reserved, one posted
    @(negedge clk);
    cq_config(Cq, 1'b0, 0);
    cq_config(Cq, 1'b1, 8);
    grants.delete();
    pending[Sq] = 1;
    wait_grants(Sq, 1, 1000, "cut read");
    repeat (40) @(posedge clk);
    pending[Sq] += 7;
    while (pending[Sq] != 0 && grants.size() < 20) @(posedge clk);
    if (pending[Sq] != 0) fail("cut read: unused slots did not return");
    settle();

    // Grant cancelled by the deletion of its SQ
    @(negedge clk);
    cq_config(Cq, 1'b0, 0);
    cq_config(Cq, 1'b1, 1);
    grants.delete();
    fetch_min   = 20;
    fetch_max   = 20;
    pending[Sq] = 1;
    wait_grants(Sq, 1, 1000, "cancel");
    sq_gone[Sq] = 1;
    pending[Sq] = 0;
    quiet_until = cycle + 40;
    while (busy_left != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    sq_gone[Sq] = 0;
    pending[Sq] = 1;
    wait_grants(Sq, 2, 1000, "return of a cancelled grant");
    fetch_min = 3;
    fetch_max = 3;
    settle();
    @(negedge clk);
    cq_config(Cq, 1'b0, 0);
    map_sq(Sq, io_cq(Sq, 0));
  endtask

  // Admin and urgent doorbells under full weighted load
  task automatic phase_urgent(input bit exhaust);
    setup(1'b1, 3, 2, 1);
    for (int q = 1; q < NumQ; q++) begin
      sq_prio[q]  = (q == 77) ? QprioUrgent : hnv_qprio_e'(1 + $urandom_range(2));
      sq_burst[q] = 3'd3;
    end
    refill = 1;
    refill_pct = 100;
    fetch_min = 6;
    fetch_max = 10;
    life_min = exhaust ? 20000 : 50;
    life_max = exhaust ? 40000 : 400;
    urgent_worst = 0;
    urgent_samples = 0;
    urgent_qid = 77;
    repeat (4000) @(posedge clk);
    for (int i = 0; i < 60; i++) begin
      urgent_qid = (i % 3 == 0) ? 0 : 77;
      repeat ($urandom_range(30, 300)) @(posedge clk);
      if (exhaust && ctx_out[PoolNormal] < PoolSizeCtx[PoolNormal] - 8) begin
        fail("normal contexts not exhausted");
      end
      @(negedge clk);
      pending[urgent_qid] += 1;
      urgent_start = cycle + 1;
      urgent_armed = 1;
      while (urgent_armed) @(posedge clk);
    end
    $display("admin and urgent grant latency, normal contexts %s: worst %0d cycles over %0d",
             exhaust ? "exhausted" : "free", urgent_worst, urgent_samples);
    if (urgent_worst > UrgentBound) fail("urgent grant too late");
    urgent_qid = -1;
    settle();
  endtask

  initial begin
    errors = 0;
    phase = "start";
    cycle = 0;
    quiet_until = 0;
    refill = 0;
    refill_pct = 0;
    fetch_min = 3;
    fetch_max = 3;
    life_min = 5;
    life_max = 20;
    urgent_qid = -1;
    urgent_armed = 0;
    ctrl = '0;
    sq_prio = '0;
    sq_burst = '0;
    ctx_free_pool = PoolAdmin;
    drop_pct = 0;
    last_drop = 0;
    meet_count = 0;
    miss_count = 0;
    lent_grants = 0;
    sq_cqid = '0;
    sq_create_valid = 1'b0;
    sq_create_qid = '0;
    cq_cfg_valid = 1'b0;
    cq_cfg = '0;
    cq_head = '0;
    size_ret = '0;
    drop_ret = '0;
    head_meet_same = 0;
    head_meet_before = 0;
    head_meet_after = 0;
    admin_grants = 0;
    setup(1'b0, 0, 0, 0);
    clear_model();
    for (int c = 0; c < NumQ; c++) cq_forget(c);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ctrl.enabled <= 1'b1;
    repeat (2) @(negedge clk);
    for (int q = 0; q < NumQ; q++) map_sq(q, io_cq(q, 0));
    for (int c = 0; c < NumCq; c++) cq_config(c, 1'b1, Cfg.queue_entries_max - 1);
    repeat (2) @(posedge clk);

    phase = "round robin";
    phase_round_robin();
    phase = "round robin capacity";
    phase_rr_capacity();
    phase = "weighted";
    phase_weighted(3, 1, 0);
    phase_weighted(0, 2, 5);
    phase_weighted_few(3, 1, 2);
    phase_weighted_few(0, 4, 0);
    phase = "random";
    phase_random();
    phase = "stuck CQ";
    phase_stuck();
    phase = "credit meet";
    phase_credit_meet();
    phase = "map churn";
    phase_map_churn();
    phase = "credit returns";
    phase_credit_returns();
    phase = "urgent";
    phase_urgent(1'b1);
    phase_urgent(1'b0);
    phase = "reinit";

    // Reinit in mid-traffic: every pool is full again, traffic right after
    refill = 1;
    refill_pct = 50;
    fetch_min = 1;
    fetch_max = 8;
    life_min = 50;
    life_max = 500;
    repeat (3000) @(posedge clk);
    @(negedge clk);
    refill = 0;
    clear_model();
    ctrl.reinit = 1'b1;
    for (int c = 0; c < NumQ; c++) cq_forget(c);
    @(negedge clk);
    ctrl.reinit = 1'b0;
    if (grant_valid) fail("grant valid after reinit");
    refill = 1;
    repeat (2) @(negedge clk);
    for (int c = 0; c < NumCq; c++)
    cq_config(c, 1'b1, $urandom_range(1, Cfg.queue_entries_max - 1));
    repeat (3000) @(posedge clk);
    settle();

    // Reset in mid-traffic
    phase  = "reset";
    refill = 1;
    repeat (3000) @(posedge clk);
    @(negedge clk);
    refill = 0;
    clear_model();
    rst_n = 1'b0;
    for (int c = 0; c < NumQ; c++) cq_forget(c);
    repeat (2) @(negedge clk);
    rst_n  = 1'b1;
    refill = 1;
    @(negedge clk);
    for (int c = 0; c < NumCq; c++)
    cq_config(c, 1'b1, $urandom_range(1, Cfg.queue_entries_max - 1));
    repeat (3000) @(posedge clk);
    settle();
    for (int p = 0; p < NumPools; p++) begin
      if (ctx_out[p] != 0 || stage_out[p] != 0) fail($sformatf("pool %0d not returned", p));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
