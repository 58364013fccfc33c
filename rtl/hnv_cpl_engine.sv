// Pending completions, CQE writes and CQE acknowledgement order.
module hnv_cpl_engine
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  hnv_ctrl_t                                  ctrl_i,
    // completion requests
    input  logic                                       cpl_valid_i,
    input  hnv_cpl_req_t                               cpl_i,
    output logic                                       cpl_ready_o,
    // queue state
    input  logic          [NumQueuesMax-1:0][QidW-1:0] sq_cqid_i,
    input  logic                                       cq_cfg_valid_i,
    input  hnv_cq_cfg_t                                cq_cfg_i,
    input  logic                                       cq_head_valid_i,
    input  hnv_cq_head_t                               cq_head_i,
    input  logic                                       cq_tail_rd_valid_i,
    input  logic          [        QidW-1:0]           cq_tail_rd_qid_i,
    output logic          [       QPtrW-1:0]           cq_tail_rd_o,
    output logic                                       sq_head_rd_valid_o,
    output logic          [        QidW-1:0]           sq_head_rd_qid_o,
    input  logic          [       QPtrW-1:0]           sq_head_rd_i,
    output logic                                       cq_lookup_valid_o,
    output logic          [        QidW-1:0]           cq_lookup_qid_o,
    input  logic                                       cq_info_valid_i,
    input  hnv_cq_info_t                               cq_info_i,
    // host writes on the CQE ID
    output logic                                       aw_valid_o,
    output hnv_host_ax_t                               aw_o,
    input  logic                                       aw_ready_i,
    output logic                                       w_valid_o,
    output hnv_host_w_t                                w_o,
    input  logic                                       w_ready_i,
    input  logic                                       b_valid_i,
    input  hnv_host_b_t                                b_i,
    output logic                                       b_ready_o,
    // acknowledged CQEs
    output logic                                       cqe_done_valid_o,
    output hnv_cqe_done_t                              cqe_done_o,
    output logic                                       credit_valid_o,
    output logic          [        VecW-1:0]           credit_vector_o,
    // firmware event
    output logic                                       evt_valid_o,
    output hnv_event_t                                 evt_o,
    input  logic                                       evt_ready_i,
    output logic                                       idle_o
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned NumTags = Cfg.num_ctx;
  localparam int unsigned CqIdxW = NumQ > 1 ? $clog2(NumQ) : 1;
  localparam int unsigned TagAddrW = $clog2(NumTags);
  localparam int unsigned CqeWritesOut = 64;  // CQE-B FIFO entries
  localparam int unsigned AckCountW = $clog2(CqeWritesOut + 1);
  localparam int unsigned IssueDepth = 6;  // CQEs waiting for the AW/W register
  localparam int unsigned NumStages = 4;  // S1 to S4 between R0 and the issue FIFO
  localparam int unsigned InFlightW = $clog2(CqeWritesOut + NumStages + 1);

  if (NumQ > NumQueuesMax || NumTags < 2) begin : g_bad_cfg
    $error("hnv_cpl_engine: unsupported queue or context count");
  end

  typedef struct packed {
    logic [QidW-1:0] sqid;
    logic [15:0]     cid;
    hnv_status_t     status;
    logic [31:0]     dw0;
    hnv_pool_e       pool;
  } entry_t;

  typedef struct packed {
    logic              drop;   // halted or deleted CQ, no CQE
    logic [TagW-1:0]   tag;
    logic [CqIdxW-1:0] cq;
    logic [QPtrW-1:0]  slot;
    logic              phase;
  } stage_t;

  typedef struct packed {
    logic              drop;
    logic [TagW-1:0]   tag;
    logic [CqIdxW-1:0] cq;
    logic [VecW-1:0]   vector;
    logic              ien;
    hnv_pool_e         pool;
    logic [QidW-1:0]   sqid;
  } ack_t;

  // The CQE waits without its constant and repeated fields.
  typedef struct packed {
    ack_t                 ack;
    hnv_status_t          status;
    logic                 phase;
    logic [15:0]          cid;
    logic [QPtrW-1:0]     sqhd;
    logic [31:0]          dw0;
    logic [HostAddrW-1:0] addr;
  } issue_t;

  function automatic logic [CqIdxW-1:0] cq_index(input logic [QidW-1:0] qid);
    return CqIdxW'(qid);
  endfunction

  function automatic logic [QPtrW-1:0] ring_next(input logic [QPtrW-1:0] slot,
                                                 input logic [QPtrW-1:0] last);
    return slot == last ? '0 : slot + 1'b1;
  endfunction

  // CQ TABLES
  // Sizes, heads, tails and phases are written by the create before the CQ
  // is valid, so they carry no reset.
  logic [NumQ-1:0] cq_valid_q;
  logic [NumQ-1:0] cq_halted_q;
  logic [NumQ-1:0] cq_room_q;  // next slot free, or nothing to write
  logic [NumQ-1:0] cq_phase_q;
  logic [QPtrW-1:0] cq_size_q[NumQ];
  logic [QPtrW-1:0] cq_head_q[NumQ];
  logic [QPtrW-1:0] cq_tail_q[NumQ];
  logic [NumQ-1:0] list_ready;
  logic [NumQ-1:0] cq_ready;

  // TABLE WRITES
  logic cfg_write;
  logic cfg_create;
  logic [CqIdxW-1:0] cfg_cq;
  logic head_write;
  logic [CqIdxW-1:0] head_cq;
  logic halt_write;
  logic [CqIdxW-1:0] halt_cq;
  logic tail_write;
  logic [NumQ-1:0] cfg_hit;
  logic [NumQ-1:0] head_hit;
  logic [NumQ-1:0] halt_hit;
  logic [NumQ-1:0] tail_hit;
  logic [NumQ-1:0] room_next;

  // S1 TABLE READ
  logic s1_cq_valid;
  logic s1_halted;
  logic s1_drop;
  logic s1_phase;
  logic [QPtrW-1:0] s1_size;
  logic [QPtrW-1:0] s1_tail;
  logic [QPtrW-1:0] s1_head;
  logic s1_at_end;
  logic s1_before_end;
  logic [QPtrW-1:0] s1_next_slot;
  logic [QPtrW-1:0] s1_slot_after;
  logic s1_room_after;
  stage_t s1_issue;

  // HEAD EVENT AND TAIL READ
  logic doorbell_room;
  logic [CqIdxW-1:0] tail_rd_cq_q;

  // ADD PATH
  logic running_q;
  logic add_valid_q;
  logic [CqIdxW-1:0] add_cq_q;
  logic [TagW-1:0] add_tag_q;
  entry_t add_entry_q;

  // REMOVE PATH
  logic pick_valid;
  logic [CqIdxW-1:0] pick_cq;
  logic r0_fire;
  logic r0_follows;  // same CQ as the issue in S1
  logic [CqIdxW-1:0] r0_cq;
  logic [TagW-1:0] r0_tag;
  logic [InFlightW-1:0] stages_used;
  logic [InFlightW-1:0] issue_used;
  logic [InFlightW-1:0] ack_used;
  logic room;
  entry_t entry_rdata;

  // CQE STAGES
  logic s1_valid_q;
  logic [TagW-1:0] s1_tag_q;
  logic [CqIdxW-1:0] s1_cq_q;
  logic s2_valid_q;
  stage_t s2_q;
  logic s3_valid_q;
  stage_t s3_q;
  entry_t s3_entry_q;
  logic s4_valid_q;
  stage_t s4_q;
  entry_t s4_entry_q;
  logic [QPtrW-1:0] s4_sqhd_q;
  logic [31:0] s4_addr_low_q;
  logic s4_carry_q;
  logic [31:0] s4_base_high_q;
  logic [VecW-1:0] s4_vector_q;
  logic s4_ien_q;
  logic [32:0] addr_low_sum;
  issue_t issue_in;

  // ISSUE AND ACKNOWLEDGE
  logic issue_ready;
  logic issue_valid;
  issue_t issue_head;
  logic [$clog2(IssueDepth+1)-1:0] issue_count;
  logic issue_pop;
  logic issue_drop;
  logic out_free;
  logic out_load;
  logic aw_pending_q;
  logic w_pending_q;
  hnv_host_ax_t aw_q;
  hnv_cqe_t out_cqe_q;
  logic out_upper_q;
  logic ack_push;
  ack_t ack_in;
  logic ack_ready;
  logic ack_valid;
  ack_t ack_head;
  logic [$clog2(CqeWritesOut+1)-1:0] ack_count;
  logic ack_pop;
  logic b_take;
  logic b_pair;  // B of the head entry
  logic [AckCountW-1:0] stop_b_q;  // B taken under a stop ahead of its entry
  logic b_error;
  logic evt_valid_q;
  logic [CqIdxW-1:0] evt_cq_q;
  logic cqe_done_valid_q;
  hnv_cqe_done_t cqe_done_q;
  logic credit_valid_q;
  logic [VecW-1:0] credit_vector_q;

  logic unused_enabled;
  logic unused_slot;

  assign unused_enabled = ctrl_i.enabled;
  assign unused_slot = ^s4_q.slot;

  // PICK
  // The room flag steers the pick only. R0 reads it again for the CQ it
  // holds, and the flag is current in every cycle.
  assign cq_ready = list_ready & cq_room_q;

  hnv_rr_pick #(
      .N(NumQ)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(ctrl_i.reinit),
      .hold_i (1'b0),
      .req_i  (cq_ready),
      .drop_i ('0),
      .valid_o(pick_valid),
      .index_o(pick_cq)
  );

  // R0
  // Room is counted from R0 to B, so every CQE past R0 already owns its
  // CQE-B FIFO entry and its place in the issue FIFO.
  assign stages_used = InFlightW'(s1_valid_q) + InFlightW'(s2_valid_q) +
      InFlightW'(s3_valid_q) + InFlightW'(s4_valid_q);
  assign issue_used = stages_used + InFlightW'(issue_count);
  assign ack_used = issue_used + InFlightW'(ack_count);
  assign room = issue_used < InFlightW'(IssueDepth) && ack_used < InFlightW'(CqeWritesOut);

  // R0 decides on flags alone. S1 then reads the CQ tables and moves the
  // tail, so a CQ is not issued again while its S1 is under way, and the
  // flag R0 reads is then current for its CQ.
  assign r0_cq = pick_cq;
  assign r0_follows = s1_valid_q && s1_cq_q == r0_cq;
  assign r0_fire = pick_valid && list_ready[r0_cq] && cq_room_q[r0_cq] && !r0_follows && room &&
      running_q && !ctrl_i.stop && !ctrl_i.reinit;

  // ADD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      add_valid_q <= 1'b0;
      add_cq_q    <= '0;
      add_tag_q   <= '0;
      add_entry_q <= '0;
    end else begin
      running_q   <= !ctrl_i.reinit;
      add_valid_q <= cpl_valid_i && cpl_ready_o && !ctrl_i.stop && !ctrl_i.reinit;
      if (cpl_valid_i && cpl_ready_o) begin
        add_cq_q <= cq_index(sq_cqid_i[cpl_i.sqid]);
        add_tag_q <= cpl_i.tag;
        add_entry_q <= '{
            sqid: cpl_i.sqid,
            cid: cpl_i.cid,
            status: cpl_i.status,
            dw0: cpl_i.dw0,
            pool: cpl_i.pool
        };
      end
    end
  end

  assign cpl_ready_o = running_q;

  // PENDING LISTS
  hnv_cpl_list #(
      .NumQ   (NumQ),
      .NumTags(NumTags)
  ) u_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reinit_i   (ctrl_i.reinit),
      .add_valid_i(add_valid_q),
      .add_cq_i   (add_cq_q),
      .add_tag_i  (add_tag_q),
      .ready_o    (list_ready),
      .remove_i   (r0_fire),
      .remove_cq_i(r0_cq),
      .head_tag_o (r0_tag)
  );

  // ENTRY RAM
  hnv_ram_1r1w #(
      .Depth(NumTags),
      .Width($bits(entry_t))
  ) u_entry_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (add_valid_q),
      .waddr_i(add_tag_q[TagAddrW-1:0]),
      .wdata_i(add_entry_q),
      .re_i   (r0_fire),
      .raddr_i(r0_tag[TagAddrW-1:0]),
      .rdata_o(entry_rdata)
  );

  // EVENTS
  assign cfg_write  = cq_cfg_valid_i && 32'(cq_cfg_i.qid) < NumQ && !ctrl_i.reinit;
  assign cfg_create = cq_cfg_i.create;
  assign cfg_cq     = cq_index(cq_cfg_i.qid);
  assign head_write = cq_head_valid_i && 32'(cq_head_i.qid) < NumQ && !ctrl_i.reinit;
  assign head_cq    = cq_index(cq_head_i.qid);
  assign halt_write = b_pair && b_error;
  assign halt_cq    = ack_head.cq;
  assign tail_write = s1_valid_q && !s1_drop;

  // S1 TABLE READ
  // The tables hold every write up to the last cycle. Only a head event of
  // this cycle is forwarded.
  always_comb begin
    s1_cq_valid = cq_valid_q[s1_cq_q];
    s1_halted   = cq_halted_q[s1_cq_q];
    s1_phase    = cq_phase_q[s1_cq_q];
    s1_size     = cq_size_q[s1_cq_q];
    s1_tail     = cq_tail_q[s1_cq_q];
    s1_head     = head_write && head_cq == s1_cq_q ? cq_head_i.head : cq_head_q[s1_cq_q];
  end

  assign s1_drop       = !s1_cq_valid || s1_halted;
  assign s1_at_end     = s1_tail == s1_size;
  assign s1_before_end = s1_tail + 1'b1 == s1_size;
  assign s1_next_slot  = s1_at_end ? '0 : s1_tail + 1'b1;

  // The slot after next comes from the tail in parallel, off the carry chain
  // of the next slot.
  always_comb begin
    if (s1_at_end) begin
      s1_slot_after = QPtrW'(s1_size != '0);
    end else if (s1_before_end) begin
      s1_slot_after = '0;
    end else begin
      s1_slot_after = s1_tail + QPtrW'(2);
    end
  end

  assign s1_room_after = s1_slot_after != s1_head;

  // HEAD EVENT ROOM
  // The doorbell check keeps the new head between the old head and the issued
  // tail, so a head that moves always frees the slot after the tail and one
  // that stays changes nothing. The flag needs neither the tail nor the size.
  assign doorbell_room = cq_room_q[head_cq] || cq_head_i.freed != '0;

  // ROOM FLAG
  // Every writer of the tables recomputes the flag of its CQ in the same
  // cycle. A create or delete wins, then a halt, then an issue (which sees a
  // head event of its CQ through s1_head), then a head event alone.
  always_comb begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      cfg_hit[q]  = cfg_write && 32'(cfg_cq) == q;
      head_hit[q] = head_write && 32'(head_cq) == q;
      halt_hit[q] = halt_write && 32'(halt_cq) == q;
      tail_hit[q] = tail_write && 32'(s1_cq_q) == q;
      if (cfg_hit[q]) begin
        room_next[q] = !cfg_create || cq_cfg_i.size != '0;
      end else if (halt_hit[q]) begin
        room_next[q] = 1'b1;
      end else if (tail_hit[q]) begin
        room_next[q] = s1_room_after;
      end else if (head_hit[q]) begin
        room_next[q] = doorbell_room;
      end else begin
        room_next[q] = cq_room_q[q];
      end
    end
  end

  // Reset and reinit leave every CQ deleted, whose list drains without a slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_valid_q  <= '0;
      cq_halted_q <= '0;
      cq_room_q   <= '1;
    end else if (ctrl_i.reinit) begin
      cq_valid_q  <= '0;
      cq_halted_q <= '0;
      cq_room_q   <= '1;
    end else begin
      cq_room_q <= room_next;
      for (int unsigned q = 0; q < NumQ; q++) begin
        if (cfg_hit[q]) begin
          cq_valid_q[q]  <= cfg_create;
          cq_halted_q[q] <= 1'b0;
        end else if (halt_hit[q]) begin
          cq_halted_q[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      if (cfg_hit[q] && cfg_create) begin
        cq_size_q[q]  <= cq_cfg_i.size;
        cq_head_q[q]  <= '0;
        cq_tail_q[q]  <= '0;
        cq_phase_q[q] <= 1'b1;
      end else begin
        if (head_hit[q]) begin
          cq_head_q[q] <= cq_head_i.head;
        end
        if (tail_hit[q]) begin
          cq_tail_q[q]  <= s1_next_slot;
          cq_phase_q[q] <= cq_phase_q[q] ^ s1_at_end;
        end
      end
    end
  end

  // ISSUED TAIL READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_rd_cq_q <= '0;
    end else if (cq_tail_rd_valid_i) begin
      tail_rd_cq_q <= cq_index(cq_tail_rd_qid_i);
    end
  end

  assign cq_tail_rd_o = cq_tail_q[tail_rd_cq_q];

  // S1 TO S4
  // S1 asks the queue state for the CQ base, which arrives in S3 with the
  // entry RAM data one stage earlier. S2 asks for the head of the entry's SQ,
  // which arrives in S3. The 64-bit slot address takes S3 and S4.
  assign addr_low_sum = {1'b0, cq_info_i.base[31:0]} + 33'({s3_q.slot, 4'h0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= r0_fire;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_tag_q <= r0_tag;
    s1_cq_q <= r0_cq;
    s2_q <= s1_issue;
    s3_q <= s2_q;
    s3_entry_q <= entry_rdata;
    s4_q <= s3_q;
    s4_entry_q <= s3_entry_q;
    s4_sqhd_q <= sq_head_rd_i;
    s4_addr_low_q <= addr_low_sum[31:0];
    s4_carry_q <= addr_low_sum[32];
    s4_base_high_q <= cq_info_i.base[63:32];
    s4_vector_q <= cq_info_i.vector;
    s4_ien_q <= cq_info_i.ien;
  end

  assign s1_issue = '{
          drop: s1_drop,
          tag: s1_tag_q,
          cq: s1_cq_q,
          slot: s1_tail,
          phase: s1_phase
      };

  assign cq_lookup_valid_o = s1_valid_q && !s1_drop;
  assign cq_lookup_qid_o = QidW'(s1_cq_q);
  assign sq_head_rd_valid_o = s2_valid_q && !s2_q.drop;
  assign sq_head_rd_qid_o = entry_rdata.sqid;

  always_comb begin
    issue_in.ack = '{
        drop: s4_q.drop,
        tag: s4_q.tag,
        cq: s4_q.cq,
        vector: s4_vector_q,
        ien: s4_ien_q,
        pool: s4_entry_q.pool,
        sqid: s4_entry_q.sqid
    };
    issue_in.status = s4_entry_q.status;
    issue_in.phase = s4_q.phase;
    issue_in.cid = s4_entry_q.cid;
    issue_in.sqhd = s4_sqhd_q;
    issue_in.dw0 = s4_entry_q.dw0;
    issue_in.addr = {s4_base_high_q + 32'(s4_carry_q), s4_addr_low_q};
  end

  // ISSUE FIFO
  // A disable drops every CQE whose AW has not been raised yet.
  hnv_fifo #(
      .T    (issue_t),
      .Depth(IssueDepth)
  ) u_issue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.stop || ctrl_i.reinit),
      .in_valid_i (s4_valid_q),
      .in_ready_o (issue_ready),
      .in_data_i  (issue_in),
      .out_valid_o(issue_valid),
      .out_ready_i(issue_pop),
      .out_data_o (issue_head),
      .count_o    (issue_count)
  );

  // A CQE of a CQ that halted after its R0 is dropped here, so no write
  // starts on a halted CQ later than one cycle after the failing B.
  assign issue_drop = issue_head.ack.drop || cq_halted_q[issue_head.ack.cq];
  assign out_free   = (!aw_pending_q || aw_ready_i) && (!w_pending_q || w_ready_i);
  assign issue_pop  = issue_valid && !ctrl_i.stop && (issue_drop || out_free);
  assign out_load   = issue_pop && !issue_drop;

  // AW AND W
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else if (ctrl_i.reinit) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else if (out_load) begin
      aw_pending_q <= 1'b1;
      w_pending_q  <= 1'b1;
    end else begin
      if (aw_ready_i) begin
        aw_pending_q <= 1'b0;
      end
      if (w_ready_i) begin
        w_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      aw_q <= '{
          id: HostIdCqe,
          addr: issue_head.addr,
          len: 8'd0,
          size: AxiSizeBeat,
          burst: AxiBurstIncr,
          cache: 4'd0,
          prot: 3'd0
      };
      out_cqe_q <= '{
          status: issue_head.status,
          phase: issue_head.phase,
          cid: issue_head.cid,
          sqid: 16'(issue_head.ack.sqid),
          sqhd: 16'(issue_head.sqhd),
          dw1: '0,
          dw0: issue_head.dw0
      };
      out_upper_q <= issue_head.addr[4];
    end
  end

  assign aw_valid_o = aw_pending_q;
  assign aw_o       = aw_q;
  assign w_valid_o  = w_pending_q;
  assign w_o.data   = out_upper_q ? {out_cqe_q, 128'd0} : {128'd0, out_cqe_q};
  assign w_o.strb   = out_upper_q ? {16'hffff, 16'h0000} : {16'h0000, 16'hffff};
  assign w_o.last   = 1'b1;

  // CQE-B FIFO
  // Entries are pushed in issue order. A dropped CQE has no B and leaves the
  // FIFO when it reaches the head.
  assign ack_push   = issue_pop;
  always_comb begin
    ack_in      = issue_head.ack;
    ack_in.drop = issue_drop;
  end

  hnv_fifo #(
      .T    (ack_t),
      .Depth(CqeWritesOut)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (ack_push),
      .in_ready_o (ack_ready),
      .in_data_i  (ack_in),
      .out_valid_o(ack_valid),
      .out_ready_i(ack_pop),
      .out_data_o (ack_head),
      .count_o    (ack_count)
  );

  // An error B waits while the previous error event is still offered. Under a
  // stop every B is taken at once, and one that meets a dropped entry at the
  // head is counted and retires the next written entry instead.
  assign b_ready_o = ctrl_i.stop || (ack_valid && !ack_head.drop && !evt_valid_q);
  assign b_take = b_valid_i && b_ready_o;
  assign b_pair = b_take && ack_valid && !ack_head.drop && stop_b_q == '0;
  assign b_error = b_i.resp != AxiRespOkay;
  assign ack_pop = ack_valid && (ack_head.drop || b_take || stop_b_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_b_q <= '0;
    end else if (ctrl_i.reinit) begin
      stop_b_q <= '0;
    end else begin
      stop_b_q <= stop_b_q + AckCountW'(b_take) - AckCountW'(ack_pop && !ack_head.drop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cqe_done_valid_q <= 1'b0;
      cqe_done_q       <= '0;
      credit_valid_q   <= 1'b0;
      credit_vector_q  <= '0;
      evt_valid_q      <= 1'b0;
      evt_cq_q         <= '0;
    end else if (ctrl_i.reinit) begin
      cqe_done_valid_q <= 1'b0;
      credit_valid_q   <= 1'b0;
      evt_valid_q      <= 1'b0;
    end else begin
      cqe_done_valid_q <= ack_pop;
      cqe_done_q       <= '{tag: ack_head.tag, sqid: ack_head.sqid, pool: ack_head.pool};
      credit_valid_q   <= b_pair && !b_error && ack_head.ien && !cq_halted_q[ack_head.cq];
      credit_vector_q  <= ack_head.vector;
      if (b_pair && b_error) begin
        evt_valid_q <= 1'b1;
        evt_cq_q    <= ack_head.cq;
      end else if (evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
    end
  end

  assign cqe_done_valid_o = cqe_done_valid_q;
  assign cqe_done_o = cqe_done_q;
  assign credit_valid_o = credit_valid_q;
  assign credit_vector_o = credit_vector_q;
  assign evt_valid_o = evt_valid_q;
  assign evt_o.code = EvtCqeWriteError;
  assign evt_o.arg = 24'(evt_cq_q);

  assign idle_o = !add_valid_q && stages_used == '0 && !issue_valid && !aw_pending_q &&
      !w_pending_q && !ack_valid && !cqe_done_valid_q && !evt_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_i |-> 32'(cpl_i.tag) < NumTags);

  a_cq_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_i |->
      32'(cpl_i.sqid) < NumQ && 32'(sq_cqid_i[cpl_i.sqid]) < NumQ);

  a_cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(
      cpl_i
  ));

  a_pick_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> 32'(pick_cq) < NumQ);

  a_info_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_q.drop |-> cq_info_valid_i);

  a_issue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_valid_q |-> issue_ready);

  a_ack_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_push |-> ack_ready);

  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> b_i.id == HostIdCqe);

  a_b_pair_outside_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_i.stop |-> b_take == b_pair);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> ack_valid);

  a_credit_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_valid_o |-> cqe_done_valid_o);

  // CQE writes on the host AW channel whose B has not been taken
  logic [7:0] aw_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
    end else if (ctrl_i.reinit) begin
      aw_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 8'(aw_valid_o && aw_ready_i) - 8'(b_take);
    end
  end

  a_b_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> aw_open_q != '0);

  a_credit_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_valid_o |-> $past(
      b_pair && !b_error && ack_head.ien
  ) && credit_vector_o == $past(
      ack_head.vector
  ));

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i && !ctrl_i.reinit |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i && !ctrl_i.reinit |=> w_valid_o && $stable(
      w_o
  ));

  a_evt_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_o && !evt_ready_i && !ctrl_i.reinit |=> evt_valid_o && $stable(
      evt_o
  ));

  function automatic logic [QPtrW:0] ring_distance(
      input logic [QPtrW-1:0] to, input logic [QPtrW-1:0] from, input logic [QPtrW-1:0] last);
    return to >= from ? (QPtrW + 1)'(to - from) : (QPtrW + 1)'(to) + last + 1'b1 - from;
  endfunction

  a_event_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!cq_cfg_valid_i || 32'(cq_cfg_i.qid) < NumQ) &&
      (!cq_head_valid_i || 32'(cq_head_i.qid) < NumQ) &&
      (!cq_tail_rd_valid_i || 32'(cq_tail_rd_qid_i) < NumQ));

  a_create_deleted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_write && cfg_create |->
      !cq_valid_q[cfg_cq]);

  // A head event of a live CQ moves its head no further than the issued
  // tail, and frees slots exactly when the head moves.
  a_head_event_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_write && cq_valid_q[head_cq] |->
      cq_head_i.head <= cq_size_q[head_cq] &&
      ring_distance(
      cq_head_i.head, cq_head_q[head_cq], cq_size_q[head_cq]
  ) <= ring_distance(
      cq_tail_q[head_cq], cq_head_q[head_cq], cq_size_q[head_cq]
  ) && (cq_head_i.freed != '0) == (cq_head_i.head != cq_head_q[head_cq]));

  a_issue_on_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_write |-> cq_room_q[s1_cq_q]);

  // No CQE takes the slot in front of the head, checked on the tables
  // themselves rather than on the R0 read.
  a_cqe_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_write |-> ring_next(
      cq_tail_q[s1_cq_q], cq_size_q[s1_cq_q]
  ) != cq_head_q[s1_cq_q]);

  for (genvar q = 0; q < NumQ; q++) begin : g_cq_checks
    // The flag is written in the cycle of each table write, so it matches a
    // fresh compare of the tables in every cycle.
    a_room_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cq_room_q[q] == (!cq_valid_q[q] || cq_halted_q[q] ||
                         ring_next(
        cq_tail_q[q], cq_size_q[q]
    ) != cq_head_q[q]));
  end
`endif

endmodule
