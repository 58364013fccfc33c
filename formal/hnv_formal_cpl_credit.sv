// Formal harness for the CQE acknowledgement order and crediting of hnv_cpl_engine.
module hnv_formal_cpl_credit
  import hnv_pkg::*;
#(
    parameter int unsigned NumTags = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             stop_i,
    input logic             reinit_i,
    input logic             cpl_valid_i,
    input logic [ TagW-1:0] cpl_tag_i,
    input logic             cpl_sq_i,
    input logic             cq_cfg_valid_i,
    input logic             cq_cfg_qid_i,
    input logic             cq_cfg_create_i,
    input logic             cq_head_valid_i,
    input logic             cq_head_qid_i,
    input logic [QPtrW-1:0] cq_head_i,
    input logic             aw_ready_i,
    input logic             w_ready_i,
    input logic             b_valid_i,
    input logic [      1:0] b_resp_i,
    input logic             evt_ready_i
);

  localparam int unsigned NumQ = 2;
  localparam int unsigned TagAddrW = $clog2(NumTags);
  localparam int unsigned WritesMax = 2;  // CQE writes the host model keeps outstanding
  localparam int unsigned CqBaseBit = 20;  // CQ q has its ring at q << CqBaseBit
  localparam logic [VecW-1:0] VectorBase = 8'd5;  // CQ q interrupts on vector q + 5

  function automatic hnv_cfg_t small_cfg();
    hnv_cfg_t cfg;
    cfg = HnvDefaultCfg;
    cfg.num_queues = NumQ;
    cfg.num_vectors = NumQ;
    cfg.num_ctx = NumTags;
    return cfg;
  endfunction

  localparam hnv_cfg_t Cfg = small_cfg();

  // UNIT
  hnv_ctrl_t                                  ctrl;
  hnv_cpl_req_t                               cpl;
  logic                                       cpl_ready;
  logic          [NumQueuesMax-1:0][QidW-1:0] sq_cqid;
  hnv_cq_cfg_t                                cq_cfg;
  hnv_cq_head_t                               cq_head;
  logic          [       QPtrW-1:0]           cq_tail;
  logic                                       sq_head_rd_valid;
  logic          [        QidW-1:0]           sq_head_rd_qid;
  logic                                       lookup_valid;
  logic          [        QidW-1:0]           lookup_qid;
  logic          [             1:0]           info_valid_q;
  logic          [             1:0][QidW-1:0] info_qid_q;
  hnv_cq_info_t                               cq_info;
  logic                                       aw_valid;
  hnv_host_ax_t                               aw;
  logic                                       w_valid;
  hnv_host_w_t                                w;
  hnv_host_b_t                                b;
  logic                                       b_ready;
  logic                                       done_valid;
  hnv_cqe_done_t                              done;
  logic                                       credit_valid;
  logic          [        VecW-1:0]           credit_vector;
  logic                                       evt_valid;
  hnv_event_t                                 evt;
  logic                                       idle;

  assign ctrl = '{enabled: 1'b1, stop: stop_i, reinit: reinit_i};

  // Both CQs have 4 entries. Creates, deletes and head events are free.
  always_comb begin
    cpl        = '0;
    cpl.tag    = cpl_tag_i;
    cpl.sqid   = QidW'(cpl_sq_i);
    sq_cqid    = '0;
    sq_cqid[1] = QidW'(1);
    cq_cfg     = '{qid: QidW'(cq_cfg_qid_i), create: cq_cfg_create_i, size: QPtrW'(3)};
    cq_head    = '{qid: QidW'(cq_head_qid_i), head: cq_head_i, freed: '0};
  end

  assign b = '{id: HostIdCqe, resp: b_resp_i};

  hnv_cpl_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_i             (cpl),
      .cpl_ready_o       (cpl_ready),
      .sq_cqid_i         (sq_cqid),
      .cq_cfg_valid_i    (cq_cfg_valid_i),
      .cq_cfg_i          (cq_cfg),
      .cq_head_valid_i   (cq_head_valid_i),
      .cq_head_i         (cq_head),
      .cq_tail_rd_valid_i(1'b0),
      .cq_tail_rd_qid_i  ('0),
      .cq_tail_rd_o      (cq_tail),
      .sq_head_rd_valid_o(sq_head_rd_valid),
      .sq_head_rd_qid_o  (sq_head_rd_qid),
      .sq_head_rd_i      ('0),
      .cq_lookup_valid_o (lookup_valid),
      .cq_lookup_qid_o   (lookup_qid),
      .cq_info_valid_i   (info_valid_q[1]),
      .cq_info_i         (cq_info),
      .aw_valid_o        (aw_valid),
      .aw_o              (aw),
      .aw_ready_i        (aw_ready_i),
      .w_valid_o         (w_valid),
      .w_o               (w),
      .w_ready_i         (w_ready_i),
      .b_valid_i         (b_valid_i),
      .b_i               (b),
      .b_ready_o         (b_ready),
      .cqe_done_valid_o  (done_valid),
      .cqe_done_o        (done),
      .credit_valid_o    (credit_valid),
      .credit_vector_o   (credit_vector),
      .evt_valid_o       (evt_valid),
      .evt_o             (evt),
      .evt_ready_i       (evt_ready_i),
      .idle_o            (idle)
  );

  // QUEUE STATE
  // The CQ lookup is answered two cycles later, as the queue state does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_valid_q <= '0;
      info_qid_q   <= '0;
    end else begin
      info_valid_q <= {info_valid_q[0], lookup_valid};
      info_qid_q   <= {info_qid_q[0], lookup_qid};
    end
  end

  always_comb begin
    cq_info        = '0;
    cq_info.base   = HostAddrW'(info_qid_q[1]) << CqBaseBit;
    cq_info.vector = VectorBase + VecW'(info_qid_q[1]);
    cq_info.ien    = 1'b1;
  end

  // HOST
  // Each accepted CQE AW queues the vector of its CQ, and a B answers the
  // oldest write whose AW and W have both been taken.
  logic                           aw_fire;
  logic                           w_fire;
  logic                           b_fire;
  logic [          1:0]           aw_count;
  logic [          1:0]           w_count;
  logic [WritesMax-1:0][VecW-1:0] vectors;
  logic                           b_ok_q;
  logic [     VecW-1:0]           b_vector_q;
  logic                           b_waiting;
  logic [     VecW-1:0]           aw_vector;

  assign aw_fire   = aw_valid && aw_ready_i;
  assign w_fire    = w_valid && w_ready_i;
  assign b_fire    = b_valid_i && b_ready;
  assign aw_vector = VectorBase + VecW'(aw.addr[CqBaseBit]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count  <= '0;
      w_count   <= '0;
      b_ok_q    <= 1'b0;
      b_waiting <= 1'b0;
    end else begin
      b_ok_q    <= b_fire && b_resp_i == AxiRespOkay;
      b_waiting <= b_valid_i && !b_ready;
      if (reinit_i) begin
        aw_count <= '0;
        w_count  <= '0;
      end else begin
        aw_count <= aw_count + 2'(aw_fire) - 2'(b_fire);
        w_count  <= w_count + 2'(w_fire) - 2'(b_fire);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      b_vector_q <= vectors[0];
      vectors[0] <= vectors[1];
    end
    if (aw_fire) begin
      vectors[aw_count-2'(b_fire)] <= aw_vector;
    end
  end

  // TAGS IN THE ENGINE
  logic [NumTags-1:0] queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued <= '0;
    end else if (reinit_i) begin
      queued <= '0;
    end else begin
      if (done_valid) begin
        queued[done.tag[TagAddrW-1:0]] <= 1'b0;
      end
      if (cpl_valid_i && cpl_ready) begin
        queued[cpl_tag_i[TagAddrW-1:0]] <= 1'b1;
      end
    end
  end

  // PROPERTIES
  a_credit_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_valid || b_ok_q);

  a_credit_vector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !credit_valid || credit_vector == b_vector_q);

  a_aw_cqe_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_valid || aw.id == HostIdCqe);

  a_done_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid || (32'(done.tag) < NumTags && queued[done.tag[TagAddrW-1:0]]));

  // INPUT PROTOCOL
  // A completion is held until taken and names a tag that is not already
  // waiting in the engine. The host keeps at most two CQE writes, answers
  // only a write it has taken whole and holds a B until it is taken. A
  // reinit comes only with nothing owed, as the recovery sequence ensures.
  logic               cpl_waiting;
  hnv_cpl_req_t       cpl_offered;
  logic         [1:0] b_resp_offered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_waiting <= 1'b0;
    end else begin
      cpl_waiting <= cpl_valid_i && !cpl_ready && !reinit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cpl_offered    <= cpl;
    b_resp_offered <= b_resp_i;
  end

  m_cpl_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (!cpl_waiting || (cpl_valid_i && cpl == cpl_offered)) &&
      (!cpl_valid_i || (32'(cpl_tag_i) < NumTags && !queued[cpl_tag_i[TagAddrW-1:0]])));

  m_host_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (!aw_ready_i || 32'(aw_count) < WritesMax) &&
      (!w_ready_i || w_count < aw_count + 2'(aw_fire)) &&
      (!b_valid_i || (aw_count != '0 && w_count != '0)) &&
      (!b_waiting || (b_valid_i && b_resp_i == b_resp_offered)));

  m_reinit_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !reinit_i || (stop_i && aw_count == '0 && w_count == '0 && !b_valid_i));

  // FORMAL RESET
  // The solver starts from any state, so the first cycle is held in reset.
`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end
`endif

endmodule
