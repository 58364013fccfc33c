// SQ arbitration with class reservations for contexts and staging.
module hnv_sq_arbiter
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  hnv_ctrl_t                                    ctrl_i,
    input  logic                                         wrr_i,
    input  hnv_arb_cfg_t                                 arb_cfg_i,
    // queue state
    input  logic         [NumQueuesMax-1:0]              sq_ready_i,
    input  hnv_qprio_e   [NumQueuesMax-1:0]              sq_prio_i,
    input  logic         [NumQueuesMax-1:0][        2:0] sq_burst_i,
    input  logic         [NumQueuesMax-1:0][   QidW-1:0] sq_cqid_i,
    input  logic                                         sq_create_valid_i,
    input  logic         [        QidW-1:0]              sq_create_qid_i,
    input  logic                                         cq_cfg_valid_i,
    input  hnv_cq_cfg_t                                  cq_cfg_i,
    input  logic                                         cq_head_valid_i,
    input  hnv_cq_head_t                                 cq_head_i,
    // grant to the fetcher
    output logic                                         grant_valid_o,
    output hnv_grant_t                                   grant_o,
    input  logic                                         grant_ready_i,
    // reservations returned
    input  logic         [    NumPools-1:0][CreditW-1:0] ctx_ret_i,
    input  logic         [    NumPools-1:0][CreditW-1:0] stage_ret_i,
    input  logic         [    NumPools-1:0]              read_slot_ok_i,
    input  logic                                         ctx_free_valid_i,
    input  hnv_pool_e                                    ctx_free_pool_i,
    // CQ slots returned by the fetcher
    input  logic                                         size_ret_valid_i,
    input  hnv_sq_adv_t                                  size_ret_i,
    input  logic                                         drop_ret_valid_i,
    input  hnv_sq_adv_t                                  drop_ret_i
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned GroupW = 16;
  localparam int unsigned GroupIdxW = $clog2(GroupW);
  localparam int unsigned NumGroups = (NumQ + GroupW - 1) / GroupW;
  localparam int unsigned PadQ = NumGroups * GroupW;
  localparam int unsigned QIdxW = $clog2(PadQ);

  localparam int unsigned CtxPoolAdmin = Cfg.admin_ctx;
  localparam int unsigned CtxPoolUrgent = Cfg.urgent_ctx;
  localparam int unsigned CtxPoolNormal = Cfg.num_ctx - Cfg.admin_ctx - Cfg.urgent_ctx;
  localparam int unsigned StagePoolAdmin = Cfg.admin_stage;
  localparam int unsigned StagePoolUrgent = Cfg.urgent_stage;
  localparam int unsigned StagePoolNormal =
      Cfg.sqe_stage_entries - Cfg.admin_stage - Cfg.urgent_stage;
  localparam int unsigned CtxFreeW = $clog2(Cfg.num_ctx + 1);
  localparam int unsigned StageFreeW = $clog2(Cfg.sqe_stage_entries + 1);
  localparam int unsigned BurstMax = $clog2(Cfg.sqe_per_fetch);
  localparam int unsigned SettleCycles = SqFetchToReady;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  typedef enum logic [2:0] {
    ClsAdmin  = 3'd0,
    ClsUrgent = 3'd1,
    ClsHigh   = 3'd2,
    ClsMedium = 3'd3,
    ClsLow    = 3'd4,
    ClsAll    = 3'd5
  } class_e;

  localparam int unsigned NumClasses = 6;

  logic run;

  // POOL COUNTERS
  logic [NumPools-1:0][CtxFreeW-1:0] ctx_free_q;
  logic [NumPools-1:0][StageFreeW-1:0] stage_free_q;
  logic [NumPools-1:0] pool_ok;
  logic [NumPools-1:0] room;  // pool_ok, with the urgent reserve lent to I/O SQs in round robin

  // CQ SLOT CREDITS
  logic [NumQueuesMax-1:0] sq_credit_ok;
  logic [SqeBurstW-1:0] e_cap;
  logic e_live;
  logic e_exempt;  // admin SQ, not gated by CQ credit
  logic [SqeBurstW-1:0] cand_cap;
  logic cand_live;
  logic charge;
  logic miss;

  // RECENT GRANTS
  logic fetch_busy_q;  // handshaken grant still in the fetcher
  logic fetch_seen_q;  // handshake lies in the past
  logic [QidW-1:0] fetch_qid_q;
  logic [SettleW-1:0] settle_cnt_q;
  logic [QidW-1:0] settle_qid_q;
  logic [NumQ-1:0] recent_mask;

  // PICK PIPELINE
  logic load;
  logic [NumQ-1:0] present;  // would be eligible but for a recent grant
  logic [NumQ-1:0] elig;
  logic [NumClasses-1:0] any_present;
  logic [NumClasses-1:0] any_elig;
  logic a_valid_q;
  logic [NumQ-1:0] a_elig_q;
  logic [NumClasses-1:0] a_present_q;
  logic [NumClasses-1:0] a_elig_any_q;

  logic [NumClasses-1:0][QIdxW-1:0] ptr_q;
  class_e wrr_cls_q;
  logic [8:0] wrr_used_q;
  class_e pick_cls;
  logic pick_any;
  logic [NumQ-1:0] pick_vec;
  logic b_valid_q;
  class_e b_cls_q;
  logic [PadQ-1:0] b_vec_q;
  logic [QIdxW-1:0] b_ptr_q;

  logic [NumGroups-1:0] hi_any;
  logic [NumGroups-1:0] lo_any;
  logic [NumGroups-1:0][GroupIdxW-1:0] hi_idx;
  logic [NumGroups-1:0][GroupIdxW-1:0] lo_idx;
  logic c_valid_q;
  class_e c_cls_q;
  logic [NumGroups-1:0] c_hi_any_q;
  logic [NumGroups-1:0] c_lo_any_q;
  logic [NumGroups-1:0][GroupIdxW-1:0] c_hi_idx_q;
  logic [NumGroups-1:0][GroupIdxW-1:0] c_lo_idx_q;

  logic d_found;
  logic [QIdxW-1:0] d_qid;
  logic d_valid_q;
  class_e d_cls_q;
  logic [QIdxW-1:0] d_qid_q;
  logic [QidW-1:0] d_cqid_q;

  logic e_valid_q;
  class_e e_cls_q;
  logic [QIdxW-1:0] e_qid_q;
  logic [QidW-1:0] e_cqid_q;
  hnv_pool_e e_pool_q;
  logic [SqeBurstW-1:0] e_burst_q;

  // GRANT
  hnv_pool_e cand_pool;
  logic [SqeBurstW-1:0] cand_count;
  logic cand_ok;
  logic handshake;

  assign run       = ctrl_i.enabled && !ctrl_i.stop;
  assign handshake = grant_valid_o && grant_ready_i;

  // CLASS AND POOL OF A QUEUE

  function automatic class_e class_of(input int unsigned qid, input hnv_qprio_e prio,
                                      input logic wrr);
    if (!wrr) return ClsAll;
    if (qid == 0) return ClsAdmin;
    unique case (prio)
      QprioUrgent: return ClsUrgent;
      QprioHigh:   return ClsHigh;
      QprioMedium: return ClsMedium;
      default:     return ClsLow;
    endcase
  endfunction

  function automatic hnv_pool_e pool_of(input int unsigned qid, input hnv_qprio_e prio,
                                        input logic wrr);
    if (qid == 0) return PoolAdmin;
    if (wrr && prio == QprioUrgent) return PoolUrgent;
    return PoolNormal;
  endfunction

  function automatic class_e next_weighted(input class_e cls);
    unique case (cls)
      ClsHigh:   return ClsMedium;
      ClsMedium: return ClsLow;
      default:   return ClsHigh;
    endcase
  endfunction

  function automatic logic [7:0] weight_of(input class_e cls, input hnv_arb_cfg_t cfg);
    unique case (cls)
      ClsHigh:   return cfg.hpw;
      ClsMedium: return cfg.mpw;
      default:   return cfg.lpw;
    endcase
  endfunction

  for (genvar p = 0; p < NumPools; p++) begin : g_pool_ok
    assign pool_ok[p] = (ctx_free_q[p] != '0) && (stage_free_q[p] != '0) && read_slot_ok_i[p];
  end

  // Round robin has no urgent class, so I/O SQs take the urgent reserve once
  // the normal pool is out of room.
  always_comb begin
    room = pool_ok;
    room[PoolNormal] = pool_ok[PoolNormal] || (!wrr_i && pool_ok[PoolUrgent]);
  end

  // RECENTLY GRANTED QUEUES
  // A queue stays masked from its grant until its fetch pointer advance has
  // reached sq_ready_i. The fetcher sends fetch_adv in the cycle in which it
  // raises grant_ready again, the mask holds from the next cycle, and
  // sq_ready_i shows the advance SqFetchToReady cycles after that.

  always_comb begin
    recent_mask = '0;
    for (int q = 0; q < NumQ; q++) begin
      if (grant_valid_o && grant_o.qid == QidW'(q)) recent_mask[q] = 1'b1;
      if (fetch_busy_q && fetch_qid_q == QidW'(q)) recent_mask[q] = 1'b1;
      if (settle_cnt_q != '0 && settle_qid_q == QidW'(q)) recent_mask[q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q <= 1'b0;
      fetch_seen_q <= 1'b0;
      fetch_qid_q  <= '0;
      settle_cnt_q <= '0;
      settle_qid_q <= '0;
    end else if (ctrl_i.reinit) begin
      fetch_busy_q <= 1'b0;
      fetch_seen_q <= 1'b0;
      fetch_qid_q  <= '0;
      settle_cnt_q <= '0;
      settle_qid_q <= '0;
    end else begin
      if (settle_cnt_q != '0) begin
        settle_cnt_q <= settle_cnt_q - 1'b1;
      end

      if (fetch_busy_q && fetch_seen_q && grant_ready_i) begin
        fetch_busy_q <= 1'b0;
        settle_cnt_q <= SettleW'(SettleCycles);
        settle_qid_q <= fetch_qid_q;
      end

      if (handshake) begin
        fetch_busy_q <= 1'b1;
        fetch_seen_q <= 1'b0;
        fetch_qid_q  <= grant_o.qid;
      end else if (fetch_busy_q) begin
        fetch_seen_q <= 1'b1;
      end
    end
  end

  // STAGE A: ELIGIBLE QUEUES

  always_comb begin
    any_present = '0;
    any_elig = '0;
    for (int q = 0; q < NumQ; q++) begin
      present[q] = sq_ready_i[q] && (q == 0 || sq_credit_ok[q]) &&
          room[pool_of(q, sq_prio_i[q], wrr_i)];
      elig[q] = present[q] && !recent_mask[q];
      if (present[q]) any_present[class_of(q, sq_prio_i[q], wrr_i)] = 1'b1;
      if (elig[q]) any_elig[class_of(q, sq_prio_i[q], wrr_i)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q    <= 1'b0;
      a_elig_q     <= '0;
      a_present_q  <= '0;
      a_elig_any_q <= '0;
    end else if (ctrl_i.reinit || load) begin
      a_valid_q    <= 1'b0;
      a_elig_q     <= '0;
      a_present_q  <= '0;
      a_elig_any_q <= '0;
    end else begin
      a_valid_q    <= run;
      a_elig_q     <= elig;
      a_present_q  <= any_present;
      a_elig_any_q <= any_elig;
    end
  end

  // STAGE B: CLASS SELECT
  // Admin and urgent are strict. The weighted classes take turns from the
  // class holding the current turn, and an empty class is skipped. A class
  // whose SQs are all masked by their own recent grants is not empty, so the
  // pick waits for it rather than handing its turn on.

  always_comb begin
    pick_cls = ClsAll;
    if (wrr_i) begin
      if (a_present_q[ClsAdmin]) pick_cls = ClsAdmin;
      else if (a_present_q[ClsUrgent]) pick_cls = ClsUrgent;
      else if (a_present_q[wrr_cls_q]) pick_cls = wrr_cls_q;
      else if (a_present_q[next_weighted(wrr_cls_q)]) pick_cls = next_weighted(wrr_cls_q);
      else pick_cls = next_weighted(next_weighted(wrr_cls_q));
    end
    pick_any = a_elig_any_q[pick_cls];

    for (int q = 0; q < NumQ; q++) begin
      pick_vec[q] = a_elig_q[q] && (class_of(q, sq_prio_i[q], wrr_i) == pick_cls);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_cls_q   <= ClsAll;
      b_vec_q   <= '0;
      b_ptr_q   <= '0;
    end else if (ctrl_i.reinit || load) begin
      b_valid_q <= 1'b0;
      b_cls_q   <= ClsAll;
      b_vec_q   <= '0;
      b_ptr_q   <= '0;
    end else begin
      b_valid_q <= a_valid_q && pick_any;
      b_cls_q   <= pick_cls;
      b_vec_q   <= PadQ'(pick_vec);
      b_ptr_q   <= ptr_q[pick_cls];
    end
  end

  // STAGE C: FIRST REQUEST PER GROUP
  // hi looks at or after the class pointer, lo anywhere in the group.

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic [GroupW-1:0] group_all;
    logic [GroupW-1:0] group_hi;

    always_comb begin
      for (int i = 0; i < GroupW; i++) begin
        group_all[i] = b_vec_q[g*GroupW+i];
        group_hi[i]  = b_vec_q[g*GroupW+i] && (QIdxW'(g * GroupW + i) >= b_ptr_q);
      end

      hi_any[g] = |group_hi;
      lo_any[g] = |group_all;
      hi_idx[g] = '0;
      lo_idx[g] = '0;
      for (int i = GroupW - 1; i >= 0; i--) begin
        if (group_hi[i]) hi_idx[g] = GroupIdxW'(i);
        if (group_all[i]) lo_idx[g] = GroupIdxW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q  <= 1'b0;
      c_cls_q    <= ClsAll;
      c_hi_any_q <= '0;
      c_lo_any_q <= '0;
      c_hi_idx_q <= '0;
      c_lo_idx_q <= '0;
    end else if (ctrl_i.reinit || load) begin
      c_valid_q  <= 1'b0;
      c_cls_q    <= ClsAll;
      c_hi_any_q <= '0;
      c_lo_any_q <= '0;
      c_hi_idx_q <= '0;
      c_lo_idx_q <= '0;
    end else begin
      c_valid_q  <= b_valid_q;
      c_cls_q    <= b_cls_q;
      c_hi_any_q <= hi_any;
      c_lo_any_q <= lo_any;
      c_hi_idx_q <= hi_idx;
      c_lo_idx_q <= lo_idx;
    end
  end

  // STAGE D: COMBINE GROUPS

  always_comb begin
    d_found = 1'b0;
    d_qid   = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (c_lo_any_q[g]) begin
        d_found = 1'b1;
        d_qid   = QIdxW'(g * GroupW) + QIdxW'(c_lo_idx_q[g]);
      end
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (c_hi_any_q[g]) begin
        d_qid = QIdxW'(g * GroupW) + QIdxW'(c_hi_idx_q[g]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_cls_q   <= ClsAll;
      d_qid_q   <= '0;
      d_cqid_q  <= '0;
    end else if (ctrl_i.reinit || load) begin
      d_valid_q <= 1'b0;
      d_cls_q   <= ClsAll;
      d_qid_q   <= '0;
      d_cqid_q  <= '0;
    end else begin
      d_valid_q <= c_valid_q && d_found;
      d_cls_q   <= c_cls_q;
      d_qid_q   <= d_qid;
      d_cqid_q  <= hnv_qid_lookup(sq_cqid_i, QidW'(d_qid));
    end
  end

  // STAGE E: CANDIDATE LOOKUPS
  // The pool, burst and CQ credit of the candidate are registered here so the
  // grant check starts from flops.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
      e_cls_q   <= ClsAll;
      e_qid_q   <= '0;
      e_cqid_q  <= '0;
      e_pool_q  <= PoolAdmin;
      e_burst_q <= '0;
    end else if (ctrl_i.reinit || load) begin
      e_valid_q <= 1'b0;
      e_cls_q   <= ClsAll;
      e_qid_q   <= '0;
      e_cqid_q  <= '0;
      e_pool_q  <= PoolAdmin;
      e_burst_q <= '0;
    end else begin
      logic       [NumQ-1:0] select;
      logic       [     2:0] burst_log;
      hnv_qprio_e            prio;
      select = NumQ'(hnv_qid_select(QidW'(d_qid_q)));
      burst_log = '0;
      prio = QprioUrgent;
      for (int q = 0; q < NumQ; q++) begin
        burst_log = burst_log | (sq_burst_i[q] & {3{select[q]}});
        prio = hnv_qprio_e'(prio | (sq_prio_i[q] & {$bits(hnv_qprio_e) {select[q]}}));
      end
      if (burst_log > 3'(BurstMax)) burst_log = 3'(BurstMax);

      e_valid_q <= d_valid_q;
      e_cls_q   <= d_cls_q;
      e_qid_q   <= d_qid_q;
      e_cqid_q  <= d_cqid_q;
      e_pool_q  <= pool_of(32'(d_qid_q), prio, wrr_i);
      e_burst_q <= SqeBurstW'(1) << burst_log;
    end
  end

  // GRANT LOAD
  // The candidate is up to five cycles old, so readiness, the mask, the pool
  // and the CQ credit are checked again here against current state. The
  // admin SQ takes no CQ credit, because its own contexts bound what it
  // holds.

  assign e_exempt  = e_qid_q == '0;
  assign cand_cap  = e_exempt ? SqeBurstW'(Cfg.sqe_per_fetch) : e_cap;
  assign cand_live = e_exempt || e_live;

  always_comb begin
    logic [SqeBurstW-1:0] ctx_cap;
    logic [SqeBurstW-1:0] stage_cap;

    cand_pool = e_pool_q;
    if (e_pool_q == PoolNormal && !pool_ok[PoolNormal] && !wrr_i) cand_pool = PoolUrgent;

    ctx_cap = (ctx_free_q[cand_pool] >= CtxFreeW'(Cfg.sqe_per_fetch)) ?
        SqeBurstW'(Cfg.sqe_per_fetch) : SqeBurstW'(ctx_free_q[cand_pool]);
    stage_cap = (stage_free_q[cand_pool] >= StageFreeW'(Cfg.sqe_per_fetch)) ?
        SqeBurstW'(Cfg.sqe_per_fetch) : SqeBurstW'(stage_free_q[cand_pool]);

    cand_count = e_burst_q;
    if (ctx_cap < cand_count) cand_count = ctx_cap;
    if (stage_cap < cand_count) cand_count = stage_cap;
    if (cand_cap < cand_count) cand_count = cand_cap;

    cand_ok = e_valid_q && run &&
        (NumQ'(hnv_qid_select(QidW'(e_qid_q))) & NumQ'(sq_ready_i) & ~recent_mask) != '0 &&
        pool_ok[cand_pool] && cand_live && cand_cap != '0;
  end

  assign load   = cand_ok && !grant_valid_o;
  assign charge = load && !e_exempt;
  assign miss   = e_valid_q && !e_exempt && (!e_live || e_cap == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_o <= 1'b0;
      grant_o       <= '0;
    end else if (ctrl_i.reinit) begin
      grant_valid_o <= 1'b0;
      grant_o       <= '0;
    end else if (load) begin
      grant_valid_o <= 1'b1;
      grant_o.qid   <= QidW'(e_qid_q);
      grant_o.pool  <= cand_pool;
      grant_o.count <= cand_count;
    end else if (handshake) begin
      grant_valid_o <= 1'b0;
    end
  end

  // ROUND-ROBIN POINTERS AND WEIGHTED TURN

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q      <= '0;
      wrr_cls_q  <= ClsHigh;
      wrr_used_q <= '0;
    end else if (ctrl_i.reinit) begin
      ptr_q      <= '0;
      wrr_cls_q  <= ClsHigh;
      wrr_used_q <= '0;
    end else if (load) begin
      ptr_q[e_cls_q] <= (e_qid_q == QIdxW'(NumQ - 1)) ? '0 : e_qid_q + 1'b1;

      if (e_cls_q inside {ClsHigh, ClsMedium, ClsLow}) begin
        logic [8:0] used;
        used = (e_cls_q == wrr_cls_q) ? wrr_used_q + 1'b1 : 9'd1;
        if (used > {1'b0, weight_of(e_cls_q, arb_cfg_i)}) begin
          wrr_cls_q  <= next_weighted(e_cls_q);
          wrr_used_q <= '0;
        end else begin
          wrr_cls_q  <= e_cls_q;
          wrr_used_q <= used;
        end
      end
    end
  end

  // POOL COUNTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_free_q[PoolAdmin]    <= CtxFreeW'(CtxPoolAdmin);
      ctx_free_q[PoolUrgent]   <= CtxFreeW'(CtxPoolUrgent);
      ctx_free_q[PoolNormal]   <= CtxFreeW'(CtxPoolNormal);
      stage_free_q[PoolAdmin]  <= StageFreeW'(StagePoolAdmin);
      stage_free_q[PoolUrgent] <= StageFreeW'(StagePoolUrgent);
      stage_free_q[PoolNormal] <= StageFreeW'(StagePoolNormal);
    end else if (ctrl_i.reinit) begin
      ctx_free_q[PoolAdmin]    <= CtxFreeW'(CtxPoolAdmin);
      ctx_free_q[PoolUrgent]   <= CtxFreeW'(CtxPoolUrgent);
      ctx_free_q[PoolNormal]   <= CtxFreeW'(CtxPoolNormal);
      stage_free_q[PoolAdmin]  <= StageFreeW'(StagePoolAdmin);
      stage_free_q[PoolUrgent] <= StageFreeW'(StagePoolUrgent);
      stage_free_q[PoolNormal] <= StageFreeW'(StagePoolNormal);
    end else begin
      for (int p = 0; p < NumPools; p++) begin
        logic [  CtxFreeW-1:0] ctx_next;
        logic [StageFreeW-1:0] stage_next;
        ctx_next   = ctx_free_q[p] + CtxFreeW'(ctx_ret_i[p]);
        stage_next = stage_free_q[p] + StageFreeW'(stage_ret_i[p]);
        if (ctx_free_valid_i && ctx_free_pool_i == hnv_pool_e'(p)) begin
          ctx_next = ctx_next + 1'b1;
        end
        if (load && cand_pool == hnv_pool_e'(p)) begin
          ctx_next   = ctx_next - CtxFreeW'(cand_count);
          stage_next = stage_next - StageFreeW'(cand_count);
        end
        ctx_free_q[p]   <= ctx_next;
        stage_free_q[p] <= stage_next;
      end
    end
  end

  // CQ SLOT CREDITS
  // A grant takes one CQ slot per SQE, so a CQ that the host does not service
  // holds no more contexts than it has slots.

  hnv_cq_credit #(
      .Cfg(Cfg)
  ) u_cq_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reinit_i         (ctrl_i.reinit),
      .sq_cqid_i        (sq_cqid_i),
      .sq_create_valid_i(sq_create_valid_i),
      .sq_create_qid_i  (sq_create_qid_i),
      .cq_cfg_valid_i   (cq_cfg_valid_i),
      .cq_cfg_i         (cq_cfg_i),
      .cq_head_valid_i  (cq_head_valid_i),
      .cq_head_i        (cq_head_i),
      .size_ret_valid_i (size_ret_valid_i),
      .size_ret_i       (size_ret_i),
      .drop_ret_valid_i (drop_ret_valid_i),
      .drop_ret_i       (drop_ret_i),
      .lookup_cqid_i    (d_cqid_q),
      .lookup_cap_o     (e_cap),
      .charge_cqid_i    (e_cqid_q),
      .charge_live_o    (e_live),
      .charge_valid_i   (charge),
      .charge_count_i   (cand_count),
      .miss_valid_i     (miss),
      .sq_credit_ok_o   (sq_credit_ok)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  a_grant_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      grant_valid_o && !grant_ready_i |=> grant_valid_o && $stable(
      grant_o
  ));

  a_grant_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o |-> grant_o.count != '0 && grant_o.count <= SqeBurstW'(Cfg.sqe_per_fetch));

  a_ctx_admin_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_free_q[PoolAdmin] <= CtxFreeW'(CtxPoolAdmin));

  a_ctx_urgent_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_free_q[PoolUrgent] <= CtxFreeW'(CtxPoolUrgent));

  a_ctx_normal_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_free_q[PoolNormal] <= CtxFreeW'(CtxPoolNormal));

  a_stage_admin_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_free_q[PoolAdmin] <= StageFreeW'(StagePoolAdmin));

  a_stage_urgent_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_free_q[PoolUrgent] <= StageFreeW'(StagePoolUrgent));

  a_stage_normal_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_free_q[PoolNormal] <= StageFreeW'(StagePoolNormal));

  a_load_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> e_qid_q < QIdxW'(NumQ));

  a_load_cq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> e_cqid_q == hnv_qid_lookup(
      sq_cqid_i, QidW'(e_qid_q)
  ));

  a_load_within_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charge |-> cand_count <= e_cap);

  a_no_regrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> !(fetch_busy_q && fetch_qid_q == QidW'(e_qid_q)));
`endif

endmodule
