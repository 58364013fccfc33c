// Queue pointers, configuration and doorbell checks for every SQ and CQ.
module hnv_queue_state
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  hnv_ctrl_t                                    ctrl_i,
    // doorbells
    input  logic                                         db_valid_i,
    input  hnv_doorbell_t                                db_i,
    // queue commands from firmware and from the enable sequence
    input  logic                                         qcmd_fw_valid_i,
    input  hnv_queue_cmd_t                               qcmd_fw_i,
    output logic                                         qcmd_fw_ready_o,
    input  logic                                         qcmd_admin_valid_i,
    input  hnv_queue_cmd_t                               qcmd_admin_i,
    output logic                                         qcmd_admin_ready_o,
    // arbiter
    output logic           [NumQueuesMax-1:0]            sq_ready_o,
    output hnv_qprio_e     [NumQueuesMax-1:0]            sq_prio_o,
    output logic           [NumQueuesMax-1:0][      2:0] sq_burst_o,
    // fetcher
    input  logic                                         sq_lookup_valid_i,
    input  logic           [        QidW-1:0]            sq_lookup_qid_i,
    output logic                                         sq_info_valid_o,
    output hnv_sq_info_t                                 sq_info_o,
    input  logic                                         fetch_adv_valid_i,
    input  hnv_sq_adv_t                                  fetch_adv_i,
    input  logic                                         head_adv_valid_i,
    input  hnv_sq_adv_t                                  head_adv_i,
    input  logic                                         sq_halt_valid_i,
    input  hnv_sq_halt_t                                 sq_halt_i,
    input  logic           [NumQueuesMax-1:0]            sq_drop_busy_i,
    // parser and context table
    output logic           [NumQueuesMax-1:0]            sq_deleting_o,
    input  logic           [NumQueuesMax-1:0]            sq_idle_i,
    // completion engine
    output logic           [NumQueuesMax-1:0][ QidW-1:0] sq_cqid_o,
    output logic           [NumQueuesMax-1:0][QPtrW-1:0] sq_head_o,
    output logic           [NumQueuesMax-1:0]            cq_valid_o,
    output logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_size_o,
    output logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_head_o,
    output logic                                         cq_free_valid_o,
    output logic           [        QidW-1:0]            cq_free_qid_o,
    output logic           [       QPtrW-1:0]            cq_free_count_o,
    input  logic           [NumQueuesMax-1:0][QPtrW-1:0] cq_tail_i,
    input  logic                                         cq_lookup_valid_i,
    input  logic           [        QidW-1:0]            cq_lookup_qid_i,
    output logic                                         cq_info_valid_o,
    output hnv_cq_info_t                                 cq_info_o,
    // firmware event
    output logic                                         evt_valid_o,
    output hnv_event_t                                   evt_o,
    input  logic                                         evt_ready_i,
    output logic                                         evt_lost_o
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned RamAddrW = $clog2(NumQueues);
  localparam int unsigned BaseW = HostAddrW - PageOffW;
  localparam int unsigned CqRamW = BaseW + VecW + 1;
  localparam int unsigned EvtDepth = 4;

  // Deletion-done is a level test of the SQ count, taken only once no grant,
  // lookup or SQE read issued before the delete can still raise the count.
  localparam int unsigned DeleteSettleCycles = 32;
  localparam int unsigned SettleW = $clog2(DeleteSettleCycles + 1);

  typedef struct packed {
    logic [BaseW-1:0] base;
    logic [VecW-1:0]  vector;
    logic             ien;
  } cq_ram_t;

  // RING ARITHMETIC
  // Pointers live in [0, size] with size the 0's based entry count.

  function automatic logic [QPtrW-1:0] ring_add(
      input logic [QPtrW-1:0] ptr, input logic [SqeBurstW-1:0] count, input logic [QPtrW-1:0] size);
    logic [QPtrW:0] sum;
    logic [QPtrW:0] wrapped;
    sum     = {1'b0, ptr} + (QPtrW + 1)'(count);
    wrapped = sum - {1'b0, size} - 1'b1;
    return wrapped[QPtrW] ? sum[QPtrW-1:0] : wrapped[QPtrW-1:0];
  endfunction

  // (a - b - borrow) modulo (size + 1)
  function automatic logic [QPtrW-1:0] ring_diff(input logic [QPtrW-1:0] a,
                                                 input logic [QPtrW-1:0] b, input logic borrow,
                                                 input logic [QPtrW-1:0] size);
    logic [  QPtrW:0] diff;
    logic [QPtrW-1:0] wrapped;
    diff    = {1'b0, a} - {1'b0, b} - (QPtrW + 1)'(borrow);
    wrapped = diff[QPtrW-1:0] + size + 1'b1;
    return diff[QPtrW] ? wrapped : diff[QPtrW-1:0];
  endfunction

  function automatic logic in_range(input logic [QidW-1:0] qid);
    return 32'(qid) < NumQueues;
  endfunction

  function automatic logic [RamAddrW-1:0] index(input logic [QidW-1:0] qid);
    return in_range(qid) ? RamAddrW'(qid) : '0;
  endfunction

  // PER-QUEUE STATE

  typedef struct packed {
    logic             valid;
    logic             halted;
    logic             deleting;
    logic             resume_pending;
    logic             delete_pending;
    logic             ready;           // registered fetch request to the arbiter
    logic             candidate;       // deletion or resume can finish
    logic [QPtrW-1:0] size;
    logic [QPtrW-1:0] tail;
    logic [QPtrW-1:0] fetch;
    logic [QPtrW-1:0] head;
    hnv_qprio_e       prio;
    logic [2:0]       burst;
    logic [QidW-1:0]  cqid;
  } sq_state_t;

  typedef struct packed {
    logic             valid;
    logic [QPtrW-1:0] size;
    logic [QPtrW-1:0] head;
  } cq_state_t;

  sq_state_t sq_q[NumQueues];
  cq_state_t cq_q[NumQueues];

  function automatic logic sq_exists(input logic [QidW-1:0] qid);
    return in_range(qid) && sq_q[index(qid)].valid;
  endfunction

  function automatic logic cq_exists(input logic [QidW-1:0] qid);
    return in_range(qid) && cq_q[index(qid)].valid;
  endfunction

  // Next values, also used to forward a write into a pipeline that selects
  // the same queue in the same cycle
  logic [QPtrW-1:0] sq_tail_d[NumQueues];
  logic [QPtrW-1:0] sq_fetch_d[NumQueues];
  logic [QPtrW-1:0] sq_head_d[NumQueues];
  logic [QPtrW-1:0] cq_head_d[NumQueues];

  // DOORBELL PIPELINE

  logic db1_valid_q;
  logic [QidW-1:0] db1_qid_q;
  logic db1_is_cq_q;
  logic [QPtrW-1:0] db1_value_q;
  logic db1_value_high_q;  // bits beyond any pointer
  logic db1_exists_q;
  logic [QPtrW-1:0] db1_size_q;
  logic [QPtrW-1:0] db1_pointer_q;  // SQ tail or CQ head
  logic [QPtrW-1:0] db1_limit_q;  // SQ head or issued CQ tail

  logic db2_valid_q;
  logic [QidW-1:0] db2_qid_q;
  logic db2_is_cq_q;
  logic [QPtrW-1:0] db2_value_q;
  logic db2_exists_q;
  logic db2_in_size_q;
  logic [QPtrW-1:0] db2_step_q;
  logic [QPtrW-1:0] db2_room_q;

  logic db_write;
  logic db_bad_queue;
  logic db_bad_value;

  // FETCH POINTER, HALT AND HEAD PIPELINES

  logic adv_valid_q;
  logic [QidW-1:0] adv_qid_q;
  logic [SqeBurstW-1:0] adv_count_q;
  logic [QPtrW-1:0] adv_pointer_q;
  logic [QPtrW-1:0] adv_size_q;
  logic [QPtrW-1:0] adv_value;

  logic halt_valid_q;
  hnv_sq_halt_t halt_q;

  logic head_valid_q;
  logic [QidW-1:0] head_qid_q;
  logic [SqeBurstW-1:0] head_count_q;
  logic [QPtrW-1:0] head_pointer_q;
  logic [QPtrW-1:0] head_size_q;
  logic [QPtrW-1:0] head_value;

  // LOOKUPS

  logic sq_look1_valid_q;
  logic [QidW-1:0] sq_look1_qid_q;
  logic sq_look2_valid_q;
  logic [QidW-1:0] sq_look2_qid_q;
  logic [QPtrW-1:0] sq_look2_size_q;
  logic [QPtrW-1:0] sq_look2_tail_q;
  logic [QPtrW-1:0] sq_look2_fetch_q;
  logic [BaseW-1:0] sq_ram_rdata;
  logic sq_look1_empty;

  logic cq_look1_valid_q;
  logic cq_look2_valid_q;
  logic [CqRamW-1:0] cq_ram_rdata;
  cq_ram_t cq_ram_word;

  // QUEUE COMMANDS

  logic active_q;  // low in reset and the cycle after
  logic cmd_valid_q;
  hnv_queue_cmd_t cmd_q;
  logic cmd_apply;
  logic cmd_accept;
  logic cmd_needs_event;
  logic [SettleW-1:0] settle_q;
  logic [QidW-1:0] settle_qid_q;
  logic settle_done;

  logic sq_lookup_live;
  logic cq_lookup_live;
  logic sq_ram_req;
  logic sq_ram_we;
  logic [RamAddrW-1:0] sq_ram_addr;
  logic cq_ram_req;
  logic cq_ram_we;
  logic [RamAddrW-1:0] cq_ram_addr;
  cq_ram_t cq_ram_wdata;

  // DELETE AND RESUME COMPLETION

  logic pick_valid_q;
  logic [QidW-1:0] pick_qid_q;
  logic pick_found;
  logic [QidW-1:0] pick_qid;
  logic finish;
  logic finish_delete;
  logic finish_resume;

  // EVENTS

  logic evt_for_cmd;
  logic evt_for_finish;
  logic cq_delete_wait;
  logic cq_delete_room;
  logic cq_delete_push;
  logic finish_room;
  logic finish_delete_push;
  logic finish_resume_push;

  // QUEUE COMMAND INTAKE
  // The enable sequence goes first. A command is applied from a holding
  // register, and a create waits there for a cycle without a lookup, because
  // lookups share the single RAM port and have no ready.

  assign qcmd_admin_ready_o = active_q && !cmd_valid_q && settle_q == '0;
  assign qcmd_fw_ready_o = qcmd_admin_ready_o && !qcmd_admin_valid_i;
  assign cmd_accept = qcmd_admin_ready_o && (qcmd_admin_valid_i || qcmd_fw_valid_i);

  assign cmd_needs_event = cmd_q.op == QopDeleteCq;

  always_comb begin
    cmd_apply = cmd_valid_q && !ctrl_i.reinit;
    unique case (cmd_q.op)
      QopCreateSq: cmd_apply = cmd_apply && !sq_lookup_valid_i;
      QopCreateCq: cmd_apply = cmd_apply && !cq_lookup_valid_i;
      QopDeleteCq: cmd_apply = cmd_apply && evt_for_cmd;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      cmd_valid_q  <= 1'b0;
      cmd_q        <= '0;
      settle_q     <= '0;
      settle_qid_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (cmd_accept) begin
        cmd_valid_q <= 1'b1;
        cmd_q       <= qcmd_admin_valid_i ? qcmd_admin_i : qcmd_fw_i;
      end else if (cmd_apply) begin
        cmd_valid_q <= 1'b0;
      end

      if (ctrl_i.reinit) begin
        settle_q <= '0;
      end else if (cmd_apply && cmd_q.op == QopDeleteSq) begin
        settle_q     <= SettleW'(DeleteSettleCycles);
        settle_qid_q <= cmd_q.qid;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign settle_done = settle_q == SettleW'(1) && !ctrl_i.reinit;

  // CONFIGURATION RAMS

  assign sq_ram_we = cmd_apply && cmd_q.op == QopCreateSq && in_range(cmd_q.qid);
  assign sq_lookup_live = sq_lookup_valid_i && sq_exists(sq_lookup_qid_i);
  assign sq_ram_req = sq_ram_we || sq_lookup_live;
  assign sq_ram_addr = sq_ram_we ? index(cmd_q.qid) : index(sq_lookup_qid_i);

  hnv_ram_sp #(
      .Depth(NumQueues),
      .Width(BaseW)
  ) u_sq_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sq_ram_req),
      .we_i   (sq_ram_we),
      .addr_i (sq_ram_addr),
      .wdata_i(cmd_q.base[HostAddrW-1:PageOffW]),
      .rdata_o(sq_ram_rdata)
  );

  assign cq_ram_we = cmd_apply && cmd_q.op == QopCreateCq && in_range(cmd_q.qid);
  assign cq_lookup_live = cq_lookup_valid_i && cq_exists(cq_lookup_qid_i);
  assign cq_ram_req = cq_ram_we || cq_lookup_live;
  assign cq_ram_addr = cq_ram_we ? index(cmd_q.qid) : index(cq_lookup_qid_i);
  assign cq_ram_wdata = '{
          base: cmd_q.base[HostAddrW-1:PageOffW],
          vector: cmd_q.vector,
          ien: cmd_q.ien
      };

  hnv_ram_sp #(
      .Depth(NumQueues),
      .Width(CqRamW)
  ) u_cq_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cq_ram_req),
      .we_i   (cq_ram_we),
      .addr_i (cq_ram_addr),
      .wdata_i(cq_ram_wdata),
      .rdata_o(cq_ram_rdata)
  );

  // DOORBELL CHECKS
  // Stage 1 selects the queue, stage 2 takes the ring distances, stage 3
  // compares them and writes the pointer. Doorbells are ignored silently
  // while the controller is not enabled.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db1_valid_q      <= 1'b0;
      db1_qid_q        <= '0;
      db1_is_cq_q      <= 1'b0;
      db1_value_q      <= '0;
      db1_value_high_q <= 1'b0;
      db1_exists_q     <= 1'b0;
      db1_size_q       <= '0;
      db1_pointer_q    <= '0;
      db1_limit_q      <= '0;
      db2_valid_q      <= 1'b0;
      db2_qid_q        <= '0;
      db2_is_cq_q      <= 1'b0;
      db2_value_q      <= '0;
      db2_exists_q     <= 1'b0;
      db2_in_size_q    <= 1'b0;
      db2_step_q       <= '0;
      db2_room_q       <= '0;
    end else begin
      db1_valid_q      <= db_valid_i && ctrl_i.enabled && !ctrl_i.reinit;
      db1_qid_q        <= db_i.qid;
      db1_is_cq_q      <= db_i.is_cq;
      db1_value_q      <= db_i.value[QPtrW-1:0];
      db1_value_high_q <= db_i.value[15:QPtrW] != '0;
      if (db_i.is_cq) begin
        db1_exists_q  <= cq_exists(db_i.qid);
        db1_size_q    <= cq_q[index(db_i.qid)].size;
        db1_pointer_q <= cq_head_d[index(db_i.qid)];
        db1_limit_q   <= cq_tail_i[index(db_i.qid)];
      end else begin
        db1_exists_q  <= sq_exists(db_i.qid);
        db1_size_q    <= sq_q[index(db_i.qid)].size;
        db1_pointer_q <= sq_tail_d[index(db_i.qid)];
        db1_limit_q   <= sq_q[index(db_i.qid)].head;
      end

      db2_valid_q <= db1_valid_q && !ctrl_i.reinit;
      db2_qid_q <= db1_qid_q;
      db2_is_cq_q <= db1_is_cq_q;
      db2_value_q <= db1_value_q;
      db2_exists_q <= db1_exists_q;
      db2_in_size_q <= !db1_value_high_q && db1_value_q <= db1_size_q;
      db2_step_q <= ring_diff(db1_value_q, db1_pointer_q, 1'b0, db1_size_q);
      // An SQ keeps one slot empty, so its room ends one before the head.
      db2_room_q <= ring_diff(db1_limit_q, db1_pointer_q, !db1_is_cq_q, db1_size_q);
    end
  end

  assign db_bad_queue = db2_valid_q && !db2_exists_q;
  assign db_bad_value = db2_valid_q && db2_exists_q && !(db2_in_size_q && db2_step_q <= db2_room_q);
  assign db_write = db2_valid_q && !db_bad_queue && !db_bad_value && !ctrl_i.reinit;

  // CQ HEAD ADVANCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_free_valid_o <= 1'b0;
      cq_free_qid_o   <= '0;
      cq_free_count_o <= '0;
    end else begin
      cq_free_valid_o <= db_write && db2_is_cq_q && db2_step_q != '0;
      cq_free_qid_o   <= db2_qid_q;
      cq_free_count_o <= db2_step_q;
    end
  end

  // FETCH POINTER AND HEAD ADVANCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_valid_q    <= 1'b0;
      adv_qid_q      <= '0;
      adv_count_q    <= '0;
      adv_pointer_q  <= '0;
      adv_size_q     <= '0;
      halt_valid_q   <= 1'b0;
      halt_q         <= '0;
      head_valid_q   <= 1'b0;
      head_qid_q     <= '0;
      head_count_q   <= '0;
      head_pointer_q <= '0;
      head_size_q    <= '0;
    end else begin
      adv_valid_q    <= fetch_adv_valid_i && in_range(fetch_adv_i.qid) && !ctrl_i.reinit;
      adv_qid_q      <= fetch_adv_i.qid;
      adv_count_q    <= fetch_adv_i.count;
      adv_pointer_q  <= sq_fetch_d[index(fetch_adv_i.qid)];
      adv_size_q     <= sq_q[index(fetch_adv_i.qid)].size;

      halt_valid_q   <= sq_halt_valid_i && in_range(sq_halt_i.qid) && !ctrl_i.reinit;
      halt_q         <= sq_halt_i;

      head_valid_q   <= head_adv_valid_i && in_range(head_adv_i.qid) && !ctrl_i.reinit;
      head_qid_q     <= head_adv_i.qid;
      head_count_q   <= head_adv_i.count;
      head_pointer_q <= sq_head_d[index(head_adv_i.qid)];
      head_size_q    <= sq_q[index(head_adv_i.qid)].size;
    end
  end

  assign adv_value  = ring_add(adv_pointer_q, adv_count_q, adv_size_q);
  assign head_value = ring_add(head_pointer_q, head_count_q, head_size_q);

  // PER-QUEUE UPDATE

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic create_sq;
      logic create_cq;
      logic resume;
      create_sq = cmd_apply && cmd_q.op == QopCreateSq && 32'(cmd_q.qid) == q;
      create_cq = cmd_apply && cmd_q.op == QopCreateCq && 32'(cmd_q.qid) == q;
      resume    = finish_resume && 32'(pick_qid_q) == q && sq_q[q].halted;

      sq_tail_d[q] = sq_q[q].tail;
      if (create_sq) begin
        sq_tail_d[q] = '0;
      end else if (db_write && !db2_is_cq_q && 32'(db2_qid_q) == q) begin
        sq_tail_d[q] = db2_value_q;
      end

      // A halt wins over an advance in the same cycle, and an advance for a
      // halted SQ is dropped because its read is discarded.
      sq_fetch_d[q] = sq_q[q].fetch;
      if (create_sq) begin
        sq_fetch_d[q] = '0;
      end else if (resume) begin
        sq_fetch_d[q] = sq_q[q].head;
      end else if (halt_valid_q && 32'(halt_q.qid) == q) begin
        sq_fetch_d[q] = halt_q.slot;
      end else if (adv_valid_q && 32'(adv_qid_q) == q && !sq_q[q].halted) begin
        sq_fetch_d[q] = adv_value;
      end

      sq_head_d[q] = sq_q[q].head;
      if (create_sq) begin
        sq_head_d[q] = '0;
      end else if (head_valid_q && 32'(head_qid_q) == q) begin
        sq_head_d[q] = head_value;
      end

      cq_head_d[q] = cq_q[q].head;
      if (create_cq) begin
        cq_head_d[q] = '0;
      end else if (db_write && db2_is_cq_q && 32'(db2_qid_q) == q) begin
        cq_head_d[q] = db2_value_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        sq_q[q] <= '0;
        cq_q[q] <= '0;
      end
    end else if (ctrl_i.reinit) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        sq_q[q] <= '0;
        cq_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        logic command;
        logic finished;
        command  = cmd_apply && 32'(cmd_q.qid) == q;
        finished = finish && 32'(pick_qid_q) == q;

        sq_q[q].tail <= sq_tail_d[q];
        sq_q[q].fetch <= sq_fetch_d[q];
        sq_q[q].head <= sq_head_d[q];
        cq_q[q].head <= cq_head_d[q];

        sq_q[q].ready <= sq_q[q].valid && !sq_q[q].halted && !sq_q[q].deleting &&
            ctrl_i.enabled && !ctrl_i.stop && sq_q[q].tail != sq_q[q].fetch;
        sq_q[q].candidate <= !sq_drop_busy_i[q] &&
            (sq_q[q].resume_pending || (sq_q[q].delete_pending && sq_idle_i[q]));

        if (halt_valid_q && 32'(halt_q.qid) == q) begin
          sq_q[q].halted <= 1'b1;
        end
        if (finished && finish_resume) begin
          sq_q[q].halted         <= 1'b0;
          sq_q[q].resume_pending <= 1'b0;
        end
        if (finished && finish_delete) begin
          sq_q[q].valid          <= 1'b0;
          sq_q[q].deleting       <= 1'b0;
          sq_q[q].halted         <= 1'b0;
          sq_q[q].delete_pending <= 1'b0;
          sq_q[q].resume_pending <= 1'b0;
        end
        if (settle_done && 32'(settle_qid_q) == q) begin
          sq_q[q].delete_pending <= 1'b1;
        end

        if (command) begin
          unique case (cmd_q.op)
            QopCreateSq: begin
              sq_q[q].valid          <= 1'b1;
              sq_q[q].halted         <= 1'b0;
              sq_q[q].deleting       <= 1'b0;
              sq_q[q].resume_pending <= 1'b0;
              sq_q[q].delete_pending <= 1'b0;
              sq_q[q].size           <= cmd_q.size;
              sq_q[q].prio           <= cmd_q.prio;
              sq_q[q].burst          <= cmd_q.burst;
              sq_q[q].cqid           <= cmd_q.cqid;
            end
            QopCreateCq: begin
              cq_q[q].valid <= 1'b1;
              cq_q[q].size  <= cmd_q.size;
            end
            QopDeleteSq: begin
              sq_q[q].deleting <= 1'b1;
            end
            QopDeleteCq: begin
              cq_q[q].valid <= 1'b0;
            end
            QopResumeSq: begin
              sq_q[q].resume_pending <= !sq_q[q].deleting;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // SQ LOOKUP
  // Tail and fetch pointer are the values the flops hold when the answer
  // appears. An SQ that cannot be fetched from answers with tail equal to its
  // fetch pointer, so a stale grant sizes its read to zero.

  assign sq_look1_empty = !sq_q[index(
      sq_look1_qid_q
  )].valid || sq_q[index(
      sq_look1_qid_q
  )].halted || sq_q[index(
      sq_look1_qid_q
  )].deleting || !ctrl_i.enabled || ctrl_i.stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_look1_valid_q <= 1'b0;
      sq_look1_qid_q   <= '0;
      sq_look2_valid_q <= 1'b0;
      sq_look2_qid_q   <= '0;
      sq_look2_size_q  <= '0;
      sq_look2_tail_q  <= '0;
      sq_look2_fetch_q <= '0;
      cq_look1_valid_q <= 1'b0;
      cq_look2_valid_q <= 1'b0;
    end else begin
      sq_look1_valid_q <= sq_lookup_valid_i && !ctrl_i.reinit;
      sq_look1_qid_q <= sq_lookup_qid_i;
      sq_look2_valid_q <= sq_look1_valid_q && !ctrl_i.reinit;
      sq_look2_qid_q <= sq_look1_qid_q;
      sq_look2_size_q <= sq_q[index(sq_look1_qid_q)].size;
      sq_look2_fetch_q <= sq_fetch_d[index(sq_look1_qid_q)];
      sq_look2_tail_q <= sq_look1_empty || !in_range(
          sq_look1_qid_q
      ) ? sq_fetch_d[index(
          sq_look1_qid_q
      )] : sq_tail_d[index(
          sq_look1_qid_q
      )];

      cq_look1_valid_q <= cq_lookup_valid_i && !ctrl_i.reinit;
      cq_look2_valid_q <= cq_look1_valid_q && !ctrl_i.reinit;
    end
  end

  assign sq_info_valid_o     = sq_look2_valid_q;
  assign sq_info_o.qid       = sq_look2_qid_q;
  assign sq_info_o.base      = {sq_ram_rdata, PageOffW'(0)};
  assign sq_info_o.size      = sq_look2_size_q;
  assign sq_info_o.tail      = sq_look2_tail_q;
  assign sq_info_o.fetch_ptr = sq_look2_fetch_q;

  // CQ LOOKUP

  assign cq_ram_word         = cq_ram_t'(cq_ram_rdata);
  assign cq_info_valid_o     = cq_look2_valid_q;
  assign cq_info_o.base      = {cq_ram_word.base, PageOffW'(0)};
  assign cq_info_o.vector    = cq_ram_word.vector;
  assign cq_info_o.ien       = cq_ram_word.ien;

  // DELETE AND RESUME COMPLETION
  // Queues whose deletion or resume can finish are picked one at a time from
  // a registered candidate vector. A pick that has gone stale by the time it
  // finishes is dropped without an event.

  always_comb begin
    pick_found = 1'b0;
    pick_qid   = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (sq_q[q].candidate && !pick_found) begin
        pick_found = 1'b1;
        pick_qid   = QidW'(q);
      end
    end
  end

  assign finish_delete = pick_valid_q && sq_q[index(pick_qid_q)].delete_pending;
  assign finish_resume = pick_valid_q && !finish_delete && sq_q[index(pick_qid_q)].resume_pending;
  assign finish = pick_valid_q && (!(finish_delete || finish_resume) || evt_for_finish) &&
      !ctrl_i.reinit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_qid_q   <= '0;
    end else if (ctrl_i.reinit) begin
      pick_valid_q <= 1'b0;
    end else if (!pick_valid_q || finish) begin
      pick_valid_q <= pick_found && !(pick_valid_q && pick_qid == pick_qid_q);
      pick_qid_q   <= pick_qid;
    end
  end

  // EVENTS

  assign cq_delete_wait     = cmd_valid_q && cmd_needs_event;
  assign cq_delete_push     = cmd_apply && cmd_needs_event;
  assign evt_for_cmd        = cq_delete_wait && cq_delete_room;
  assign evt_for_finish     = finish_room;
  assign finish_delete_push = finish && finish_delete;
  assign finish_resume_push = finish && finish_resume;

  hnv_queue_events #(
      .Depth(EvtDepth)
  ) u_events (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .db_bad_queue_i      (db_bad_queue),
      .db_bad_value_i      (db_bad_value),
      .db_qid_i            (db2_qid_q),
      .db_is_cq_i          (db2_is_cq_q),
      .cq_delete_wait_i    (cq_delete_wait),
      .cq_delete_room_o    (cq_delete_room),
      .cq_delete_push_i    (cq_delete_push),
      .cq_delete_qid_i     (cmd_q.qid),
      .finish_room_o       (finish_room),
      .finish_delete_push_i(finish_delete_push),
      .finish_resume_push_i(finish_resume_push),
      .finish_qid_i        (pick_qid_q),
      .evt_valid_o         (evt_valid_o),
      .evt_o               (evt_o),
      .evt_ready_i         (evt_ready_i),
      .evt_lost_o          (evt_lost_o)
  );

  // OUTPUTS

  always_comb begin
    sq_ready_o    = '0;
    sq_prio_o     = '{default: QprioUrgent};
    sq_burst_o    = '0;
    sq_deleting_o = '0;
    sq_cqid_o     = '0;
    sq_head_o     = '0;
    cq_valid_o    = '0;
    cq_size_o     = '0;
    cq_head_o     = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      sq_ready_o[q]    = sq_q[q].ready;
      sq_prio_o[q]     = sq_q[q].prio;
      sq_burst_o[q]    = sq_q[q].burst;
      sq_deleting_o[q] = sq_q[q].deleting;
      sq_cqid_o[q]     = sq_q[q].cqid;
      sq_head_o[q]     = sq_q[q].head;
      cq_valid_o[q]    = cq_q[q].valid;
      cq_size_o[q]     = cq_q[q].size;
      cq_head_o[q]     = cq_q[q].head;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(qcmd_admin_valid_i && qcmd_admin_ready_o && qcmd_fw_valid_i && qcmd_fw_ready_o));

  a_doorbell_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) db_valid_i |=> !db_valid_i);

  a_create_sq_no_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_ram_we |-> !sq_lookup_valid_i);

  a_create_cq_no_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_ram_we |-> !cq_lookup_valid_i);

  a_head_adv_valid_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
    head_adv_valid_i |-> sq_exists(
      head_adv_i.qid
  ));

  a_fetch_adv_valid_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
    fetch_adv_valid_i |-> sq_exists(
      fetch_adv_i.qid
  ));

  a_sq_lookup_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_lookup_valid_i |-> in_range(
      sq_lookup_qid_i
  ));

  a_cq_lookup_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_lookup_valid_i |-> in_range(
      cq_lookup_qid_i
  ));

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_checks
    a_tail_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_q[q].valid |-> sq_q[q].tail <= sq_q[q].size);

    a_fetch_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_q[q].valid |-> sq_q[q].fetch <= sq_q[q].size);

    a_head_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_q[q].valid |-> sq_q[q].head <= sq_q[q].size);

    a_cq_head_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_q[q].valid |-> cq_q[q].head <= cq_q[q].size);
  end
`endif

endmodule
