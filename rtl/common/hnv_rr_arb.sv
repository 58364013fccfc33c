// Round-robin arbiter with a combinational grant for a few requesters.
module hnv_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    output logic [                      N-1:0] gnt_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] gnt_idx_o,
    input  logic                               advance_i
);

  localparam int unsigned IdxWidth = N > 1 ? $clog2(N) : 1;

  if (N < 1) begin : g_bad_n
    $error("hnv_rr_arb: N must be 1 or more");
  end

  logic [N-1:0] priority_q;  // requesters after the last one served
  logic [N-1:0] masked;
  logic [N-1:0] pick_from;
  logic [N-1:0] after_grant;

  // PICK
  // Requesters past the last grant go first, then the lowest index wraps round.
  assign masked    = req_i & priority_q;
  assign pick_from = masked != '0 ? masked : req_i;

  always_comb begin
    logic found;
    found     = 1'b0;
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (pick_from[index] && !found) begin
        found        = 1'b1;
        gnt_o[index] = 1'b1;
        gnt_idx_o    = IdxWidth'(index);
      end
    end
  end

  // POINTER
  always_comb begin
    after_grant = '0;
    for (int unsigned index = 0; index < N; index++) begin
      after_grant[index] = index > 32'(gnt_idx_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && gnt_o != '0) begin
      priority_q <= after_grant;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_grant_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> gnt_o != '0);

  a_index_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o != '0 |-> gnt_o[gnt_idx_o]);
`endif

endmodule
