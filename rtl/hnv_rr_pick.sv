// Two-stage round-robin picker that proposes one requester per cycle.
module hnv_rr_pick #(
    parameter int unsigned N          = 129,
    parameter bit          SkipRecent = 1'b0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  logic                               hold_i,
    input  logic [                      N-1:0] req_i,
    input  logic [                      N-1:0] drop_i,
    output logic                               valid_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] index_o
);

  localparam int unsigned IndexW = N > 1 ? $clog2(N) : 1;

  if (N < 1) begin : g_bad_n
    $error("hnv_rr_pick: N must be 1 or more");
  end

  // Inclusive prefix OR in log2(N) levels, so the pick stays shallow at 129
  // requesters.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [N-1:0] lowest_one(input logic [N-1:0] value);
    return value & ~(prefix_or(value) << 1);
  endfunction

  function automatic logic [IndexW-1:0] encode(input logic [N-1:0] onehot);
    logic [IndexW-1:0] result;
    result = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (onehot[index]) begin
        result = result | IndexW'(index);
      end
    end
    return result;
  endfunction

  logic [     N-1:0] req_q;
  logic [     N-1:0] above_q;  // requesters after the last pick
  logic [     N-1:0] recent;
  logic [     N-1:0] candidates;
  logic [     N-1:0] masked;
  logic [     N-1:0] pick;
  logic              last_valid_q;
  logic [     N-1:0] last_q;
  logic [     N-1:0] proposal_q;
  logic [IndexW-1:0] index_q;

  // STAGE 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (flush_i) begin
      req_q <= '0;
    end else begin
      req_q <= req_i;
    end
  end

  // STAGE 2
  // The request vector is two cycles old at the proposal. With SkipRecent the
  // last two proposals are left out, so a requester just served is not offered
  // again. A held proposal stays, so a busy consumer still serves in strict
  // turn. The consumer leaves out with drop_i what it knows has stopped
  // requesting.
  assign recent     = SkipRecent ? proposal_q | (last_valid_q ? last_q : '0) : '0;
  assign candidates = req_q & ~recent & ~drop_i;
  assign masked     = candidates & above_q;
  assign pick       = lowest_one(masked != '0 ? masked : candidates);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proposal_q   <= '0;
      index_q      <= '0;
      last_q       <= '0;
      last_valid_q <= 1'b0;
      above_q      <= '1;
    end else if (flush_i) begin
      proposal_q   <= '0;
      index_q      <= '0;
      last_q       <= '0;
      last_valid_q <= 1'b0;
      above_q      <= '1;
    end else if (!hold_i) begin
      proposal_q   <= pick;
      index_q      <= encode(pick);
      last_q       <= proposal_q;
      last_valid_q <= proposal_q != '0;
      if (pick != '0) begin
        above_q <= prefix_or(pick) & ~pick;
      end
    end
  end

  assign valid_o = proposal_q != '0;
  assign index_o = index_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick));

  a_pick_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick & ~candidates) == '0);

  a_pick_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) candidates != '0 |-> pick != '0);

  a_hold_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i && !flush_i |=> $stable(index_o));

  a_index_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> proposal_q[index_o]);
`endif

endmodule
