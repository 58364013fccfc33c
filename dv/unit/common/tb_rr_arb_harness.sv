// Held requests and random advances against a round-robin model for one arbiter.
module tb_rr_arb_harness #(
    parameter int unsigned N = 4
) (
    input  logic clk,
    input  logic rst_n,
    output int   grants_taken
);

  localparam int unsigned IdxWidth = N > 1 ? $clog2(N) : 1;

  logic [       N-1:0] req;
  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic                advance;

  // DEVICE UNDER TEST
  hnv_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .advance_i(advance)
  );

  // MODEL
  // The requester after the last one taken has priority. A request is held
  // until it is taken, and each requester counts how many grants went to
  // others while it waited.
  int unsigned                last;
  int unsigned                expected;
  int unsigned                waited          [N];
  int                         request_percent;
  bit                         started = 1'b0;
  bit                         taken;
  logic        [IdxWidth-1:0] taken_index;

  initial begin
    req             = '0;
    advance         = 1'b0;
    last            = N - 1;
    grants_taken    = 0;
    request_percent = 50;
    taken           = 1'b0;
    foreach (waited[index]) waited[index] = 0;
  end

  always @(posedge clk) started = 1'b1;

  always @(negedge clk iff started) begin
    if (!rst_n) begin
      last  = N - 1;
      req   = '0;
      taken = 1'b0;
      foreach (waited[index]) waited[index] = 0;
      advance = 1'b0;
    end else begin

      // NEXT INPUTS
      // A grant taken on the last edge drops its request only now.
      if (taken) begin
        req[taken_index] = 1'b0;
        taken = 1'b0;
      end
      if ($urandom_range(199) == 0) begin
        request_percent = $urandom_range(100);
      end
      for (int index = 0; index < N; index++) begin
        if (!req[index]) begin
          req[index] = $urandom_range(99) < request_percent;
        end
      end
      advance = $urandom_range(99) < 70;
      #1;

      // GRANT CHECK
      expected = N;
      for (int step = 1; step <= N; step++) begin
        automatic int unsigned candidate = (last + step) % N;
        if (expected == N && req[candidate]) begin
          expected = candidate;
        end
      end
      if (expected == N) begin
        if (gnt != '0) begin
          $error("%m: grant %b without a request", gnt);
        end
      end else if (gnt != N'(1) << expected || 32'(gnt_idx) != expected) begin
        $error("%m: grant %b index %0d, expected %0d for requests %b", gnt, gnt_idx, expected, req);
      end

      // TAKE
      if (advance && gnt != '0) begin
        grants_taken++;
        last        = 32'(gnt_idx);
        taken       = 1'b1;
        taken_index = gnt_idx;
        for (int index = 0; index < N; index++) begin
          if (req[index] && index != 32'(gnt_idx)) begin
            waited[index]++;
            if (waited[index] > N - 1) begin
              $error("%m: requester %0d passed over %0d times", index, waited[index]);
            end
          end
        end
        waited[gnt_idx] = 0;
      end
    end
  end

endmodule
