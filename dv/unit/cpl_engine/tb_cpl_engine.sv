// Completion engine against a host that consumes CQEs by phase and answers CQE writes late.
module tb_cpl_engine
  import hnv_pkg::*;
#(
    parameter int unsigned NumQueuesTb = 4,
    parameter int unsigned NumTagsTb   = 128
);

  localparam hnv_cfg_t Cfg = '{
      num_queues: NumQueuesTb,
      queue_entries_max: 4096,
      num_ctx: NumTagsTb,
      num_ns: 32,
      num_vectors: NumQueuesTb,
      page_bytes: 4096,
      mdts_bytes: 1048576,
      host_reads_out: 64,
      host_writes_out: 64,
      sqe_per_fetch: 8,
      sqe_reads_out: 8,
      sqe_stage_entries: 128,
      pool_chunks: 32,
      sgl_desc_max: 256,
      admin_ctx: 8,
      urgent_ctx: 16,
      admin_stage: 8,
      urgent_stage: 16,
      write_stage_slots: 8,
      routed_fifo_entries: 32,
      event_fifo_entries: 32,
      xfer_slots: 16
  };
  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned NumTags = Cfg.num_ctx;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned LookupLatency = 2;
  localparam int unsigned StopLag = 0;  // a write may start this many cycles after the stop
  localparam int unsigned HaltLag = 1;  // and this many after the B that halts its CQ
  localparam int unsigned CqeWritesOut = 64;

  typedef enum int {
    TagFree,
    TagPending,  // completion taken, no CQE yet
    TagWritten,  // CQE landed, B outstanding
    TagDropped   // taken during a disable
  } tag_state_e;

  typedef enum int {
    SlotFree,
    SlotWritten,
    SlotRead
  } slot_state_e;

  typedef struct {
    tag_state_e   state;
    hnv_cpl_req_t req;
    int unsigned  cq;
    longint       taken;
  } tag_model_t;

  typedef struct {
    longint          due;
    hnv_cqe_done_t   done;
    bit              credit;
    logic [VecW-1:0] vector;
  } ack_t;

  typedef struct {
    longint      due;
    int unsigned tag;
    logic [1:0]  resp;
  } b_sched_t;

  typedef struct {
    longint      cycle;
    int unsigned value;
  } head_change_t;

  // DUT SIGNALS

  logic                                        clk;
  logic                                        rst_n;
  hnv_ctrl_t                                   ctrl;
  logic                                        cpl_valid;
  hnv_cpl_req_t                                cpl;
  logic                                        cpl_ready;
  logic          [NumQueuesMax-1:0][ QidW-1:0] sq_cqid;
  logic          [NumQueuesMax-1:0][QPtrW-1:0] sq_head;
  logic          [NumQueuesMax-1:0]            cq_valid;
  logic          [NumQueuesMax-1:0][QPtrW-1:0] cq_size;
  logic          [NumQueuesMax-1:0][QPtrW-1:0] cq_head;
  logic          [NumQueuesMax-1:0][QPtrW-1:0] cq_tail;
  logic                                        cq_lookup_valid;
  logic          [        QidW-1:0]            cq_lookup_qid;
  logic                                        cq_info_valid;
  hnv_cq_info_t                                cq_info;
  logic                                        aw_valid;
  hnv_host_ax_t                                aw;
  logic                                        aw_ready;
  logic                                        w_valid;
  hnv_host_w_t                                 w;
  logic                                        w_ready;
  logic                                        b_valid;
  hnv_host_b_t                                 b;
  logic                                        b_ready;
  logic                                        cqe_done_valid;
  hnv_cqe_done_t                               cqe_done;
  logic                                        credit_valid;
  logic          [        VecW-1:0]            credit_vector;
  logic                                        evt_valid;
  hnv_event_t                                  evt;
  logic                                        evt_ready;
  logic                                        idle;

  hnv_cpl_engine #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .cpl_valid_i      (cpl_valid),
      .cpl_i            (cpl),
      .cpl_ready_o      (cpl_ready),
      .sq_cqid_i        (sq_cqid),
      .sq_head_i        (sq_head),
      .cq_valid_i       (cq_valid),
      .cq_size_i        (cq_size),
      .cq_head_i        (cq_head),
      .cq_tail_o        (cq_tail),
      .cq_lookup_valid_o(cq_lookup_valid),
      .cq_lookup_qid_o  (cq_lookup_qid),
      .cq_info_valid_i  (cq_info_valid),
      .cq_info_i        (cq_info),
      .aw_valid_o       (aw_valid),
      .aw_o             (aw),
      .aw_ready_i       (aw_ready),
      .w_valid_o        (w_valid),
      .w_o              (w),
      .w_ready_i        (w_ready),
      .b_valid_i        (b_valid),
      .b_i              (b),
      .b_ready_o        (b_ready),
      .cqe_done_valid_o (cqe_done_valid),
      .cqe_done_o       (cqe_done),
      .credit_valid_o   (credit_valid),
      .credit_vector_o  (credit_vector),
      .evt_valid_o      (evt_valid),
      .evt_o            (evt),
      .evt_ready_i      (evt_ready),
      .idle_o           (idle)
  );

  // TEST KNOBS

  string test_name;
  int unsigned cpl_rate;  // percent of cycles with a new completion offered
  int unsigned cq_weight[NumQ];
  int unsigned consume_rate;
  int unsigned doorbell_rate;
  int unsigned aw_ready_rate;
  int unsigned w_ready_rate;
  int unsigned b_delay_min;
  int unsigned b_delay_max;
  int unsigned b_error_rate;  // per thousand
  int unsigned evt_ready_rate;
  int unsigned head_change_rate;
  int unsigned size_min;
  int unsigned size_max;
  bit consume_stall[NumQ];
  int unsigned tags_max;
  int unsigned cq_pending_max;

  // MODEL STATE

  tag_model_t tags[NumTags];
  slot_state_e slots[NumQ][$];
  hnv_cqe_t memory[NumQ][$];
  int unsigned host_head[NumQ];
  bit host_phase[NumQ];
  int unsigned doorbell[NumQ];
  int unsigned exp_tail[NumQ];
  bit exp_phase[NumQ];
  bit halted[NumQ];
  int unsigned pending_count[NumQ];  // completions taken whose CQE has not landed
  longint halted_at[NumQ];
  logic [HostAddrW-1:0] base[NumQ];
  logic [VecW-1:0] vector[NumQ];
  bit ien[NumQ];
  head_change_t head_history[NumQ][$];
  hnv_host_ax_t aw_queue[$];
  hnv_host_w_t w_queue[$];
  int unsigned write_order[$];  // tags in CQE write order, for the B
  b_sched_t b_queue[$];
  ack_t ack_queue[$];
  int unsigned evt_queue[$];
  int unsigned lookup_pipe[LookupLatency];
  bit lookup_pipe_valid[LookupLatency];
  longint cycle;
  longint stop_at;
  bit traffic;
  bit stopping;
  int unsigned errors;
  int unsigned count_cpl;
  int unsigned count_cqe;
  int unsigned count_done;
  int unsigned count_drained;
  int unsigned count_credit;
  int unsigned count_b_error;
  int unsigned count_cq[NumQ];
  int unsigned count_add_meets_last;
  int unsigned count_head_meets_remove;
  int unsigned count_full_cycles;
  int unsigned count_others_while_full;
  int unsigned written_max;
  int unsigned count_add_after_last;
  int unsigned count_dropped_pick;
  int unsigned count_stale_pick;
  int unsigned count_early_doorbell;
  int unsigned count_land_b_outstanding;
  bit last_remove_q;
  int unsigned last_remove_cq_q;
  bit aw_valid_last;
  bit cpl_taken;
  bit b_taken;
  bit aw_taken_last;
  logic [NumQueuesMax-1:0][QPtrW-1:0] cq_head_last;

  function automatic void fail(input string why);
    $display("ERROR cycle %0d: %s", cycle, why);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic int unsigned entries(input int unsigned q);
    return int'(cq_size[q]) + 1;
  endfunction

  function automatic int unsigned cq_of_address(input logic [HostAddrW-1:0] address);
    for (int unsigned q = 0; q < NumQ; q++) begin
      if (cq_valid[q] && address >= base[q] && address < base[q] + 64'(16 * entries(q))) begin
        return q;
      end
    end
    return NumQ;
  endfunction

  function automatic bit head_seen(input int unsigned sq, input int unsigned value,
                                   input longint first_cycle, input longint last_cycle);
    for (int k = head_history[sq].size() - 1; k >= 0; k--) begin
      longint start = head_history[sq][k].cycle;
      longint finish = k + 1 < head_history[sq].size() ? head_history[sq][k+1].cycle : last_cycle;
      if (finish >= first_cycle && start <= last_cycle && head_history[sq][k].value == value)
        return 1;
      if (finish < first_cycle) return 0;
    end
    return 0;
  endfunction

  function automatic int unsigned pending_on(input int unsigned q);
    int unsigned waiting = 0;
    for (int t = 0; t < NumTags; t++) if (tags[t].state == TagPending && tags[t].cq == q) waiting++;
    return waiting;
  endfunction

  // QUEUE SETUP

  function automatic void create_queues();
    for (int unsigned q = 0; q < NumQueuesMax; q++) begin
      cq_valid[q] = 0;
      cq_size[q]  = '0;
      cq_head[q]  = '0;
      sq_cqid[q]  = '0;
      sq_head[q]  = '0;
    end
    for (int unsigned q = 0; q < NumQ; q++) begin
      int unsigned size = $urandom_range(size_max, size_min);
      cq_valid[q] = 1;
      cq_size[q]  = QPtrW'(size);
      // some queues straddle a 4 GiB boundary to carry into the upper address half
      if ($urandom_range(1) == 1) base[q] = {32'($urandom), 32'hffff_f000} - 64'(4096 * q * 16);
      else base[q] = {32'($urandom), 20'($urandom), 12'h000};
      vector[q] = VecW'(q == 0 ? 0 : $urandom_range(NumQ - 1));
      ien[q] = q == 0 ? 1'b1 : 1'($urandom_range(3) != 0);
      sq_cqid[q] = QidW'(q == 0 ? 0 : $urandom_range(NumQ - 1));
      slots[q].delete();
      memory[q].delete();
      for (int unsigned s = 0; s < size + 1; s++) begin
        hnv_cqe_t blank = '0;
        slots[q].push_back(SlotFree);
        memory[q].push_back(blank);
      end
      host_head[q] = 0;
      host_phase[q] = 1;
      doorbell[q] = 0;
      exp_tail[q] = 0;
      exp_phase[q] = 1;
      halted[q] = 0;
      head_history[q].delete();
      head_history[q].push_back('{cycle: cycle, value: 0});
    end
    // every CQ named by at least one SQ when weights ask for it
    for (int unsigned q = 1; q < NumQ; q++) begin
      if (cq_weight[q] != 0 && $urandom_range(1) == 1) sq_cqid[q] = QidW'(q);
    end
  endfunction

  function automatic void clear_model();
    for (int t = 0; t < NumTags; t++) tags[t].state = TagFree;
    for (int q = 0; q < NumQ; q++) pending_count[q] = 0;
    aw_queue.delete();
    w_queue.delete();
    write_order.delete();
    b_queue.delete();
    ack_queue.delete();
    evt_queue.delete();
    for (int k = 0; k < LookupLatency; k++) lookup_pipe_valid[k] = 0;
    stopping = 0;
  endfunction

  // CHECKS ON EACH HANDSHAKE

  function automatic void on_cpl();
    int unsigned t = int'(cpl.tag);
    int unsigned q = int'(sq_cqid[cpl.sqid]);
    if (tags[t].state != TagFree)
      fail($sformatf("tag %0d offered twice (state %0d)", t, tags[t].state));
    if ($test$plusargs("trace")) $display("%0d cpl tag %0d sq %0d cq %0d", cycle, t, cpl.sqid, q);
    tags[t] = '{state: stopping ? TagDropped : TagPending, req: cpl, cq: q, taken: cycle};
    if (!stopping) pending_count[q]++;
    count_cpl++;
  endfunction

  function automatic void on_land(input hnv_host_ax_t a, input hnv_host_w_t d);
    logic [HostAddrW-1:0] address = a.addr;
    int unsigned q = cq_of_address(address);
    hnv_cqe_t cqe;
    int unsigned slot;
    int unsigned t;
    if (q == NumQ) begin
      fail($sformatf("CQE write to 0x%0h outside every CQ", address));
      return;
    end
    if (a.id != HostIdCqe || a.len != 0 || a.size != AxiSizeBeat || a.burst != AxiBurstIncr ||
        a.cache != 0 || a.prot != 0)
      fail("AW attributes");
    if (!d.last) fail("W without WLAST");
    if (address[4]) begin
      if (d.strb != {16'hffff, 16'h0000}) fail($sformatf("strobes %h", d.strb));
      cqe = d.data[255:128];
    end else begin
      if (d.strb != {16'h0000, 16'hffff}) fail($sformatf("strobes %h", d.strb));
      cqe = d.data[127:0];
    end
    slot = int'((address - base[q]) >> 4);
    if (address[3:0] != 0) fail("CQE address not a multiple of 16");
    if (slot != exp_tail[q])
      fail($sformatf("CQ %0d written at slot %0d, expected %0d", q, slot, exp_tail[q]));
    if (cqe.phase != exp_phase[q]) fail($sformatf("CQ %0d slot %0d wrong phase", q, slot));
    if (slots[q][slot] != SlotFree)
      fail($sformatf("CQ %0d slot %0d written before the host released it", q, slot));
    exp_tail[q] = exp_tail[q] == entries(q) - 1 ? 0 : exp_tail[q] + 1;
    if (exp_tail[q] == 0) exp_phase[q] = !exp_phase[q];
    slots[q][slot]  = SlotWritten;
    memory[q][slot] = cqe;
    if (!(SlotFree inside {slots[q]})) fail($sformatf("CQ %0d has no empty slot", q));
    if (write_order.size() != 0) count_land_b_outstanding++;
    count_cqe++;
    count_cq[q]++;

    // match the completion by CID, which carries the tag in its low bits
    t = int'(cqe.cid[9:0]);
    if (t >= NumTags || tags[t].state != TagPending) begin
      fail($sformatf("CQE for tag %0d that has no pending completion", t));
      return;
    end
    if (tags[t].cq != q) fail($sformatf("tag %0d CQE in CQ %0d, expected %0d", t, q, tags[t].cq));
    if (cqe.cid != tags[t].req.cid || cqe.sqid != 16'(tags[t].req.sqid) ||
        cqe.status != tags[t].req.status || cqe.dw0 != tags[t].req.dw0 || cqe.dw1 != 0)
      fail($sformatf("tag %0d CQE fields", t));
    if (!head_seen(int'(tags[t].req.sqid), int'(cqe.sqhd), tags[t].taken, cycle))
      fail($sformatf("tag %0d SQHD %0d was not the SQ head while the CQE was built", t, cqe.sqhd));
    tags[t].state = TagWritten;
    pending_count[tags[t].cq]--;
    write_order.push_back(t);
    if (write_order.size() > written_max) written_max = write_order.size();
    if (write_order.size() > CqeWritesOut)
      fail("more CQE writes outstanding than the CQE-B FIFO holds");
  endfunction

  function automatic void on_b();
    int unsigned t;
    int unsigned q;
    bit error;
    if (write_order.size() == 0) begin
      fail("B without a CQE write");
      return;
    end
    t = write_order.pop_front();
    q = tags[t].cq;
    error = b.resp != AxiRespOkay;
    ack_queue.push_back('{due: cycle + 1,
                        done: '{tag: TagW'(t), sqid: tags[t].req.sqid, pool: tags[t].req.pool},
                        credit: !error && ien[q] && !halted[q], vector: vector[q]});
    if (error) begin
      count_b_error++;
      if (!halted[q]) halted_at[q] = cycle;
      halted[q] = 1;
      evt_queue.push_back(q);
    end
  endfunction

  // MONITOR

  always @(posedge clk) begin
    cycle++;
    if (cycle > longint'(Watchdog)) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
    if (rst_n && !ctrl.reinit) begin
      // The exported tail covers every CQE that has landed and runs ahead of
      // them by no more than the completions still waiting on that CQ.
      for (int unsigned q = 0; q < NumQ; q++) begin
        if (cq_valid[q] && !halted[q] && !stopping &&
            (int'(cq_tail[q]) + entries(q) - exp_tail[q]) % entries(q) > pending_count[q])
          fail($sformatf("CQ %0d exports tail %0d, CQEs landed up to %0d with %0d waiting", q,
                         cq_tail[q], exp_tail[q], pending_count[q]));
      end

      // coincidences the directed tests must reach
      if (dut.r0_fire && dut.add_valid_q && dut.add_cq_q == dut.r0_cq &&
          dut.u_list.count_q[dut.r0_cq] == 1)
        count_add_meets_last++;
      if (dut.r0_fire && cq_head[dut.r0_cq] != cq_head_last[dut.r0_cq]) count_head_meets_remove++;
      if (last_remove_q && dut.add_valid_q && int'(dut.add_cq_q) == last_remove_cq_q)
        count_add_after_last++;
      last_remove_q = dut.r0_fire && dut.u_list.count_q[dut.r0_cq] == 1;
      last_remove_cq_q = int'(dut.r0_cq);
      if (dut.pick_valid && !dut.r0_fire && !ctrl.stop) count_dropped_pick++;
      if (dut.pick_valid && !dut.cq_ready[dut.r0_cq]) count_stale_pick++;
      if (write_order.size() != 0 && idle) fail("idle with a CQE B outstanding");
      cq_head_last = cq_head;

      cpl_taken = cpl_valid && cpl_ready;
      b_taken = b_valid && b_ready;
      if (cpl_valid && cpl_ready) on_cpl();

      // a new CQE write may start only before the stop and before its CQ halts
      if (aw_valid && (!aw_valid_last || aw_taken_last)) begin
        automatic int unsigned q = cq_of_address(aw.addr);
        if (stopping && cycle > stop_at + 64'(StopLag)) fail("CQE write started after the stop");
        if (q < NumQ && halted[q] && cycle > halted_at[q] + 64'(HaltLag))
          fail($sformatf("CQE write started on halted CQ %0d", q));
      end
      aw_valid_last = aw_valid;
      aw_taken_last = aw_valid && aw_ready;
      if (aw_valid && aw_ready) aw_queue.push_back(aw);
      if (w_valid && w_ready) w_queue.push_back(w);
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        on_land(aw_queue.pop_front(), w_queue.pop_front());
        b_queue.push_back('{due: cycle + longint'($urandom_range(b_delay_max, b_delay_min)),
                          tag: 0,
                          resp: $urandom_range(999) < b_error_rate ? AxiRespSlverr : AxiRespOkay});
        if (b_queue.size() > 1 && b_queue[$].due <= b_queue[$-1].due)
          b_queue[$].due = b_queue[$-1].due + 1;
      end
      if (b_valid && b_ready) begin
        if (b.id != HostIdCqe) fail("B on another ID");
        on_b();
        void'(b_queue.pop_front());
      end

      // acknowledgements one cycle after their B
      if (cqe_done_valid) begin
        automatic int unsigned t = int'(cqe_done.tag);
        if (ack_queue.size() != 0 && ack_queue[0].due == cycle && ack_queue[0].done.tag == cqe_done.tag) begin
          if (cqe_done != ack_queue[0].done) fail($sformatf("tag %0d CQE done fields", t));
          if (credit_valid != ack_queue[0].credit)
            fail($sformatf("tag %0d credit %0d, expected %0d", t, credit_valid, ack_queue[0].credit
                 ));
          if (credit_valid && credit_vector != ack_queue[0].vector) fail("credit vector");
          void'(ack_queue.pop_front());
          tags[t].state = TagFree;
          count_done++;
        end else if (tags[t].state == TagPending && (halted[tags[t].cq] || !cq_valid[tags[t].cq])) begin
          if (credit_valid) fail("credit for a drained completion");
          if (cqe_done.sqid != tags[t].req.sqid || cqe_done.pool != tags[t].req.pool)
            fail($sformatf("tag %0d drained done fields", t));
          tags[t].state = TagFree;
          pending_count[tags[t].cq]--;
          count_drained++;
        end else begin
          fail($sformatf("unexpected CQE done for tag %0d", t));
        end
      end else if (credit_valid) begin
        fail("credit without CQE done");
      end
      if (ack_queue.size() != 0 && ack_queue[0].due < cycle)
        fail($sformatf("CQE done for tag %0d missing", ack_queue[0].done.tag));
      if (credit_valid) count_credit++;

      // firmware events
      if (evt_valid && evt_ready) begin
        if (evt_queue.size() == 0) fail("event without a CQE write error");
        else if (evt.code != EvtCqeWriteError || evt.arg != 24'(evt_queue[0]))
          fail($sformatf("event %0h arg %0h", evt.code, evt.arg));
        else void'(evt_queue.pop_front());
      end

      // the lookup answers two cycles later
      for (int k = LookupLatency - 1; k > 0; k--) begin
        lookup_pipe[k] = lookup_pipe[k-1];
        lookup_pipe_valid[k] = lookup_pipe_valid[k-1];
      end
      lookup_pipe[0] = int'(cq_lookup_qid);
      lookup_pipe_valid[0] = cq_lookup_valid;
      if (cq_lookup_valid && int'(cq_lookup_qid) >= NumQ)
        fail("lookup of a CQ that does not exist");

      // full CQ with other CQs still completing
      if (consume_stall[1]) begin
        automatic bit full = (exp_tail[1] + 1) % entries(1) == int'(cq_head[1]);
        full = full && pending_on(1) != 0;
        if (full) begin
          count_full_cycles++;
          if (aw_valid && aw_ready && cq_of_address(aw.addr) != 1) count_others_while_full++;
        end
      end
    end
  end

  // DRIVERS

  always @(negedge clk) begin
    if (!rst_n || ctrl.reinit) begin
      cpl_valid = 0;
      aw_ready = 0;
      w_ready = 0;
      b_valid = 0;
      evt_ready = 0;
      cq_info_valid = 0;
    end else begin
      // completion requests
      if (!cpl_valid || cpl_taken) begin
        cpl_valid = 0;
        if (traffic && $urandom_range(99) < cpl_rate) begin
          automatic int unsigned free[$];
          automatic int unsigned busy = 0;
          for (int t = 0; t < NumTags; t++) begin
            if (tags[t].state == TagFree) free.push_back(t);
            else busy++;
          end
          if (free.size() != 0 && busy < tags_max) begin
            automatic int unsigned t = free[$urandom_range(free.size()-1)];
            automatic int unsigned weight_total = 0;
            for (int unsigned s = 0; s < NumQ; s++) weight_total += cq_weight[int'(sq_cqid[s])];
            if (weight_total != 0) begin
              automatic int unsigned roll = $urandom_range(weight_total - 1);
              automatic int unsigned s = 0;
              while (roll >= cq_weight[int'(sq_cqid[s])]) begin
                roll -= cq_weight[int'(sq_cqid[s])];
                s++;
              end
              cpl.tag = TagW'(t);
              cpl.sqid = QidW'(s);
              cpl.cid = 16'({6'($urandom), 10'(t)});
              cpl.status = hnv_status_t'(15'($urandom));
              cpl.dw0 = $urandom;
              cpl.pool = hnv_pool_e'($urandom_range(2));
              cpl_valid = pending_on(int'(sq_cqid[s])) < cq_pending_max;
            end
          end
        end
      end

      // SQ heads move on their own
      for (int unsigned s = 0; s < NumQ; s++) begin
        if ($urandom_range(999) < head_change_rate) begin
          sq_head[s] = QPtrW'($urandom);
          head_history[s].push_back('{cycle: cycle + 1, value: int'(sq_head[s])});
        end
      end

      // host reads CQEs by phase and writes the head doorbell later
      for (int unsigned q = 0; q < NumQ; q++) begin
        if (!consume_stall[q] && $urandom_range(99) < consume_rate) begin
          automatic int unsigned h = host_head[q];
          if (memory[q][h].phase == host_phase[q] && slots[q][h] == SlotWritten) begin
            slots[q][h]  = SlotRead;
            host_head[q] = h == entries(q) - 1 ? 0 : h + 1;
            if (host_head[q] == 0) host_phase[q] = !host_phase[q];
          end else if (memory[q][h].phase == host_phase[q]) begin
            fail($sformatf("host sees a stale entry in CQ %0d slot %0d", q, h));
          end
        end
        if (doorbell[q] != host_head[q] && $urandom_range(99) < doorbell_rate) begin
          automatic int unsigned s = doorbell[q];
          automatic int unsigned n = entries(q);
          if ((host_head[q] + n - doorbell[q]) % n > (int'(cq_tail[q]) + n - doorbell[q]) % n)
            fail($sformatf("CQ %0d head %0d passes the issued tail %0d", q, host_head[q], cq_tail[q]
                 ));
          for (int k = 0; k < write_order.size(); k++)
          if (tags[write_order[k]].cq == q) count_early_doorbell++;
          while (s != host_head[q]) begin
            slots[q][s] = SlotFree;
            s = s == entries(q) - 1 ? 0 : s + 1;
          end
          doorbell[q] = host_head[q];
          cq_head[q]  = QPtrW'(host_head[q]);
        end
      end

      // queue state lookup
      cq_info_valid = lookup_pipe_valid[LookupLatency-1];
      cq_info = 'x;
      if (cq_info_valid) begin
        automatic int unsigned q = lookup_pipe[LookupLatency-1];
        cq_info.base = base[q];
        cq_info.vector = vector[q];
        cq_info.ien = ien[q];
      end

      // host port
      aw_ready = $urandom_range(99) < aw_ready_rate;
      w_ready  = $urandom_range(99) < w_ready_rate;
      if (!b_valid || b_taken) begin
        b_valid = b_queue.size() != 0 && b_queue[0].due <= cycle;
        b.id = HostIdCqe;
        b.resp = b_valid ? b_queue[0].resp : 'x;
      end
      evt_ready = $urandom_range(99) < evt_ready_rate;
    end
  end

  // SEQUENCES

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic defaults();
    cpl_rate = 40;
    for (int q = 0; q < NumQ; q++) begin
      cq_weight[q] = 1;
      consume_stall[q] = 0;
    end
    consume_rate = 60;
    doorbell_rate = 30;
    aw_ready_rate = 70;
    w_ready_rate = 70;
    b_delay_min = 1;
    b_delay_max = 40;
    b_error_rate = 0;
    evt_ready_rate = 50;
    head_change_rate = 50;
    size_min = 1;
    size_max = 15;
    tags_max = NumTags;
    cq_pending_max = NumTags;
  endtask

  // A queue is deleted for a few cycles before it is created again, as the queue state does.
  task automatic recreate_queues();
    @(negedge clk);
    for (int q = 0; q < NumQueuesMax; q++) cq_valid[q] = 0;
    repeat (2) @(negedge clk);
    create_queues();
  endtask

  task automatic reset_block();
    rst_n = 0;
    ctrl  = '0;
    clear_model();
    create_queues();
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
  endtask

  // Runs last_cycle the given number of completions was taken, then waits for every one of them.
  task automatic run(input int unsigned completions);
    int unsigned target = count_cpl + completions;
    traffic = 1;
    while (count_cpl < target) @(posedge clk);
    traffic = 0;
    quiesce();
  endtask

  task automatic quiesce();
    int unsigned waited = 0;
    bit busy = 1;
    for (int q = 0; q < NumQ; q++) consume_stall[q] = 0;
    while (busy && waited < 20000) begin
      @(posedge clk);
      waited++;
      busy = !idle || cpl_valid || ack_queue.size() != 0 || evt_queue.size() != 0;
      for (int t = 0; t < NumTags; t++) if (tags[t].state != TagFree) busy = 1;
    end
    for (int q = 0; q < NumQ; q++)
      if (!busy && !halted[q] && int'(cq_tail[q]) != exp_tail[q])
        fail($sformatf("CQ %0d tail %0d, expected %0d", q, cq_tail[q], exp_tail[q]));
    if (busy) begin
      for (int t = 0; t < NumTags; t++)
      if (tags[t].state != TagFree)
        fail($sformatf("tag %0d left in state %0d on CQ %0d", t, tags[t].state, tags[t].cq));
      fail("completions did not drain");
    end
  endtask

  task automatic disable_block(input int unsigned wait_cycles);
    traffic = 1;
    repeat (wait_cycles) @(posedge clk);
    @(negedge clk);
    ctrl.stop = 1;
    stopping  = 1;
    stop_at   = cycle + 1;
    repeat (20) @(posedge clk);
    traffic = 0;
    while (!idle || write_order.size() != 0 || ack_queue.size() != 0) @(posedge clk);
    if (aw_valid || w_valid) fail("CQE write after the drain");
    @(negedge clk);
    ctrl.reinit = 1;
    @(negedge clk);
    ctrl = '0;
    clear_model();
    for (int q = 0; q < NumQ; q++) if (cq_tail[q] != 0) fail("CQ tail kept across the reinit");
    create_queues();
  endtask

  task automatic measure_rate(output real per_cycle, input int unsigned window);
    int unsigned start_count;
    longint start_cycle;
    traffic = 1;
    repeat (200) @(posedge clk);
    start_count = count_cqe;
    start_cycle = cycle;
    repeat (window) @(posedge clk);
    per_cycle = real'(count_cqe - start_count) / real'(cycle - start_cycle);
    traffic   = 0;
    quiesce();
  endtask

  // TEST KNOBS
  task automatic queue_sizes(input int unsigned low, input int unsigned high);
    size_min = low;
    size_max = high;
    recreate_queues();
  endtask

  task automatic one_cq();
    for (int q = 1; q < NumQ; q++) cq_weight[q] = 0;
  endtask

  task automatic host_rates(input int unsigned cpl_pct, input int unsigned consume_pct,
                            input int unsigned doorbell_pct);
    cpl_rate      = cpl_pct;
    consume_rate  = consume_pct;
    doorbell_rate = doorbell_pct;
  endtask

  task automatic no_stalls();
    host_rates(100, 100, 100);
    aw_ready_rate = 100;
    w_ready_rate  = 100;
  endtask

  task automatic b_delay(input int unsigned low, input int unsigned high);
    b_delay_min = low;
    b_delay_max = high;
  endtask

  // Fresh queues of the given sizes, CQE B delays, then the given completions
  task automatic run_shaped(input int unsigned size_low, input int unsigned size_high,
                            input int unsigned b_low, input int unsigned b_high,
                            input int unsigned completions);
    queue_sizes(size_low, size_high);
    b_delay(b_low, b_high);
    run(completions);
  endtask

  // Completion rate from 5 to 100 percent, so that adds meet removals at every spacing.
  task automatic sweep_cpl_rate();
    for (int unsigned pct = 5; pct <= 100; pct += 5) begin
      cpl_rate = pct;
      run(300);
    end
  endtask

  function automatic void at_least(input string what, input int unsigned seen,
                                   input int unsigned floor);
    if (seen < floor) fail($sformatf("only %0d %s, expected at least %0d", seen, what, floor));
  endfunction

  initial begin
    real rate;
    cycle = 0;
    errors = 0;
    traffic = 0;
    ctrl = '0;
    rst_n = 0;
    cpl_valid = 0;
    cpl = '0;
    aw_ready = 0;
    w_ready = 0;
    b_valid = 0;
    b = '0;
    evt_ready = 0;
    cq_info_valid = 0;
    cq_info = '0;
    sq_head = '0;
    cq_head_last = '0;
    defaults();
    if (!$value$plusargs("test=%s", test_name)) test_name = "cpl_random";
    reset_block();

    case (test_name)
      "cpl_random": begin
        run(4000);
        b_delay_max = 200;
        queue_sizes(1, 3);
        run(4000);
        no_stalls();
        run(4000);
      end

      // An add lands in the cycle that removes the last entry of its CQ.
      "cpl_add_meets_last_remove": begin
        one_cq();
        queue_sizes(63, 63);
        no_stalls();
        sweep_cpl_rate();
        at_least("adds meeting the last removal", count_add_meets_last, 20);
      end

      // Many completions to one CQ, back to back.
      "cpl_back_to_back_remove_one_cq": begin
        one_cq();
        queue_sizes(255, 255);
        no_stalls();
        b_delay_max = 4;
        run(6000);
        aw_ready_rate = 50;
        b_delay_max   = 100;
        run(3000);
      end

      // CQ 1 fills while the host stops reading it. Other CQs keep completing.
      "cpl_cq_full": begin
        queue_sizes(3, 7);
        for (int s = 1; s < NumQ; s++) sq_cqid[s] = QidW'(s);
        cq_weight[1] = 4;
        cq_pending_max = 32;
        consume_stall[1] = 1;
        traffic = 1;
        repeat (4000) @(posedge clk);
        at_least("cycles with CQ 1 full", count_full_cycles, 1000);
        at_least("CQEs to other CQs while CQ 1 was full", count_others_while_full, 100);
        consume_stall[1] = 0;
        run(2000);
      end

      // Two-entry and three-entry queues wrap on almost every CQE.
      "cpl_wrap_phase": begin
        queue_sizes(1, 2);
        cpl_rate = 80;
        consume_rate = 90;
        doorbell_rate = 90;
        run(8000);
      end

      // An add arrives in the cycle after the removal of the last entry.
      "cpl_add_after_last_remove": begin
        one_cq();
        queue_sizes(63, 63);
        consume_rate  = 100;
        doorbell_rate = 100;
        sweep_cpl_rate();
        at_least("adds after the last removal", count_add_after_last, 20);
      end

      // Proposals go stale behind a removal or meet a full CQE-B FIFO, and R0 drops them.
      "cpl_stale_pick_dropped": begin
        host_rates(100, 100, 100);
        run_shaped(15, 31, 100, 400, 3000);
        at_least("proposals dropped at R0", count_dropped_pick, 1000);
        at_least("stale proposals", count_stale_pick, 1000);
      end

      // The host reads and releases CQEs whose B is still outstanding.
      "cpl_head_doorbell_before_cqe_b": begin
        consume_rate  = 100;
        doorbell_rate = 100;
        run_shaped(3, 7, 50, 300, 4000);
        at_least("doorbells ahead of a CQE B", count_early_doorbell, 500);
      end

      // Small CQs fill while CQE Bs are outstanding, and one slot stays empty.
      "cpl_cq_full_with_cqe_b_outstanding": begin
        host_rates(100, 50, 50);
        run_shaped(1, 3, 20, 200, 4000);
        at_least("CQEs landed with a B outstanding", count_land_b_outstanding, 2000);
      end

      // Vector credits follow the CQE B, never the CQE write.
      "cpl_msix_waits_cqe_b": begin
        b_delay(100, 600);
        run(3000);
        at_least("credits", count_credit, 1000);
      end

      // Head doorbells arrive in the cycle a removal is decided.
      "cpl_head_meets_remove": begin
        no_stalls();
        run_shaped(1, 3, 1, 3, 8000);
        at_least("head doorbells meeting a removal", count_head_meets_remove, 100);
      end

      // B responses arrive late, so the CQE-B FIFO fills.
      "cpl_cqe_b_fifo_full": begin
        host_rates(100, 100, 100);
        run_shaped(63, 63, 300, 1000, 3000);
        at_least("CQE writes outstanding at once", written_max, CqeWritesOut - 8);
      end

      // B errors halt their CQ, which then drains without CQE writes.
      "cpl_b_error": begin
        size_min = 3;
        size_max = 15;
        b_error_rate = 20;
        for (int round = 0; round < 6; round++) begin
          recreate_queues();
          run(1500);
        end
        at_least("CQE write errors", count_b_error, 10);
        at_least("drained completions", count_drained, 50);
      end

      // Controller disable in mid-traffic, then traffic on fresh queues.
      "cpl_disable_with_cqe_b_outstanding": begin
        b_delay_max = 300;
        for (int round = 0; round < 24; round++) begin
          cpl_rate = round % 2 == 0 ? 100 : 40;
          aw_ready_rate = round % 3 == 0 ? 30 : 80;
          disable_block($urandom_range(3000, 200));
          run(500);
        end
      end

      // Reset in mid-traffic, with a completion offered in the first cycle after it.
      "cpl_reset": begin
        for (int round = 0; round < 8; round++) begin
          traffic = 1;
          repeat ($urandom_range(2000, 100)) @(posedge clk);
          #3 rst_n = 0;
          clear_model();
          traffic = 0;
          repeat (2) @(posedge clk);
          recreate_queues();
          #1 rst_n = 1;
          traffic  = 1;
          cpl_rate = 100;
          run(500);
          cpl_rate = 40;
        end
      end

      // Completions spread over every CQ with a host that never stalls.
      "cpl_throughput": begin
        queue_sizes(255, 255);
        for (int s = 0; s < NumQ; s++) sq_cqid[s] = QidW'(s);
        no_stalls();
        b_delay(1, 1);
        for (int q = 0; q < NumQ; q++) count_cq[q] = 0;
        measure_rate(rate, 20000);
        $display("CQEs per cycle over %0d CQs: %0.3f", NumQ, rate);
        if (rate < 1.0 / 16.0) fail("fewer than one CQE per 16 cycles");
        for (int q = 0; q < NumQ; q++) begin
          $display("CQ %0d: %0d CQEs", q, count_cq[q]);
          if (count_cq[q] * 2 * NumQ < count_cqe) fail($sformatf("CQ %0d served unfairly", q));
        end
        one_cq();
        measure_rate(rate, 20000);
        $display("CQEs per cycle on one CQ: %0.3f", rate);
        if (rate < 1.0 / 16.0) fail("fewer than one CQE per 16 cycles on one CQ");
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("completions %0d, CQEs %0d, done %0d, drained %0d, credits %0d, B errors %0d",
             count_cpl, count_cqe, count_done, count_drained, count_credit, count_b_error);
    $display("add met last removal %0d, add after last removal %0d, head met removal %0d",
             count_add_meets_last, count_add_after_last, count_head_meets_remove);
    $display("stale proposals %0d", count_stale_pick);
    $display("proposals dropped %0d, doorbells ahead of a B %0d, landed with a B outstanding %0d",
             count_dropped_pick, count_early_doorbell, count_land_b_outstanding);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
