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
    input  logic        [NumQueuesMax-1:0]            sq_ready_i,
    input  logic        [NumQueuesMax-1:0][ QidW-1:0] sq_cqid_i,
    input  logic        [NumQueuesMax-1:0]            cq_valid_i,
    input  logic        [NumQueuesMax-1:0][QPtrW-1:0] cq_size_i,
    input  logic                                      cq_free_valid_i,
    input  logic        [        QidW-1:0]            cq_free_qid_i,
    input  logic        [       QPtrW-1:0]            cq_free_count_i,
    // slots returned by the fetcher, named by SQ
    input  logic                                      size_ret_valid_i,
    input  hnv_sq_adv_t                               size_ret_i,
    input  logic                                      drop_ret_valid_i,
    input  hnv_sq_adv_t                               drop_ret_i,
    // candidate lookup, one cycle ahead of the grant check
    input  logic        [        QidW-1:0]            lookup_cqid_i,
    output logic        [   SqeBurstW-1:0]            lookup_cap_o,
    // grant check and charge
    input  logic        [        QidW-1:0]            charge_cqid_i,
    output logic                                      charge_live_o,
    input  logic                                      charge_valid_i,
    input  logic        [   SqeBurstW-1:0]            charge_count_i,
    input  logic                                      miss_valid_i,      // check failed for credit
    // eligibility
    output logic        [NumQueuesMax-1:0]            sq_credit_ok_o
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned SumW = QPtrW + 3;
  localparam int unsigned NumPorts = 3;

  typedef enum int unsigned {
    PortFree   = 0,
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

  // CREDITS
  logic [NumQ-1:0][QPtrW-1:0] credit_q;  // entries minus one, less reserved and unreleased
  logic [NumQ-1:0] live_q;  // created, credit loaded

  // UPDATE PORTS
  logic held_valid_q;
  hnv_sq_adv_t held_q;
  hnv_sq_adv_t return_next;
  logic return_valid_q;
  logic [QidW-1:0] return_cqid_q;
  logic [SqeBurstW-1:0] return_count_q;
  logic [NumPorts-1:0] port_valid;
  logic [NumPorts-1:0][QidW-1:0] port_cqid;
  logic [NumPorts-1:0][SumW-1:0] port_delta;  // two's complement
  logic [NumPorts-1:0][SumW-1:0] port_sum;

  // FLAG BROADCAST
  logic [NumQ-1:0] avail;
  logic [NumQ-1:0] avail_seen_q;
  logic [NumQ-1:0] pending_q;
  logic [NumQ-1:0] above_q;  // CQs after the last broadcast
  logic [NumQ-1:0] pick;
  logic [NumQ-1:0] miss_onehot;
  logic [NumQ-1:0] send;
  logic miss_q;
  logic [QidW-1:0] miss_cqid_q;
  logic cast_valid_q;
  logic [QidW-1:0] cast_cqid_q;
  logic cast_avail_q;
  logic [NumQ-1:0] sq_ok_q;

  function automatic logic [QPtrW-1:0] credit_at(input logic [QidW-1:0] cqid);
    logic [ NumQ-1:0] select;
    logic [QPtrW-1:0] result;
    select = NumQ'(hnv_qid_select(cqid));
    result = '0;
    for (int c = 0; c < NumQ; c++) result = result | (credit_q[c] & {QPtrW{select[c]}});
    return result;
  endfunction

  // RETURNS NAMED BY SQ
  // Size and drop returns share one port and take one cycle to find their CQ.
  // Each kind comes at most every other cycle, so a single held drop return
  // covers the cycle in which both arrive. A late return only keeps the
  // credit low for that cycle.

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

      return_valid_q <= size_ret_valid_i || held_valid_q || drop_ret_valid_i;
      return_cqid_q  <= hnv_qid_lookup(sq_cqid_i, return_next.qid);
      return_count_q <= return_next.count;
    end
  end

  always_comb begin
    if (size_ret_valid_i) return_next = size_ret_i;
    else if (held_valid_q) return_next = held_q;
    else return_next = drop_ret_i;
  end

  // PORT ARITHMETIC
  // Each port reads the credit of its own CQ and adds the deltas of every port
  // that names the same CQ, so ports that meet on one CQ write the same value.

  always_comb begin
    port_valid[PortFree]   = cq_free_valid_i;
    port_cqid[PortFree]    = cq_free_qid_i;
    port_delta[PortFree]   = SumW'(cq_free_count_i);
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
  // A deleted CQ keeps no credit, so its SQs stay ineligible until the CQ is
  // created again and the credit is loaded with its size.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      live_q   <= '0;
    end else if (reinit_i) begin
      credit_q <= '0;
      live_q   <= '0;
    end else begin
      for (int c = 0; c < NumQ; c++) begin
        live_q[c] <= cq_valid_i[c];
        if (!cq_valid_i[c]) begin
          credit_q[c] <= '0;
        end else if (!live_q[c]) begin
          credit_q[c] <= cq_size_i[c];
        end else begin
          for (int p = NumPorts - 1; p >= 0; p--) begin
            if (port_valid[p] && port_cqid[p] == QidW'(c)) credit_q[c] <= QPtrW'(port_sum[p]);
          end
        end
      end
    end
  end

  // CANDIDATE LOOKUP
  // Only returns can change a credit between this lookup and the grant check,
  // because a charge restarts the pick pipeline, so the registered cap never
  // overstates the credit.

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

  assign charge_live_o = (NumQ'(hnv_qid_select(charge_cqid_i)) & NumQ'(cq_valid_i) & live_q) != '0;

  // CREDIT FLAGS
  // A CQ whose credit becomes zero or nonzero is queued, and one queued CQ per
  // cycle is broadcast to every SQ, which compares it with its own CQID.
  // A candidate that fails the grant check for credit broadcasts its CQ ahead
  // of the queue.

  for (genvar c = 0; c < NumQ; c++) begin : g_avail
    assign avail[c] = cq_valid_i[c] && live_q[c] && credit_q[c] != '0;
  end

  assign pick = (pending_q & above_q) != '0 ? (pending_q & above_q) & ~(prefix_or(
      pending_q & above_q
  ) << 1) : pending_q & ~(prefix_or(
      pending_q
  ) << 1);

  assign miss_onehot = NumQ'(hnv_qid_select(miss_cqid_q));
  assign send = miss_q ? miss_onehot : pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q      <= 1'b0;
      miss_cqid_q <= '0;
    end else if (reinit_i) begin
      miss_q      <= 1'b0;
      miss_cqid_q <= '0;
    end else begin
      miss_q      <= miss_valid_i;
      miss_cqid_q <= charge_cqid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_seen_q <= '0;
      pending_q    <= '0;
      above_q      <= '1;
      cast_valid_q <= 1'b0;
      cast_cqid_q  <= '0;
      cast_avail_q <= 1'b0;
    end else if (reinit_i) begin
      avail_seen_q <= '0;
      pending_q    <= '0;
      above_q      <= '1;
      cast_valid_q <= 1'b0;
      cast_cqid_q  <= '0;
      cast_avail_q <= 1'b0;
    end else begin
      avail_seen_q <= avail;
      pending_q    <= (pending_q & ~send) | (avail ^ avail_seen_q);
      if (!miss_q && pick != '0) above_q <= prefix_or(pick) & ~pick;
      cast_valid_q <= send != '0;
      cast_cqid_q  <= encode(send);
      cast_avail_q <= (send & avail) != '0;
    end
  end

  // An SQ that is not ready takes its flag as set, so a newly created SQ never
  // inherits a clear flag from an old CQID. If its CQ has no credit, the first
  // grant check fails and the broadcast clears the flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_ok_q <= '0;
    end else if (reinit_i) begin
      sq_ok_q <= '0;
    end else begin
      for (int q = 0; q < NumQ; q++) begin
        if (!sq_ready_i[q]) begin
          sq_ok_q[q] <= 1'b1;
        end else if (cast_valid_q && sq_cqid_i[q] == cast_cqid_q) begin
          sq_ok_q[q] <= cast_avail_q;
        end
      end
    end
  end

  assign sq_credit_ok_o = NumQueuesMax'(sq_ok_q);

  // ASSERTIONS

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumQ; c++) begin : g_credit_checks
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cq_valid_i[c] && live_q[c] |-> credit_q[c] <= cq_size_i[c]);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_checks
    a_port_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
        port_valid[p] && 32'(port_cqid[p]) < NumQ && cq_valid_i[port_cqid[p]] &&
        live_q[port_cqid[p]] |-> !port_sum[p][SumW-1] &&
        port_sum[p] <= SumW'(cq_size_i[port_cqid[p]]));
  end

  a_charge_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
      charge_valid_i |-> charge_live_o && QPtrW'(charge_count_i) <= credit_q[charge_cqid_i]);

  a_held_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit_i)
      held_valid_q |-> !size_ret_valid_i && !drop_ret_valid_i);

  a_cast_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(send));
`endif

endmodule
