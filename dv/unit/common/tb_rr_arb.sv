// Round-robin arbiters from one to eight requesters.
module tb_rr_arb;

  `include "tb_clock_reset.svh"

  localparam int NumHarness = 5;

  int grants[NumHarness];

  // INSTANCES
  tb_rr_arb_harness #(
      .N(1)
  ) u_arb_1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .grants_taken(grants[0])
  );

  tb_rr_arb_harness #(
      .N(2)
  ) u_arb_2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .grants_taken(grants[1])
  );

  tb_rr_arb_harness #(
      .N(3)
  ) u_arb_3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .grants_taken(grants[2])
  );

  tb_rr_arb_harness #(
      .N(5)
  ) u_arb_5 (
      .clk         (clk),
      .rst_n       (rst_n),
      .grants_taken(grants[3])
  );

  tb_rr_arb_harness #(
      .N(8)
  ) u_arb_8 (
      .clk         (clk),
      .rst_n       (rst_n),
      .grants_taken(grants[4])
  );

  // SEQUENCE
  initial begin
    start_reset();

    run_with_resets();

    for (int index = 0; index < NumHarness; index++) begin
      $display("harness %0d: %0d grants taken", index, grants[index]);
      if (grants[index] < cycles / 10) begin
        $error("harness %0d took too few grants", index);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
