// Gate-level test of the queue state netlist at 33 queues.
`timescale 1ns / 1ps

module tb_gate_queue_state_reduced;

  localparam integer QueuesMax = 129;
  localparam integer CmdBits = 110;
  localparam integer InfoBits = 108;
  localparam integer CqInfoBits = 73;
  localparam integer QcmdWait = 40;  // a command after a Delete SQ waits 32 cycles
  localparam integer EventWait = 8;  // no cycle given: compare in n + 2, then the event queue
  localparam integer DeleteSettle = 32;  // fetch stop settling before the idle test
  localparam integer StopWait = 2;  // no cycle given: the stop reaches a flop of the ready AND
  localparam integer DoorbellQueue = 4;
  localparam [2:0] CtrlOff = 3'b000;  // enabled, stop, reinit
  localparam [2:0] CtrlEnabled = 3'b100;
  localparam [2:0] CtrlStop = 3'b110;
  localparam [2:0] CtrlReinit = 3'b111;
  localparam [3:0] QopCreateSq = 4'h1;
  localparam [3:0] QopCreateCq = 4'h2;
  localparam [3:0] QopDeleteSq = 4'h3;
  localparam [3:0] QopDeleteCq = 4'h4;
  localparam [3:0] QopResumeSq = 4'h5;
  localparam [1:0] PrioUrgent = 2'b00;
  localparam [1:0] PrioHigh = 2'b01;
  localparam [1:0] PrioMedium = 2'b10;
  localparam [1:0] PrioLow = 2'b11;
  localparam [7:0] EvtDoorbellValue = 8'h01;
  localparam [7:0] EvtDoorbellReg = 8'h02;
  localparam [7:0] EvtSqDeleted = 8'h09;
  localparam [7:0] EvtSqResumed = 8'h0d;
  localparam [7:0] EvtCqDeleted = 8'h0e;

  // Queues of the sequence
  localparam [7:0] IoCq = 8'd5;
  localparam [7:0] IoSq = 8'd7;
  localparam [7:0] LastSq = 8'd32;
  localparam [11:0] AdminSqSize = 12'd7;
  localparam [11:0] AdminCqSize = 12'd3;
  localparam [11:0] IoCqSize = 12'd31;
  localparam [11:0] IoSqSize = 12'd15;
  localparam [11:0] LastSqSize = 12'd63;
  localparam [63:0] AdminSqBase = 64'h0000_0001_0000_1000;
  localparam [63:0] AdminCqBase = 64'h0000_0001_0000_2000;
  localparam [63:0] IoCqBase = 64'h0000_0040_0002_0000;
  localparam [63:0] IoSqBase = 64'h0000_0040_0001_0000;
  localparam [63:0] LastSqBase = 64'h0000_0040_0003_0000;
  localparam [63:0] IoCqBaseAgain = 64'h0000_0050_0001_0000;
  localparam [63:0] IoSqBaseAgain = 64'h0000_0050_0000_0000;

  reg     [            2:0] ctrl;
  reg                       db_valid;
  reg     [           24:0] db;  // qid, is CQ, value
  reg                       qcmd_fw_valid;
  reg     [    CmdBits-1:0] qcmd_fw;
  wire                      qcmd_fw_ready;
  reg                       qcmd_admin_valid;
  reg     [    CmdBits-1:0] qcmd_admin;
  wire                      qcmd_admin_ready;
  wire    [  QueuesMax-1:0] sq_ready;
  wire    [2*QueuesMax-1:0] sq_prio;
  wire    [3*QueuesMax-1:0] sq_burst;
  reg                       lookup_valid;
  reg     [            7:0] lookup_qid;
  wire                      info_valid;
  wire    [   InfoBits-1:0] info;  // qid, base, size, tail, fetch pointer
  reg                       fetch_adv_valid;
  reg     [           11:0] fetch_adv;  // qid, count
  reg                       head_adv_valid;
  reg     [           11:0] head_adv;
  reg                       halt_valid;
  reg     [           19:0] halt;  // qid, slot
  reg     [  QueuesMax-1:0] drop_busy;
  wire    [  QueuesMax-1:0] sq_deleting;
  reg     [  QueuesMax-1:0] sq_idle;
  wire                      sq_create_valid;
  wire    [            7:0] sq_create_qid;
  wire    [8*QueuesMax-1:0] sq_cqid;
  wire                      cq_cfg_valid;
  wire    [           20:0] cq_cfg;  // qid, create, size
  wire                      cq_head_valid;
  wire    [           31:0] cq_head;  // qid, head, slots freed
  wire                      tail_rd_valid;
  wire    [            7:0] tail_rd_qid;
  reg     [           11:0] tail_rd;
  reg                       head_rd_valid;
  reg     [            7:0] head_rd_qid;
  wire    [           11:0] head_rd;
  reg                       cq_lookup_valid;
  reg     [            7:0] cq_lookup_qid;
  wire                      cq_info_valid;
  wire    [ CqInfoBits-1:0] cq_info;  // base, vector, IEN
  wire                      evt_valid;
  wire    [           31:0] evt;  // code, argument
  reg                       evt_ready;
  wire                      evt_lost;

  // Completion engine model and monitors
  reg     [           11:0] issued_tail                                   [0:255];
  reg                       tail_rd_q;
  reg     [            7:0] tail_rd_qid_q;
  integer                   tail_rd_cycle;
  reg     [            7:0] tail_rd_seen;
  reg     [  QueuesMax-1:0] created;
  integer                   admin_taken;
  integer                   fw_taken;
  integer                   taken_cycle;
  integer                   cfg_count;
  integer                   cfg_cycle;
  reg     [           20:0] cfg_last;
  integer                   create_count;
  integer                   create_cycle;
  reg     [            7:0] create_last;
  integer                   head_count;
  integer                   head_cycle;
  reg     [           31:0] head_last;
  integer                   info_count;
  integer                   info_cycle;
  reg     [   InfoBits-1:0] info_last;
  integer                   cq_info_count;
  integer                   cq_info_cycle;
  reg     [ CqInfoBits-1:0] cq_info_last;
  integer                   lost_count;
  integer                   lost_cycle;
  integer                   event_cycle;
  integer                   at;
  integer                   taken;
  integer                   mark;
  reg     [            7:0] spare_qid;
  integer                   i;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_queue_state_reduced dut (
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
      .sq_lookup_valid_i (lookup_valid),
      .sq_lookup_qid_i   (lookup_qid),
      .sq_info_valid_o   (info_valid),
      .sq_info_o         (info),
      .fetch_adv_valid_i (fetch_adv_valid),
      .fetch_adv_i       (fetch_adv),
      .head_adv_valid_i  (head_adv_valid),
      .head_adv_i        (head_adv),
      .sq_halt_valid_i   (halt_valid),
      .sq_halt_i         (halt),
      .sq_drop_busy_i    (drop_busy),
      .sq_deleting_o     (sq_deleting),
      .sq_idle_i         (sq_idle),
      .sq_create_valid_o (sq_create_valid),
      .sq_create_qid_o   (sq_create_qid),
      .sq_cqid_o         (sq_cqid),
      .cq_cfg_valid_o    (cq_cfg_valid),
      .cq_cfg_o          (cq_cfg),
      .cq_head_valid_o   (cq_head_valid),
      .cq_head_o         (cq_head),
      .cq_tail_rd_valid_o(tail_rd_valid),
      .cq_tail_rd_qid_o  (tail_rd_qid),
      .cq_tail_rd_i      (tail_rd),
      .sq_head_rd_valid_i(head_rd_valid),
      .sq_head_rd_qid_i  (head_rd_qid),
      .sq_head_rd_o      (head_rd),
      .cq_lookup_valid_i (cq_lookup_valid),
      .cq_lookup_qid_i   (cq_lookup_qid),
      .cq_info_valid_o   (cq_info_valid),
      .cq_info_o         (cq_info),
      .evt_valid_o       (evt_valid),
      .evt_o             (evt),
      .evt_ready_i       (evt_ready),
      .evt_lost_o        (evt_lost)
  );

  // KNOWN OUTPUTS
  // The per-SQ configuration outputs are checked too, because only the
  // pointers and sizes are flops without a reset.
  always @(posedge clk) begin
    check_known({
                qcmd_fw_ready,
                qcmd_admin_ready,
                info_valid,
                sq_create_valid,
                cq_cfg_valid,
                cq_head_valid,
                tail_rd_valid,
                cq_info_valid,
                evt_valid,
                evt_lost,
                sq_ready,
                sq_deleting
                });
    check_known({sq_prio, sq_burst});
    check_known(sq_cqid[8*QueuesMax-1:512]);
    check_known(sq_cqid[511:0]);
    check_low_in_reset({
                       qcmd_fw_ready,
                       qcmd_admin_ready,
                       sq_ready,
                       info_valid,
                       sq_create_valid,
                       cq_cfg_valid,
                       cq_head_valid,
                       tail_rd_valid,
                       cq_info_valid,
                       evt_valid
                       });
    if (out_of_reset && (sq_ready & ~created) !== {QueuesMax{1'b0}}) begin
      $display("ERROR cycle %0d: ready SQ never created %h", cycle, sq_ready & ~created);
      errors = errors + 1;
    end
  end

  // COMPLETION ENGINE
  // The issued tail asked in cycle n is answered in n + 1. In other cycles
  // the input is 0, which a head doorbell read in the wrong cycle would see
  // as a CQ with nothing issued.
  always @(posedge clk) begin
    tail_rd_q     = out_of_reset && tail_rd_valid === 1'b1;
    tail_rd_qid_q = tail_rd_qid;
    if (tail_rd_q) begin
      tail_rd_cycle = cycle;
      tail_rd_seen  = tail_rd_qid;
      check(^tail_rd_qid !== 1'bx, "unknown CQ of an issued tail read");
    end
  end

  always @(negedge clk)
    tail_rd = tail_rd_q && ^tail_rd_qid_q !== 1'bx ? issued_tail[tail_rd_qid_q] : 12'd0;

  // ONE-CYCLE OUTPUTS
  always @(posedge clk) begin
    if (out_of_reset) begin
      if (qcmd_admin_valid && qcmd_admin_ready === 1'b1) begin
        admin_taken = admin_taken + 1;
        taken_cycle = cycle;
      end
      if (qcmd_fw_valid && qcmd_fw_ready === 1'b1) begin
        fw_taken    = fw_taken + 1;
        taken_cycle = cycle;
        if (qcmd_fw[109:106] == QopCreateSq) created[qcmd_fw[105:98]] = 1'b1;
      end
      if (qcmd_admin_valid && qcmd_admin_ready === 1'b1 && qcmd_admin[109:106] == QopCreateSq)
        created[qcmd_admin[105:98]] = 1'b1;
      if (cq_cfg_valid) begin
        cfg_count = cfg_count + 1;
        cfg_cycle = cycle;
        cfg_last  = cq_cfg;
      end
      if (sq_create_valid) begin
        create_count = create_count + 1;
        create_cycle = cycle;
        create_last  = sq_create_qid;
      end
      if (cq_head_valid) begin
        head_count = head_count + 1;
        head_cycle = cycle;
        head_last  = cq_head;
      end
      if (info_valid) begin
        info_count = info_count + 1;
        info_cycle = cycle;
        info_last  = info;
      end
      if (cq_info_valid) begin
        cq_info_count = cq_info_count + 1;
        cq_info_cycle = cycle;
        cq_info_last  = cq_info;
      end
      if (evt_lost) begin
        lost_count = lost_count + 1;
        lost_cycle = cycle;
      end
    end
  end

  // HELPERS
  task automatic compare(input [127:0] seen, input [127:0] expected, input [8*48-1:0] what);
    if (seen !== expected) begin
      $display("ERROR cycle %0d: %0s: %h, expected %h", cycle, what, seen, expected);
      errors = errors + 1;
    end
  endtask

  task automatic at_cycle(input integer target);
    begin
      while (cycle < target) step;
      check(cycle == target, "sequence passed the cycle of a check");
    end
  endtask

  function automatic [CmdBits-1:0] sq_command(input [3:0] op, input [7:0] qid, input [63:0] base,
                                              input [11:0] size, input [1:0] prio,
                                              input [2:0] burst, input [7:0] cqid);
    sq_command = {op, qid, base, size, prio, burst, 1'b0, cqid, 8'd0};
  endfunction

  function automatic [CmdBits-1:0] cq_command(input [3:0] op, input [7:0] qid, input [63:0] base,
                                              input [11:0] size, input ien, input [7:0] vector);
    cq_command = {op, qid, base, size, 2'b00, 3'd0, ien, 8'd0, vector};
  endfunction

  function automatic [InfoBits-1:0] sq_info(input [7:0] qid, input [63:0] base, input [11:0] size,
                                            input [11:0] tail, input [11:0] fetch_ptr);
    sq_info = {qid, base, size, tail, fetch_ptr};
  endfunction

  // STIMULUS TASKS
  // Doorbells, advances and halts last one cycle, and the sequence leaves a
  // cycle between two of a kind. Each task returns the cycle n in which its
  // input was valid.
  task automatic ring(input [7:0] qid, input is_cq, input [15:0] value, output integer valid_at);
    begin
      db       = {qid, is_cq, value};
      db_valid = 1'b1;
      valid_at = cycle;
      step;
      db_valid = 1'b0;
    end
  endtask

  task automatic advance_fetch(input [7:0] qid, input [3:0] count, output integer valid_at);
    begin
      fetch_adv       = {qid, count};
      fetch_adv_valid = 1'b1;
      valid_at        = cycle;
      step;
      fetch_adv_valid = 1'b0;
    end
  endtask

  task automatic advance_head(input [7:0] qid, input [3:0] count, output integer valid_at);
    begin
      head_adv       = {qid, count};
      head_adv_valid = 1'b1;
      valid_at       = cycle;
      step;
      head_adv_valid = 1'b0;
    end
  endtask

  // A command is applied in the cycle after its handshake.
  task automatic queue_command(input admin, input [CmdBits-1:0] command, output integer taken_at);
    integer waited;
    begin
      if (admin) begin
        qcmd_admin       = command;
        qcmd_admin_valid = 1'b1;
      end else begin
        qcmd_fw       = command;
        qcmd_fw_valid = 1'b1;
      end
      settle;
      waited = 0;
      while ((admin ? qcmd_admin_ready : qcmd_fw_ready) !== 1'b1 && waited < QcmdWait) begin
        step;
        settle;
        waited = waited + 1;
      end
      check((admin ? qcmd_admin_ready : qcmd_fw_ready) === 1'b1, "queue command not taken");
      taken_at = cycle;
      step;
      qcmd_admin_valid = 1'b0;
      qcmd_fw_valid    = 1'b0;
    end
  endtask

  // CHECKS
  // A tail doorbell in n makes the SQ ready in n + 3, a fetch advance in n
  // clears it in n + 2.
  task automatic expect_ready_change(input [7:0] qid, input old_level, input new_level,
                                     input integer visible);
    begin
      at_cycle(visible - 1);
      check(sq_ready[qid] === old_level, "SQ ready changed early");
      at_cycle(visible);
      check(sq_ready[qid] === new_level, "SQ ready not changed in its cycle");
    end
  endtask

  task automatic expect_ready_steady(input [7:0] qid, input level, input integer cycles);
    `GATE_QUIET(sq_ready[qid] === level, cycles, "SQ ready changed")
  endtask

  // A lookup in t is answered in t + 2.
  task automatic expect_lookup(input [7:0] qid, input [InfoBits-1:0] expected);
    integer asked;
    integer answers;
    begin
      answers      = info_count;
      lookup_qid   = qid;
      lookup_valid = 1'b1;
      asked        = cycle;
      step;
      lookup_valid = 1'b0;
      at_cycle(asked + 3);
      check(info_count == answers + 1 && info_cycle == asked + 2,
            "SQ lookup not answered in t + 2");
      compare(info_last, expected, "SQ lookup answer differs");
    end
  endtask

  // An SQ not created, being deleted or halted answers empty, so its tail
  // equals its fetch pointer.
  task automatic expect_empty_lookup(input [7:0] qid);
    integer asked;
    integer answers;
    begin
      answers      = info_count;
      lookup_qid   = qid;
      lookup_valid = 1'b1;
      asked        = cycle;
      step;
      lookup_valid = 1'b0;
      at_cycle(asked + 3);
      check(info_count == answers + 1 && info_cycle == asked + 2,
            "SQ lookup not answered in t + 2");
      if (info_last[107:100] !== qid || ^info_last[23:0] === 1'bx ||
          info_last[23:12] !== info_last[11:0]) begin
        $display("ERROR cycle %0d: lookup of SQ %0d not empty and known: %h", cycle, qid,
                 info_last);
        errors = errors + 1;
      end
    end
  endtask

  task automatic expect_cq_lookup(input [7:0] qid, input [CqInfoBits-1:0] expected);
    integer asked;
    integer answers;
    begin
      answers         = cq_info_count;
      cq_lookup_qid   = qid;
      cq_lookup_valid = 1'b1;
      asked           = cycle;
      step;
      cq_lookup_valid = 1'b0;
      at_cycle(asked + 3);
      check(cq_info_count == answers + 1 && cq_info_cycle == asked + 2,
            "CQ lookup not answered in t + 2");
      compare(cq_info_last, expected, "CQ lookup answer differs");
    end
  endtask

  // SQHD asked in n is answered in n + 1.
  task automatic expect_sq_head(input [7:0] qid, input [11:0] expected);
    begin
      head_rd_qid   = qid;
      head_rd_valid = 1'b1;
      step;
      head_rd_valid = 1'b0;
      compare(head_rd, expected, "SQ head read differs");
    end
  endtask

  // Holds the event for a few cycles before it is taken.
  task automatic expect_event(input [7:0] code, input [23:0] argument, input integer bound);
    integer waited;
    begin
      waited = 0;
      while (evt_valid !== 1'b1 && waited < bound) begin
        step;
        waited = waited + 1;
      end
      check(evt_valid === 1'b1, "no firmware event");
      event_cycle = cycle;
      repeat (HoldCycles) begin
        compare(evt, {code, argument}, "event differs");
        step;
      end
      evt_ready = 1'b1;
      step;
      evt_ready = 1'b0;
    end
  endtask

  task automatic expect_no_event(input integer cycles);
    integer k;
    begin
      for (k = 0; k < cycles; k = k + 1) begin
        if (evt_valid !== 1'b0) begin
          $display("ERROR cycle %0d: event %h not expected", cycle, evt);
          errors = errors + 1;
        end
        step;
      end
    end
  endtask

  // A CQ create or delete and an SQ create are sent one cycle after the
  // command is applied.
  task automatic expect_cq_cfg(input [7:0] qid, input create, input [11:0] size,
                               input integer taken_at, input integer events_before);
    begin
      at_cycle(taken_at + 3);
      check(cfg_count == events_before + 1 && cfg_cycle == taken_at + 2,
            "CQ event not sent once in the 2nd cycle");
      if (create) compare(cfg_last, {qid, 1'b1, size}, "CQ create event differs");
      else compare(cfg_last[20:12], {qid, 1'b0}, "CQ delete event differs");
    end
  endtask

  task automatic expect_sq_create(input [7:0] qid, input [1:0] prio, input [2:0] burst,
                                  input [7:0] cqid, input integer taken_at,
                                  input integer events_before);
    begin
      at_cycle(taken_at + 2);
      compare(sq_prio[2*qid+:2], prio, "SQ priority differs");
      compare(sq_burst[3*qid+:3], burst, "SQ burst differs");
      compare(sq_cqid[8*qid+:8], cqid, "SQ CQID differs");
      check(sq_ready[qid] === 1'b0 && sq_deleting[qid] === 1'b0, "new SQ ready or being deleted");
      at_cycle(taken_at + 3);
      check(create_count == events_before + 1 && create_cycle == taken_at + 2,
            "SQ event not sent once in the 2nd cycle");
      compare(create_last, qid, "SQ create event differs");
    end
  endtask

  // An accepted head doorbell in n leaves as a head event in n + 3, after
  // the issued tail was asked in n.
  task automatic expect_head_event(input [7:0] qid, input [11:0] head, input [11:0] freed,
                                   input integer valid_at, input integer events_before);
    begin
      at_cycle(valid_at + 4);
      check(tail_rd_cycle == valid_at && tail_rd_seen === qid, "issued tail not asked in n");
      check(head_count == events_before + 1 && head_cycle == valid_at + 3,
            "CQ head event not sent once in n + 3");
      compare(head_last, {qid, head, freed}, "CQ head event differs");
    end
  endtask

  // SEQUENCE
  initial begin
    for (i = 0; i < 256; i = i + 1) issued_tail[i] = 12'd0;
    tail_rd_q        = 1'b0;
    tail_rd_qid_q    = 8'd0;
    tail_rd_cycle    = 0;
    tail_rd_seen     = 8'd0;
    tail_rd          = 12'd0;
    created          = {QueuesMax{1'b0}};
    admin_taken      = 0;
    fw_taken         = 0;
    taken_cycle      = 0;
    cfg_count        = 0;
    cfg_cycle        = 0;
    cfg_last         = 21'd0;
    create_count     = 0;
    create_cycle     = 0;
    create_last      = 8'd0;
    head_count       = 0;
    head_cycle       = 0;
    head_last        = 32'd0;
    info_count       = 0;
    info_cycle       = 0;
    info_last        = {InfoBits{1'b0}};
    cq_info_count    = 0;
    cq_info_cycle    = 0;
    cq_info_last     = {CqInfoBits{1'b0}};
    lost_count       = 0;
    lost_cycle       = 0;
    event_cycle      = 0;
    ctrl             = CtrlOff;
    db_valid         = 1'b0;
    db               = 25'd0;
    qcmd_fw_valid    = 1'b0;
    qcmd_fw          = {CmdBits{1'b0}};
    lookup_valid     = 1'b0;
    lookup_qid       = 8'd0;
    fetch_adv_valid  = 1'b0;
    fetch_adv        = 12'd0;
    head_adv_valid   = 1'b0;
    head_adv         = 12'd0;
    halt_valid       = 1'b0;
    halt             = 20'd0;
    drop_busy        = {QueuesMax{1'b0}};
    sq_idle          = {QueuesMax{1'b1}};
    head_rd_valid    = 1'b0;
    head_rd_qid      = 8'd0;
    cq_lookup_valid  = 1'b0;
    cq_lookup_qid    = 8'd0;
    evt_ready        = 1'b0;

    // ADMIN CQ ACROSS THE RELEASE
    // The enable sequence offers the admin CQ before CSTS.RDY. It must not
    // be taken in reset and is taken exactly once.
    qcmd_admin       = cq_command(QopCreateCq, 8'd0, AdminCqBase, AdminCqSize, 1'b1, 8'd0);
    qcmd_admin_valid = 1'b1;
    apply_reset;
    check(sq_ready === {QueuesMax{1'b0}} && sq_deleting === {QueuesMax{1'b0}},
          "SQ ready or being deleted after reset");
    check(evt_valid === 1'b0 && info_valid === 1'b0 && cq_info_valid === 1'b0,
          "event or lookup answer after reset");
    if (admin_taken == 0) queue_command(1'b1, qcmd_admin, taken);
    else taken = taken_cycle;
    qcmd_admin_valid = 1'b0;
    check(admin_taken == 1, "admin CQ command not taken once");
    expect_cq_cfg(8'd0, 1'b1, AdminCqSize, taken, 0);
    check(create_count == 0, "SQ create event for a CQ");

    // ADMIN SQ
    queue_command(1'b1, sq_command(
                  QopCreateSq, 8'd0, AdminSqBase, AdminSqSize, PrioUrgent, 3'd3, 8'd0), taken);
    expect_sq_create(8'd0, PrioUrgent, 3'd3, 8'd0, taken, 0);
    check(cfg_count == 1, "CQ event for an SQ");

    // DOORBELLS BEFORE CSTS.RDY
    // They are ignored without an event.
    mark = head_count;
    ring(8'd0, 1'b0, 16'd3, at);
    step;
    ring(8'd0, 1'b1, 16'd1, at);
    expect_no_event(EventWait);
    check(sq_ready === {QueuesMax{1'b0}} && head_count == mark, "doorbell used before CSTS.RDY");

    ctrl = CtrlEnabled;
    step;
    expect_lookup(8'd0, sq_info(8'd0, AdminSqBase, AdminSqSize, 12'd0, 12'd0));
    expect_cq_lookup(8'd0, {AdminCqBase, 8'd0, 1'b1});
    expect_sq_head(8'd0, 12'd0);

    // ADMIN SQ DOORBELL, FETCH AND HEAD
    ring(8'd0, 1'b0, 16'd2, at);
    expect_ready_change(8'd0, 1'b0, 1'b1, at + 3);
    expect_lookup(8'd0, sq_info(8'd0, AdminSqBase, AdminSqSize, 12'd2, 12'd0));
    advance_fetch(8'd0, 4'd2, at);
    expect_ready_change(8'd0, 1'b1, 1'b0, at + 2);
    advance_head(8'd0, 4'd2, at);
    expect_sq_head(8'd0, 12'd2);
    expect_lookup(8'd0, sq_info(8'd0, AdminSqBase, AdminSqSize, 12'd2, 12'd2));

    // I/O CQ AND TWO SQS ON IT
    mark = cfg_count;
    queue_command(1'b0, cq_command(QopCreateCq, IoCq, IoCqBase, IoCqSize, 1'b1, 8'd5), taken);
    expect_cq_cfg(IoCq, 1'b1, IoCqSize, taken, mark);
    expect_cq_lookup(IoCq, {IoCqBase, 8'd5, 1'b1});
    mark = create_count;
    queue_command(1'b0, sq_command(QopCreateSq, IoSq, IoSqBase, IoSqSize, PrioMedium, 3'd2, IoCq),
                  taken);
    expect_sq_create(IoSq, PrioMedium, 3'd2, IoCq, taken, mark);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd0, 12'd0));
    expect_sq_head(IoSq, 12'd0);
    mark = create_count;
    queue_command(1'b0, sq_command(QopCreateSq, LastSq, LastSqBase, LastSqSize, PrioHigh, 3'd3, IoCq
                  ), taken);
    expect_sq_create(LastSq, PrioHigh, 3'd3, IoCq, taken, mark);
    expect_lookup(LastSq, sq_info(LastSq, LastSqBase, LastSqSize, 12'd0, 12'd0));

    // SQ 7: TAIL, FETCH IN TWO PARTS, HEAD
    ring(IoSq, 1'b0, 16'd5, at);
    expect_ready_change(IoSq, 1'b0, 1'b1, at + 3);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd5, 12'd0));
    advance_fetch(IoSq, 4'd3, at);
    at_cycle(at + 2);
    expect_ready_steady(IoSq, 1'b1, 2);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd5, 12'd3));
    advance_fetch(IoSq, 4'd2, at);
    expect_ready_change(IoSq, 1'b1, 1'b0, at + 2);
    advance_head(IoSq, 4'd5, at);
    expect_sq_head(IoSq, 12'd5);

    // SQ 7: TAIL ABOVE THE SIZE
    ring(IoSq, 1'b0, 16'd16, at);
    expect_event(EvtDoorbellValue, {16'd0, IoSq}, EventWait);
    check(sq_ready[IoSq] === 1'b0, "SQ ready after a refused tail");
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd5, 12'd5));

    // SQ 7: TAIL THAT FILLS THE RING, THEN ONE PAST IT
    // With head and tail at 5, tail 4 posts 15 SQEs, the whole free room.
    ring(IoSq, 1'b0, 16'd4, at);
    expect_ready_change(IoSq, 1'b0, 1'b1, at + 3);
    expect_no_event(EventWait);
    ring(IoSq, 1'b0, 16'd5, at);
    expect_event(EvtDoorbellValue, {16'd0, IoSq}, EventWait);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd4, 12'd5));
    advance_fetch(IoSq, 4'd8, at);
    step;
    advance_fetch(IoSq, 4'd7, at);
    expect_ready_change(IoSq, 1'b1, 1'b0, at + 2);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd4, 12'd4));
    advance_head(IoSq, 4'd8, at);
    step;
    advance_head(IoSq, 4'd7, at);
    expect_sq_head(IoSq, 12'd4);

    // SQ 7: TWO DOORBELLS TWO CYCLES APART
    // The second is checked against the tail of the first, which leaves no
    // room, so only the second is refused.
    ring(IoSq, 1'b0, 16'd3, at);
    step;
    check(sq_ready[IoSq] === 1'b0, "SQ ready changed early");
    ring(IoSq, 1'b0, 16'd4, i);
    check(cycle == at + 3 && sq_ready[IoSq] === 1'b1, "SQ ready not changed in its cycle");
    expect_event(EvtDoorbellValue, {16'd0, IoSq}, EventWait);
    expect_no_event(EventWait);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd3, 12'd4));
    advance_fetch(IoSq, 4'd8, at);
    step;
    advance_fetch(IoSq, 4'd7, at);
    expect_ready_change(IoSq, 1'b1, 1'b0, at + 2);

    // SQ 7: TAIL EQUAL TO THE OLD ONE
    ring(IoSq, 1'b0, 16'd3, at);
    expect_ready_steady(IoSq, 1'b0, 6);
    expect_no_event(EventWait);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBase, IoSqSize, 12'd3, 12'd3));

    // SQ 32
    ring(LastSq, 1'b0, 16'd10, at);
    expect_ready_change(LastSq, 1'b0, 1'b1, at + 3);
    expect_lookup(LastSq, sq_info(LastSq, LastSqBase, LastSqSize, 12'd10, 12'd0));

    // CQ 5 HEAD DOORBELLS
    // CQEs issued up to slot 10, then the tail wraps to 3. A head is taken
    // from the old head up to the issued tail.
    issued_tail[IoCq] = 12'd10;
    mark = head_count;
    ring(IoCq, 1'b1, 16'd6, at);
    expect_head_event(IoCq, 12'd6, 12'd6, at, mark);
    expect_no_event(EventWait);
    mark = head_count;
    ring(IoCq, 1'b1, 16'd12, at);
    expect_event(EvtDoorbellValue, {8'h01, 8'h00, IoCq}, EventWait);
    ring(IoCq, 1'b1, 16'd32, at);
    expect_event(EvtDoorbellValue, {8'h01, 8'h00, IoCq}, EventWait);
    check(head_count == mark, "head event for a refused CQ head");
    issued_tail[IoCq] = 12'd3;
    mark = head_count;
    ring(IoCq, 1'b1, 16'd1, at);
    expect_head_event(IoCq, 12'd1, 12'd27, at, mark);
    mark = head_count;
    ring(IoCq, 1'b1, 16'd4, at);
    expect_event(EvtDoorbellValue, {8'h01, 8'h00, IoCq}, EventWait);
    check(head_count == mark, "head event for a head past the tail");

    // ADMIN CQ HEAD DOORBELL
    issued_tail[0] = 12'd2;
    mark = head_count;
    ring(8'd0, 1'b1, 16'd2, at);
    expect_head_event(8'd0, 12'd2, 12'd2, at, mark);
    expect_no_event(EventWait);

    // QUEUES NEVER CREATED
    // Their pointers are still X. Doorbells raise EvtDoorbellReg with the
    // doorbell index, and a lookup is empty and known.
    mark = head_count;
    ring(8'd9, 1'b0, 16'd1, at);
    expect_event(EvtDoorbellReg, 24'd18, EventWait);
    ring(8'd6, 1'b1, 16'd1, at);
    expect_event(EvtDoorbellReg, 24'd13, EventWait);
    ring(8'd31, 1'b0, 16'd5, at);
    expect_event(EvtDoorbellReg, 24'd62, EventWait);
    check(head_count == mark, "head event for a CQ never created");
    expect_empty_lookup(8'd9);
    expect_empty_lookup(8'd31);

    // DOORBELL EVENT QUEUE FULL
    // Five refused doorbells meet an event port that takes nothing. The
    // queue keeps the first four and the fifth is lost.
    mark = lost_count;
    for (i = 0; i < DoorbellQueue; i = i + 1) begin
      spare_qid = 8'd10 + i[7:0];
      ring(spare_qid, 1'b0, 16'd1, at);
      step;
    end
    repeat (EventWait) step;
    check(lost_count == mark, "doorbell event lost while the queue has room");
    ring(8'd14, 1'b0, 16'd1, at);
    repeat (EventWait) step;
    check(lost_count > mark && lost_cycle >= at, "fifth doorbell event not reported lost");
    for (i = 0; i < DoorbellQueue; i = i + 1) expect_event(EvtDoorbellReg, 24'd20 + 2 * i[23:0], 1);
    expect_no_event(EventWait);

    // DELETE SQ 32 WITH COMMANDS OUTSTANDING
    // The SQ shows as being deleted two cycles after the handshake. The
    // deletion completes only once its command count is zero.
    sq_idle[LastSq] = 1'b0;
    queue_command(1'b0, sq_command(QopDeleteSq, LastSq, 64'd0, 12'd0, 2'b00, 3'd0, 8'd0), taken);
    at_cycle(taken + 1);
    check(sq_deleting[LastSq] === 1'b0 && sq_ready[LastSq] === 1'b1, "SQ 32 deleted early");
    at_cycle(taken + 2);
    check(sq_deleting[LastSq] === 1'b1 && sq_ready[LastSq] === 1'b0,
          "SQ 32 not being deleted in the 2nd cycle");
    ring(LastSq, 1'b0, 16'd12, at);
    expect_ready_steady(LastSq, 1'b0, 4);
    expect_empty_lookup(LastSq);
    expect_no_event(DeleteSettle + EventWait);
    check(sq_deleting[LastSq] === 1'b1, "SQ 32 deletion ended with commands");
    sq_idle[LastSq] = 1'b1;
    at = cycle;
    expect_event(EvtSqDeleted, {16'd0, LastSq}, EventWait);
    check(event_cycle > at, "SQ deleted before its commands ended");
    ring(LastSq, 1'b0, 16'd13, at);
    expect_event(EvtDoorbellReg, 24'd64, EventWait);

    // DELETE SQ 7 WITH NONE OUTSTANDING
    queue_command(1'b0, sq_command(QopDeleteSq, IoSq, 64'd0, 12'd0, 2'b00, 3'd0, 8'd0), taken);
    at_cycle(taken + 2);
    check(sq_deleting[IoSq] === 1'b1, "SQ 7 not being deleted in the 2nd cycle");
    expect_event(EvtSqDeleted, {16'd0, IoSq}, 1 + DeleteSettle + EventWait);
    check(event_cycle >= taken + DeleteSettle, "SQ 7 deleted before the fetch stop settled");

    // DELETE CQ 5
    mark = cfg_count;
    queue_command(1'b0, cq_command(QopDeleteCq, IoCq, 64'd0, 12'd0, 1'b0, 8'd0), taken);
    expect_cq_cfg(IoCq, 1'b0, 12'd0, taken, mark);
    expect_event(EvtCqDeleted, {16'd0, IoCq}, EventWait);
    mark = head_count;
    ring(IoCq, 1'b1, 16'd7, at);
    expect_event(EvtDoorbellReg, 24'd11, EventWait);
    check(head_count == mark, "head event for a deleted CQ");

    // CREATE AGAIN
    // A create sets the pointers and the CQ head back to 0.
    mark = cfg_count;
    queue_command(1'b0, cq_command(QopCreateCq, IoCq, IoCqBaseAgain, IoCqSize, 1'b0, 8'd9), taken);
    expect_cq_cfg(IoCq, 1'b1, IoCqSize, taken, mark);
    expect_cq_lookup(IoCq, {IoCqBaseAgain, 8'd9, 1'b0});
    mark = create_count;
    queue_command(1'b0, sq_command(QopCreateSq, IoSq, IoSqBaseAgain, IoSqSize, PrioLow, 3'd0, IoCq),
                  taken);
    expect_sq_create(IoSq, PrioLow, 3'd0, IoCq, taken, mark);
    expect_lookup(IoSq, sq_info(IoSq, IoSqBaseAgain, IoSqSize, 12'd0, 12'd0));
    expect_sq_head(IoSq, 12'd0);
    issued_tail[IoCq] = 12'd2;
    mark = head_count;
    ring(IoCq, 1'b1, 16'd2, at);
    expect_head_event(IoCq, 12'd2, 12'd2, at, mark);

    // HALT AND RESUME OF SQ 7
    // The halt puts the fetch pointer back at the head. A fetch advance that
    // arrives after it is dropped, and a doorbell is applied but leaves the
    // SQ out of the ready vector. The resume waits for the fetcher's drop
    // flag.
    ring(IoSq, 1'b0, 16'd6, at);
    expect_ready_change(IoSq, 1'b0, 1'b1, at + 3);
    advance_fetch(IoSq, 4'd4, at);
    step;
    halt            = {IoSq, 12'd0};
    halt_valid      = 1'b1;
    drop_busy[IoSq] = 1'b1;
    at              = cycle;
    step;
    halt_valid = 1'b0;
    expect_ready_change(IoSq, 1'b1, 1'b0, at + 2);
    advance_fetch(IoSq, 4'd2, at);
    expect_empty_lookup(IoSq);
    ring(IoSq, 1'b0, 16'd8, at);
    expect_ready_steady(IoSq, 1'b0, 6);
    expect_no_event(EventWait);
    queue_command(1'b0, sq_command(QopResumeSq, IoSq, 64'd0, 12'd0, 2'b00, 3'd0, 8'd0), taken);
    expect_ready_steady(IoSq, 1'b0, 12);
    expect_no_event(EventWait);
    drop_busy[IoSq] = 1'b0;
    at = cycle;
    expect_event(EvtSqResumed, {16'd0, IoSq}, EventWait);
    check(event_cycle > at, "SQ resumed while its reads were busy");
    check(sq_ready[IoSq] === 1'b1, "resumed SQ not ready");
    expect_lookup(IoSq, sq_info(IoSq, IoSqBaseAgain, IoSqSize, 12'd8, 12'd0));

    // STOP AND REINIT
    // Doorbells are still checked during the drain. Reinit deletes every
    // queue without an event.
    ctrl = CtrlStop;
    repeat (StopWait) step;
    check(sq_ready === {QueuesMax{1'b0}}, "SQ ready while stopping");
    ring(IoSq, 1'b0, 16'd9, at);
    expect_no_event(EventWait);
    check(sq_ready === {QueuesMax{1'b0}}, "SQ ready while stopping");
    mark = cfg_count + create_count + head_count;
    ctrl = CtrlReinit;
    step;
    ctrl = CtrlOff;
    expect_no_event(EventWait);
    check(sq_ready === {QueuesMax{1'b0}} && sq_deleting === {QueuesMax{1'b0}},
          "SQ ready or being deleted after reinit");
    check(cfg_count + create_count + head_count == mark, "queue event at reinit");
    ctrl = CtrlEnabled;
    step;
    ring(IoSq, 1'b0, 16'd1, at);
    expect_event(EvtDoorbellReg, 24'd14, EventWait);
    ring(8'd0, 1'b0, 16'd1, at);
    expect_event(EvtDoorbellReg, 24'd0, EventWait);
    ring(IoCq, 1'b1, 16'd1, at);
    expect_event(EvtDoorbellReg, 24'd11, EventWait);
    expect_empty_lookup(IoSq);
    expect_no_event(EventWait);
    check(sq_ready === {QueuesMax{1'b0}}, "SQ ready after reinit");

    check(admin_taken == 2 && fw_taken == 9, "queue commands not each taken once");
    finish_test;
  end

endmodule
