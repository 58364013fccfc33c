  logic clk;
  logic rst_n;
  int   cycles;
  int   resets;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RESET
  task automatic start_reset();
    rst_n = 1'b0;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("resets=%d", resets)) begin
      resets = 3;
    end

    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
  endtask

  // Resets land in mid-traffic at random cycles.
  task automatic run_with_resets();
    for (int index = 0; index <= resets; index++) begin
      repeat (cycles / (resets + 1)) @(negedge clk);
      if (index < resets) begin
        #2 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        #2 rst_n = 1'b1;
      end
    end
  endtask
