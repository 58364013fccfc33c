// Queue state and SQ arbiter together: tail doorbells to every queue back to back while grants run.
module tb_queue_flags;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int NumQueues = Cfg.num_queues;
  localparam int NumCqs = 8;  // I/O CQs 1 to 8
  localparam int SqEntries = 64;
  localparam int Rounds = 12;
  localparam int DrainBound = 100000;  // cycles from the last doorbell until every SQE is fetched
  localparam int WatchdogCycles = 300_000;

  // FETCHER MODEL STATES
  typedef enum int {
    FetchIdle,
    FetchLookup,
    FetchWait,
    FetchSize,
    FetchDecide,
    FetchIssue
  } fetch_state_e;

  typedef struct {
    int qid;
    int count;
    int pool;
    int due;
  } read_t;

  logic clk;
  logic rst_n;
  hnv_ctrl_t ctrl;
  logic db_valid;
  hnv_doorbell_t db;
  logic qcmd_fw_valid;
  hnv_queue_cmd_t qcmd_fw;
  logic qcmd_fw_ready;
  logic qcmd_admin_ready;
  logic [NumQueuesMax-1:0] sq_ready;
  hnv_qprio_e [NumQueuesMax-1:0] sq_prio;
  logic [NumQueuesMax-1:0][2:0] sq_burst;
  logic sq_lookup_valid;
  logic [QidW-1:0] sq_lookup_qid;
  logic sq_info_valid;
  hnv_sq_info_t sq_info;
  logic fetch_adv_valid;
  hnv_sq_adv_t fetch_adv;
  logic head_adv_valid;
  hnv_sq_adv_t head_adv;
  logic [NumQueuesMax-1:0] sq_deleting;
  logic [NumQueuesMax-1:0][QidW-1:0] sq_cqid;
  logic sq_create_valid;
  logic [QidW-1:0] sq_create_qid;
  logic cq_cfg_valid;
  hnv_cq_cfg_t cq_cfg;
  logic cq_head_valid;
  hnv_cq_head_t cq_head;
  logic cq_tail_rd_valid;
  logic [QidW-1:0] cq_tail_rd_qid;
  logic [QPtrW-1:0] sq_head_rd;
  logic cq_info_valid;
  hnv_cq_info_t cq_info;
  logic evt_valid;
  hnv_event_t evt;
  logic evt_lost;
  logic grant_valid;
  hnv_grant_t grant;
  logic grant_ready;
  logic [NumPools-1:0][CreditW-1:0] ctx_ret;
  logic [NumPools-1:0][CreditW-1:0] stage_ret;
  logic size_ret_valid;
  hnv_sq_adv_t size_ret;

  hnv_queue_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .db_valid_i        (db_valid),
      .db_i              (db),
      .qcmd_fw_valid_i   (qcmd_fw_valid),
      .qcmd_fw_i         (qcmd_fw),
      .qcmd_fw_ready_o   (qcmd_fw_ready),
      .qcmd_admin_valid_i(1'b0),
      .qcmd_admin_i      ('0),
      .qcmd_admin_ready_o(qcmd_admin_ready),
      .sq_ready_o        (sq_ready),
      .sq_prio_o         (sq_prio),
      .sq_burst_o        (sq_burst),
      .sq_lookup_valid_i (sq_lookup_valid),
      .sq_lookup_qid_i   (sq_lookup_qid),
      .sq_info_valid_o   (sq_info_valid),
      .sq_info_o         (sq_info),
      .fetch_adv_valid_i (fetch_adv_valid),
      .fetch_adv_i       (fetch_adv),
      .head_adv_valid_i  (head_adv_valid),
      .head_adv_i        (head_adv),
      .sq_halt_valid_i   (1'b0),
      .sq_halt_i         ('0),
      .sq_drop_busy_i    ('0),
      .sq_deleting_o     (sq_deleting),
      .sq_idle_i         ('1),
      .sq_create_valid_o (sq_create_valid),
      .sq_create_qid_o   (sq_create_qid),
      .sq_cqid_o         (sq_cqid),
      .cq_cfg_valid_o    (cq_cfg_valid),
      .cq_cfg_o          (cq_cfg),
      .cq_head_valid_o   (cq_head_valid),
      .cq_head_o         (cq_head),
      .cq_tail_rd_valid_o(cq_tail_rd_valid),
      .cq_tail_rd_qid_o  (cq_tail_rd_qid),
      .cq_tail_rd_i      ('0),
      .sq_head_rd_valid_i(1'b0),
      .sq_head_rd_qid_i  ('0),
      .sq_head_rd_o      (sq_head_rd),
      .cq_lookup_valid_i (1'b0),
      .cq_lookup_qid_i   ('0),
      .cq_info_valid_o   (cq_info_valid),
      .cq_info_o         (cq_info),
      .evt_valid_o       (evt_valid),
      .evt_o             (evt),
      .evt_ready_i       (1'b1),
      .evt_lost_o        (evt_lost)
  );

  hnv_sq_arbiter #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .wrr_i            (wrr),
      .arb_cfg_i        ('{hpw: 8'd2, mpw: 8'd1, lpw: 8'd0}),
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
      .read_slot_ok_i   ('1),
      .ctx_free_valid_i (1'b0),
      .ctx_free_pool_i  (PoolAdmin),
      .size_ret_valid_i (size_ret_valid),
      .size_ret_i       (size_ret),
      .drop_ret_valid_i (1'b0),
      .drop_ret_i       ('0)
  );

  // MODEL
  // Tail as the host wrote it and fetch pointer as the fetcher moved it
  int tail[NumQueues];
  int fetched[NumQueues];
  int posted_total;
  int fetched_total;
  int grants;
  int empty_grants;  // grants sized to zero SQEs
  int errors;
  int cycle;
  bit wrr;
  read_t reads[$];
  int last_fetch_cycle;

  `include "tb_watchdog.svh"

  function automatic int ring(input int value);
    return ((value % SqEntries) + SqEntries) % SqEntries;
  endfunction

  // FETCHER
  // Same cycles as hnv_sq_fetch: lookup in the cycle after the grant, sizing
  // two cycles after the answer, AR at once, and the fetch advance in the
  // cycle in which grant_ready rises again.
  fetch_state_e state;
  hnv_grant_t taken;
  int slot;
  int count;

  always @(posedge clk) begin
    if (!rst_n) begin
      state <= FetchIdle;
      grant_ready <= 1'b1;
      sq_lookup_valid <= 1'b0;
      fetch_adv_valid <= 1'b0;
      size_ret_valid <= 1'b0;
      head_adv_valid <= 1'b0;
      ctx_ret <= '0;
      stage_ret <= '0;
    end else begin
      logic [NumPools-1:0][CreditW-1:0] ret;
      ret = '0;
      sq_lookup_valid <= 1'b0;
      fetch_adv_valid <= 1'b0;
      size_ret_valid  <= 1'b0;
      head_adv_valid  <= 1'b0;
      unique case (state)
        FetchIdle: begin
          if (grant_valid && grant_ready) begin
            taken = grant;
            grants++;
            state <= FetchLookup;
            grant_ready <= 1'b0;
            sq_lookup_valid <= 1'b1;
            sq_lookup_qid <= grant.qid;
          end
        end
        FetchLookup: state <= FetchWait;
        FetchWait: begin
          if (sq_info_valid) begin
            int q;
            int avail;
            int to_end;
            q = int'(taken.qid);
            if (int'(sq_info.fetch_ptr) != fetched[q]) begin
              fail($sformatf(
                   "SQ %0d lookup fetch pointer %0d, fetcher has %0d",
                   q,
                   sq_info.fetch_ptr,
                   fetched[q]
                   ));
            end
            avail  = ring(int'(sq_info.tail) - int'(sq_info.fetch_ptr));
            to_end = SqEntries - int'(sq_info.fetch_ptr);
            count  = int'(taken.count);
            if (avail < count) count = avail;
            if (to_end < count) count = to_end;
            slot = int'(sq_info.fetch_ptr);
            state <= FetchSize;
          end
        end
        FetchSize: state <= FetchDecide;
        FetchDecide: begin
          int unused;
          unused = int'(taken.count) - count;
          ret[taken.pool] = CreditW'(unused);
          if (unused != 0) begin
            size_ret_valid <= 1'b1;
            size_ret <= '{qid: taken.qid, count: SqeBurstW'(unused)};
          end
          if (count == 0) begin
            empty_grants++;
            state <= FetchIdle;
            grant_ready <= 1'b1;
          end else begin
            state <= FetchIssue;
          end
        end
        FetchIssue: begin
          int q;
          q = int'(taken.qid);
          if (count > ring(tail[q] - fetched[q])) begin
            fail($sformatf(
                 "SQ %0d read of %0d with %0d posted", q, count, ring(tail[q] - fetched[q])));
          end
          fetched[q] = ring(fetched[q] + count);
          fetched_total += count;
          last_fetch_cycle = cycle;
          fetch_adv_valid <= 1'b1;
          fetch_adv <= '{qid: taken.qid, count: SqeBurstW'(count)};
          reads.push_back('{qid: q, count: count, pool: int'(taken.pool),
                          due: cycle + $urandom_range(4, 40)});
          state <= FetchIdle;
          grant_ready <= 1'b1;
        end
        default: state <= FetchIdle;
      endcase

      // SQE data returns in order and frees its contexts and staging at once
      if (reads.size() != 0 && reads[0].due <= cycle && !head_adv_valid) begin
        read_t done;
        done = reads.pop_front();
        head_adv_valid <= 1'b1;
        head_adv <= '{qid: QidW'(done.qid), count: SqeBurstW'(done.count)};
        ret[done.pool] = ret[done.pool] + CreditW'(done.count);
      end
      ctx_ret   <= ret;
      stage_ret <= ret;
    end
  end

  // HOST

  function automatic int in_flight(input int q);
    int total;
    total = 0;
    foreach (reads[i]) if (reads[i].qid == q) total += reads[i].count;
    return total;
  endfunction

  task automatic command(input hnv_queue_cmd_t value);
    @(negedge clk);
    qcmd_fw = value;
    qcmd_fw_valid = 1'b1;
    do @(negedge clk); while (!qcmd_fw_ready);
    @(negedge clk);
    qcmd_fw_valid = 1'b0;
  endtask

  task automatic create_queues();
    hnv_queue_cmd_t value;
    for (int c = 0; c <= NumCqs; c++) begin
      value = '0;
      value.op = QopCreateCq;
      value.qid = QidW'(c);
      value.size = QPtrW'(Cfg.queue_entries_max - 1);
      command(value);
    end
    for (int q = 0; q < NumQueues; q++) begin
      value = '0;
      value.op = QopCreateSq;
      value.qid = QidW'(q);
      value.size = QPtrW'(SqEntries - 1);
      value.prio = hnv_qprio_e'($urandom_range(0, 3));
      value.burst = 3'($urandom_range(0, 3));
      value.cqid = q == 0 ? '0 : QidW'(1 + (q - 1) % NumCqs);
      command(value);
      tail[q] = 0;
      fetched[q] = 0;
    end
  endtask

  // One tail doorbell per queue in turn, every other cycle as the register
  // file sends them, each posting one to eight SQEs if the ring has room
  task automatic doorbell_round();
    for (int q = 0; q < NumQueues; q++) begin
      int add;
      int room;
      // The head trails the fetcher, so room is counted from the fetch
      // pointer less the reads in flight and one read whose head advance may
      // not have reached the doorbell check.
      room = SqEntries - 1 - ring(tail[q] - fetched[q]) - in_flight(q) - 8;
      add  = $urandom_range(1, 8);
      if (add > room) add = room < 0 ? 0 : room;
      @(negedge clk);
      if (add != 0) begin
        tail[q] = ring(tail[q] + add);
        posted_total += add;
        db = '{qid: QidW'(q), is_cq: 1'b0, value: 16'(tail[q])};
        db_valid = 1'b1;
      end
      @(negedge clk);
      db_valid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && evt_valid) fail($sformatf("firmware event %0d arg 0x%06h", evt.code, evt.arg));
  end

  initial begin
    int waited;
    int last_doorbell;
    errors = 0;
    cycle = 0;
    posted_total = 0;
    fetched_total = 0;
    grants = 0;
    empty_grants = 0;
    wrr = $test$plusargs("wrr");
    rst_n = 1'b0;
    ctrl = '0;
    db_valid = 1'b0;
    db = '0;
    qcmd_fw_valid = 1'b0;
    qcmd_fw = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    ctrl.enabled = 1'b1;
    create_queues();
    repeat (200) @(negedge clk);

    for (int round = 0; round < Rounds; round++) begin
      doorbell_round();
      repeat ($urandom_range(0, 200)) @(negedge clk);
    end
    last_doorbell = cycle;
    waited = 0;
    while (fetched_total != posted_total && waited < DrainBound) begin
      @(negedge clk);
      waited++;
    end
    repeat (50) @(negedge clk);

    for (int q = 0; q < NumQueues; q++) begin
      if (fetched[q] != tail[q])
        fail($sformatf("SQ %0d fetched to %0d of tail %0d", q, fetched[q], tail[q]));
      if (sq_ready[q]) begin
        fail($sformatf(
             "SQ %0d still ready, prio %0d, credit flag %0d, CQ %0d",
             q,
             sq_prio[q],
             u_arb.sq_credit_ok[q],
             sq_cqid[q]
             ));
      end
    end
    $display("%s: %0d SQEs posted, %0d fetched in %0d grants, %0d grants sized to zero",
             wrr ? "weighted round robin" : "round robin", posted_total, fetched_total, grants,
             empty_grants);
    $display("last fetch %0d cycles after the last doorbell", last_fetch_cycle - last_doorbell);
    // A grant sized to zero means the arbiter picked an SQ again before its
    // fetch advance reached the ready vector.
    if (empty_grants != 0) fail("grants of SQs whose SQEs were all fetched");
    finish_test();
  end

endmodule
