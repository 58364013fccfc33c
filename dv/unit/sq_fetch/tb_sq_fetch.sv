// SQ fetcher against queue, host memory and parser models, with read errors and resets.
module tb_sq_fetch;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int NumActive = 8;
  localparam int MaxEntries = 80;
  localparam int ErrorPct = 3;
  localparam int Watchdog = 400000;
  localparam int GrantWaitLimit = 40;  // longest wait without a host read return
  localparam longint Forever = 64'h7fff_ffff_ffff_ffff;

  typedef struct {
    int qid;
    int slot;
    int count;
    int err_beat;
    logic [1:0] err_resp;
    longint ready_cycle;
    longint err_cycle;  // the failing beat is not sent before this cycle
  } host_read_t;

  typedef struct {
    int slot;
    int gen;
  } posted_t;

  // Port events of the second grant of one SQ, in cycles, -1 until seen
  typedef struct {
    longint grant;
    longint lookup;
    longint info;
    longint sized;
    longint ar_valid;
    longint ar_taken;
    longint advance;
    longint halt;
    longint error;  // first error beat of the read before it
    int read_count;
    int returned;
  } trace_t;

  // Where the error beat lands, by the last event of the grant before it
  typedef enum int {
    LandBefore,
    LandGrant,
    LandLookup,
    LandInfo,
    LandSized,
    LandArWait,
    LandArTaken,
    LandAdvance,
    LandCount
  } landing_e;

  logic clk;
  logic rst_n;
  hnv_ctrl_t ctrl;

  logic grant_valid;
  hnv_grant_t grant;
  logic grant_ready;
  logic [NumPools-1:0] read_slot_ok;
  logic sq_lookup_valid;
  logic [QidW-1:0] sq_lookup_qid;
  logic sq_info_valid;
  hnv_sq_info_t sq_info;
  logic fetch_adv_valid;
  hnv_sq_adv_t fetch_adv;
  logic head_adv_valid;
  hnv_sq_adv_t head_adv;
  logic sq_halt_valid;
  hnv_sq_halt_t sq_halt;
  logic [NumQueuesMax-1:0] sq_drop_busy;
  logic [NumPools-1:0][CreditW-1:0] ctx_ret;
  logic [NumPools-1:0][CreditW-1:0] stage_ret;
  logic size_ret_valid;
  hnv_sq_adv_t size_ret;
  logic sq_count_inc_valid;
  hnv_sq_adv_t sq_count_inc;
  logic sq_count_dec_valid;
  hnv_sq_adv_t sq_count_dec;
  logic ar_valid;
  hnv_host_ax_t ar;
  logic ar_ready;
  logic r_valid;
  hnv_host_r_t r;
  logic r_ready;
  logic sqe_valid;
  hnv_staged_sqe_t sqe;
  logic sqe_ready;
  logic evt_valid;
  hnv_event_t evt;
  logic evt_ready;
  logic idle;

  // MODEL STATE
  int active_qids[NumActive] = '{0, 3, 17, 64, 100, 127, 128, 42};
  int size[NumQueuesMax];  // entries minus one
  int tail[NumQueuesMax];
  int fetch_ptr[NumQueuesMax];
  int head[NumQueuesMax];
  bit halted[NumQueuesMax];
  int resume_wait[NumQueuesMax];
  hnv_pool_e pool_of[NumQueuesMax];
  int gen[NumQueuesMax][MaxEntries];
  posted_t posted[NumQueuesMax][$];
  int delivered[NumQueuesMax];
  int count_net[NumQueuesMax];
  int granted_sq[NumQueuesMax];  // CQ slots taken by grants
  int size_back[NumQueuesMax];
  int dec_total[NumQueuesMax];
  int size_returns;
  host_read_t host_reads[$];
  int beat;
  longint cycle;

  int stage_free[NumPools];
  longint granted[NumPools];
  longint ctx_back[NumPools];
  longint stage_back[NumPools];
  longint delivered_pool[NumPools];
  int halts_seen;
  int stale_advances;
  int events_seen;
  int events_expected[$];
  int reads_issued;
  int max_outstanding;
  int double_drops;
  int errors_injected;
  int zero_grants;
  int end_limited;
  int page_limited;
  int errors;

  // knobs
  string test_name;
  bit posting;
  bit granting;
  int stall_pct;
  int max_latency;
  int error_pct;
  bit hold_reads;  // host reads wait until the test releases them
  bit ar_hold;

  // directed grants and their trace
  bit grant_request;
  int request_qid;
  int request_count;
  bit trace_on;
  int trace_qid;
  trace_t trace;

  // grant bookkeeping
  int grant_qid_busy;
  int grant_count_busy;
  bit busy_seen;
  int settle_qid;
  int settle_left;
  bit info_pending;
  int lookup_delay[$];
  int exp_qid;
  int exp_count;
  longint exp_addr;
  bit exp_ar;
  bit exp_drop_seen;
  int exp_lookup_qid;
  int grant_wait;

  // read slot bookkeeping
  hnv_pool_e read_pools[$];  // pools of reads issued and not yet returned
  bit fetch_busy;  // a grant is being fetched
  hnv_pool_e fetch_pool;

  // CLOCK AND DUT
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hnv_sq_fetch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .grant_valid_i       (grant_valid),
      .grant_i             (grant),
      .grant_ready_o       (grant_ready),
      .read_slot_ok_o      (read_slot_ok),
      .sq_lookup_valid_o   (sq_lookup_valid),
      .sq_lookup_qid_o     (sq_lookup_qid),
      .sq_info_valid_i     (sq_info_valid),
      .sq_info_i           (sq_info),
      .fetch_adv_valid_o   (fetch_adv_valid),
      .fetch_adv_o         (fetch_adv),
      .head_adv_valid_o    (head_adv_valid),
      .head_adv_o          (head_adv),
      .sq_halt_valid_o     (sq_halt_valid),
      .sq_halt_o           (sq_halt),
      .sq_drop_busy_o      (sq_drop_busy),
      .sq_grant_busy_o     (),
      .ctx_ret_o           (ctx_ret),
      .stage_ret_o         (stage_ret),
      .size_ret_valid_o    (size_ret_valid),
      .size_ret_o          (size_ret),
      .sq_count_inc_valid_o(sq_count_inc_valid),
      .sq_count_inc_o      (sq_count_inc),
      .sq_count_dec_valid_o(sq_count_dec_valid),
      .sq_count_dec_o      (sq_count_dec),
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

  // HELPERS

  function automatic longint base_of(input int qid);
    return (64'(qid) + 64'd1) << 20;
  endfunction

  function automatic logic [511:0] content(input int qid, input int slot, input int g);
    logic [511:0] c;
    c[31:0]  = {8'(qid), 8'h5a, 16'(slot)};
    c[63:32] = 32'(g);
    for (int i = 2; i < 16; i++) begin
      c[i*32+:32] = 32'(qid * 7919 + slot * 104729 + g * 1299709 + i * 15485863) ^ 32'h9e37_79b9;
    end
    return c;
  endfunction

  function automatic int ring(input int value, input int qid);
    return value % (size[qid] + 1);
  endfunction

  function automatic int used(input int qid);
    return ring(tail[qid] - head[qid] + size[qid] + 1, qid);
  endfunction

  function automatic int min2(input int a, input int b);
    return a < b ? a : b;
  endfunction

  task automatic fail(input string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endtask

  // The grant being fetched counts as one more read of its pool. Urgent and
  // normal grants leave one read slot to admin, normal grants one more to urgent.
  function automatic logic [NumPools-1:0] expected_slots();
    int total;
    int shared;
    int normal;
    logic [NumPools-1:0] ok;
    total  = read_pools.size() + int'(fetch_busy);
    shared = int'(fetch_busy && fetch_pool != PoolAdmin);
    normal = int'(fetch_busy && fetch_pool == PoolNormal);
    foreach (read_pools[i]) begin
      if (read_pools[i] != PoolAdmin) shared++;
      if (read_pools[i] == PoolNormal) normal++;
    end
    ok[PoolAdmin]  = total < Cfg.sqe_reads_out;
    ok[PoolUrgent] = ok[PoolAdmin] && shared < Cfg.sqe_reads_out - 1;
    ok[PoolNormal] = ok[PoolUrgent] && normal < Cfg.sqe_reads_out - 2;
    return ok;
  endfunction

  task automatic reset_model();
    foreach (active_qids[i]) begin
      int q;
      q = active_qids[i];
      size[q] = (i % 3 == 0) ? 9 + 7 * i : 63 + i;
      if (q == 64) size[q] = 79;
      tail[q] = 0;
      fetch_ptr[q] = 0;
      head[q] = 0;
      halted[q] = 0;
      resume_wait[q] = 0;
      pool_of[q] = (q == 0) ? PoolAdmin : (i % 3 == 1) ? PoolUrgent : PoolNormal;
      posted[q].delete();
      delivered[q]  = 0;
      count_net[q]  = 0;
      granted_sq[q] = 0;
      size_back[q]  = 0;
      dec_total[q]  = 0;
    end
    stage_free[PoolAdmin]  = Cfg.admin_stage;
    stage_free[PoolUrgent] = Cfg.urgent_stage;
    stage_free[PoolNormal] = Cfg.sqe_stage_entries - Cfg.admin_stage - Cfg.urgent_stage;
    foreach (granted[p]) begin
      granted[p] = 0;
      ctx_back[p] = 0;
      stage_back[p] = 0;
      delivered_pool[p] = 0;
    end
    host_reads.delete();
    events_expected.delete();
    lookup_delay.delete();
    beat = 0;
    grant_qid_busy = -1;
    busy_seen = 0;
    settle_left = 0;
    settle_qid = -1;
    exp_ar = 0;
    exp_lookup_qid = -1;
    grant_wait = 0;
    read_pools.delete();
    fetch_busy = 0;
  endtask

  // MODELS
  // One process runs every model so that their shared state updates in a
  // fixed order. DUT outputs are sampled before the edge, inputs are driven
  // with nonblocking assignments.

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      grant_valid <= 1'b0;
      ar_ready <= 1'b0;
      r_valid <= 1'b0;
      sqe_ready <= 1'b0;
      evt_ready <= 1'b0;
      sq_info_valid <= 1'b0;
    end else begin
      // Read slot hint
      // A sizing result shows the fetcher already back in idle or issuing.
      if (sq_count_inc_valid || size_ret_valid) fetch_busy = sq_count_inc_valid;
      if (read_slot_ok !== expected_slots()) begin
        fail($sformatf(
             "read slots %b, expected %b with %0d reads out",
             read_slot_ok,
             expected_slots(),
             read_pools.size()
             ));
      end
      if (grant_valid && grant_ready) begin
        fetch_busy = 1;
        fetch_pool = grant.pool;
      end
      if (ar_valid && ar_ready) begin
        read_pools.push_back(pool_of[int'(ar.addr>>20)-1]);
        fetch_busy = 0;
      end
      if (r_valid && r_ready && r.last) void'(read_pools.pop_front());
      if (ctrl.reinit) begin
        read_pools.delete();
        fetch_busy = 0;
      end

      // Host posts new SQEs
      if (posting && $urandom_range(3) == 0) begin
        int q;
        int free;
        int n;
        q = active_qids[$urandom_range(NumActive-1)];
        free = size[q] - used(q);
        n = min2(free, $urandom_range(12));
        for (int i = 0; i < n; i++) begin
          gen[q][tail[q]]++;
          posted[q].push_back('{slot: tail[q], gen: gen[q][tail[q]]});
          tail[q] = ring(tail[q] + 1, q);
        end
      end

      // Queue state: lookups answered two cycles later. A halted queue is
      // answered as empty, so the sizing of a grant that meets the halt
      // finds no SQE.
      sq_info_valid <= 1'b0;
      if (lookup_delay.size() != 0 && lookup_delay[0] == 1) begin
        int q;
        int avail;
        int count;
        void'(lookup_delay.pop_front());
        q = exp_lookup_qid;
        sq_info_valid <= 1'b1;
        sq_info <= '{
            qid: QidW'(q),
            base: base_of(q),
            size: QPtrW'(size[q]),
            tail: QPtrW'(halted[q] ? fetch_ptr[q] : tail[q]),
            fetch_ptr: QPtrW'(fetch_ptr[q])
        };
        avail = halted[q] ? 0 : ring(tail[q] - fetch_ptr[q] + size[q] + 1, q);
        count = min2(grant_count_busy, avail);
        if (size[q] + 1 - fetch_ptr[q] < count) end_limited++;
        count = min2(count, size[q] + 1 - fetch_ptr[q]);
        if (64 - fetch_ptr[q] % 64 < count) page_limited++;
        count = min2(count, 64 - fetch_ptr[q] % 64);
        exp_qid = q;
        exp_count = count;
        exp_addr = base_of(q) + 64 * fetch_ptr[q];
        exp_ar = count != 0 && !halted[q] && !sq_drop_busy[q] && !ctrl.stop;
        exp_drop_seen = 0;
        if (count == 0) zero_grants++;
      end
      foreach (lookup_delay[i]) lookup_delay[i]--;
      if (sq_lookup_valid) begin
        lookup_delay.push_back(1);
        exp_lookup_qid = int'(sq_lookup_qid);
        if (int'(sq_lookup_qid) != grant_qid_busy) fail("lookup of a queue not granted");
      end

      if (exp_ar && (sq_drop_busy[exp_qid] || ctrl.stop)) exp_drop_seen = 1;

      // The advance of a read sized before the halt of its queue may come
      // after the halt. No later read moves the pointer of a halted queue, so
      // it is dropped.
      if (fetch_adv_valid) begin
        int q;
        q = int'(fetch_adv.qid);
        if (halted[q]) stale_advances++;
        else fetch_ptr[q] = ring(fetch_ptr[q] + int'(fetch_adv.count), q);
      end
      if (head_adv_valid) begin
        int q;
        q = int'(head_adv.qid);
        head[q] = ring(head[q] + int'(head_adv.count), q);
      end
      if (sq_halt_valid) begin
        int q;
        q = int'(sq_halt.qid);
        if (int'(sq_halt.slot) != head[q]) fail("halt slot is not the head");
        halted[q] = 1;
        fetch_ptr[q] = int'(sq_halt.slot);
        resume_wait[q] = $urandom_range(200);
        halts_seen++;
        events_expected.push_back(int'({8'(q), 4'b0, 12'(sq_halt.slot)}));
      end
      foreach (active_qids[i]) begin
        int q;
        q = active_qids[i];
        if (halted[q] && !sq_drop_busy[q]) begin
          if (resume_wait[q] == 0) begin
            halted[q] = 0;
            // reported, then set to the head so that later cases still run
            if (fetch_ptr[q] != head[q]) begin
              fail($sformatf(
                   "queue %0d resumed with fetch pointer %0d and head %0d", q, fetch_ptr[q], head[q]
                   ));
              fetch_ptr[q] = head[q];
            end
          end else begin
            resume_wait[q]--;
          end
        end
      end

      if (sq_count_inc_valid) count_net[sq_count_inc.qid] += int'(sq_count_inc.count);
      if (sq_count_dec_valid) begin
        count_net[sq_count_dec.qid] -= int'(sq_count_dec.count);
        dec_total[sq_count_dec.qid] += int'(sq_count_dec.count);
      end

      // The sizing decision splits a grant into the SQEs read and the rest
      if (size_ret_valid || sq_count_inc_valid) begin
        int sized;
        int unused;
        sized  = sq_count_inc_valid ? int'(sq_count_inc.count) : 0;
        unused = size_ret_valid ? int'(size_ret.count) : 0;
        if ((size_ret_valid && int'(size_ret.qid) != grant_qid_busy) ||
            (sq_count_inc_valid && int'(sq_count_inc.qid) != grant_qid_busy)) begin
          fail("sizing result names a queue not granted");
        end
        if (sized + unused != grant_count_busy) begin
          fail($sformatf(
               "grant of %0d split into %0d read and %0d returned", grant_count_busy, sized, unused
               ));
        end
        if (size_ret_valid && unused == 0) fail("empty return");
        if (size_ret_valid) begin
          size_back[size_ret.qid] += unused;
          size_returns++;
        end
      end
      for (int p = 0; p < NumPools; p++) begin
        ctx_back[p] += longint'(ctx_ret[p]);
        stage_back[p] += longint'(stage_ret[p]);
        stage_free[p] += int'(stage_ret[p]);
      end

      // Arbiter: one grant at a time, a queue masked until the fetcher has
      // taken its next grant and three cycles have passed. A grant is loaded
      // only while its pool has a read slot.
      if (settle_left != 0) settle_left--;
      if (grant_qid_busy >= 0 && busy_seen && grant_ready) begin
        settle_qid = grant_qid_busy;
        settle_left = 3;
        grant_qid_busy = -1;
      end else if (grant_qid_busy >= 0) begin
        busy_seen = 1;
      end
      if (grant_valid && !grant_ready) begin
        grant_wait++;
        if (grant_wait == GrantWaitLimit + 1) fail("grant waits on a host read");
      end else begin
        grant_wait = 0;
      end
      if (grant_valid && grant_ready) begin
        granted[grant.pool] += longint'(grant.count);
        granted_sq[grant.qid] += int'(grant.count);
        grant_qid_busy = int'(grant.qid);
        grant_count_busy = int'(grant.count);
        busy_seen = 0;
        if (exp_ar && !exp_drop_seen) fail("grant taken while a read was still expected");
        exp_ar = 0;
        grant_valid <= 1'b0;
      end else if (!grant_valid && grant_request) begin
        grant_request = 0;
        stage_free[pool_of[request_qid]] -= request_count;
        grant_valid <= 1'b1;
        grant <= '{
            qid: QidW'(request_qid),
            pool: pool_of[request_qid],
            count: SqeBurstW'(request_count)
        };
      end else if (!grant_valid && granting && $urandom_range(99) >= stall_pct) begin
        int q;
        q = active_qids[$urandom_range(NumActive-1)];
        if (!halted[q] && q != grant_qid_busy && !(settle_left != 0 && q == settle_qid) &&
            (fetch_ptr[q] != tail[q] || $urandom_range(
                9
            ) == 0) && stage_free[pool_of[q]] != 0 && read_slot_ok[pool_of[q]]) begin
          int count;
          count = min2($urandom_range(1, 8), stage_free[pool_of[q]]);
          stage_free[pool_of[q]] -= count;
          grant_valid <= 1'b1;
          grant <= '{qid: QidW'(q), pool: pool_of[q], count: SqeBurstW'(count)};
        end
      end

      // Host AR
      if (ar_valid && ar_ready) begin
        host_read_t hr;
        int q;
        q = int'(ar.addr >> 20) - 1;
        if (!exp_ar) fail("unexpected AR");
        if (q != exp_qid || ar.addr != 64'(exp_addr) || int'(ar.len) != 2 * exp_count - 1 ||
            ar.id != HostIdSqe || ar.size != 3'd5 || ar.burst != 2'b01) begin
          fail($sformatf(
               "AR addr %h len %0d, expected %h len %0d",
               ar.addr,
               ar.len,
               exp_addr,
               2 * exp_count - 1
               ));
        end
        exp_ar = 0;
        hr.qid = q;
        hr.slot = int'((ar.addr - 64'(base_of(q))) >> 6);
        hr.count = (int'(ar.len) + 1) / 2;
        hr.err_beat = ($urandom_range(99) < error_pct) ? $urandom_range(2 * hr.count - 1) : -1;
        hr.err_resp = ($urandom_range(1) == 1) ? 2'b10 : 2'b11;
        hr.ready_cycle = hold_reads ? Forever : cycle + longint'($urandom_range(max_latency));
        hr.err_cycle = 0;
        if (host_reads.size() != 0 && host_reads[$].ready_cycle > hr.ready_cycle) begin
          hr.ready_cycle = host_reads[$].ready_cycle;
        end
        if (hr.err_beat >= 0) begin
          errors_injected++;
          foreach (host_reads[i]) if (host_reads[i].qid == q) double_drops++;
        end
        host_reads.push_back(hr);
        reads_issued++;
        if (host_reads.size() > max_outstanding) max_outstanding = host_reads.size();
      end
      ar_ready <= $urandom_range(99) >= stall_pct && !ar_hold;

      // Host R, in issue order, with gaps between beats
      if (r_valid && r_ready) begin
        beat++;
        if (beat == 2 * host_reads[0].count) begin
          void'(host_reads.pop_front());
          beat = 0;
        end
      end
      if (!r_valid || r_ready) begin
        if (host_reads.size() != 0 && host_reads[0].ready_cycle <= cycle &&
            !(beat == host_reads[0].err_beat && cycle < host_reads[0].err_cycle) &&
            $urandom_range(
                99
            ) >= stall_pct / 2) begin
          host_read_t         hr;
          logic       [511:0] c;
          int                 s;
          hr = host_reads[0];
          s  = ring(hr.slot + beat / 2, hr.qid);
          c  = content(hr.qid, s, gen[hr.qid][s]);
          r_valid <= 1'b1;
          r <= '{
              id: HostIdSqe,
              data: c[(beat%2)*256+:256],
              resp:
              (
              beat == hr.err_beat
              ) ?
              hr.err_resp
              : (
              hr.err_beat >= 0 && beat > hr.err_beat && $urandom_range(1) == 1
              ) ?
              2'b10
              : 2'b00,
              last: beat == 2 * hr.count - 1
          };
        end else begin
          r_valid <= 1'b0;
        end
      end

      // Parser
      if (sqe_valid && sqe_ready) begin
        int q;
        int s;
        posted_t p;
        q = int'(sqe.sqid);
        if (posted[q].size() == 0) begin
          fail($sformatf("SQE of queue %0d with nothing posted", q));
        end else begin
          p = posted[q].pop_front();
          if (sqe.sqe != content(q, p.slot, p.gen)) begin
            fail($sformatf(
                 "queue %0d: SQE is not slot %0d generation %0d (got slot %0d)",
                 q,
                 p.slot,
                 p.gen,
                 int'(sqe.sqe[15:0])
                 ));
          end
          if (sqe.pool != pool_of[q]) fail("pool mismatch");
        end
        delivered[q]++;
        delivered_pool[sqe.pool]++;
      end
      sqe_ready <= $urandom_range(99) >= stall_pct;

      // Firmware events
      if (evt_valid && evt_ready) begin
        events_seen++;
        if (events_expected.size() == 0) begin
          fail("event without halt");
        end else if (evt.code != EvtSqeFetchError ||
                     evt.arg != 24'(events_expected.pop_front())) begin
          fail("event mismatch");
        end
      end
      evt_ready <= $urandom_range(99) >= stall_pct;

      // Trace of a directed second grant
      if (trace_on) begin
        if (grant_valid && grant_ready && trace.grant < 0) trace.grant = cycle;
        if (r_valid && r_ready && r.resp[1] && trace.error < 0) trace.error = cycle;
        if (sq_halt_valid && int'(sq_halt.qid) == trace_qid && trace.halt < 0) trace.halt = cycle;
        if (trace.grant >= 0 && trace.grant < cycle) begin
          if (sq_lookup_valid && trace.lookup < 0) trace.lookup = cycle;
          if (sq_info_valid && trace.info < 0) trace.info = cycle;
          if ((sq_count_inc_valid || size_ret_valid) && trace.sized < 0) begin
            trace.sized = cycle;
            trace.read_count = sq_count_inc_valid ? int'(sq_count_inc.count) : 0;
            trace.returned = size_ret_valid ? int'(size_ret.count) : 0;
          end
          if (ar_valid && trace.ar_valid < 0) trace.ar_valid = cycle;
          if (ar_valid && ar_ready && trace.ar_taken < 0) trace.ar_taken = cycle;
          if (fetch_adv_valid && int'(fetch_adv.qid) == trace_qid && trace.advance < 0)
            trace.advance = cycle;
        end
      end
    end
  end

  // PHASES

  task automatic drain(input string phase);
    int timeout;
    bit pending;
    posting = 0;
    timeout = 0;
    do begin
      @(posedge clk);
      timeout++;
      pending = 0;
      foreach (active_qids[i]) begin
        if (posted[active_qids[i]].size() != 0 || halted[active_qids[i]]) pending = 1;
      end
    end while (pending && timeout < 100000);
    granting = 0;
    while ((!idle || host_reads.size() != 0 || grant_valid) && timeout < 100000) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= 100000) fail({phase, ": did not drain"});
    repeat (5) @(posedge clk);
  endtask

  task automatic check_accounts(input string phase);
    for (int p = 0; p < NumPools; p++) begin
      if (granted[p] != ctx_back[p] + delivered_pool[p]) begin
        fail($sformatf(
             "%s: pool %0d granted %0d, contexts back %0d, delivered %0d",
             phase,
             p,
             granted[p],
             ctx_back[p],
             delivered_pool[p]
             ));
      end
      if (granted[p] != stage_back[p]) begin
        fail($sformatf(
             "%s: pool %0d granted %0d, staging back %0d", phase, p, granted[p], stage_back[p]));
      end
    end
    foreach (active_qids[i]) begin
      int q;
      q = active_qids[i];
      if (count_net[q] != delivered[q]) begin
        fail($sformatf(
             "%s: queue %0d count %0d, delivered %0d", phase, q, count_net[q], delivered[q]));
      end
      if (granted_sq[q] != size_back[q] + delivered[q] + dec_total[q]) begin
        fail($sformatf(
             "%s: queue %0d CQ slots granted %0d, returned %0d, dropped %0d, delivered %0d",
             phase,
             q,
             granted_sq[q],
             size_back[q],
             dec_total[q],
             delivered[q]
             ));
      end
      if (head[q] != tail[q] || fetch_ptr[q] != tail[q]) begin
        fail($sformatf(
             "%s: queue %0d head %0d fetch %0d tail %0d", phase, q, head[q], fetch_ptr[q], tail[q]
             ));
      end
    end
    if (events_seen != halts_seen) fail({phase, ": events and halts differ"});
    if (sq_drop_busy != '0) fail({phase, ": drop busy left set"});
  endtask

  task automatic traffic(input int cycles);
    posting  = 1;
    granting = 1;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic run_random();
    // Random traffic, long host latency so reads of one SQ pile up
    traffic(30000);
    drain("random");
    check_accounts("random");

    // Full rate without stalls or errors
    stall_pct   = 0;
    max_latency = 20;
    error_pct   = 0;
    traffic(5000);
    drain("full rate");
    check_accounts("full rate");

    // Disable in mid-traffic, drain, reinit and traffic right after
    stall_pct   = 20;
    max_latency = 300;
    error_pct   = ErrorPct;
    traffic(3000);
    ctrl.stop <= 1'b1;
    posting = 0;
    begin
      int timeout;
      timeout = 0;
      while ((!idle || host_reads.size() != 0) && timeout < 20000) begin
        @(posedge clk);
        timeout++;
      end
      if (timeout >= 20000) fail("stop: not idle");
    end
    granting = 0;
    repeat (3) @(posedge clk);
    if (grant_valid) @(posedge clk);
    ctrl.reinit <= 1'b1;
    ctrl.stop   <= 1'b0;
    @(posedge clk);
    ctrl.reinit <= 1'b0;
    reset_model();
    halts_seen  = 0;
    events_seen = 0;
    traffic(5000);
    drain("after reinit");
    check_accounts("after reinit");

    // Reset in mid-traffic
    traffic(3000);
    rst_n <= 1'b0;
    posting  = 0;
    granting = 0;
    @(posedge clk);
    reset_model();
    halts_seen  = 0;
    events_seen = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    traffic(5000);
    drain("after reset");
    check_accounts("after reset");

    $display("reads %0d, most outstanding %0d, errors injected %0d, later reads of a failed SQ %0d",
             reads_issued, max_outstanding, errors_injected, double_drops);
    $display("empty grants %0d, limited by queue end %0d, by 4 KiB %0d", zero_grants, end_limited,
             page_limited);
    if (max_outstanding < 3) fail("never several reads outstanding");
    if (double_drops == 0) fail("no error with a later read of the same SQ outstanding");
    if (end_limited == 0 || page_limited == 0 || zero_grants == 0) fail("sizing cases not hit");
    if (size_returns == 0) fail("no unused SQEs returned");
  endtask

  // SECOND GRANT MEETING AN SQE READ ERROR
  // The first read of a queue fails while a second grant of the same queue
  // goes through the fetcher. The failing beat is swept across every stage of
  // that grant, on the first or the last beat of the read, with the second
  // read's AR taken at once, held for a few cycles or held past any resume.
  // Whichever stage the error meets, the grant is either cancelled at its
  // sizing with every SQE returned, or read whole and dropped. The halt names
  // the head, and after the resume every SQE runs once, in order.

  localparam int HaltQid = 17;
  localparam int HaltSqes = 24;
  localparam longint FirstOffset = -6;
  localparam longint LastOffset = 26;
  localparam longint ShortHold = 10;
  localparam longint LongHold = 400;  // past the longest resume wait of the model
  localparam longint CaseLimit = 5000;

  task automatic post(input int q, input int n);
    for (int i = 0; i < n; i++) begin
      gen[q][tail[q]]++;
      posted[q].push_back('{slot: tail[q], gen: gen[q][tail[q]]});
      tail[q] = ring(tail[q] + 1, q);
    end
  endtask

  task automatic request_grant(input int q, input int count);
    request_qid   = q;
    request_count = count;
    grant_request = 1;
  endtask

  function automatic landing_e landing(input trace_t t);
    if (t.error < t.grant) return LandBefore;
    if (t.advance >= 0 && t.error >= t.advance) return LandAdvance;
    if (t.ar_taken >= 0 && t.error >= t.ar_taken) return LandArTaken;
    if (t.ar_valid >= 0 && t.error >= t.ar_valid) return LandArWait;
    if (t.sized >= 0 && t.error >= t.sized) return LandSized;
    if (t.info >= 0 && t.error >= t.info) return LandInfo;
    if (t.lookup >= 0 && t.error >= t.lookup) return LandLookup;
    return LandGrant;
  endfunction

  function automatic longint since(input longint stamp, input longint origin);
    return stamp < 0 ? -1 : stamp - origin;
  endfunction

  // Returns the trace of the second grant
  task automatic halt_case(input int offset, input bit error_last, input longint hold,
                           output trace_t result);
    longint planned;
    longint start;
    int q;
    q = HaltQid;

    rst_n <= 1'b0;
    posting = 0;
    granting = 0;
    grant_request = 0;
    trace_on = 0;
    hold_reads = 1;
    ar_hold = 0;
    repeat (2) @(posedge clk);
    reset_model();
    halts_seen = 0;
    events_seen = 0;
    trace = '{
        grant: -1,
        lookup: -1,
        info: -1,
        sized: -1,
        ar_valid: -1,
        ar_taken: -1,
        advance: -1,
        halt: -1,
        error: -1,
        read_count: 0,
        returned: 0
    };
    trace_qid = q;
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);

    // first grant, its read held at the host
    post(q, HaltSqes);
    request_grant(q, 8);
    start = cycle;
    while (!(host_reads.size() == 1 && fetch_ptr[q] == 8 && grant_ready) &&
           cycle - start < CaseLimit)
      @(negedge clk);
    if (host_reads.size() != 1) fail("first read not issued");
    repeat (4) @(negedge clk);

    // The failing beat is placed at the planned cycle plus the offset. Beats
    // ahead of a failing last beat arrive before the second grant.
    planned = cycle + 32;
    trace_on = 1;
    host_reads[0].err_beat = error_last ? 15 : 0;
    host_reads[0].err_resp = 2'b10;
    host_reads[0].err_cycle = planned + longint'(offset);
    host_reads[0].ready_cycle = error_last ? cycle + 1 : planned + longint'(offset);
    while (cycle < planned - 1) @(negedge clk);
    ar_hold = hold != 0;
    request_grant(q, 8);

    start = cycle;
    while (trace.grant < 0 && cycle - start < CaseLimit) @(negedge clk);
    if (trace.grant < 0) fail("second grant not taken");
    while (cycle < trace.grant + hold) @(negedge clk);
    ar_hold = 0;
    while ((trace.halt < 0 || trace.sized < 0) && cycle - start < CaseLimit) @(negedge clk);
    repeat (20) @(negedge clk);
    trace_on = 0;
    result = trace;

    // release the dropped read, resume, and fetch the rest
    hold_reads = 0;
    foreach (host_reads[i])
      if (host_reads[i].ready_cycle == Forever) host_reads[i].ready_cycle = cycle;
    granting = 1;
    drain($sformatf("offset %0d", offset));
    check_accounts($sformatf("offset %0d", offset));
    if (delivered[q] != HaltSqes)
      fail($sformatf("offset %0d: %0d of %0d SQEs delivered", offset, delivered[q], HaltSqes));
    if (halts_seen != 1) fail($sformatf("offset %0d: %0d halts", offset, halts_seen));
  endtask

  task automatic run_halt_meets_grant();
    string land_names[LandCount] = '{
        "before the grant",
        "grant taken",
        "lookup sent",
        "lookup answered",
        "sized",
        "AR waiting",
        "AR taken",
        "fetch advance"
    };
    bit variant_last[5] = '{0, 1, 0, 1, 1};
    longint variant_hold[5] = '{0, 0, ShortHold, ShortHold, LongHold};
    stall_pct   = 0;
    max_latency = 20;
    error_pct   = 0;
    foreach (variant_last[v]) begin
      bit error_last;
      longint hold;
      string name;
      int landed[LandCount];
      bit reachable[LandCount];
      int last_cancel;
      int first_issue;
      int stale;
      trace_t t;
      error_last = variant_last[v];
      hold = variant_hold[v];
      name = $sformatf("error on beat %0d, AR held %0d cycles", error_last ? 15 : 0, hold);
      last_cancel = -1000;
      first_issue = 1000;
      stale = 0;
      foreach (landed[i]) begin
        landed[i] = 0;
        reachable[i] = 0;
      end
      for (int offset = int'(FirstOffset); offset <= int'(LastOffset); offset++) begin
        int at;
        bit issued;
        landing_e where;
        halt_case(offset, error_last, hold, t);
        if (t.grant < 0 || t.error < 0 || t.halt < 0 || t.sized < 0) begin
          fail($sformatf(
               "%s, offset %0d: grant %0d, error %0d, halt %0d, sizing %0d",
               name,
               offset,
               t.grant,
               t.error,
               t.halt,
               t.sized
               ));
          continue;
        end
        at = int'(t.error - t.grant);
        where = landing(t);
        landed[where]++;
        issued = t.ar_taken >= 0;

        // stages of this grant that last a cycle or more and start inside the sweep
        reachable[LandBefore] = 1;
        reachable[LandGrant] = 1;
        if (t.info > t.lookup) reachable[LandLookup] = 1;
        if (t.sized > t.info) reachable[LandInfo] = 1;
        if (issued && t.ar_valid > t.sized) reachable[LandSized] = 1;
        if (issued && t.ar_taken > t.ar_valid) reachable[LandArWait] = 1;
        if (issued && t.advance > t.ar_taken && t.ar_taken - t.grant <= LastOffset)
          reachable[LandArTaken] = 1;
        if (issued && t.advance - t.grant <= LastOffset) reachable[LandAdvance] = 1;

        // a grant is cancelled whole at its sizing or read whole
        if (issued && (t.read_count != 8 || t.returned != 0))
          fail($sformatf(
               "%s, offset %0d: issued read of %0d with %0d returned",
               name,
               at,
               t.read_count,
               t.returned
               ));
        if (!issued && (t.read_count != 0 || t.returned != 8))
          fail($sformatf(
               "%s, offset %0d: cancelled grant read %0d and returned %0d",
               name,
               at,
               t.read_count,
               t.returned
               ));

        // a lookup answered after the halt finds no SQE
        if (t.halt < t.info && issued)
          fail($sformatf(
               "%s, offset %0d: read issued for a lookup answered after the halt", name, at));

        if (issued && t.advance > t.halt) stale++;
        if (issued && at < first_issue) first_issue = at;
        if (!issued && at > last_cancel) last_cancel = at;
        $display("  %s, offset %0d (%s): %s", name, at, land_names[where],
                 issued ? "read issued and dropped" : "grant cancelled");
        $display("    lookup %0d, answer %0d, sized %0d, AR %0d to %0d, advance %0d, halt %0d",
                 since(t.lookup, t.grant), since(t.info, t.grant), since(t.sized, t.grant), since(
                 t.ar_valid, t.grant), since(t.ar_taken, t.grant), since(t.advance, t.grant),
                 since(t.halt, t.grant));
      end

      // The later the error, the later the fetcher learns of the halt, so
      // the cancelled grants come first.
      if (last_cancel >= first_issue)
        fail($sformatf(
             "%s: cancelled at offset %0d after a read issued at offset %0d",
             name,
             last_cancel,
             first_issue
             ));
      for (int i = 0; i < LandCount; i++)
      if (reachable[i] && landed[i] == 0)
        fail($sformatf("%s: no error landed at %s", name, land_names[i]));
      $display("%s: cancelled up to offset %0d, read from %0d, %0d advances after the halt", name,
               last_cancel, first_issue, stale);
    end
    if (stale_advances == 0) fail("no fetch advance met a halted queue");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    halts_seen = 0;
    stale_advances = 0;
    events_seen = 0;
    reads_issued = 0;
    max_outstanding = 0;
    double_drops = 0;
    errors_injected = 0;
    zero_grants = 0;
    size_returns = 0;
    end_limited = 0;
    page_limited = 0;
    posting = 0;
    granting = 0;
    grant_request = 0;
    trace_on = 0;
    hold_reads = 0;
    ar_hold = 0;
    stall_pct = 20;
    max_latency = 300;
    error_pct = ErrorPct;
    ctrl = '0;
    grant = '0;
    r = '0;
    sq_info = '0;
    foreach (gen[q, s]) gen[q][s] = 0;
    reset_model();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ctrl.enabled <= 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    case (test_name)
      "random": run_random();
      "halt_meets_grant": run_halt_meets_grant();
      default: fail({"unknown test ", test_name});
    endcase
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
