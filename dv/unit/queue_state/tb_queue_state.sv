// Doorbell checks, pointer updates, lookups, halt, resume and deletion of hnv_queue_state.
module tb_queue_state;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int NumQueues = Cfg.num_queues;
  localparam int QuietCycles = 4;  // no check on a queue this long after a change
  localparam int DeleteBound = 200;  // cycles from the last condition to EvtSqDeleted
  localparam int DeleteSettle = 32;  // deletion-done is not taken earlier after the command
  localparam int WatchdogCycles = 400_000;

  // MODEL

  typedef struct {
    bit          valid;
    bit          halted;
    bit          deleting;
    bit          resuming;
    int          size;
    int          tail;
    int          fetch;
    int          head;
    hnv_qprio_e  prio;
    int          burst;
    int          cqid;
    logic [63:0] base;
  } sq_model_t;

  typedef struct {
    bit          valid;
    int          size;
    int          head;
    int          tail;    // issued tail driven on cq_tail_i
    logic [63:0] base;
    int          vector;
    bit          ien;
  } cq_model_t;

  typedef struct {
    int slot;
    int count;
  } read_t;

  sq_model_t sq[NumQueues];
  cq_model_t cq[NumQueues];
  read_t reads[NumQueues][$];
  int busy_until[NumQueues];
  int cq_busy_until[NumQueues];
  int drop_until[NumQueues];
  int idle_from[NumQueues];  // cycle from which sq_idle_i is high
  int delete_cycle[NumQueues];  // last delete or resume command

  hnv_event_t expected_events[$];
  int errors;
  int cycle;
  int doorbells;
  int doorbell_errors;
  int events_seen;
  int lookups_checked;
  int wraps;
  int resumes;
  int deletes;
  int last_doorbell;
  int last_handshake;
  int last_adv;
  int last_halt;
  int last_head;
  hnv_ctrl_t ctrl_before;

  // DUT PORTS

  logic clk;
  logic rst_n;
  hnv_ctrl_t ctrl;
  logic db_valid;
  hnv_doorbell_t db;
  logic qcmd_fw_valid;
  hnv_queue_cmd_t qcmd_fw;
  logic qcmd_fw_ready;
  logic qcmd_admin_valid;
  hnv_queue_cmd_t qcmd_admin;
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
  logic sq_halt_valid;
  hnv_sq_halt_t sq_halt;
  logic [NumQueuesMax-1:0] sq_drop_busy;
  logic [NumQueuesMax-1:0] sq_deleting;
  logic [NumQueuesMax-1:0] sq_idle;
  logic [NumQueuesMax-1:0][QidW-1:0] sq_cqid;
  logic sq_create_valid;
  logic [QidW-1:0] sq_create_qid;
  logic cq_cfg_valid;
  hnv_cq_cfg_t cq_cfg;
  logic cq_head_valid;
  hnv_cq_head_t cq_head;
  logic cq_tail_rd_valid;
  logic [QidW-1:0] cq_tail_rd_qid;
  logic [QPtrW-1:0] cq_tail_rd;
  logic sq_head_rd_valid;
  logic [QidW-1:0] sq_head_rd_qid;
  logic [QPtrW-1:0] sq_head_rd;
  logic cq_lookup_valid;
  logic [QidW-1:0] cq_lookup_qid;
  logic cq_info_valid;
  hnv_cq_info_t cq_info;
  logic evt_valid;
  hnv_event_t evt;
  logic evt_ready;
  logic evt_lost;
  int events_lost;

  hnv_queue_state #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .db_valid_i        (db_valid),
      .db_i              (db),
      .qcmd_fw_valid_i   (qcmd_fw_valid),
      .qcmd_fw_i         (qcmd_fw),
      .qcmd_fw_ready_o   (qcmd_fw_ready),
      .qcmd_admin_valid_i(qcmd_admin_valid),
      .qcmd_admin_i      (qcmd_admin),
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
      .sq_halt_valid_i   (sq_halt_valid),
      .sq_halt_i         (sq_halt),
      .sq_drop_busy_i    (sq_drop_busy),
      .sq_deleting_o     (sq_deleting),
      .sq_idle_i         (sq_idle),
      .sq_create_valid_o (sq_create_valid),
      .sq_create_qid_o   (sq_create_qid),
      .sq_cqid_o         (sq_cqid),
      .cq_cfg_valid_o    (cq_cfg_valid),
      .cq_cfg_o          (cq_cfg),
      .cq_head_valid_o   (cq_head_valid),
      .cq_head_o         (cq_head),
      .cq_tail_rd_valid_o(cq_tail_rd_valid),
      .cq_tail_rd_qid_o  (cq_tail_rd_qid),
      .cq_tail_rd_i      (cq_tail_rd),
      .sq_head_rd_valid_i(sq_head_rd_valid),
      .sq_head_rd_qid_i  (sq_head_rd_qid),
      .sq_head_rd_o      (sq_head_rd),
      .cq_lookup_valid_i (cq_lookup_valid),
      .cq_lookup_qid_i   (cq_lookup_qid),
      .cq_info_valid_o   (cq_info_valid),
      .cq_info_o         (cq_info),
      .evt_valid_o       (evt_valid),
      .evt_o             (evt),
      .evt_ready_i       (evt_ready),
      .evt_lost_o        (evt_lost)
  );

  `include "tb_watchdog.svh"

  // HELPERS

  function automatic int ring(input int value, input int size);
    return ((value % (size + 1)) + (size + 1)) % (size + 1);
  endfunction

  function automatic bit quiet(input int q);
    return cycle >= busy_until[q] && !sq[q].resuming && !sq[q].deleting;
  endfunction

  function automatic void touch(input int q);
    busy_until[q] = cycle + QuietCycles;
  endfunction

  function automatic hnv_event_t make_event(input hnv_evt_code_e code, input int arg);
    hnv_event_t event_value;
    event_value.code = code;
    event_value.arg  = 24'(arg);
    return event_value;
  endfunction

  // Reset of the model, used for rst_ni and for reinit
  function automatic void model_reset();
    for (int q = 0; q < NumQueues; q++) begin
      sq[q] = '{default: 0, prio: QprioUrgent, base: '0};
      cq[q] = '{default: 0, base: '0};
      reads[q].delete();
      busy_until[q] = cycle + QuietCycles;
      cq_busy_until[q] = cycle + QuietCycles;
      drop_until[q] = 0;
      idle_from[q] = 0;
      delete_cycle[q] = 0;
    end
    free_expected.delete();
    cfg_expected.delete();
    sq_create_expected.delete();
    head_reads.delete();
  endfunction

  // DRIVEN INPUTS
  // Inputs change on the falling edge and outputs are sampled just before
  // the rising edge.

  always @(negedge clk) begin
    for (int q = 0; q < NumQueuesMax; q++) begin
      sq_drop_busy[q] = q < NumQueues && cycle < drop_until[q];
      sq_idle[q] = q >= NumQueues || (cycle >= idle_from[q] && reads[q].size() == 0);
    end
  end

  // Completion engine: the issued CQ tail of the requested CQ, one cycle later
  always @(posedge clk) begin
    if (cq_tail_rd_valid) cq_tail_rd <= QPtrW'(cq[int'(cq_tail_rd_qid)].tail);
  end

  // EXPECTED LOOKUP ANSWERS

  typedef struct {
    int           due;
    hnv_sq_info_t info;
  } sq_expect_t;

  typedef struct {
    int           due;
    hnv_cq_info_t info;
  } cq_expect_t;

  typedef struct {
    int due;
    int qid;
    int head;
    int freed;
  } free_expect_t;

  typedef struct {
    int due;
    int qid;
    int head;
  } head_read_t;

  hnv_cq_cfg_t cfg_expected[$];
  int sq_create_expected[$];
  head_read_t head_reads[$];
  int cfg_checked;
  int head_reads_checked;

  sq_expect_t sq_expected[$];
  cq_expect_t cq_expected[$];
  free_expect_t free_expected[$];
  int frees_checked;

  // MONITOR

  always @(posedge clk) begin
    if (rst_n && evt_lost) events_lost++;
  end

  always begin
    @(negedge clk);
    #4;
    if (rst_n) begin
      // Lookup answers arrive exactly two cycles after the request.
      if (sq_info_valid) begin
        if (sq_expected.size() == 0 || sq_expected[0].due != cycle) begin
          fail("unexpected or early SQ lookup answer");
        end else begin
          if (sq_info !== sq_expected[0].info) begin
            fail($sformatf(
                 "SQ lookup of %0d gave base %h size %0d tail %0d fetch %0d, expected %h %0d %0d %0d",
                 sq_info.qid,
                 sq_info.base,
                 sq_info.size,
                 sq_info.tail,
                 sq_info.fetch_ptr,
                 sq_expected[0].info.base,
                 sq_expected[0].info.size,
                 sq_expected[0].info.tail,
                 sq_expected[0].info.fetch_ptr
                 ));
          end
          lookups_checked++;
          void'(sq_expected.pop_front());
        end
      end else if (sq_expected.size() != 0 && sq_expected[0].due <= cycle) begin
        fail("SQ lookup answer missing");
        void'(sq_expected.pop_front());
      end
      if (cq_info_valid) begin
        if (cq_expected.size() == 0 || cq_expected[0].due != cycle) begin
          fail("unexpected or early CQ lookup answer");
        end else begin
          if (cq_info !== cq_expected[0].info) fail("CQ lookup answer differs");
          lookups_checked++;
          void'(cq_expected.pop_front());
        end
      end else if (cq_expected.size() != 0 && cq_expected[0].due <= cycle) begin
        fail("CQ lookup answer missing");
        void'(cq_expected.pop_front());
      end

      // CQ head events, one per accepted head doorbell, three cycles after it
      if (cq_head_valid) begin
        if (free_expected.size() == 0 || free_expected[0].due != cycle) begin
          fail($sformatf("unexpected CQ %0d head event of %0d", cq_head.qid, cq_head.freed));
        end else begin
          if (32'(cq_head.qid) != free_expected[0].qid ||
              32'(cq_head.head) != free_expected[0].head ||
              32'(cq_head.freed) != free_expected[0].freed) begin
            fail($sformatf(
                 "CQ head event %0d head %0d freed %0d, expected %0d head %0d freed %0d",
                 cq_head.qid,
                 cq_head.head,
                 cq_head.freed,
                 free_expected[0].qid,
                 free_expected[0].head,
                 free_expected[0].freed
                 ));
          end
          frees_checked++;
          void'(free_expected.pop_front());
        end
      end else if (free_expected.size() != 0 && free_expected[0].due <= cycle) begin
        fail($sformatf("CQ %0d head event missing", free_expected[0].qid));
        void'(free_expected.pop_front());
      end

      // CQ create and delete events and SQ create events, in command order
      if (cq_cfg_valid) begin
        if (cfg_expected.size() == 0) begin
          fail($sformatf("unexpected CQ %0d configuration event", cq_cfg.qid));
        end else begin
          if (cq_cfg != cfg_expected[0]) begin
            fail($sformatf(
                 "CQ event %0d create %0d size %0d, expected %0d %0d %0d",
                 cq_cfg.qid,
                 cq_cfg.create,
                 cq_cfg.size,
                 cfg_expected[0].qid,
                 cfg_expected[0].create,
                 cfg_expected[0].size
                 ));
          end
          cfg_checked++;
          void'(cfg_expected.pop_front());
        end
      end
      if (sq_create_valid) begin
        if (sq_create_expected.size() == 0 || sq_create_expected[0] != int'(sq_create_qid)) begin
          fail($sformatf("unexpected SQ %0d create event", sq_create_qid));
        end else begin
          void'(sq_create_expected.pop_front());
        end
      end

      // SQ head reads, answered in the next cycle
      if (head_reads.size() != 0 && head_reads[0].due == cycle) begin
        if (32'(sq_head_rd) != head_reads[0].head) begin
          fail($sformatf(
               "SQ %0d head read %0d, expected %0d",
               head_reads[0].qid,
               sq_head_rd,
               head_reads[0].head
               ));
        end
        head_reads_checked++;
        void'(head_reads.pop_front());
      end

      // Events, matched in any order against the expected list
      if (evt_valid && evt_ready) begin
        int found;
        found = -1;
        events_seen++;
        foreach (expected_events[n]) begin
          if (found < 0 && expected_events[n] == evt) found = n;
        end
        if (found >= 0) begin
          expected_events.delete(found);
        end else if (evt.code == EvtSqDeleted || evt.code == EvtSqResumed) begin
          finish_queue_event(evt);
        end else begin
          fail($sformatf("unexpected event code %0d arg 0x%06h", evt.code, evt.arg));
        end
      end

      // Per-queue outputs of queues without a change in flight
      for (int q = 0; q < NumQueues; q++) begin
        if (quiet(q)) begin
          bit ready;
          ready = sq[q].valid && !sq[q].halted && !sq[q].deleting && ctrl.enabled &&
              !ctrl.stop && sq[q].tail != sq[q].fetch;
          if (sq_ready[q] !== ready) fail($sformatf("sq_ready_o[%0d] is %0d", q, sq_ready[q]));
          if (sq_deleting[q] !== 1'b0) fail($sformatf("sq_deleting_o[%0d] set", q));
          if (sq[q].valid) begin
            if (sq_prio[q] !== sq[q].prio || 32'(sq_burst[q]) != sq[q].burst ||
                32'(sq_cqid[q]) != sq[q].cqid) begin
              fail($sformatf("SQ %0d configuration outputs", q));
            end
          end
        end
      end
      for (int q = NumQueues; q < NumQueuesMax; q++) begin
        if (sq_ready[q]) fail("output of a queue beyond the configuration");
      end
      ctrl_before = ctrl;
    end else if (cycle > 1) begin
      if (qcmd_fw_ready || qcmd_admin_ready || evt_valid || sq_info_valid || cq_info_valid ||
          sq_ready != '0) begin
        fail("handshake output high in reset");
      end
    end
  end

  // A deletion or resume finished
  function automatic void finish_queue_event(input hnv_event_t event_value);
    int q;
    q = int'(event_value.arg);
    if (q >= NumQueues) begin
      fail("queue event for a queue beyond the configuration");
    end else if (event_value.code == EvtSqDeleted) begin
      if (!sq[q].deleting) begin
        fail($sformatf("EvtSqDeleted for SQ %0d without a deletion", q));
      end else if (cycle < idle_from[q] || cycle < drop_until[q] || reads[q].size() != 0 ||
                   cycle < delete_cycle[q] + DeleteSettle) begin
        fail($sformatf("SQ %0d deleted before it was idle", q));
      end
      sq[q].valid = 0;
      sq[q].deleting = 0;
      sq[q].halted = 0;
      sq[q].resuming = 0;
      reads[q].delete();
      touch(q);
      deletes++;
    end else begin
      if (!sq[q].resuming) begin
        fail($sformatf("EvtSqResumed for SQ %0d without a resume", q));
      end else if (cycle < drop_until[q]) begin
        fail($sformatf("SQ %0d resumed while reads were still dropped", q));
      end
      if (sq[q].halted) sq[q].fetch = sq[q].head;
      sq[q].halted   = 0;
      sq[q].resuming = 0;
      touch(q);
      resumes++;
    end
  endfunction

  // Deletions and resumes that never finished
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        int ready_cycle;
        ready_cycle = delete_cycle[q];
        if (idle_from[q] > ready_cycle) ready_cycle = idle_from[q];
        if (drop_until[q] > ready_cycle) ready_cycle = drop_until[q];
        if ((sq[q].deleting || sq[q].resuming) && cycle > ready_cycle + DeleteBound) begin
          fail($sformatf("SQ %0d deletion or resume did not finish", q));
          sq[q].deleting = 0;
          sq[q].resuming = 0;
        end
      end
    end
  end

  // STIMULUS

  task automatic queue_command(input hnv_queue_cmd_t command, input bit admin);
    bit done;
    @(negedge clk);
    if (admin) begin
      qcmd_admin = command;
      qcmd_admin_valid = 1'b1;
    end else begin
      qcmd_fw = command;
      qcmd_fw_valid = 1'b1;
    end
    do begin
      #4;
      done = admin ? qcmd_admin_ready : qcmd_fw_ready;
      if (done) apply_command(command);
      @(negedge clk);
    end while (!done);
    qcmd_admin_valid = 1'b0;
    qcmd_fw_valid = 1'b0;
  endtask

  // Model effect of a queue command at its handshake
  function automatic void apply_command(input hnv_queue_cmd_t command);
    int q;
    q = int'(command.qid);
    last_handshake = cycle;
    touch(q);
    cq_busy_until[q] = cycle + QuietCycles + 4;
    busy_until[q] = cycle + QuietCycles + 4;
    unique case (command.op)
      QopCreateSq: begin
        sq[q] = '{
            valid: 1,
            halted: 0,
            deleting: 0,
            resuming: 0,
            size: int'(command.size),
            tail: 0,
            fetch: 0,
            head: 0,
            prio: command.prio,
            burst: int'(command.burst),
            cqid: int'(command.cqid),
            base: {command.base[63:12], 12'd0}
        };
        reads[q].delete();
        sq_create_expected.push_back(q);
      end
      QopCreateCq: begin
        cfg_expected.push_back('{qid: QidW'(q), create: 1'b1, size: command.size});
        cq[q] = '{
            valid: 1,
            size: int'(command.size),
            head: 0,
            tail: 0,
            base: {command.base[63:12], 12'd0},
            vector: int'(command.vector),
            ien: command.ien
        };
      end
      QopDeleteSq: begin
        sq[q].deleting  = 1;
        delete_cycle[q] = cycle;
        if ($urandom_range(0, 1) == 1) idle_from[q] = cycle + $urandom_range(1, 120);
      end
      QopDeleteCq: begin
        cq[q].valid = 0;
        expected_events.push_back(make_event(EvtCqDeleted, q));
        cfg_expected.push_back('{qid: QidW'(q), create: 1'b0, size: command.size});
      end
      QopResumeSq: begin
        if (!sq[q].deleting) sq[q].resuming = 1;
        delete_cycle[q] = cycle;
      end
      default: ;
    endcase
  endfunction

  function automatic hnv_queue_cmd_t create_sq(input int q, input int size);
    hnv_queue_cmd_t command;
    command = '0;
    command.op = QopCreateSq;
    command.qid = QidW'(q);
    command.base = {$urandom, $urandom};
    command.size = QPtrW'(size);
    command.prio = hnv_qprio_e'($urandom_range(0, 3));
    command.burst = 3'($urandom_range(0, 3));
    command.cqid = QidW'($urandom_range(0, NumQueues - 1));
    command.vector = VecW'($urandom);
    command.ien = 1'($urandom);
    return command;
  endfunction

  function automatic hnv_queue_cmd_t create_cq(input int q, input int size);
    hnv_queue_cmd_t command;
    command = create_sq(q, size);
    command.op = QopCreateCq;
    return command;
  endfunction

  function automatic hnv_queue_cmd_t simple_command(input hnv_qop_e op, input int q);
    hnv_queue_cmd_t command;
    command = '0;
    command.op = op;
    command.qid = QidW'(q);
    return command;
  endfunction

  function automatic int random_size();
    unique case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(1, 3);
      1: return $urandom_range(4, 31);
      2: return $urandom_range(32, 300);
      default: return $urandom_range(301, Cfg.queue_entries_max - 1);
    endcase
  endfunction

  // One doorbell write with its expected outcome
  task automatic ring_doorbell(input int q, input bit is_cq, input int value);
    hnv_doorbell_t doorbell;
    doorbell.qid = QidW'(q);
    doorbell.is_cq = is_cq;
    doorbell.value = 16'(value);
    db = doorbell;
    db_valid = 1'b1;
    doorbells++;
    last_doorbell = cycle;
    if (q < NumQueues) begin
      touch(q);
      if (is_cq) cq_busy_until[q] = cycle + QuietCycles;
    end
    if (!ctrl.enabled) begin
      // ignored silently
    end else if (q >= NumQueues || (is_cq ? !cq[q].valid : !sq[q].valid)) begin
      expected_events.push_back(make_event(EvtDoorbellReg, 2 * q + int'(is_cq)));
      doorbell_errors++;
    end else if (!is_cq) begin
      int size;
      int step;
      int room;
      size = sq[q].size;
      step = ring(value - sq[q].tail, size);
      room = size - ring(sq[q].tail - sq[q].head, size);
      if (value > size || step > room) begin
        expected_events.push_back(make_event(EvtDoorbellValue, q));
        doorbell_errors++;
      end else begin
        if (value < sq[q].tail) wraps++;
        sq[q].tail = value;
      end
    end else begin
      int size;
      size = cq[q].size;
      if (value > size || ring(
              value - cq[q].head, size
          ) > ring(
              cq[q].tail - cq[q].head, size
          )) begin
        expected_events.push_back(make_event(EvtDoorbellValue, (1 << 16) | q));
        doorbell_errors++;
      end else begin
        if (value < cq[q].head) wraps++;
        free_expected.push_back('{due: cycle + 3, qid: q, head: value,
                                freed: ring(value - cq[q].head, size)});
        cq[q].head = value;
      end
    end
  endtask

  function automatic int pick_queue();
    return $urandom_range(0, 15) == 0 ? $urandom_range(0, NumQueues - 1) : $urandom_range(0, 11);
  endfunction

  // One random action per cycle, all on the falling edge
  task automatic random_cycle();
    int q;
    @(negedge clk);
    db_valid = 1'b0;
    fetch_adv_valid = 1'b0;
    head_adv_valid = 1'b0;
    sq_halt_valid = 1'b0;
    sq_lookup_valid = 1'b0;
    cq_lookup_valid = 1'b0;
    sq_head_rd_valid = 1'b0;
    evt_ready = $urandom_range(0, 3) != 0;

    // Doorbell, at most one every other cycle as the register file sends them
    q = pick_queue();
    if (cycle > last_doorbell + 1 && $urandom_range(
            0, 2
        ) == 0 && cycle >= busy_until[q] && !sq[q].deleting && !sq[q].resuming) begin
      bit is_cq;
      int value;
      is_cq = 1'($urandom_range(0, 1));
      if (is_cq && cycle < cq_busy_until[q]) begin
        // skip
      end else begin
        int size;
        size = is_cq ? cq[q].size : sq[q].size;
        unique case ($urandom_range(
            0, 9
        ))
          0: value = $urandom_range(0, 65535);
          1: value = size + 1 + $urandom_range(0, 3);
          2: value = is_cq ? cq[q].head : sq[q].tail;
          default: begin
            // A legal value most of the time, wrapping when the ring allows
            if (is_cq) begin
              value =
                  ring(cq[q].head + $urandom_range(0, ring(cq[q].tail - cq[q].head, size)), size);
            end else begin
              value = ring(
                  sq[q].tail + $urandom_range(0, size - ring(sq[q].tail - sq[q].head, size)), size);
            end
          end
        endcase
        if ($urandom_range(0, 40) == 0) q = $urandom_range(NumQueues, 255);
        ring_doorbell(q, is_cq, value);
      end
    end

    // Fetcher: issue, complete or fail a read. Its fetch advances and its
    // halts each come at most every other cycle.
    q = pick_queue();
    if (cycle > last_adv + 1 && cycle >= busy_until[q] && sq[q].valid && !sq[q].halted && !sq[q].deleting &&
        ctrl.enabled && !ctrl.stop) begin
      int available;
      available = ring(sq[q].tail - sq[q].fetch, sq[q].size);
      if (available != 0 && $urandom_range(0, 1) == 0) begin
        int count;
        count = $urandom_range(1, available < 8 ? available : 8);
        fetch_adv_valid = 1'b1;
        fetch_adv.qid = QidW'(q);
        fetch_adv.count = SqeBurstW'(count);
        last_adv = cycle;
        reads[q].push_back('{slot: sq[q].fetch, count: count});
        sq[q].fetch = ring(sq[q].fetch + count, sq[q].size);
        touch(q);
      end
    end
    // A stale advance for a halted SQ is dropped.
    q = pick_queue();
    if (!fetch_adv_valid && cycle > last_adv + 1 && sq[q].valid && sq[q].halted && !sq[q].deleting && !sq[q].resuming && $urandom_range(
            0, 7
        ) == 0) begin
      fetch_adv_valid = 1'b1;
      fetch_adv.qid = QidW'(q);
      fetch_adv.count = SqeBurstW'($urandom_range(1, 8));
      last_adv = cycle;
      touch(q);
    end
    q = pick_queue();
    if (cycle >= busy_until[q] && reads[q].size() != 0 && !sq[q].halted && cycle > last_head + 1)
    begin
      read_t oldest;
      last_head = cycle;
      oldest = reads[q].pop_front();
      if ($urandom_range(0, 15) == 0 && cycle > last_halt + 1) begin
        last_halt = cycle;
        sq_halt_valid = 1'b1;
        sq_halt.qid = QidW'(q);
        sq_halt.slot = QPtrW'(oldest.slot);
        if (oldest.slot != sq[q].head) fail("testbench read order");
        sq[q].halted = 1;
        sq[q].fetch  = oldest.slot;
        reads[q].delete();
        drop_until[q] = cycle + $urandom_range(1, 200);
      end else begin
        head_adv_valid = 1'b1;
        head_adv.qid = QidW'(q);
        head_adv.count = SqeBurstW'(oldest.count);
        sq[q].head = ring(sq[q].head + oldest.count, sq[q].size);
      end
      touch(q);
    end

    // Issued CQ tail moves on, leaving one slot empty
    q = pick_queue();
    if (cycle >= cq_busy_until[q] && cq[q].valid && $urandom_range(
            0, 1
        ) == 0 && ring(
            cq[q].tail + 1, cq[q].size
        ) != cq[q].head && cycle > last_doorbell + 2) begin
      cq[q].tail = ring(cq[q].tail + 1, cq[q].size);
      cq_busy_until[q] = cycle + QuietCycles;
      busy_until[q] = cycle + QuietCycles;
    end

    // Lookups of quiet queues
    q = pick_queue();
    if ($urandom_range(0, 3) == 0 && quiet(q) && cycle + 3 > busy_until[q]) begin
      sq_expect_t expect_value;
      sq_lookup_valid = 1'b1;
      sq_lookup_qid = QidW'(q);
      expect_value.due = cycle + 2;
      expect_value.info.qid = QidW'(q);
      expect_value.info.base = sq[q].base;
      expect_value.info.size = QPtrW'(sq[q].size);
      expect_value.info.fetch_ptr = QPtrW'(sq[q].fetch);
      expect_value.info.tail = sq[q].valid && !sq[q].halted && ctrl.enabled && !ctrl.stop ?
          QPtrW'(sq[q].tail) : QPtrW'(sq[q].fetch);
      if (!sq[q].valid) begin
        // Contents of a queue never created are not defined; skip the check.
        sq_lookup_valid = 1'b0;
      end else begin
        sq_expected.push_back(expect_value);
      end
      busy_until[q] = cycle + 3;
    end
    // SQ head read of the completion engine
    q = pick_queue();
    if ($urandom_range(0, 2) == 0 && quiet(q) && sq[q].valid) begin
      sq_head_rd_valid = 1'b1;
      sq_head_rd_qid   = QidW'(q);
      head_reads.push_back('{due: cycle + 1, qid: q, head: sq[q].head});
    end

    q = pick_queue();
    if ($urandom_range(0, 3) == 0 && cycle >= cq_busy_until[q] && cq[q].valid) begin
      cq_expect_t expect_value;
      cq_lookup_valid = 1'b1;
      cq_lookup_qid = QidW'(q);
      expect_value.due = cycle + 2;
      expect_value.info.base = cq[q].base;
      expect_value.info.vector = VecW'(cq[q].vector);
      expect_value.info.ien = cq[q].ien;
      cq_expected.push_back(expect_value);
    end
  endtask

  task automatic run_cycles(input int count);
    repeat (count) random_cycle();
    @(negedge clk);
    db_valid = 1'b0;
    fetch_adv_valid = 1'b0;
    head_adv_valid = 1'b0;
    sq_halt_valid = 1'b0;
    sq_lookup_valid = 1'b0;
    cq_lookup_valid = 1'b0;
    sq_head_rd_valid = 1'b0;
  endtask

  // Queue commands run beside the random traffic.
  task automatic command_process(input int count);
    for (int n = 0; n < count; n++) begin
      int q;
      repeat ($urandom_range(5, 60)) @(negedge clk);
      q = pick_queue();
      if (sq[q].deleting || sq[q].resuming) continue;
      unique case ($urandom_range(
          0, 9
      ))
        0, 1: if (!sq[q].valid) queue_command(create_sq(q, random_size()), 0);
        2: if (!cq[q].valid) queue_command(create_cq(q, random_size()), 0);
        3: if (sq[q].valid) queue_command(simple_command(QopDeleteSq, q), 0);
        4:
        if (cq[q].valid && $urandom_range(0, 2) == 0) begin
          queue_command(simple_command(QopDeleteCq, q), 0);
        end
        5, 6: if (sq[q].valid && sq[q].halted) queue_command(simple_command(QopResumeSq, q), 0);
        default: ;
      endcase
    end
  endtask

  // Doorbell errors that meet a full event FIFO are lost, one pulse each
  task automatic directed_event_loss();
    int lost_before;
    @(negedge clk);
    evt_ready   = 1'b0;
    lost_before = events_lost;
    for (int n = 0; n < 6; n++) begin
      @(negedge clk);
      ring_doorbell(NumQueues + n, 1'b0, 0);
      @(negedge clk);
      db_valid = 1'b0;
    end
    repeat (4) @(negedge clk);
    if (events_lost - lost_before != 2) begin
      fail($sformatf(
           "%0d doorbell events lost with a full event FIFO, expected 2", events_lost - lost_before
           ));
    end
    void'(expected_events.pop_back());
    void'(expected_events.pop_back());
  endtask

  task automatic drain_events();
    int waited;
    evt_ready = 1'b1;
    waited = 0;
    while ((expected_events.size() != 0 || any_pending()) && waited < 2000) begin
      @(negedge clk);
      evt_ready = 1'b1;
      waited++;
    end
    repeat (10) @(negedge clk);
    if (expected_events.size() != 0) begin
      fail($sformatf(
           "%0d expected events never arrived, first code %0d arg 0x%06h",
           expected_events.size(),
           expected_events[0].code,
           expected_events[0].arg
           ));
      expected_events.delete();
    end
  endtask

  function automatic bit any_pending();
    for (int q = 0; q < NumQueues; q++) begin
      if (sq[q].deleting || sq[q].resuming) return 1;
    end
    return 0;
  endfunction

  // Doorbells on a small queue that wrap past its size, one step at a time
  task automatic directed_wrap();
    int q;
    q = 3;
    queue_command(create_cq(q, 4), 1);
    queue_command(create_sq(q, 4), 1);
    repeat (6) @(negedge clk);
    for (int step = 0; step < 12; step++) begin
      @(negedge clk);
      busy_until[q] = cycle + 100;
      ring_doorbell(q, 0, ring(sq[q].tail + 3, 4));
      busy_until[q] = cycle + 100;
      @(negedge clk);
      db_valid = 1'b0;
      // A tail past the head overruns, and so does size + 1
      repeat (4) @(negedge clk);
      ring_doorbell(q, 0, ring(sq[q].head + 4, 4) == sq[q].tail ? 5 : ring(sq[q].head + 4, 4));
      busy_until[q] = cycle + 100;
      @(negedge clk);
      db_valid = 1'b0;
      repeat (4) @(negedge clk);
      fetch_adv_valid = 1'b1;
      fetch_adv.qid   = QidW'(q);
      fetch_adv.count = SqeBurstW'(ring(sq[q].tail - sq[q].fetch, 4));
      reads[q].push_back('{slot: sq[q].fetch, count: ring(sq[q].tail - sq[q].fetch, 4)});
      sq[q].fetch = sq[q].tail;
      @(negedge clk);
      fetch_adv_valid = 1'b0;
      head_adv_valid = 1'b1;
      head_adv.qid = QidW'(q);
      head_adv.count = SqeBurstW'(reads[q][0].count);
      sq[q].head = ring(sq[q].head + reads[q][0].count, 4);
      void'(reads[q].pop_front());
      @(negedge clk);
      head_adv_valid = 1'b0;
      touch(q);
      repeat (6) @(negedge clk);
    end
    // CQ head bound by the issued tail
    for (int step = 0; step < 12; step++) begin
      cq[q].tail = ring(cq[q].tail + 2, 4);
      if (ring(cq[q].tail - cq[q].head, 4) == 4) cq[q].tail = ring(cq[q].tail - 1, 4);
      repeat (2) @(negedge clk);
      ring_doorbell(q, 1, ring(cq[q].tail + 1, 4));
      @(negedge clk);
      db_valid = 1'b0;
      repeat (4) @(negedge clk);
      ring_doorbell(q, 1, cq[q].tail);
      @(negedge clk);
      db_valid = 1'b0;
      repeat (6) @(negedge clk);
    end
  endtask

  // EXACT FLAG TIMELINE
  // The collision tests record each change of an SQ with the first cycle in
  // which the interface specification makes it visible on sq_ready_o, and
  // check sq_ready_o of those SQs in every cycle. Cycle n is the cycle in
  // which an input is driven.
  localparam int DoorbellVisible = 3;  // tail doorbell
  localparam int FetchVisible = 2;  // fetch advance or halt
  localparam int HeldHaltVisible = 3;  // halt that meets a fetch advance
  localparam int CommandVisible = 2;  // queue command handshake

  typedef enum int {
    FieldTail,
    FieldFetch,
    FieldValid,
    FieldHalted,
    FieldDeleting
  } field_e;

  typedef struct {
    int at;
    int value;
  } stamp_t;

  stamp_t timeline[NumQueues][5][$];
  bit exact[NumQueues];
  int exact_checks;
  int scenarios;

  function automatic void stamp(input int q, input field_e field, input int at, input int value);
    timeline[q][field].push_back('{at: at, value: value});
  endfunction

  function automatic int value_at(input int q, input field_e field, input int at);
    int best;
    int value;
    best  = -1;
    value = 0;
    foreach (timeline[q][field][i]) begin
      if (timeline[q][field][i].at <= at && timeline[q][field][i].at >= best) begin
        best  = timeline[q][field][i].at;
        value = timeline[q][field][i].value;
      end
    end
    return value;
  endfunction

  function automatic int last_value(input int q, input field_e field);
    return value_at(q, field, 1 << 30);
  endfunction

  function automatic bit ready_at(input int q, input int at);
    return value_at(q, FieldValid, at) != 0 && value_at(q, FieldHalted, at) == 0 &&
        value_at(q, FieldDeleting, at) == 0 && ctrl.enabled && !ctrl.stop &&
        value_at(q, FieldTail, at) != value_at(q, FieldFetch, at);
  endfunction

  // Start exact checks of an SQ from the model state
  function automatic void exact_start(input int q);
    for (int f = 0; f < 5; f++) timeline[q][f].delete();
    stamp(q, FieldTail, 0, sq[q].tail);
    stamp(q, FieldFetch, 0, sq[q].fetch);
    stamp(q, FieldValid, 0, int'(sq[q].valid));
    stamp(q, FieldHalted, 0, int'(sq[q].halted));
    stamp(q, FieldDeleting, 0, int'(sq[q].deleting));
    exact[q] = 1;
  endfunction

  always begin
    @(negedge clk);
    #4;
    if (rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (exact[q]) begin
          if (sq_ready[q] !== ready_at(q, cycle)) begin
            fail($sformatf(
                 "sq_ready_o[%0d] is %0d, expected %0d (tail %0d fetch %0d halted %0d)",
                 q,
                 sq_ready[q],
                 ready_at(
                     q, cycle
                 ),
                 value_at(
                     q, FieldTail, cycle
                 ),
                 value_at(
                     q, FieldFetch, cycle
                 ),
                 value_at(
                     q, FieldHalted, cycle
                 )
                 ));
          end
          exact_checks++;
        end
      end
    end
  end

  // Inputs of one cycle, driven at its falling edge
  task automatic idle_inputs();
    db_valid = 1'b0;
    fetch_adv_valid = 1'b0;
    head_adv_valid = 1'b0;
    sq_halt_valid = 1'b0;
    sq_lookup_valid = 1'b0;
    cq_lookup_valid = 1'b0;
    sq_head_rd_valid = 1'b0;
  endtask

  task automatic quiet_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic exact_doorbell(input int q, input int value);
    ring_doorbell(q, 1'b0, value);
    stamp(q, FieldTail, cycle + DoorbellVisible, value);
  endtask

  // Fetch advance as the fetcher sends it at its AR handshake
  task automatic exact_fetch(input int q, input int count, input bit held_halt);
    fetch_adv_valid = 1'b1;
    fetch_adv.qid   = QidW'(q);
    fetch_adv.count = SqeBurstW'(count);
    if (value_at(q, FieldHalted, cycle + 1) == 0) begin
      reads[q].push_back('{slot: sq[q].fetch, count: count});
      sq[q].fetch = ring(sq[q].fetch + count, sq[q].size);
      stamp(q, FieldFetch, cycle + FetchVisible, sq[q].fetch);
    end
    touch(q);
  endtask

  // Halt at the oldest outstanding read, which starts at the head
  task automatic exact_halt(input int q, input bit behind_advance);
    int at;
    at = cycle + (behind_advance ? HeldHaltVisible : FetchVisible);
    sq_halt_valid = 1'b1;
    sq_halt.qid = QidW'(q);
    sq_halt.slot = QPtrW'(sq[q].head);
    sq[q].halted = 1;
    sq[q].fetch = sq[q].head;
    reads[q].delete();
    drop_until[q] = cycle + 20;
    stamp(q, FieldFetch, at, sq[q].head);
    stamp(q, FieldHalted, at, 1);
    touch(q);
  endtask

  // Head advances for every read of an SQ, so its ring has room again
  task automatic retire_reads(input int q);
    while (reads[q].size() != 0) begin
      read_t oldest;
      @(negedge clk);
      idle_inputs();
      oldest = reads[q].pop_front();
      head_adv_valid = 1'b1;
      head_adv.qid = QidW'(q);
      head_adv.count = SqeBurstW'(oldest.count);
      sq[q].head = ring(sq[q].head + oldest.count, sq[q].size);
      touch(q);
      @(negedge clk);
      idle_inputs();
    end
    @(negedge clk);
    idle_inputs();
    quiet_cycles(6);
  endtask

  // Fetch what is posted and retire it, so the ring of the SQ is empty
  task automatic empty_ring(input int q);
    int posted;
    posted = ring(sq[q].tail - sq[q].fetch, sq[q].size);
    if (posted != 0) begin
      @(negedge clk);
      idle_inputs();
      exact_fetch(q, posted, 0);
      @(negedge clk);
      idle_inputs();
      quiet_cycles(4);
    end
    retire_reads(q);
  endtask

  // Resume a halted SQ and wait for it to take effect
  task automatic exact_resume(input int q);
    int waited;
    exact[q] = 0;
    quiet_cycles(24);
    queue_command(simple_command(QopResumeSq, q), 0);
    waited = 0;
    while (sq[q].resuming && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (sq[q].resuming) fail($sformatf("SQ %0d resume did not finish", q));
    quiet_cycles(4);
    exact_start(q);
  endtask

  // A tail doorbell of an SQ, with a fetch advance, a halt or both offset
  // from it by -3 to +3 cycles. The doorbell writes in its cycle + 2, so the
  // offsets cover advances and halts written before, with and after it.
  task automatic collide_doorbell(input int q, input int other, input int offset, input int more,
                                  input int kind);
    int start;
    int posted;
    int count;
    // Two SQEs posted and not fetched
    empty_ring(q);
    @(negedge clk);
    idle_inputs();
    exact_doorbell(q, ring(sq[q].tail + 2, sq[q].size));
    quiet_cycles(6);
    posted = ring(sq[q].tail - sq[q].fetch, sq[q].size);
    start  = cycle + 4;
    for (int n = 0; n < 14; n++) begin
      @(negedge clk);
      idle_inputs();
      if (cycle == start) exact_doorbell(q, ring(sq[q].tail + more, sq[q].size));
      if (cycle == start + offset) begin
        // An advance after the doorbell's tail is visible may take its SQEs.
        count = offset >= DoorbellVisible ? posted + more : posted;
        unique case (kind)
          0: exact_fetch(q, count, 0);
          1: exact_halt(q, 0);
          2: begin
            exact_fetch(q, count, 0);
            exact_halt(q, 1);
          end
          default: begin
            exact_fetch(q, count, 0);
            exact_halt(other, 1);
          end
        endcase
      end
    end
    scenarios++;
    if (kind != 0) exact_resume(q);
    if (kind == 3) exact_resume(other);
    retire_reads(q);
    if (kind == 3) retire_reads(other);
  endtask

  // A create of one SQ applied in the cycle in which a doorbell and a fetch
  // advance of another SQ write, then a doorbell to the new SQ at once
  task automatic collide_create(input int q, input int created);
    hnv_queue_cmd_t command;
    empty_ring(q);
    @(negedge clk);
    idle_inputs();
    exact_doorbell(q, ring(sq[q].tail + 3, sq[q].size));
    quiet_cycles(6);
    @(negedge clk);
    idle_inputs();
    exact_doorbell(q, ring(sq[q].tail + 1, sq[q].size));
    @(negedge clk);
    idle_inputs();
    exact_fetch(q, 3, 0);
    command = create_sq(created, 7);
    command.cqid = 1;
    qcmd_fw = command;
    qcmd_fw_valid = 1'b1;
    #4;
    if (!qcmd_fw_ready) fail("create was not taken at once");
    apply_command(command);
    stamp(created, FieldTail, cycle + CommandVisible, 0);
    stamp(created, FieldFetch, cycle + CommandVisible, 0);
    stamp(created, FieldValid, cycle + CommandVisible, 1);
    exact[created] = 1;
    @(negedge clk);
    idle_inputs();
    qcmd_fw_valid = 1'b0;
    // Checked before the create is visible, so the SQ does not exist yet
    db = '{qid: QidW'(created), is_cq: 1'b0, value: 16'd1};
    db_valid = 1'b1;
    last_doorbell = cycle;
    expected_events.push_back(make_event(EvtDoorbellReg, 2 * created));
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    idle_inputs();
    exact_doorbell(created, 2);
    quiet_cycles(8);
    scenarios++;
    retire_reads(q);
  endtask

  // Tail doorbells in every other cycle from a delete until deletion-done
  // can fire. The SQ stays valid, so each is applied, and it never becomes
  // ready again.
  task automatic collide_delete(input int q);
    int stop_at;
    empty_ring(q);
    @(negedge clk);
    idle_inputs();
    exact_doorbell(q, ring(sq[q].tail + 1, sq[q].size));
    @(negedge clk);
    idle_inputs();
    qcmd_fw = simple_command(QopDeleteSq, q);
    qcmd_fw_valid = 1'b1;
    #4;
    if (!qcmd_fw_ready) fail("delete was not taken at once");
    apply_command(qcmd_fw);
    idle_from[q] = cycle + 60;
    stamp(q, FieldDeleting, cycle + CommandVisible, 1);
    stop_at = cycle + 50;
    while (cycle < stop_at) begin
      @(negedge clk);
      idle_inputs();
      qcmd_fw_valid = 1'b0;
      if (cycle % 2 == 0 && ring(sq[q].tail - sq[q].head, sq[q].size) < sq[q].size) begin
        exact_doorbell(q, ring(sq[q].tail + 1, sq[q].size));
      end
    end
    @(negedge clk);
    idle_inputs();
    while (sq[q].deleting) @(negedge clk);
    exact[q] = 0;
    scenarios++;
  endtask

  task automatic directed_collisions();
    int q;
    int other;
    q = 5;
    other = 6;
    queue_command(create_cq(1, 63), 1);
    queue_command(create_sq(q, 7), 1);
    queue_command(create_sq(other, 7), 1);
    quiet_cycles(8);
    @(negedge clk);
    idle_inputs();
    exact_doorbell(other, 2);
    quiet_cycles(6);
    exact_start(q);
    exact_start(other);
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        collide_doorbell(q, other, offset, 0, kind);
        collide_doorbell(q, other, offset, 3, kind);
      end
    end
    collide_create(q, 40);
    collide_delete(q);
    drain_events();
  endtask

  // SEQUENCE

  initial begin
    errors = 0;
    cycle = 0;
    doorbells = 0;
    doorbell_errors = 0;
    events_seen = 0;
    lookups_checked = 0;
    frees_checked = 0;
    wraps = 0;
    resumes = 0;
    deletes = 0;
    last_doorbell = 0;
    rst_n = 1'b0;
    ctrl = '0;
    ctrl_before = '0;
    db_valid = 1'b0;
    db = '0;
    qcmd_fw_valid = 1'b0;
    qcmd_fw = '0;
    qcmd_admin_valid = 1'b0;
    qcmd_admin = '0;
    sq_lookup_valid = 1'b0;
    sq_lookup_qid = '0;
    fetch_adv_valid = 1'b0;
    fetch_adv = '0;
    head_adv_valid = 1'b0;
    head_adv = '0;
    sq_halt_valid = 1'b0;
    sq_halt = '0;
    cq_lookup_valid = 1'b0;
    cq_lookup_qid = '0;
    sq_head_rd_valid = 1'b0;
    sq_head_rd_qid = '0;
    evt_ready = 1'b1;
    cfg_checked = 0;
    head_reads_checked = 0;
    exact_checks = 0;
    scenarios = 0;
    foreach (exact[q]) exact[q] = 0;
    last_handshake = 0;
    last_adv = 0;
    last_halt = 0;
    last_head = 0;
    model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Doorbells while disabled are ignored silently.
    queue_command(create_cq(0, 15), 1);
    queue_command(create_sq(0, 15), 1);
    repeat (8) @(negedge clk);
    for (int n = 0; n < 20; n++) begin
      @(negedge clk);
      ring_doorbell($urandom_range(0, 200), 1'($urandom_range(0, 1)), $urandom);
      @(negedge clk);
      db_valid = 1'b0;
    end
    repeat (10) @(negedge clk);
    ctrl.enabled = 1'b1;

    if ($test$plusargs("collide")) begin
      directed_collisions();
      $display("%0d collision cases, %0d exact flag checks, %0d wraps", scenarios, exact_checks,
               wraps);
      if (scenarios < 58 || wraps == 0) fail("collision cases missing");
      finish_test();
    end

    directed_wrap();
    drain_events();
    directed_event_loss();
    drain_events();

    // Random traffic with queue commands beside it
    for (int round = 0; round < 6; round++) begin
      for (int q = 0; q < 12; q++) begin
        if (!cq[q].valid) queue_command(create_cq(q, random_size()), 0);
        if (!sq[q].valid) queue_command(create_sq(q, random_size()), 0);
      end
      fork
        run_cycles(6000);
        command_process(60);
      join
      drain_events();
      $display(
          "round %0d: %0d doorbells, %0d rejected, %0d events, %0d lookups, %0d wraps, %0d resumes, %0d deletes",
          round, doorbells, doorbell_errors, events_seen, lookups_checked, wraps, resumes, deletes);

      // Reinit in the middle of the rounds, reset once
      if (round == 2) begin
        @(negedge clk);
        ctrl.reinit = 1'b1;
        ctrl.stop   = 1'b1;
        @(negedge clk);
        ctrl.reinit = 1'b0;
        ctrl.stop   = 1'b0;
        model_reset();
        sq_expected.delete();
        cq_expected.delete();
      end
      if (round == 4) begin
        fork
          run_cycles(50);
          begin
            repeat (30) @(negedge clk);
            rst_n = 1'b0;
          end
        join
        model_reset();
        expected_events.delete();
        sq_expected.delete();
        cq_expected.delete();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        // A command in the first cycle after reset waits for ready.
        queue_command(create_cq(0, 7), 1);
      end
    end

    $display("%0d CQ head events, %0d CQ configuration events, %0d SQ head reads checked",
             frees_checked, cfg_checked, head_reads_checked);
    if (doorbell_errors == 0 || wraps == 0 || resumes == 0 || deletes == 0 ||
        lookups_checked < 1000 || frees_checked < 100 || cfg_checked < 20 ||
        head_reads_checked < 1000) begin
      fail("random traffic missed a case");
    end
    finish_test();
  end

endmodule
