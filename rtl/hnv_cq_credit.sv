// Per-CQ slot credits and the per-SQ credit flags that feed SQ eligibility.
module hnv_cq_credit
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      reinit_i,
    // queue state
    input  logic         [NumQueuesMax-1:0][QidW-1:0] sq_cqid_i,
    input  logic                                      sq_create_valid_i,
    input  logic         [        QidW-1:0]           sq_create_qid_i,
    input  logic                                      cq_cfg_valid_i,
    input  hnv_cq_cfg_t                               cq_cfg_i,
    input  logic                                      cq_head_valid_i,
    input  hnv_cq_head_t                              cq_head_i,
    // slots returned by the fetcher, named by SQ
    input  logic                                      size_ret_valid_i,
    input  hnv_sq_adv_t                               size_ret_i,
    input  logic                                      drop_ret_valid_i,
    input  hnv_sq_adv_t                               drop_ret_i,
    // candidate lookup, one cycle ahead of the grant check
    input  logic         [        QidW-1:0]           lookup_cqid_i,
    output logic         [   SqeBurstW-1:0]           lookup_cap_o,
    // grant check and charge
    input  logic         [        QidW-1:0]           charge_cqid_i,
    output logic                                      charge_live_o,
    input  logic                                      charge_valid_i,
    input  logic         [   SqeBurstW-1:0]           charge_count_i,
    input  logic                                      miss_valid_i,       // check failed for credit
    // eligibility
    output logic         [NumQueuesMax-1:0]           sq_credit_ok_o
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned SumW = QPtrW + 3;
  localparam int unsigned NumPorts = 3;

  typedef enum int unsigned {
    PortHead   = 0,
    PortReturn = 1,
    PortCharge = 2
  } port_e;

  function automatic logic [NumQ-1:0] prefix_or(input logic [NumQ-1:0] value);
    logic [NumQ-1:0] result;
    result = value;
    for (int unsigned shift = 1; shift < NumQ; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [QidW-1:0] encode(input logic [NumQ-1:0] onehot);
    logic [QidW-1:0] result;
    result = '0;
    for (int unsigned index = 0; index < NumQ; index++) begin
      if (onehot[index]) result = result | QidW'(index);
    end
    return result;
  endfunction

  // CREDITS AND FLAGS
  logic [NumQ-1:0][QPtrW-1:0] credit_q;  // entries minus one, less reserved and unreleased
  logic [NumQ-1:0] live_q;  // created
  logic [NumQ-1:0] avail_q;  // live with credit above zero

  // UPDATE PORTS
  logic held_valid_q;
  hnv_sq_adv_t held_q;
  hnv_sq_adv_t return_next;
  logic return_next_valid;
  logic return_valid_q;
  logic [QidW-1:0] return_cqid_q;
  logic [SqeBurstW-1:0] return_count_q;
  logic [NumPorts-1:0] port_valid;
  logic [NumPorts-1:0][QidW-1:0] port_cqid;
  logic [NumPorts-1:0][SumW-1:0] port_delta;  // two's complement
  logic [NumPorts-1:0][SumW-1:0] port_sum;
  logic [NumQ-1:0] cfg_hit;

  // FLAG BROADCAST
  logic [NumQ-1:0] pending_q;
  logic [NumQ-1:0] above_q;  // CQs after the last broadcast
  logic [NumQ-1:0] pick;
  logic cast_valid_q;
  logic [QidW-1:0] cast_cqid_q;
  logic cast_avail_q;
  logic recast_valid_q;
  logic [QidW-1:0] recast_cqid_q;
  logic recast_avail_q;
  logic [NumQ-1:0] sq_ok_q;
  logic create_avail;  // flag of the created SQ's CQ

  function automatic logic [QPtrW-1:0] credit_at(input logic [QidW-1:0] cqid);
    logic [ NumQ-1:0] select;
    logic [QPtrW-1:0] result;
    select = NumQ'(hnv_qid_select(cqid));
    result = '0;
    for (int c = 0; c < NumQ; c++) result = result | (credit_q[c] & {QPtrW{select[c]}});
    return result;
  endfunction

  function automatic logic avail_at(input logic [QidW-1:0] cqid);
    return (NumQ'(hnv_qid_select(cqid)) & avail_q) != '0;
  endfunction

  // RETURNS NAMED BY SQ
  // Size and drop returns share one port and take one cycle to find their CQ.
  // Each kind comes at most every other cycle, so a single held drop return
  // covers the cycle in which both arrive. A late return only keeps the
  // credit low for that cycle. The admin SQ takes no credit, so it returns
  // none.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q   <= 1'b0;
      held_q         <= '0;
      return_valid_q <= 1'b0;
      return_cqid_q  <= '0;
      return_count_q <= '0;
    end else if (reinit_i) begin
      held_valid_q   <= 1'b0;
      held_q         <= '0;
      return_valid_q <= 1'b0;
      return_cqid_q  <= '0;
      return_count_q <= '0;
    end else begin
      held_valid_q <= size_ret_valid_i && drop_ret_valid_i;
      if (drop_ret_valid_i) held_q <= drop_ret_i;

      return_valid_q <= return_next_valid && return_next.qid != '0;
      return_cqid_q  <= hnv_qid_lookup(sq_cqid_i, return_next.qid);
      return_count_q <= return_next.count;
    end
  end

  always_comb begin
    return_next_valid = size_ret_valid_i || held_valid_q || drop_ret_valid_i;
    if (size_ret_valid_i) return_next = size_ret_i;
    else if (held_valid_q) return_next = held_q;
    else return_next = drop_ret_i;
  end

  // PORT ARITHMETIC
  // Each port reads the credit of its own CQ and adds the deltas of every port
  // that names the same CQ, so ports that meet on one CQ write the same
  // credit and the same flag. The admin CQ serves only the admin SQ, which is
  // not gated by credit, so its head doorbells are not counted either.

  always_comb begin
    port_valid[PortHead]   = cq_head_valid_i && cq_head_i.qid != '0;
    port_cqid[PortHead]    = cq_head_i.qid;
    port_delta[PortHead]   = SumW'(cq_head_i.freed);
    port_valid[PortReturn] = return_valid_q;
    port_cqid[PortReturn]  = return_cqid_q;
    port_delta[PortReturn] = SumW'(return_count_q);
    port_valid[PortCharge] = charge_valid_i;
    port_cqid[PortCharge]  = charge_cqid_i;
    port_delta[PortCharge] = -SumW'(charge_count_i);

    for (int p = 0; p < NumPorts; p++) begin
      port_sum[p] = SumW'(credit_at(port_cqid[p]));
      for (int o = 0; o < NumPorts; o++) begin
        if (port_valid[o] && port_cqid[o] == port_cqid[p])
          port_sum[p] = port_sum[p] + port_delta[o];
      end
    end
  end

  // CREDIT REGISTERS
  // A CQ create loads the credit with its size and a delete clears it. Either
  // comes from a firmware command and meets no grant or return on its CQ,
  // because the CQ has no SQ then, and it wins over a head event. Every write of a credit writes its flag too, and
  // marks the CQ for a broadcast when the flag changes.

  // The admin CQ keeps no credit and never becomes live.
  assign cfg_hit[0] = 1'b0;
  for (genvar c = 1; c < NumQ; c++) begin : g_cfg_hit
    assign cfg_hit[c] = cq_cfg_valid_i && cq_cfg_i.qid == QidW'(c);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      live_q   <= '0;
      avail_q  <= '0;
    end else if (reinit_i) begin
      credit_q <= '0;
      live_q   <= '0;
      avail_q  <= '0;
    end else begin
      for (int c = 0; c < NumQ; c++) begin
        if (cfg_hit[c]) begin
          live_q[c]   <= cq_cfg_i.create;
          credit_q[c] <= cq_cfg_i.create ? cq_cfg_i.size : '0;
          avail_q[c]  <= cq_cfg_i.create && cq_cfg_i.size != '0;
        end else begin
          for (int p = NumPorts - 1; p >= 0; p--) begin
            if (port_valid[p] && port_cqid[p] == QidW'(c) && live_q[c]) begin
              credit_q[c] <= QPtrW'(port_sum[p]);
              avail_q[c]  <= port_sum[p] != '0;
            end
          end
        end
      end
    end
  end

  // CANDIDATE LOOKUP
  // Only returns and head doorbells can change a credit between this lookup
  // and the grant check, because a charge restarts the pick pipeline, so the
  // registered cap never overstates the credit.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_cap_o <= '0;
    end else if (reinit_i) begin
      lookup_cap_o <= '0;
    end else begin
      lookup_cap_o <= '0;
      if ((NumQ'(hnv_qid_select(lookup_cqid_i)) & live_q) != '0) begin
        lookup_cap_o <= (credit_at(lookup_cqid_i) >= QPtrW'(Cfg.sqe_per_fetch)) ?
            SqeBurstW'(Cfg.sqe_per_fetch) : SqeBurstW'(credit_at(lookup_cqid_i));
      end
    end
  end

  assign charge_live_o = (NumQ'(hnv_qid_select(charge_cqid_i)) & live_q) != '0;

  // CREDIT FLAGS OF THE SQS
  // A CQ whose flag changed is queued, and one queued CQ per cycle is
  // broadcast in round-robin order to every SQ, which compares it with its
  // own CQID. A candidate refused for credit broadcasts its CQ at once on a
  // second port, so refusals never slow the queue. An SQ create loads the
  // SQ's flag from its CQ.

  assign pick = (pending_q & above_q) != '0 ? (pending_q & above_q) & ~(prefix_or(
      pending_q & above_q
  ) << 1) : pending_q & ~(prefix_or(
      pending_q
  ) << 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      above_q        <= '1;
      cast_valid_q   <= 1'b0;
      cast_cqid_q    <= '0;
      cast_avail_q   <= 1'b0;
      recast_valid_q <= 1'b0;
      recast_cqid_q  <= '0;
      recast_avail_q <= 1'b0;
    end else if (reinit_i) begin
      pending_q      <= '0;
      above_q        <= '1;
      cast_valid_q   <= 1'b0;
      cast_cqid_q    <= '0;
      cast_avail_q   <= 1'b0;
      recast_valid_q <= 1'b0;
      recast_cqid_q  <= '0;
      recast_avail_q <= 1'b0;
    end else begin
      for (int c = 0; c < NumQ; c++) begin
        logic changed;
        changed = 1'b0;
        if (cfg_hit[c]) begin
          changed = avail_q[c] != (cq_cfg_i.create && cq_cfg_i.size != '0);
        end else begin
          for (int p = 0; p < NumPorts; p++) begin
            if (port_valid[p] && port_cqid[p] == QidW'(c) && live_q[c]) begin
              changed = avail_q[c] != (port_sum[p] != '0);
            end
          end
        end
        pending_q[c] <= (pending_q[c] && !pick[c]) || changed;
      end

      if (pick != '0) above_q <= prefix_or(pick) & ~pick;
      cast_valid_q   <= pick != '0;
      cast_cqid_q    <= encode(pick);
      cast_avail_q   <= (pick & avail_q) != '0;
      recast_valid_q <= miss_valid_i;
      recast_cqid_q  <= charge_cqid_i;
      recast_avail_q <= avail_at(charge_cqid_i);
    end
  end

  assign create_avail = avail_at(hnv_qid_lookup(sq_cqid_i, sq_create_qid_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_ok_q <= '0;
    end else if (reinit_i) begin
      sq_ok_q <= '0;
    end else begin
      for (int q = 0; q < NumQ; q++) begin
        if (sq_create_valid_i && sq_create_qid_i == QidW'(q)) begin
          sq_ok_q[q] <= create_avail;
        end else if (recast_valid_q && sq_cqid_i[q] == recast_cqid_q) begin
          sq_ok_q[q] <= recast_avail_q;
        end else if (cast_valid_q && sq_cqid_i[q] == cast_cqid_q) begin
          sq_ok_q[q] <= cast_avail_q;
        end
      end
    end
  end

  assign sq_credit_ok_o = NumQueuesMax'(sq_ok_q);

  logic unused_head;
  assign unused_head = ^cq_head_i.head;

  // ASSERTIONS

`ifndef SYNTHESIS
  // Worst cycles from the first cycle a CQ's flag shows a change to the
  // first cycle the flags of its SQs show it: NumQ picks in round-robin
  // order and the broadcast register.
  localparam int unsigned CastDelay = NumQ + 1;
  localparam int unsigned AgeW = $clog2(CastDelay + 1);

  logic [NumQ-1:0][QPtrW-1:0] size_q;
  logic [NumQ-1:0][QPtrW+3:0] outstanding_q;  // charged, not returned or released
  logic [NumQ-1:0][QidW-1:0] sq_cqid_q;
  logic [NumQ-1:0] sq_avail;
  logic [NumQ-1:0] sq_avail_q;
  logic [NumQ-1:0] sq_changed;
  logic [NumQ-1:0][AgeW-1:0] sq_age_q;

  // Credits as the unit sees them, counted port by port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q        <= '0;
      outstanding_q <= '0;
    end else if (reinit_i) begin
      size_q        <= '0;
      outstanding_q <= '0;
    end else begin
      for (int c = 0; c < NumQ; c++) begin
        logic [QPtrW+3:0] next;
        next = outstanding_q[c];
        for (int p = 0; p < NumPorts; p++) begin
          if (port_valid[p] && port_cqid[p] == QidW'(c)) begin
            next = next - {port_delta[p][SumW-1], port_delta[p]};
          end
        end
        outstanding_q[c] <= next;
        if (cfg_hit[c]) begin
          size_q[c]        <= cq_cfg_i.size;
          outstanding_q[c] <= '0;
        end
      end
    end
  end

  // Age of each SQ's view: cycles since its CQID or its CQ's flag changed
  always_comb begin
    for (int q = 0; q < NumQ; q++) begin
      sq_avail[q]   = 32'(sq_cqid_i[q]) < NumQ && avail_q[sq_cqid_i[q]];
      sq_changed[q] = sq_cqid_i[q] != sq_cqid_q[q] || sq_avail[q] != sq_avail_q[q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_cqid_q  <= '0;
      sq_avail_q <= '0;
      sq_age_q   <= '0;
    end else begin
      for (int q = 0; q < NumQ; q++) begin
        sq_cqid_q[q]  <= sq_cqid_i[q];
        sq_avail_q[q] <= sq_avail[q];
        if (reinit_i || sq_changed[q]) begin
          sq_age_q[q] <= AgeW'(1);
        end else if (32'(sq_age_q[q]) < CastDelay) begin
          sq_age_q[q] <= sq_age_q[q] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 1; c < NumQ; c++) begin : g_credit_checks
    // credit = entries - 1 - reserved - issued and not yet released
    a_credit_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q[c] |-> (QPtrW + 4)'(credit_q[c]) + outstanding_q[c] == (QPtrW + 4)'(size_q[c]));

    // The CQ flag is written with the credit.
    a_avail_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        avail_q[c] == (live_q[c] && credit_q[c] != '0));
  end

  for (genvar q = 0; q < NumQ; q++) begin : g_sq_checks
    a_sq_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
        !sq_changed[q] && 32'(sq_age_q[q]) >= CastDelay |-> sq_ok_q[q] == sq_avail[q]);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_checks
    a_port_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
        port_valid[p] && 32'(port_cqid[p]) < NumQ && live_q[port_cqid[p]] |->
        !port_sum[p][SumW-1] && port_sum[p] <= SumW'(size_q[port_cqid[p]]));
  end

  // A head event may still be on its way when its CQ is deleted, and the
  // delete wins. Grants and returns of a CQ end before its delete.
  a_cfg_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
      cq_cfg_valid_i |-> !(port_valid[PortReturn] && port_cqid[PortReturn] == cq_cfg_i.qid) &&
      !(port_valid[PortCharge] && port_cqid[PortCharge] == cq_cfg_i.qid));

  a_no_admin_charge :
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
      charge_valid_i |-> charge_cqid_i != '0);

  a_charge_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
      charge_valid_i |-> charge_live_o && QPtrW'(charge_count_i) <= credit_q[charge_cqid_i]);

  a_held_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
      held_valid_q |-> !size_ret_valid_i && !drop_ret_valid_i);

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick));
`endif

endmodule
