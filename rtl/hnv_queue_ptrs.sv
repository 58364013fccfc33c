// SQ and CQ ring pointers with their doorbell checks and advance pipelines.
module hnv_queue_ptrs
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input hnv_ctrl_t ctrl_i,
    // queue flags
    input logic [NumQueuesMax-1:0] sq_valid_i,
    input logic [NumQueuesMax-1:0] sq_halted_i,
    input logic [NumQueuesMax-1:0] sq_deleting_i,
    input logic [NumQueuesMax-1:0] cq_valid_i,
    // queue creation and resume
    input logic create_sq_i,
    input logic create_cq_i,
    input logic [QidW-1:0] create_qid_i,
    input logic [QPtrW-1:0] create_size_i,
    input logic resume_i,
    input logic [QidW-1:0] resume_qid_i,
    // doorbells
    input logic db_valid_i,
    input hnv_doorbell_t db_i,
    output logic db_bad_queue_o,
    output logic db_bad_value_o,
    output logic [QidW-1:0] db_qid_o,
    output logic db_is_cq_o,
    // fetcher
    input logic [QidW-1:0] sq_lookup_qid_i,
    output logic [QPtrW-1:0] sq_info_size_o,
    output logic [QPtrW-1:0] sq_info_tail_o,
    output logic [QPtrW-1:0] sq_info_fetch_o,
    input logic fetch_adv_valid_i,
    input hnv_sq_adv_t fetch_adv_i,
    input logic head_adv_valid_i,
    input hnv_sq_adv_t head_adv_i,
    input logic sq_halt_valid_i,
    input hnv_sq_halt_t sq_halt_i,
    output logic halt_valid_o,
    output logic [QidW-1:0] halt_qid_o,
    // pointers
    output logic [NumQueuesMax-1:0] sq_posted_o,  // tail differs from fetch pointer
    output logic [NumQueuesMax-1:0][QPtrW-1:0] sq_head_o,
    output logic [NumQueuesMax-1:0][QPtrW-1:0] cq_size_o,
    output logic [NumQueuesMax-1:0][QPtrW-1:0] cq_head_o,
    output logic cq_free_valid_o,
    output logic [QidW-1:0] cq_free_qid_o,
    output logic [QPtrW-1:0] cq_free_count_o,
    input logic [NumQueuesMax-1:0][QPtrW-1:0] cq_tail_i
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned IndexW = $clog2(NumQueues);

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

  function automatic logic [IndexW-1:0] index(input logic [QidW-1:0] qid);
    return in_range(qid) ? IndexW'(qid) : '0;
  endfunction

  // POINTER TABLES
  // Only the CQ size has a reset, because the credit unit loads it for every
  // CQ. The other fields are written by the create of their queue and, like
  // RAM words, are not read while the queue does not exist.

  logic [QPtrW-1:0] sq_size_q [NumQueues];
  logic [QPtrW-1:0] sq_tail_q [NumQueues];
  logic [QPtrW-1:0] sq_fetch_q[NumQueues];
  logic [QPtrW-1:0] sq_head_q [NumQueues];
  logic [QPtrW-1:0] cq_size_q [NumQueues];
  logic [QPtrW-1:0] cq_head_q [NumQueues];

  // Next values, also forwarded to a pipeline that selects the same queue
  // in the same cycle
  logic [QPtrW-1:0] sq_tail_d [NumQueues];
  logic [QPtrW-1:0] sq_fetch_d[NumQueues];
  logic [QPtrW-1:0] sq_head_d [NumQueues];
  logic [QPtrW-1:0] cq_head_d [NumQueues];

  function automatic logic sq_exists(input logic [QidW-1:0] qid);
    return in_range(qid) && sq_valid_i[index(qid)];
  endfunction

  function automatic logic cq_exists(input logic [QidW-1:0] qid);
    return in_range(qid) && cq_valid_i[index(qid)];
  endfunction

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

  // ADVANCE PIPELINES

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

  // LOOKUP

  logic [QidW-1:0] look1_qid_q;
  logic look1_empty;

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
        db1_size_q    <= cq_size_q[index(db_i.qid)];
        db1_pointer_q <= cq_head_d[index(db_i.qid)];
        db1_limit_q   <= cq_tail_i[index(db_i.qid)];
      end else begin
        db1_exists_q  <= sq_exists(db_i.qid);
        db1_size_q    <= sq_size_q[index(db_i.qid)];
        db1_pointer_q <= sq_tail_d[index(db_i.qid)];
        db1_limit_q   <= sq_head_q[index(db_i.qid)];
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

  assign db_bad_queue_o = db2_valid_q && !db2_exists_q;
  assign db_bad_value_o = db2_valid_q && db2_exists_q && !(db2_in_size_q && db2_step_q <= db2_room_q);
  assign db_write = db2_valid_q && !db_bad_queue_o && !db_bad_value_o && !ctrl_i.reinit;
  assign db_qid_o = db2_qid_q;
  assign db_is_cq_o = db2_is_cq_q;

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

  // FETCH POINTER, HALT AND HEAD ADVANCE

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
      adv_size_q     <= sq_size_q[index(fetch_adv_i.qid)];

      halt_valid_q   <= sq_halt_valid_i && in_range(sq_halt_i.qid) && !ctrl_i.reinit;
      halt_q         <= sq_halt_i;

      head_valid_q   <= head_adv_valid_i && in_range(head_adv_i.qid) && !ctrl_i.reinit;
      head_qid_q     <= head_adv_i.qid;
      head_count_q   <= head_adv_i.count;
      head_pointer_q <= sq_head_d[index(head_adv_i.qid)];
      head_size_q    <= sq_size_q[index(head_adv_i.qid)];
    end
  end

  assign adv_value    = ring_add(adv_pointer_q, adv_count_q, adv_size_q);
  assign head_value   = ring_add(head_pointer_q, head_count_q, head_size_q);
  assign halt_valid_o = halt_valid_q;
  assign halt_qid_o   = halt_q.qid;

  // NEXT POINTERS

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic create_sq;
      logic create_cq;
      create_sq = create_sq_i && 32'(create_qid_i) == q;
      create_cq = create_cq_i && 32'(create_qid_i) == q;

      sq_tail_d[q] = sq_tail_q[q];
      if (create_sq) begin
        sq_tail_d[q] = '0;
      end else if (db_write && !db2_is_cq_q && 32'(db2_qid_q) == q) begin
        sq_tail_d[q] = db2_value_q;
      end

      // A halt wins over an advance in the same cycle, and an advance for a
      // halted SQ is dropped because its read is discarded.
      sq_fetch_d[q] = sq_fetch_q[q];
      if (create_sq) begin
        sq_fetch_d[q] = '0;
      end else if (resume_i && 32'(resume_qid_i) == q) begin
        sq_fetch_d[q] = sq_head_q[q];
      end else if (halt_valid_q && 32'(halt_q.qid) == q) begin
        sq_fetch_d[q] = halt_q.slot;
      end else if (adv_valid_q && 32'(adv_qid_q) == q && !sq_halted_i[q]) begin
        sq_fetch_d[q] = adv_value;
      end

      sq_head_d[q] = sq_head_q[q];
      if (create_sq) begin
        sq_head_d[q] = '0;
      end else if (head_valid_q && 32'(head_qid_q) == q) begin
        sq_head_d[q] = head_value;
      end

      cq_head_d[q] = cq_head_q[q];
      if (create_cq) begin
        cq_head_d[q] = '0;
      end else if (db_write && db2_is_cq_q && 32'(db2_qid_q) == q) begin
        cq_head_d[q] = db2_value_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      sq_tail_q[q]  <= sq_tail_d[q];
      sq_fetch_q[q] <= sq_fetch_d[q];
      sq_head_q[q]  <= sq_head_d[q];
      cq_head_q[q]  <= cq_head_d[q];
      if (create_sq_i && 32'(create_qid_i) == q) begin
        sq_size_q[q] <= create_size_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        cq_size_q[q] <= '0;
      end
    end else if (ctrl_i.reinit) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        cq_size_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (create_cq_i && 32'(create_qid_i) == q) begin
          cq_size_q[q] <= create_size_i;
        end
      end
    end
  end

  // SQ LOOKUP
  // Tail and fetch pointer are the values the tables hold when the answer
  // appears. An SQ that cannot be fetched from answers with tail equal to its
  // fetch pointer, so a stale grant sizes its read to zero.

  assign look1_empty = !sq_valid_i[index(
      look1_qid_q
  )] || sq_halted_i[index(
      look1_qid_q
  )] || sq_deleting_i[index(
      look1_qid_q
  )] || !ctrl_i.enabled || ctrl_i.stop || !in_range(
      look1_qid_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look1_qid_q     <= '0;
      sq_info_size_o  <= '0;
      sq_info_tail_o  <= '0;
      sq_info_fetch_o <= '0;
    end else begin
      look1_qid_q <= sq_lookup_qid_i;
      sq_info_size_o <= sq_size_q[index(look1_qid_q)];
      sq_info_fetch_o <= sq_fetch_d[index(look1_qid_q)];
      sq_info_tail_o <= look1_empty ? sq_fetch_d[index(
          look1_qid_q
      )] : sq_tail_d[index(
          look1_qid_q
      )];
    end
  end

  // OUTPUTS

  always_comb begin
    sq_posted_o = '0;
    sq_head_o   = '0;
    cq_size_o   = '0;
    cq_head_o   = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      sq_posted_o[q] = sq_tail_q[q] != sq_fetch_q[q];
      sq_head_o[q]   = sq_head_q[q];
      cq_size_o[q]   = cq_size_q[q];
      cq_head_o[q]   = cq_head_q[q];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_doorbell_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) db_valid_i |=> !db_valid_i);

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
  end
`endif

endmodule
