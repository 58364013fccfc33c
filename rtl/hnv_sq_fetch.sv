// SQE reads, SQE staging and SQ head advance.
module hnv_sq_fetch
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  hnv_ctrl_t                                       ctrl_i,
    // grant
    input  logic                                            grant_valid_i,
    input  hnv_grant_t                                      grant_i,
    output logic                                            grant_ready_o,
    output logic            [    NumPools-1:0]              read_slot_ok_o,
    // queue state
    output logic                                            sq_lookup_valid_o,
    output logic            [        QidW-1:0]              sq_lookup_qid_o,
    input  logic                                            sq_info_valid_i,
    input  hnv_sq_info_t                                    sq_info_i,
    output logic                                            fetch_adv_valid_o,
    output hnv_sq_adv_t                                     fetch_adv_o,
    output logic                                            head_adv_valid_o,
    output hnv_sq_adv_t                                     head_adv_o,
    output logic                                            sq_halt_valid_o,
    output hnv_sq_halt_t                                    sq_halt_o,
    output logic            [NumQueuesMax-1:0]              sq_drop_busy_o,
    output logic            [NumQueuesMax-1:0]              sq_grant_busy_o,
    // reservations returned to the arbiter
    output logic            [    NumPools-1:0][CreditW-1:0] ctx_ret_o,
    output logic            [    NumPools-1:0][CreditW-1:0] stage_ret_o,
    output logic                                            size_ret_valid_o,
    output hnv_sq_adv_t                                     size_ret_o,
    // per-SQ command counts
    output logic                                            sq_count_inc_valid_o,
    output hnv_sq_adv_t                                     sq_count_inc_o,
    output logic                                            sq_count_dec_valid_o,
    output hnv_sq_adv_t                                     sq_count_dec_o,
    // host reads on the SQE ID
    output logic                                            ar_valid_o,
    output hnv_host_ax_t                                    ar_o,
    input  logic                                            ar_ready_i,
    input  logic                                            r_valid_i,
    input  hnv_host_r_t                                     r_i,
    output logic                                            r_ready_o,
    // staged SQEs to the parser
    output logic                                            sqe_valid_o,
    output hnv_staged_sqe_t                                 sqe_o,
    input  logic                                            sqe_ready_i,
    // firmware event
    output logic                                            evt_valid_o,
    output hnv_event_t                                      evt_o,
    input  logic                                            evt_ready_i,
    output logic                                            idle_o
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned ReadsOut = Cfg.sqe_reads_out;
  localparam int unsigned ReadsOutW = $clog2(ReadsOut + 1);
  localparam int unsigned StageRows = 2 * Cfg.sqe_stage_entries;
  localparam int unsigned RowW = $clog2(StageRows);
  localparam int unsigned SqesPerPage = Cfg.page_bytes / SqeBytes;
  localparam int unsigned PageSlotW = $clog2(SqesPerPage);
  localparam int unsigned EvtDepth = 4;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SizeW = QPtrW + 1;

  typedef enum logic [2:0] {
    FsIdle,
    FsLookup,
    FsWait,
    FsSize,
    FsDecide,
    FsIssue
  } fetch_state_e;

  typedef struct packed {
    logic [QidW-1:0]      qid;
    logic [QPtrW-1:0]     slot;
    logic [SqeBurstW-1:0] count;
    hnv_pool_e            pool;
  } read_t;

  function automatic logic [SqeBurstW-1:0] cap_burst(input logic [SizeW-1:0] value);
    return (value >= SizeW'(Cfg.sqe_per_fetch)) ? SqeBurstW'(Cfg.sqe_per_fetch) : SqeBurstW'(value);
  endfunction

  // GRANT FSM
  fetch_state_e state_q;
  hnv_grant_t grant_q;
  logic [HostAddrW-1:PageOffW] base_q;
  logic [QPtrW-1:0] size_q;
  logic [QPtrW-1:0] tail_q;
  logic [QPtrW-1:0] slot_q;
  logic [SqeBurstW-1:0] avail_cap_q;
  logic [SqeBurstW-1:0] end_cap_q;
  logic [SqeBurstW-1:0] page_cap_q;
  logic [20:0] addr_mid_q;  // base[31:12] plus slot page, with carry
  logic [SqeBurstW-1:0] decide_count;
  logic [SqeBurstW-1:0] count_q;
  logic [HostAddrW-1:0] addr_q;
  logic grant_hs;
  logic ar_hs;
  logic skip_grant;

  // OUTSTANDING READS
  logic rd_push;
  logic rd_pop;
  read_t rd_in;
  read_t rd_fifo_out;  // X while the FIFO is empty
  read_t rd_head;
  logic rd_head_valid;
  logic rd_in_ready;
  logic [ReadsOutW-1:0] rd_fifo_count;
  logic [ReadsOutW-1:0] rd_total_q;
  logic [ReadsOutW-1:0] rd_urgent_q;
  logic [ReadsOutW-1:0] rd_normal_q;
  logic [NumQ-1:0][ReadsOutW-1:0] rd_per_sq_q;

  // DROP AFTER AN ERROR
  logic [NumQ-1:0] drop_q;
  logic [2:0] drop_settle_q;
  logic [NumQ-1:0] drop_clear;

  // R INTAKE
  logic r_hs;
  logic beat_bad;
  logic beat_fail;
  logic read_dropped_q;
  logic read_failed_q;
  logic [8:0] beat_cnt_q;
  logic ram_write;
  logic [RowW:0] wr_row_q;  // extra bit tells a full ring from an empty one
  logic [RowW:0] commit_row_q;

  // STAGING
  logic stage_idle;
  logic sqe_take;
  hnv_pool_e sqe_pool;

  // EVENTS
  logic evt_push;
  hnv_event_t evt_in;
  logic evt_in_ready;
  logic [$clog2(EvtDepth+1)-1:0] evt_count;

  // RETURNS
  logic [NumPools-1:0][CreditW-1:0] ctx_ret_d;
  logic [NumPools-1:0][CreditW-1:0] stage_ret_d;
  logic [SqeBurstW-1:0] unused_count;

  // GRANT INTAKE
  // Admin and urgent grants keep read slots that normal grants never take. The
  // arbiter loads a grant only when a read slot waits for it, and the grant in
  // progress counts as one more read, so a loaded grant never waits for a host
  // round trip and an urgent grant never queues behind it.
  always_comb begin
    logic busy_any;
    logic busy_shared;
    logic busy_normal;
    busy_any = state_q != FsIdle;
    busy_shared = busy_any && grant_q.pool != PoolAdmin;
    busy_normal = busy_any && grant_q.pool == PoolNormal;
    read_slot_ok_o[PoolAdmin] = ({1'b0, rd_total_q} + (ReadsOutW + 1)'(busy_any)) <
        (ReadsOutW + 1)'(ReadsOut);
    read_slot_ok_o[PoolUrgent] = read_slot_ok_o[PoolAdmin] &&
        ({1'b0, rd_urgent_q} + {1'b0, rd_normal_q} + (ReadsOutW + 1)'(busy_shared)) <
        (ReadsOutW + 1)'(ReadsOut - 1);
    read_slot_ok_o[PoolNormal] = read_slot_ok_o[PoolUrgent] &&
        ({1'b0, rd_normal_q} + (ReadsOutW + 1)'(busy_normal)) < (ReadsOutW + 1)'(ReadsOut - 2);
  end

  // In FsIdle no grant is in progress, so the hint is exactly the slot rule
  assign grant_ready_o = (state_q == FsIdle) &&
      (!grant_valid_i || (grant_i.pool != 2'd3 && read_slot_ok_o[grant_i.pool]));
  assign grant_hs = grant_valid_i && grant_ready_o;
  assign ar_hs = ar_valid_o && ar_ready_i;

  assign sq_lookup_valid_o = state_q == FsLookup;
  assign sq_lookup_qid_o = grant_q.qid;

  assign skip_grant = decide_count == '0 || drop_q[grant_q.qid] || ctrl_i.stop || !ctrl_i.enabled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FsIdle;
      grant_q <= '0;
    end else if (ctrl_i.reinit) begin
      state_q <= FsIdle;
      grant_q <= '0;
    end else begin
      unique case (state_q)
        FsIdle: begin
          if (grant_hs) begin
            state_q <= FsLookup;
            grant_q <= grant_i;
          end
        end
        FsLookup: state_q <= FsWait;
        FsWait: begin
          if (sq_info_valid_i) state_q <= FsSize;
        end
        FsSize:   state_q <= FsDecide;
        FsDecide: state_q <= skip_grant ? FsIdle : FsIssue;
        FsIssue: begin
          if (ar_hs) state_q <= FsIdle;
        end
        default:  state_q <= FsIdle;
      endcase
    end
  end

  // READ SIZING
  // Limits are the grant, the entries posted, the queue end and the 4 KiB
  // page, each capped at one burst so the compares stay narrow.

  always_ff @(posedge clk_i) begin
    if (state_q == FsWait && sq_info_valid_i) begin
      base_q <= sq_info_i.base[HostAddrW-1:PageOffW];
      size_q <= sq_info_i.size;
      tail_q <= sq_info_i.tail;
      slot_q <= sq_info_i.fetch_ptr;
    end

    if (state_q == FsSize) begin
      addr_mid_q <= 21'(base_q[31:12]) + 21'(slot_q[QPtrW-1:PageOffW-$clog2(SqeBytes)]);
    end

    if (state_q == FsDecide) begin
      count_q <= decide_count;
      addr_q <= {
        base_q[63:32] + 32'(addr_mid_q[20]),
        addr_mid_q[19:0],
        slot_q[PageOffW-$clog2(SqeBytes)-1:0],
        6'b0
      };
    end
  end

  // The caps are reset, unlike the rest of the sizing state, because they
  // reach the unused count and skip_grant, which a netlist started from X
  // would otherwise carry into the returns before the first grant is sized.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_cap_q <= '0;
      end_cap_q   <= '0;
      page_cap_q  <= '0;
    end else if (state_q == FsSize) begin
      logic [SizeW-1:0] avail;
      logic [SizeW-1:0] to_end;
      logic [SizeW-1:0] to_page;
      if (tail_q >= slot_q) begin
        avail = SizeW'(tail_q) - SizeW'(slot_q);
      end else begin
        avail = SizeW'(tail_q) + SizeW'(size_q) + 1'b1 - SizeW'(slot_q);
      end
      to_end  = SizeW'(size_q) + 1'b1 - SizeW'(slot_q);
      to_page = SizeW'(SqesPerPage) - SizeW'(slot_q[PageSlotW-1:0]);
      avail_cap_q <= cap_burst(avail);
      end_cap_q   <= cap_burst(to_end);
      page_cap_q  <= cap_burst(to_page);
    end
  end

  always_comb begin
    decide_count = grant_q.count;
    if (avail_cap_q < decide_count) decide_count = avail_cap_q;
    if (end_cap_q < decide_count) decide_count = end_cap_q;
    if (page_cap_q < decide_count) decide_count = page_cap_q;
  end

  // HOST READ

  always_comb begin
    ar_o       = '0;
    ar_o.id    = HostIdSqe;
    ar_o.addr  = addr_q;
    ar_o.len   = 8'(2 * count_q - 1);
    ar_o.size  = AxiSizeBeat;
    ar_o.burst = AxiBurstIncr;
  end

  assign ar_valid_o = state_q == FsIssue;

  assign rd_push = ar_hs;
  assign rd_in = '{qid: grant_q.qid, slot: slot_q, count: count_q, pool: grant_q.pool};

  hnv_fifo #(
      .T    (read_t),
      .Depth(ReadsOut)
  ) u_read_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (rd_push),
      .in_ready_o (rd_in_ready),
      .in_data_i  (rd_in),
      .out_valid_o(rd_head_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_fifo_out),
      .count_o    (rd_fifo_count)
  );

  // The head is zeroed while the FIFO is empty, because its unwritten entries
  // are X in a netlist started from X and synthesis folds them into the
  // return sums and counts ahead of the pop condition.
  assign rd_head = rd_head_valid ? rd_fifo_out : '0;

  // READ COUNTS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_total_q  <= '0;
      rd_urgent_q <= '0;
      rd_normal_q <= '0;
      rd_per_sq_q <= '0;
    end else if (ctrl_i.reinit) begin
      rd_total_q  <= '0;
      rd_urgent_q <= '0;
      rd_normal_q <= '0;
      rd_per_sq_q <= '0;
    end else begin
      rd_total_q <= rd_total_q + ReadsOutW'(rd_push) - ReadsOutW'(rd_pop);
      rd_urgent_q <= rd_urgent_q + ReadsOutW'(rd_push && rd_in.pool == PoolUrgent) -
          ReadsOutW'(rd_pop && rd_head.pool == PoolUrgent);
      rd_normal_q <= rd_normal_q + ReadsOutW'(rd_push && rd_in.pool == PoolNormal) -
          ReadsOutW'(rd_pop && rd_head.pool == PoolNormal);
      for (int q = 0; q < NumQ; q++) begin
        rd_per_sq_q[q] <= rd_per_sq_q[q] + ReadsOutW'(rd_push && rd_in.qid == QidW'(q)) -
            ReadsOutW'(rd_pop && rd_head.qid == QidW'(q));
      end
    end
  end

  // R INTAKE
  // Beats land at the ring write row at once. A read becomes visible when its
  // last beat arrives with every beat OKAY. A failed or dropped read moves the
  // write row back to the last commit.

  // No event is raised under a stop, so beats are taken whatever the event room.
  assign r_ready_o = evt_in_ready || ctrl_i.stop;
  assign r_hs = r_valid_i && r_ready_o;
  assign rd_pop = r_hs && r_i.last;

  assign beat_fail = r_hs && r_i.resp inside {AxiRespSlverr, AxiRespDecerr} &&
      !drop_q[rd_head.qid] && !read_dropped_q && !ctrl_i.stop;
  assign beat_bad = read_dropped_q || drop_q[rd_head.qid] || ctrl_i.stop ||
      r_i.resp inside {AxiRespSlverr, AxiRespDecerr};
  assign ram_write = r_hs && !beat_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_dropped_q <= 1'b0;
      read_failed_q  <= 1'b0;
      beat_cnt_q     <= '0;
      wr_row_q       <= '0;
      commit_row_q   <= '0;
    end else if (ctrl_i.reinit) begin
      read_dropped_q <= 1'b0;
      read_failed_q  <= 1'b0;
      beat_cnt_q     <= '0;
      wr_row_q       <= '0;
      commit_row_q   <= '0;
    end else if (r_hs) begin
      if (r_i.last) begin
        read_dropped_q <= 1'b0;
        read_failed_q  <= 1'b0;
        beat_cnt_q     <= '0;
        if (beat_bad) begin
          wr_row_q <= commit_row_q;
        end else begin
          wr_row_q     <= wr_row_q + 1'b1;
          commit_row_q <= wr_row_q + 1'b1;
        end
      end else begin
        read_dropped_q <= beat_bad;
        read_failed_q  <= read_failed_q || beat_fail;
        beat_cnt_q     <= beat_cnt_q + 1'b1;
        if (ram_write) wr_row_q <= wr_row_q + 1'b1;
      end
    end
  end

  // DROP FLAGS
  // A failed read of an SQ drops every read of that SQ still outstanding, and
  // any grant of it that was already on its way when the halt went out.

  always_comb begin
    for (int q = 0; q < NumQ; q++) begin
      drop_clear[q] = drop_q[q] && drop_settle_q == '0 && rd_per_sq_q[q] == '0 &&
          !(state_q != FsIdle && grant_q.qid == QidW'(q)) &&
          !(grant_valid_i && grant_i.qid == QidW'(q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q        <= '0;
      drop_settle_q <= '0;
    end else if (ctrl_i.reinit) begin
      drop_q        <= '0;
      drop_settle_q <= '0;
    end else begin
      if (drop_settle_q != '0) drop_settle_q <= drop_settle_q - 1'b1;
      drop_q <= drop_q & ~drop_clear;
      if (beat_fail) begin
        drop_q[rd_head.qid] <= 1'b1;
        drop_settle_q       <= 3'(SettleCycles);
      end
    end
  end

  always_comb begin
    sq_drop_busy_o           = '0;
    sq_drop_busy_o[NumQ-1:0] = drop_q;
  end

  // GRANT BUSY
  // An SQ stays busy while a grant of it is offered to the fetcher or in it,
  // or its CQ slots are on the way back, so that its deletion ends after the
  // return. A grant can wait behind a held AR for longer than the settle.

  always_comb begin
    sq_grant_busy_o = '0;
    for (int q = 0; q < NumQ; q++) begin
      sq_grant_busy_o[q] = (state_q != FsIdle && grant_q.qid == QidW'(q)) ||
          (grant_valid_i && grant_i.qid == QidW'(q)) ||
          (size_ret_valid_o && size_ret_o.qid == QidW'(q));
    end
  end

  // QUEUE STATE UPDATES AND EVENTS

  assign evt_push = rd_pop && (read_failed_q || beat_fail);
  assign evt_in   = '{code: EvtSqeFetchError, arg: {rd_head.qid, 4'b0, rd_head.slot}};

  hnv_fifo #(
      .T    (hnv_event_t),
      .Depth(EvtDepth)
  ) u_evt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (evt_push),
      .in_ready_o (evt_in_ready),
      .in_data_i  (evt_in),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o),
      .count_o    (evt_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_adv_valid_o    <= 1'b0;
      fetch_adv_o          <= '0;
      sq_count_inc_valid_o <= 1'b0;
      sq_count_inc_o       <= '0;
      head_adv_valid_o     <= 1'b0;
      head_adv_o           <= '0;
      sq_count_dec_valid_o <= 1'b0;
      sq_count_dec_o       <= '0;
      sq_halt_valid_o      <= 1'b0;
      sq_halt_o            <= '0;
    end else if (ctrl_i.reinit) begin
      fetch_adv_valid_o    <= 1'b0;
      fetch_adv_o          <= '0;
      sq_count_inc_valid_o <= 1'b0;
      sq_count_inc_o       <= '0;
      head_adv_valid_o     <= 1'b0;
      head_adv_o           <= '0;
      sq_count_dec_valid_o <= 1'b0;
      sq_count_dec_o       <= '0;
      sq_halt_valid_o      <= 1'b0;
      sq_halt_o            <= '0;
    end else begin
      fetch_adv_valid_o    <= ar_hs;
      fetch_adv_o          <= '{qid: grant_q.qid, count: count_q};
      // Counted at the sizing decision, not at the AR handshake, so a deletion
      // that settles while the AR waits on the host still sees the read.
      sq_count_inc_valid_o <= state_q == FsDecide && !skip_grant;
      sq_count_inc_o       <= '{qid: grant_q.qid, count: decide_count};
      head_adv_valid_o     <= rd_pop && !beat_bad;
      head_adv_o           <= '{qid: rd_head.qid, count: rd_head.count};
      sq_count_dec_valid_o <= rd_pop && beat_bad;
      sq_count_dec_o       <= '{qid: rd_head.qid, count: rd_head.count};
      sq_halt_valid_o      <= evt_push;
      sq_halt_o            <= '{qid: rd_head.qid, slot: rd_head.slot};
    end
  end

  // STAGING

  hnv_sqe_stage #(
      .Cfg(Cfg)
  ) u_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl_i),
      .write_i     (ram_write),
      .write_row_i (wr_row_q),
      .write_data_i(r_i.data),
      .write_sqid_i(rd_head.qid),
      .write_pool_i(rd_head.pool),
      .commit_row_i(commit_row_q),
      .sqe_valid_o (sqe_valid_o),
      .sqe_o       (sqe_o),
      .sqe_ready_i (sqe_ready_i),
      .idle_o      (stage_idle)
  );

  assign sqe_take = sqe_valid_o && sqe_ready_i;

  // Qualified at the source for the same reason, as the staging output FIFO
  // is not reset either.
  assign sqe_pool = sqe_valid_o ? sqe_o.pool : PoolAdmin;

  // RESERVATIONS RETURNED
  // Unused grant SQEs, dropped reads and SQEs taken by the parser can meet in
  // one cycle, so each pool gets the sum.

  assign unused_count = skip_grant ? grant_q.count : grant_q.count - decide_count;

  always_comb begin
    for (int p = 0; p < NumPools; p++) begin
      ctx_ret_d[p]   = '0;
      stage_ret_d[p] = '0;
      if (state_q == FsDecide && grant_q.pool == hnv_pool_e'(p)) begin
        ctx_ret_d[p]   = CreditW'(unused_count);
        stage_ret_d[p] = CreditW'(unused_count);
      end
      if (rd_pop && beat_bad && rd_head.pool == hnv_pool_e'(p)) begin
        ctx_ret_d[p]   = ctx_ret_d[p] + CreditW'(rd_head.count);
        stage_ret_d[p] = stage_ret_d[p] + CreditW'(rd_head.count);
      end
      if (sqe_take && sqe_pool == hnv_pool_e'(p)) begin
        stage_ret_d[p] = stage_ret_d[p] + 1'b1;
      end
    end
  end

  // The CQ slots of a dropped read go back to the arbiter on sq_count_dec,
  // which names the same SQEs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_ret_o        <= '0;
      stage_ret_o      <= '0;
      size_ret_valid_o <= 1'b0;
      size_ret_o       <= '0;
    end else if (ctrl_i.reinit) begin
      ctx_ret_o        <= '0;
      stage_ret_o      <= '0;
      size_ret_valid_o <= 1'b0;
      size_ret_o       <= '0;
    end else begin
      ctx_ret_o        <= ctx_ret_d;
      stage_ret_o      <= stage_ret_d;
      size_ret_valid_o <= state_q == FsDecide && unused_count != '0;
      size_ret_o       <= '{qid: grant_q.qid, count: unused_count};
    end
  end

  // IDLE

  assign idle_o = state_q == FsIdle && rd_total_q == '0 && stage_idle && !evt_valid_o;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_ar_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> count_q != '0 && count_q <= SqeBurstW'(Cfg.sqe_per_fetch) &&
      (ar_o.addr[11:0] + 12'(2 * count_q * BeatBytes - 1)) >= ar_o.addr[11:0]);

  a_evt_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));

  a_evt_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(evt_count) <= EvtDepth);

  a_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_push |-> rd_in_ready);

  a_read_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_total_q == ReadsOutW'(rd_fifo_count) && rd_total_q <= ReadsOutW'(ReadsOut));

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> rd_head_valid);

  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_i.id == HostIdSqe);

  a_r_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_hs |-> r_i.last == (beat_cnt_q == 9'(2 * rd_head.count - 1)));

  a_info_qid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FsWait && sq_info_valid_i |-> sq_info_i.qid == grant_q.qid);

  a_base_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_info_valid_i |-> sq_info_i.base[PageOffW-1:0] == '0);

  a_grant_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FsDecide |-> unused_count <= grant_q.count);

  a_config :
  assert property (@(posedge clk_i) ReadsOut >= 3);
`endif

endmodule
