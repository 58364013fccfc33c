// Formal harness for hnv_rr_arb with a wait bound per requester.
module hnv_formal_rr_arb #(
    parameter int unsigned N = 5
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1;
  localparam int unsigned WaitW = $clog2(N + 1);

  logic [   N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;

  // UNIT
  hnv_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .advance_i(advance_i)
  );

  // GRANTS TO OTHERS
  // A counter per requester counts grants that were taken by someone else
  // while its own request was held. A dropped request starts it again.
  logic [N-1:0][WaitW-1:0] passed_over;
  logic                    served;

  assign served = advance_i && gnt != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_over <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!req_i[index] || (served && gnt[index])) begin
          passed_over[index] <= '0;
        end else if (served) begin
          passed_over[index] <= passed_over[index] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & (gnt - 1'b1)) == '0);

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~req_i) == '0);

  a_grant_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i == '0 || gnt != '0);

  a_index_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt == '0 || gnt[gnt_idx]);

  for (genvar index = 0; index < N; index++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(passed_over[index]) < N);
  end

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
