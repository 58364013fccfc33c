// Round-robin arbiters from one to eight requesters.
module tb_rr_arb;

  localparam int NumHarness = 5;

  logic clk;
  logic rst_n;
  int   grants[NumHarness];

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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
  int cycles;
  int resets;

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("resets=%d", resets)) begin
      resets = 3;
    end

    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;

    for (int index = 0; index <= resets; index++) begin
      repeat (cycles / (resets + 1)) @(negedge clk);
      if (index < resets) begin
        #2 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        #2 rst_n = 1'b1;
      end
    end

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
