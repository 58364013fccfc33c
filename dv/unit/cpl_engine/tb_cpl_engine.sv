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

  logic                                       clk;
  logic                                       rst_n;
  hnv_ctrl_t                                  ctrl;
  logic                                       cpl_valid;
  hnv_cpl_req_t                               cpl;
  logic                                       cpl_ready;
  logic          [NumQueuesMax-1:0][QidW-1:0] sq_cqid;
  logic                                       cq_cfg_valid;
  hnv_cq_cfg_t                                cq_cfg;
  logic                                       cq_head_valid;
  hnv_cq_head_t                               cq_head_event;
  logic                                       cq_tail_rd_valid;
  logic          [        QidW-1:0]           cq_tail_rd_qid;
  logic          [       QPtrW-1:0]           cq_tail_rd;
  logic                                       sq_head_rd_valid;
  logic          [        QidW-1:0]           sq_head_rd_qid;
  logic          [       QPtrW-1:0]           sq_head_rd;
  logic                                       cq_lookup_valid;
  logic          [        QidW-1:0]           cq_lookup_qid;
  logic                                       cq_info_valid;
  hnv_cq_info_t                               cq_info;
  logic                                       aw_valid;
  hnv_host_ax_t                               aw;
  logic                                       aw_ready;
  logic                                       w_valid;
  hnv_host_w_t                                w;
  logic                                       w_ready;
  logic                                       b_valid;
  hnv_host_b_t                                b;
  logic                                       b_ready;
  logic                                       cqe_done_valid;
  hnv_cqe_done_t                              cqe_done;
  logic                                       credit_valid;
  logic          [        VecW-1:0]           credit_vector;
  logic                                       evt_valid;
  hnv_event_t                                 evt;
  logic                                       evt_ready;
  logic                                       idle;

  hnv_cpl_engine #(
      .Cfg(Cfg)
  ) dut (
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
      .cq_head_i         (cq_head_event),
      .cq_tail_rd_valid_i(cq_tail_rd_valid),
      .cq_tail_rd_qid_i  (cq_tail_rd_qid),
      .cq_tail_rd_o      (cq_tail_rd),
      .sq_head_rd_valid_o(sq_head_rd_valid),
      .sq_head_rd_qid_o  (sq_head_rd_qid),
      .sq_head_rd_i      (sq_head_rd),
      .cq_lookup_valid_o (cq_lookup_valid),
      .cq_lookup_qid_o   (cq_lookup_qid),
      .cq_info_valid_i   (cq_info_valid),
      .cq_info_i         (cq_info),
      .aw_valid_o        (aw_valid),
      .aw_o              (aw),
      .aw_ready_i        (aw_ready),
      .w_valid_o         (w_valid),
      .w_o               (w),
      .w_ready_i         (w_ready),
      .b_valid_i         (b_valid),
      .b_i               (b),
      .b_ready_o         (b_ready),
      .cqe_done_valid_o  (cqe_done_valid),
      .cqe_done_o        (cqe_done),
      .credit_valid_o    (credit_valid),
      .credit_vector_o   (credit_vector),
      .evt_valid_o       (evt_valid),
      .evt_o             (evt),
      .evt_ready_i       (evt_ready),
      .idle_o            (idle)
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
  int b_error_cq;  // CQ whose CQE writes may fail, or -1 for every CQ
  int unsigned evt_ready_rate;
  int unsigned head_change_rate;
  int unsigned size_min;
  int unsigned size_max;
  bit consume_stall[NumQ];
  int unsigned tags_max;
  int unsigned full_cq;  // CQ whose full cycles are counted
  int admin_size;  // size of CQ 0 at the next create, or -1 for a random one
  int unsigned cq_pending_max;

  // MODEL STATE

  tag_model_t tags[NumTags];
  bit cq_valid[NumQ];
  logic [QPtrW-1:0] cq_size[NumQ];
  int unsigned planned_size[NumQ];
  logic [QPtrW-1:0] sq_head[NumQ];
  hnv_cq_cfg_t cfg_queue[$];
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
  int unsigned count_head_before_remove;
  int unsigned count_remove_before_head;
  int unsigned count_cfg_meets_remove;
  int unsigned count_cfg_meets_head;
  int unsigned count_cfg_meets_halt;
  int unsigned count_halt_meets_remove;
  int unsigned count_halt_meets_head;
  int unsigned count_fill_back_to_back;
  int unsigned count_fill_fastest;
  longint last_issue[NumQ];
  int unsigned count_refused_full;
  int unsigned count_first_full;
  int unsigned count_full_cq_pending_max;
  bit last_remove_q;
  int unsigned last_remove_cq_q;
  bit aw_valid_last;
  bit cpl_taken;
  bit b_taken;
  bit aw_taken_last;
  bit head_valid_last;
  int unsigned head_qid_last;
  bit tail_write_last;
  int unsigned tail_write_cq_last;
  bit tail_asked;
  int unsigned tail_asked_cq;
  logic [QPtrW-1:0] sq_head_answer;
  int unsigned ring_start;
  int unsigned tail_rd_next;
  bit first_access;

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

  // The bench plays the queue state: it plans every CQ, sends one create or
  // delete event per cycle, and applies the event to its model in the cycle
  // the engine takes it.
  function automatic void plan_queues();
    for (int unsigned q = 0; q < NumQueuesMax; q++) sq_cqid[q] = '0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      planned_size[q] = q == 0 && admin_size >= 0 ? admin_size : $urandom_range(size_max, size_min);
      // some queues straddle a 4 GiB boundary to carry into the upper address half
      if ($urandom_range(1) == 1) base[q] = {32'($urandom), 32'hffff_f000} - 64'(4096 * q * 16);
      else base[q] = {32'($urandom), 20'($urandom), 12'h000};
      vector[q] = VecW'(q == 0 ? 0 : $urandom_range(NumQ - 1));
      ien[q] = q == 0 ? 1'b1 : 1'($urandom_range(3) != 0);
      sq_cqid[q] = QidW'(q == 0 ? 0 : $urandom_range(NumQ - 1));
      sq_head[q] = '0;
      head_history[q].delete();
      head_history[q].push_back('{cycle: cycle, value: 0});
    end
    // every CQ named by at least one SQ when weights ask for it
    for (int unsigned q = 1; q < NumQ; q++) begin
      if (cq_weight[q] != 0 && $urandom_range(1) == 1) sq_cqid[q] = QidW'(q);
    end
  endfunction

  function automatic void apply_create(input int unsigned q);
    cq_valid[q] = 1;
    cq_size[q]  = QPtrW'(planned_size[q]);
    slots[q].delete();
    memory[q].delete();
    for (int unsigned s = 0; s < planned_size[q] + 1; s++) begin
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
  endfunction

  function automatic void send_create(input int unsigned q);
    cfg_queue.push_back('{qid: QidW'(q), create: 1'b1, size: QPtrW'(planned_size[q])});
  endfunction

  function automatic void send_delete(input int unsigned q);
    cfg_queue.push_back('{qid: QidW'(q), create: 1'b0, size: '0});
  endfunction

  function automatic bit cfg_waiting(input int unsigned q);
    foreach (cfg_queue[k]) if (int'(cfg_queue[k].qid) == q) return 1;
    return 0;
  endfunction

  task automatic wait_cfg_sent();
    while (cfg_queue.size() != 0) @(posedge clk);
  endtask

  task automatic create_queues();
    plan_queues();
    for (int unsigned q = 0; q < NumQ; q++) send_create(q);
    wait_cfg_sent();
  endtask

  function automatic int unsigned ring_distance(input int unsigned to, input int unsigned from,
                                                input int unsigned q);
    return (to + entries(q) - from) % entries(q);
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
    if (!rst_n || ctrl.reinit) begin
      tail_asked = 0;
      head_valid_last = 0;
      tail_write_last = 0;
    end else begin
      // The issued tail answered one cycle after its read covers every CQE
      // that has landed, and runs ahead of them by no more than the
      // completions still waiting on that CQ. A create in the answer cycle is
      // already in the model but not yet in the answer.
      if (tail_asked && cq_valid[tail_asked_cq] && !halted[tail_asked_cq] && !stopping &&
          !(cq_cfg_valid && int'(cq_cfg.qid) == tail_asked_cq) &&
          ring_distance(
              int'(cq_tail_rd), exp_tail[tail_asked_cq], tail_asked_cq
          ) > pending_count[tail_asked_cq])
        fail($sformatf(
             "CQ %0d issued tail %0d, CQEs landed up to %0d with %0d waiting",
             tail_asked_cq,
             cq_tail_rd,
             exp_tail[tail_asked_cq],
             pending_count[tail_asked_cq]
             ));
      tail_asked = cq_tail_rd_valid;
      tail_asked_cq = int'(cq_tail_rd_qid);

      // the SQ head of the request cycle, answered in the next one
      if (sq_head_rd_valid) begin
        if (int'(sq_head_rd_qid) >= NumQ) fail("SQ head read of an SQ that does not exist");
        else sq_head_answer = sq_head[int'(sq_head_rd_qid)];
      end

      // coincidences the directed tests must reach
      if (dut.r0_fire && dut.add_valid_q && dut.add_cq_q == dut.r0_cq && !dut.u_list.remove_more)
        count_add_meets_last++;
      // a CQE issue is the cycle in which its tail and the room flag of its
      // CQ are written
      if (dut.tail_write && cq_head_valid && int'(cq_head_event.qid) == int'(dut.s1_cq_q))
        count_head_meets_remove++;
      if (dut.tail_write && head_valid_last && head_qid_last == int'(dut.s1_cq_q))
        count_head_before_remove++;
      if (cq_head_valid && tail_write_last && tail_write_cq_last == int'(cq_head_event.qid))
        count_remove_before_head++;
      if (cq_cfg_valid && dut.tail_write) count_cfg_meets_remove++;
      if (cq_cfg_valid && cq_head_valid) count_cfg_meets_head++;
      if (cq_cfg_valid && dut.halt_write) count_cfg_meets_halt++;
      if (dut.halt_write && dut.tail_write && dut.halt_cq == dut.s1_cq_q) count_halt_meets_remove++;
      if (dut.halt_write && cq_head_valid && int'(cq_head_event.qid) == int'(dut.halt_cq))
        count_halt_meets_head++;
      // an issue that fills its CQ within five cycles of the one before, the
      // fastest one list is served unless an add meets its last removal, and
      // two cycles after it, the fastest one CQ is served at all
      if (dut.tail_write && !dut.s1_room_after && cycle - last_issue[dut.s1_cq_q] <= 5) begin
        count_fill_back_to_back++;
        if (cycle - last_issue[dut.s1_cq_q] == 2) count_fill_fastest++;
      end
      if (dut.tail_write) last_issue[dut.s1_cq_q] = cycle;
      if (dut.pick_valid && dut.list_ready[dut.r0_cq] && !dut.cq_room_q[dut.r0_cq])
        count_refused_full++;
      if (last_remove_q && dut.add_valid_q && int'(dut.add_cq_q) == last_remove_cq_q)
        count_add_after_last++;
      last_remove_q = dut.r0_fire && !dut.u_list.remove_more;
      last_remove_cq_q = int'(dut.r0_cq);
      if (dut.pick_valid && !dut.r0_fire && !ctrl.stop) count_dropped_pick++;
      if (dut.pick_valid && !dut.cq_ready[dut.r0_cq]) count_stale_pick++;
      if (write_order.size() != 0 && idle) fail("idle with a CQE B outstanding");
      head_valid_last = cq_head_valid;
      head_qid_last = int'(cq_head_event.qid);
      tail_write_last = dut.tail_write;
      tail_write_cq_last = int'(dut.s1_cq_q);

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
        automatic hnv_host_ax_t landed = aw_queue.pop_front();
        automatic bit may_fail = b_error_cq < 0 || cq_of_address(landed.addr) == b_error_cq;
        on_land(landed, w_queue.pop_front());
        b_queue.push_back(
            '{due: cycle + longint'($urandom_range(b_delay_max, b_delay_min)), tag: 0,
            resp: may_fail && $urandom_range(999) < b_error_rate ? AxiRespSlverr : AxiRespOkay});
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
      if (consume_stall[full_cq] && cq_valid[full_cq]) begin
        automatic bit full = (exp_tail[full_cq] + 1) % entries(full_cq) == doorbell[full_cq];
        automatic int unsigned waiting = pending_on(full_cq);
        if (full && waiting != 0) begin
          count_full_cycles++;
          if (waiting > count_full_cq_pending_max) count_full_cq_pending_max = waiting;
          if (aw_valid && aw_ready && cq_of_address(aw.addr) != full_cq) count_others_while_full++;
        end
      end
    end
  end

  // DRIVERS

  always @(negedge clk) begin
    cq_cfg_valid = 0;
    cq_head_valid = 0;
    cq_tail_rd_valid = 0;
    if (!rst_n || ctrl.reinit) begin
      cpl_valid = 0;
      aw_ready = 0;
      w_ready = 0;
      b_valid = 0;
      evt_ready = 0;
      cq_info_valid = 0;
    end else begin
      // queue commands
      if (cfg_queue.size() != 0) begin
        cq_cfg_valid = 1;
        cq_cfg = cfg_queue.pop_front();
        if (cq_cfg.create) apply_create(int'(cq_cfg.qid));
        else cq_valid[int'(cq_cfg.qid)] = 0;
      end

      // completion requests
      if (!cpl_valid || cpl_taken) begin
        cpl_valid = 0;
        if (first_access) begin
          automatic int unsigned t = $urandom_range(NumTags - 1);
          first_access = 0;
          cpl = '0;
          cpl.tag = TagW'(t);
          cpl.cid = 16'(t);
          cpl_valid = 1;
        end else if (traffic && $urandom_range(99) < cpl_rate) begin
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

      // host reads CQEs by phase and writes the head doorbell later, one
      // doorbell event per cycle
      for (int unsigned k = 0; k < NumQ; k++) begin
        automatic int unsigned q = (ring_start + k) % NumQ;
        if (!cq_valid[q]) continue;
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
        if (!cq_head_valid && doorbell[q] != host_head[q] && $urandom_range(
                99
            ) < doorbell_rate) begin
          automatic int unsigned s = doorbell[q];
          for (int j = 0; j < write_order.size(); j++)
          if (tags[write_order[j]].cq == q) count_early_doorbell++;
          while (s != host_head[q]) begin
            slots[q][s] = SlotFree;
            s = s == entries(q) - 1 ? 0 : s + 1;
          end
          cq_head_valid = 1;
          cq_head_event = '{
              qid: QidW'(q),
              head: QPtrW'(host_head[q]),
              freed: QPtrW'(ring_distance(host_head[q], doorbell[q], q))
          };
          doorbell[q] = host_head[q];
        end
      end
      ring_start = (ring_start + 1) % NumQ;

      // issued tail reads in turn over the CQs, and SQ head answers
      cq_tail_rd_valid = 1;
      cq_tail_rd_qid = QidW'(tail_rd_next);
      tail_rd_next = (tail_rd_next + 1) % NumQ;
      sq_head_rd = sq_head_answer;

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
    b_error_cq = -1;
    full_cq = 1;
    admin_size = -1;
    evt_ready_rate = 50;
    head_change_rate = 50;
    size_min = 1;
    size_max = 15;
    tags_max = NumTags;
    cq_pending_max = NumTags;
  endtask

  // A queue is deleted for a few cycles before it is created again, as the queue state does.
  task automatic recreate_queues();
    for (int unsigned q = 0; q < NumQ; q++) if (cq_valid[q]) send_delete(q);
    wait_cfg_sent();
    repeat (2) @(posedge clk);
    create_queues();
  endtask

  // Reset and reinit delete every CQ without an event.
  function automatic void forget_queues();
    for (int unsigned q = 0; q < NumQ; q++) cq_valid[q] = 0;
    cfg_queue.delete();
  endfunction

  task automatic reset_block();
    rst_n = 0;
    ctrl  = '0;
    clear_model();
    forget_queues();
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    create_queues();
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
    // With nothing waiting, the issued tail reads of one round must each
    // equal the landed tail.
    if (!busy) repeat (NumQ + 2) @(posedge clk);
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
    forget_queues();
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

  // One 64-entry CQ with the completion rate swept, so that adds meet the
  // removal of the last entry and follow it by one cycle.
  task automatic last_removal_sweep(input bit port_stalls);
    one_cq();
    queue_sizes(63, 63);
    if (port_stalls) host_rates(cpl_rate, 100, 100);
    else no_stalls();
    sweep_cpl_rate();
  endtask

  function automatic bit cq_quiet(input int unsigned q);
    if (cpl_valid && int'(sq_cqid[cpl.sqid]) == q) return 0;
    for (int t = 0; t < NumTags; t++) if (tags[t].state != TagFree && tags[t].cq == q) return 0;
    return 1;
  endfunction

  // One CQ at a time stops taking completions, waits until none of its own
  // is left, and is deleted and created again while the others run, so that
  // queue commands meet CQE issues, head events and halts.
  task automatic recycle_cqs(input int unsigned rounds);
    traffic = 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      automatic int unsigned q = $urandom_range(NumQ - 1);
      automatic int unsigned weight = cq_weight[q];
      automatic int unsigned waited = 0;
      cq_weight[q] = 0;
      while (!cq_quiet(
          q
      ) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (!cq_quiet(q)) fail($sformatf("CQ %0d did not go quiet", q));
      send_delete(q);
      repeat ($urandom_range(4, 1)) @(posedge clk);
      planned_size[q] = $urandom_range(size_max, size_min);
      send_create(q);
      wait_cfg_sent();
      cq_weight[q] = weight;
      repeat ($urandom_range(30, 2)) @(posedge clk);
    end
    traffic = 0;
    quiesce();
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
    cq_cfg_valid = 0;
    cq_cfg = '0;
    cq_head_valid = 0;
    cq_head_event = '0;
    cq_tail_rd_valid = 0;
    cq_tail_rd_qid = '0;
    sq_head_rd = '0;
    sq_head_answer = '0;
    ring_start = 0;
    tail_rd_next = 0;
    first_access = 0;
    for (int q = 0; q < NumQ; q++) last_issue[q] = -100;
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
        last_removal_sweep(0);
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
        last_removal_sweep(1);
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
        at_least("head doorbells one cycle before a removal", count_head_before_remove, 100);
        at_least("head doorbells one cycle after a removal", count_remove_before_head, 100);
      end

      // Queue commands meet CQE issues, head events and halts of other CQs,
      // and halts meet issues and head events of their own CQ.
      "cpl_queue_commands_meet": begin
        queue_sizes(1, 7);
        host_rates(80, 80, 80);
        b_delay(1, 20);
        b_error_rate = 100;
        recycle_cqs(800);
        at_least("queue commands meeting an issue", count_cfg_meets_remove, 20);
        at_least("queue commands meeting a head event", count_cfg_meets_head, 20);
        at_least("queue commands meeting a halt", count_cfg_meets_halt, 1);
        at_least("halts meeting an issue of their CQ", count_halt_meets_remove, 5);
        at_least("halts meeting a head event of their CQ", count_halt_meets_head, 5);
      end

      // CQEs reach one CQ as fast as its list gives them up while the host
      // releases slots in batches, so issues meet a CQ with one free slot.
      "cpl_nearly_full_back_to_back": begin
        one_cq();
        host_rates(100, 100, 5);
        aw_ready_rate = 100;
        w_ready_rate  = 100;
        queue_sizes(2, 5);
        b_delay(1, 4);
        sweep_cpl_rate();
        at_least("issues filling the CQ within five cycles", count_fill_back_to_back, 50);
        at_least("issues filling the CQ two cycles after the one before", count_fill_fastest, 1);
        at_least("proposals refused on a full CQ", count_refused_full, 10);
      end

      // A two-entry admin CQ holds more completions than slots while I/O CQEs
      // keep issuing. A CQE write error then halts it with completions waiting,
      // which drain without a slot.
      "cpl_admin_cq_full": begin
        admin_size = 1;
        queue_sizes(3, 7);
        for (int s = 0; s < NumQ; s++) sq_cqid[s] = QidW'(s);
        full_cq = 0;
        cq_weight[0] = 4;
        cq_pending_max = 8;
        consume_stall[0] = 1;
        traffic = 1;
        repeat (3000) @(posedge clk);
        at_least("cycles with CQ 0 full", count_full_cycles, 1000);
        at_least("CQEs to other CQs while CQ 0 was full", count_others_while_full, 100);
        b_error_cq = 0;
        b_error_rate = 1000;
        consume_stall[0] = 0;
        while (!halted[0] && count_cqe < 100000) @(posedge clk);
        begin
          automatic int unsigned drained = count_drained;
          automatic int unsigned written = count_cqe;
          b_error_rate = 0;
          run(1000);
          at_least("completions drained from the halted CQ 0", count_drained - drained, 1);
          at_least("CQEs after the halt", count_cqe - written, 500);
        end
      end

      // Every context completes into one CQ that the host does not read, so
      // the full CQ holds all the others, then drains in slot and phase order.
      "cpl_full_cq_all_tags": begin
        one_cq();
        admin_size = 15;
        queue_sizes(15, 15);
        full_cq = 0;
        consume_stall[0] = 1;
        cpl_rate = 100;
        traffic = 1;
        while (count_cpl < NumTags) @(posedge clk);
        traffic = 0;
        repeat (200) @(posedge clk);
        at_least("completions waiting on the full CQ", count_full_cq_pending_max, NumTags - 15);
        quiesce();
        at_least("CQEs", count_cqe, NumTags);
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
          forget_queues();
          traffic = 0;
          repeat (2) @(posedge clk);
          #1 rst_n = 1;
          first_access = 1;
          create_queues();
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
    $display("stale proposals %0d, proposals refused on a full CQ %0d", count_stale_pick,
             count_refused_full);
    $display("head event before an issue %0d, after an issue %0d", count_head_before_remove,
             count_remove_before_head);
    $display("queue command meeting an issue %0d, a head event %0d, a halt %0d",
             count_cfg_meets_remove, count_cfg_meets_head, count_cfg_meets_halt);
    $display("halt meeting an issue %0d, a head event %0d", count_halt_meets_remove,
             count_halt_meets_head);
    $display("issues filling the CQ within five cycles %0d, within two %0d",
             count_fill_back_to_back, count_fill_fastest);
    $display("proposals dropped %0d, doorbells ahead of a B %0d, landed with a B outstanding %0d",
             count_dropped_pick, count_early_doorbell, count_land_b_outstanding);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
