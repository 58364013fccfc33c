  // Shared by the gate-level benches, included inside the bench module.
  localparam integer HalfPeriod = 1;
  localparam integer WatchdogCycles = 50000;  // far above the longest bench

  reg     clk;
  reg     rst_n;
  integer errors;
  integer cycle;
  reg     out_of_reset;

  // CLOCK
  // Monitors sample the netlist on the same edge as its flops. This works
  // because every cell flop is clocked through at least one net after clk,
  // so it switches a delta later than the monitor runs.
  initial begin
    clk          = 1'b0;
    cycle        = 0;
    errors       = 0;
    out_of_reset = 1'b0;
    rst_n        = 1'b0;
  end
  always #HalfPeriod clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // A handshake that never comes ends the run here rather than at the
  // runner's time-out.
  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      $display("ERROR cycle %0d: time-out of the bench", cycle);
      errors = errors + 1;
      finish_test;
    end
  end

  // STIMULUS TASKS
  task automatic step;
    @(negedge clk);
  endtask

  task automatic check(input condition, input [8*48-1:0] what);
    if (condition !== 1'b1) begin
      $display("ERROR cycle %0d: %0s", cycle, what);
      errors = errors + 1;
    end
  endtask

  // Called on every clock edge with the control outputs of the unit. Nothing
  // is checked before the release of reset.
  task automatic check_known(input [1023:0] control);
    if (out_of_reset && ^control === 1'bx) begin
      $display("ERROR cycle %0d: unknown control output %h", cycle, control);
      errors = errors + 1;
    end
  endtask

  // For outputs that are block ports, which must be low while rst_ni is low.
  task automatic check_low_in_reset(input [1023:0] handshakes);
    if (!rst_n && handshakes !== 1024'd0) begin
      $display("ERROR cycle %0d: valid or ready output high in reset", cycle);
      errors = errors + 1;
    end
  endtask

  // Every flop and macro row starts at X. The inputs must be known before
  // this is called, and the outputs are checked from the release onwards.
  task automatic apply_reset;
    begin
      rst_n = 1'b0;
      repeat (4) step;
      out_of_reset = 1'b1;
      rst_n        = 1'b1;
      step;
    end
  endtask

  task automatic finish_test;
    begin
      if (errors == 0) $display("TEST PASSED at cycle %0d", cycle);
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endtask
