// SQ and CQ ring pointers, their doorbell checks and the SQ non-empty flags.
module hnv_queue_ptrs
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  hnv_ctrl_t                        ctrl_i,
    // queue flags
    input  logic          [NumQueuesMax-1:0] sq_valid_i,
    input  logic          [NumQueuesMax-1:0] sq_halted_i,
    input  logic          [NumQueuesMax-1:0] sq_deleting_i,
    input  logic          [NumQueuesMax-1:0] cq_valid_i,
    // queue creation and resume
    input  logic                             create_sq_i,
    input  logic                             create_cq_i,
    input  logic          [        QidW-1:0] create_qid_i,
    input  logic          [       QPtrW-1:0] create_size_i,
    input  logic                             resume_i,
    input  logic          [        QidW-1:0] resume_qid_i,
    // doorbells
    input  logic                             db_valid_i,
    input  hnv_doorbell_t                    db_i,
    output logic                             db_bad_queue_o,
    output logic                             db_bad_value_o,
    output logic          [        QidW-1:0] db_qid_o,
    output logic                             db_is_cq_o,
    // completion engine
    output logic                             cq_tail_rd_valid_o,
    output logic          [        QidW-1:0] cq_tail_rd_qid_o,
    input  logic          [       QPtrW-1:0] cq_tail_rd_i,
    output logic                             cq_head_valid_o,
    output hnv_cq_head_t                     cq_head_o,
    input  logic                             sq_head_rd_valid_i,
    input  logic          [        QidW-1:0] sq_head_rd_qid_i,
    output logic          [       QPtrW-1:0] sq_head_rd_o,
    // fetcher
    input  logic          [        QidW-1:0] sq_lookup_qid_i,
    output logic          [       QPtrW-1:0] sq_info_tail_o,
    output logic          [       QPtrW-1:0] sq_info_fetch_o,
    input  logic                             fetch_adv_valid_i,
    input  hnv_sq_adv_t                      fetch_adv_i,
    input  logic                             head_adv_valid_i,
    input  hnv_sq_adv_t                      head_adv_i,
    input  logic                             sq_halt_valid_i,
    input  hnv_sq_halt_t                     sq_halt_i,
    output logic                             halt_valid_o,
    output logic          [        QidW-1:0] halt_qid_o,
    // non-empty flags
    output logic          [NumQueuesMax-1:0] sq_posted_o
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned IndexW = $clog2(NumQueues);

  typedef enum logic {
    FetchAdvance,
    FetchHalt
  } fetch_op_e;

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

  function automatic logic [IndexW-1:0] index(input logic [QidW-1:0] qid);
    return IndexW'(hnv_queue_index(qid, NumQueues));
  endfunction

  // POINTER TABLES
  // Flops without a reset. The create of a queue writes every field, and
  // until then the queue's valid bit keeps them from deciding anything.

  logic [QPtrW-1:0] sq_size_q[NumQueues];
  logic [QPtrW-1:0] sq_tail_q[NumQueues];
  logic [QPtrW-1:0] sq_fetch_q[NumQueues];
  logic [QPtrW-1:0] sq_head_q[NumQueues];
  logic [QPtrW-1:0] cq_size_q[NumQueues];
  logic [QPtrW-1:0] cq_head_q[NumQueues];
  logic [NumQueues-1:0] posted_q;  // tail differs from fetch pointer

  // WRITE PORTS
  logic tail_write;
  logic cq_head_write;
  logic fetch_write;
  logic [QPtrW-1:0] fetch_value;
  logic head_write;
  logic [QPtrW-1:0] head_value;

  // DOORBELL PIPELINE

  logic [QPtrW-1:0] db_tail_now;
  logic [QPtrW-1:0] db_cq_head_now;

  logic db1_valid_q;
  logic [QidW-1:0] db1_qid_q;
  logic db1_is_cq_q;
  logic [QPtrW-1:0] db1_value_q;
  logic db1_value_high_q;  // bits beyond any pointer
  logic db1_exists_q;
  logic [QPtrW-1:0] db1_size_q;
  logic [QPtrW-1:0] db1_pointer_q;  // SQ tail or CQ head
  logic [QPtrW-1:0] db1_sq_head_q;
  logic [QPtrW-1:0] db1_limit;  // SQ head or issued CQ tail

  logic db2_valid_q;
  logic [QidW-1:0] db2_qid_q;
  logic db2_is_cq_q;
  logic [QPtrW-1:0] db2_value_q;
  logic db2_exists_q;
  logic db2_in_size_q;
  logic [QPtrW-1:0] db2_step_q;
  logic [QPtrW-1:0] db2_room_q;
  logic db_write;
  logic db_posted;
  logic cq_head_valid_q;

  // FETCH POINTER STAGE

  logic adv_in;
  logic halt_in;
  logic halt_held_q;
  hnv_sq_halt_t halt_held_data_q;
  logic fetch_next_valid;
  fetch_op_e fetch_next_op;
  logic [QidW-1:0] fetch_next_qid;
  logic [QPtrW-1:0] fetch_next_slot;
  logic [QPtrW-1:0] fetch_next_now;
  logic [QPtrW-1:0] fetch_next_tail;

  logic fetch_valid_q;
  fetch_op_e fetch_op_q;
  logic [QidW-1:0] fetch_qid_q;
  logic [SqeBurstW-1:0] fetch_count_q;
  logic [QPtrW-1:0] fetch_slot_q;
  logic [QPtrW-1:0] fetch_pointer_q;
  logic [QPtrW-1:0] fetch_size_q;
  logic [QPtrW-1:0] fetch_tail_q;
  logic [QPtrW-1:0] fetch_tail_now;
  logic fetch_posted;

  // HEAD STAGE

  logic head_in;
  logic head_held_q;
  hnv_sq_adv_t head_held_data_q;
  hnv_sq_adv_t head_next;
  logic head_go;
  logic [QidW-1:0] size_qid;
  logic [QPtrW-1:0] size_now;
  logic head_valid_q;
  logic [QidW-1:0] head_qid_q;
  logic [SqeBurstW-1:0] head_count_q;
  logic [QPtrW-1:0] head_pointer_q;
  logic [QPtrW-1:0] head_size_q;

  // LOOKUP

  logic [QidW-1:0] look1_qid_q;
  logic look1_exists;
  logic look1_empty;
  logic [QPtrW-1:0] look1_tail;
  logic [QPtrW-1:0] look1_fetch;
  logic [QPtrW-1:0] look1_fetch_known;

  // DOORBELL CHECKS
  // Stage 1 selects the queue, stage 2 takes the ring distances, stage 3
  // compares them and writes the pointer. Doorbells are ignored silently
  // while the controller is not enabled. The issued CQ tail is read from the
  // completion engine in stage 1 and arrives in stage 2.

  assign db_tail_now = tail_write && db2_qid_q == db_i.qid ? db2_value_q : sq_tail_q[index(
      db_i.qid
  )];
  assign db_cq_head_now = cq_head_write && db2_qid_q == db_i.qid ? db2_value_q : cq_head_q[index(
      db_i.qid
  )];

  assign cq_tail_rd_valid_o = db_valid_i && db_i.is_cq && ctrl_i.enabled && hnv_queue_in_range(
      db_i.qid, NumQueues
  );
  assign cq_tail_rd_qid_o = hnv_queue_index(db_i.qid, NumQueues);

  assign db1_limit = db1_is_cq_q ? cq_tail_rd_i : db1_sq_head_q;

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
      db1_sq_head_q    <= '0;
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
      db1_sq_head_q    <= sq_head_q[index(db_i.qid)];
      if (db_i.is_cq) begin
        db1_exists_q  <= hnv_queue_exists(cq_valid_i, db_i.qid, NumQueues);
        db1_size_q    <= cq_size_q[index(db_i.qid)];
        db1_pointer_q <= db_cq_head_now;
      end else begin
        db1_exists_q  <= hnv_queue_exists(sq_valid_i, db_i.qid, NumQueues);
        db1_size_q    <= sq_size_q[index(db_i.qid)];
        db1_pointer_q <= db_tail_now;
      end

      db2_valid_q <= db1_valid_q && !ctrl_i.reinit;
      db2_qid_q <= db1_qid_q;
      db2_is_cq_q <= db1_is_cq_q;
      db2_value_q <= db1_value_q;
      db2_exists_q <= db1_exists_q;
      db2_in_size_q <= !db1_value_high_q && db1_value_q <= db1_size_q;
      db2_step_q <= ring_diff(db1_value_q, db1_pointer_q, 1'b0, db1_size_q);
      // An SQ keeps one slot empty, so its room ends one before the head.
      db2_room_q <= ring_diff(db1_limit, db1_pointer_q, !db1_is_cq_q, db1_size_q);
    end
  end

  assign db_bad_queue_o = db2_valid_q && !db2_exists_q;
  assign db_bad_value_o = db2_valid_q && db2_exists_q && !(db2_in_size_q && db2_step_q <= db2_room_q);
  assign db_write = db2_valid_q && !db_bad_queue_o && !db_bad_value_o && !ctrl_i.reinit;
  assign db_qid_o = db2_qid_q;
  assign db_is_cq_o = db2_is_cq_q;

  assign tail_write = db_write && !db2_is_cq_q;
  assign cq_head_write = db_write && db2_is_cq_q;

  // The fetch pointer lies between the head and the tail, and an accepted tail
  // stays short of the head, so the new tail equals the fetch pointer only if
  // it did so before and the tail did not move. The flag therefore needs no
  // read of the fetch pointer. A fetch stage write of the same SQ in this
  // cycle compares against the new tail and gives the flag instead.
  assign db_posted = fetch_write && fetch_qid_q == db2_qid_q ? fetch_posted :
      db2_step_q != '0 || posted_q[index(
      db2_qid_q
  )];

  // CQ HEAD EVENT

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_head_valid_q <= 1'b0;
      cq_head_o       <= '0;
    end else begin
      cq_head_valid_q <= cq_head_write;
      cq_head_o       <= '{qid: db2_qid_q, head: db2_value_q, freed: db2_step_q};
    end
  end

  // An event of the cycle before a reinit is dropped with it.
  assign cq_head_valid_o = cq_head_valid_q && !ctrl_i.reinit;

  // FETCH POINTER STAGE
  // The fetch advance, the halt and the create are the only writers. An
  // advance goes first, and a halt that meets one waits a cycle in a holding
  // register. Advances are at least six cycles apart and halts two, so the
  // held halt always goes in the next cycle. A halt wins over a later advance
  // of its SQ, whose read is discarded.

  assign adv_in = fetch_adv_valid_i && hnv_queue_in_range(
      fetch_adv_i.qid, NumQueues
  ) && !ctrl_i.reinit;
  assign halt_in = sq_halt_valid_i && hnv_queue_in_range(
      sq_halt_i.qid, NumQueues
  ) && !ctrl_i.reinit;

  always_comb begin
    fetch_next_valid = adv_in || halt_held_q || halt_in;
    fetch_next_op    = FetchAdvance;
    fetch_next_qid   = fetch_adv_i.qid;
    fetch_next_slot  = '0;
    if (!adv_in && halt_held_q) begin
      fetch_next_op   = FetchHalt;
      fetch_next_qid  = halt_held_data_q.qid;
      fetch_next_slot = halt_held_data_q.slot;
    end else if (!adv_in && halt_in) begin
      fetch_next_op   = FetchHalt;
      fetch_next_qid  = sq_halt_i.qid;
      fetch_next_slot = sq_halt_i.slot;
    end
  end

  assign fetch_next_now = fetch_write && fetch_qid_q == fetch_next_qid ? fetch_value :
      sq_fetch_q[index(
      fetch_next_qid
  )];
  assign fetch_next_tail = tail_write && db2_qid_q == fetch_next_qid ? db2_value_q :
      sq_tail_q[index(
      fetch_next_qid
  )];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_held_q      <= 1'b0;
      halt_held_data_q <= '0;
      fetch_valid_q    <= 1'b0;
      fetch_op_q       <= FetchAdvance;
      fetch_qid_q      <= '0;
      fetch_count_q    <= '0;
      fetch_slot_q     <= '0;
      fetch_pointer_q  <= '0;
      fetch_size_q     <= '0;
      fetch_tail_q     <= '0;
    end else begin
      halt_held_q <= adv_in && halt_in;
      if (adv_in && halt_in) halt_held_data_q <= sq_halt_i;

      fetch_valid_q   <= fetch_next_valid && !ctrl_i.reinit;
      fetch_op_q      <= fetch_next_op;
      fetch_qid_q     <= fetch_next_qid;
      fetch_count_q   <= fetch_adv_i.count;
      fetch_slot_q    <= fetch_next_slot;
      fetch_pointer_q <= fetch_next_now;
      fetch_size_q    <= size_now;
      fetch_tail_q    <= fetch_next_tail;
    end
  end

  assign fetch_value = fetch_op_q == FetchHalt ? fetch_slot_q : ring_add(
      fetch_pointer_q, fetch_count_q, fetch_size_q
  );
  assign fetch_write = fetch_valid_q && !ctrl_i.reinit &&
      !(fetch_op_q == FetchAdvance && sq_halted_i[index(
      fetch_qid_q
  )]);

  // A tail written in this cycle replaces the one read with the request.
  assign fetch_tail_now = tail_write && db2_qid_q == fetch_qid_q ? db2_value_q : fetch_tail_q;
  assign fetch_posted = fetch_value != fetch_tail_now;

  assign halt_valid_o = fetch_valid_q && fetch_op_q == FetchHalt && !ctrl_i.reinit;
  assign halt_qid_o = fetch_qid_q;

  // HEAD STAGE
  // The fetch stage and the head stage share one read port of the SQ size.
  // A fetch advance takes it, and a head advance that meets one waits a cycle
  // in a holding register, which only delays the overrun check and SQHD.
  // Advances come at least six cycles apart and head advances two, so the
  // held one always goes in the next cycle.

  assign head_in = head_adv_valid_i && hnv_queue_in_range(
      head_adv_i.qid, NumQueues
  ) && !ctrl_i.reinit;
  assign head_next = head_held_q ? head_held_data_q : head_adv_i;
  assign head_go = (head_held_q || head_in) && !adv_in;
  assign size_qid = adv_in ? fetch_adv_i.qid : head_next.qid;
  assign size_now = sq_size_q[index(size_qid)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_held_q      <= 1'b0;
      head_held_data_q <= '0;
      head_valid_q     <= 1'b0;
      head_qid_q       <= '0;
      head_count_q     <= '0;
      head_pointer_q   <= '0;
      head_size_q      <= '0;
    end else begin
      head_held_q <= head_in && adv_in;
      if (head_in && adv_in) head_held_data_q <= head_adv_i;

      head_valid_q <= head_go && !ctrl_i.reinit;
      head_qid_q <= head_next.qid;
      head_count_q <= head_next.count;
      head_pointer_q <= head_write && head_qid_q == head_next.qid ? head_value : sq_head_q[index(
          head_next.qid
      )];
      head_size_q <= size_now;
    end
  end

  assign head_value = ring_add(head_pointer_q, head_count_q, head_size_q);
  assign head_write = head_valid_q && !ctrl_i.reinit;

  // SQ HEAD READ

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_rd_o <= '0;
    end else if (sq_head_rd_valid_i) begin
      sq_head_rd_o <= head_write && head_qid_q == sq_head_rd_qid_i ? head_value :
          sq_head_q[index(sq_head_rd_qid_i)];
    end
  end

  // TABLE WRITES
  // A create never meets another write of its queue, because the queue does
  // not exist before it and so has no doorbell, read or head advance.

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (create_sq_i && create_qid_i == QidW'(q)) begin
        sq_size_q[q]  <= create_size_i;
        sq_tail_q[q]  <= '0;
        sq_fetch_q[q] <= '0;
        sq_head_q[q]  <= '0;
      end
      if (create_cq_i && create_qid_i == QidW'(q)) begin
        cq_size_q[q] <= create_size_i;
        cq_head_q[q] <= '0;
      end
      if (tail_write && db2_qid_q == QidW'(q)) sq_tail_q[q] <= db2_value_q;
      if (cq_head_write && db2_qid_q == QidW'(q)) cq_head_q[q] <= db2_value_q;
      if (fetch_write && fetch_qid_q == QidW'(q)) sq_fetch_q[q] <= fetch_value;
      if (head_write && head_qid_q == QidW'(q)) sq_head_q[q] <= head_value;
    end
  end

  // NON-EMPTY FLAGS
  // Written in the cycle of the pointer write by the writer itself. The
  // doorbell and the fetch stage each compare against the other table with
  // the other's write of the same cycle forwarded, so both write the same
  // value when they meet on one SQ.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q <= '0;
    end else if (ctrl_i.reinit) begin
      posted_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (create_sq_i && create_qid_i == QidW'(q)) begin
          posted_q[q] <= 1'b0;
        end else if (tail_write && db2_qid_q == QidW'(q)) begin
          posted_q[q] <= db_posted;
        end else if (fetch_write && fetch_qid_q == QidW'(q)) begin
          posted_q[q] <= fetch_posted;
        end
      end
    end
  end

  always_comb begin
    sq_posted_o = '0;
    sq_posted_o[NumQueues-1:0] = posted_q;
  end

  // SQ LOOKUP
  // Tail and fetch pointer are the values the tables hold when the answer
  // appears. An SQ that cannot be fetched from answers with tail equal to its
  // fetch pointer, so a stale grant sizes its read to zero. An SQ that does
  // not exist answers with both at 0, because its rows may never have been
  // written since reset.

  assign look1_exists = hnv_queue_exists(sq_valid_i, look1_qid_q, NumQueues);
  assign look1_empty = !look1_exists || sq_halted_i[index(
      look1_qid_q
  )] || sq_deleting_i[index(
      look1_qid_q
  )] || !ctrl_i.enabled || ctrl_i.stop;
  assign look1_tail = tail_write && db2_qid_q == look1_qid_q ? db2_value_q : sq_tail_q[index(
      look1_qid_q
  )];
  assign look1_fetch = fetch_write && fetch_qid_q == look1_qid_q ? fetch_value : sq_fetch_q[index(
      look1_qid_q
  )];

  assign look1_fetch_known = look1_exists ? look1_fetch : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look1_qid_q     <= '0;
      sq_info_tail_o  <= '0;
      sq_info_fetch_o <= '0;
    end else begin
      look1_qid_q     <= sq_lookup_qid_i;
      sq_info_fetch_o <= look1_fetch_known;
      sq_info_tail_o  <= look1_empty ? look1_fetch_known : look1_tail;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_doorbell_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) db_valid_i |=> !db_valid_i);

  a_head_adv_valid_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
    head_adv_valid_i |-> hnv_queue_exists(
      sq_valid_i, head_adv_i.qid, NumQueues
  ));

  a_fetch_adv_valid_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
    fetch_adv_valid_i |-> hnv_queue_exists(
      sq_valid_i, fetch_adv_i.qid, NumQueues
  ));

  // The holding registers have room for one halt and one head advance only.
  a_head_held_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_held_q |-> !head_in && !adv_in);

  a_halt_held_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_held_q |-> !halt_in && !adv_in);

  // A resumed SQ refetches from its head, where the halt left its fetch pointer.
  a_resume_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
    resume_i |-> sq_fetch_q[index(
      resume_qid_i
  )] == sq_head_q[index(
      resume_qid_i
  )]);

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_checks
    a_tail_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_valid_i[q] |-> sq_tail_q[q] <= sq_size_q[q]);

    a_fetch_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_valid_i[q] |-> sq_fetch_q[q] <= sq_size_q[q]);

    a_head_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_valid_i[q] |-> sq_head_q[q] <= sq_size_q[q]);

    a_cq_head_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_valid_i[q] |-> cq_head_q[q] <= cq_size_q[q]);

    // The flag is written in the cycle of the pointer write (SqFlagDelay).
    a_posted_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_valid_i[q] |-> posted_q[q] == (sq_tail_q[q] != sq_fetch_q[q]));
  end
`else
  logic unused_resume;
  assign unused_resume = ^{resume_i, resume_qid_i};
`endif

endmodule
