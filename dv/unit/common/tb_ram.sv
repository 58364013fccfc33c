// RAM wrappers in flops and tiled onto macros, with resets between accesses.
module tb_ram;

  localparam int NumHarness = 8;

  logic clk;
  logic rst_n;
  int   reads [NumHarness];

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SINGLE PORT
  tb_ram_harness #(
      .Depth  (16),
      .Width  (8),
      .TwoPort(1'b0)
  ) u_sp_flop (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[0])
  );

  tb_ram_harness #(
      .Depth  (100),
      .Width  (40),
      .TwoPort(1'b0)
  ) u_sp_flop_odd (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[1])
  );

  // Two rows by nine columns of 256x34, the last column 28 bits wide.
  tb_ram_harness #(
      .Depth  (512),
      .Width  (300),
      .TwoPort(1'b0)
  ) u_sp_tiled (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[2])
  );

  // Four rows of 256x256 macros.
  tb_ram_harness #(
      .Depth  (1024),
      .Width  (256),
      .TwoPort(1'b0)
  ) u_sp_deep (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[3])
  );

  // ONE READ ONE WRITE
  tb_ram_harness #(
      .Depth  (32),
      .Width  (8),
      .TwoPort(1'b1)
  ) u_1r1w_flop (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[4])
  );

  // Two rows of 128x64 register files, the second partly used.
  tb_ram_harness #(
      .Depth  (200),
      .Width  (24),
      .TwoPort(1'b1)
  ) u_1r1w_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[5])
  );

  // Two columns of 64x64 register files.
  tb_ram_harness #(
      .Depth  (64),
      .Width  (100),
      .TwoPort(1'b1)
  ) u_1r1w_columns (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[6])
  );

  tb_ram_harness #(
      .Depth         (64),
      .Width         (128),
      .TwoPort       (1'b1),
      .AllowCollision(1'b1)
  ) u_1r1w_collide (
      .clk          (clk),
      .rst_n        (rst_n),
      .reads_checked(reads[7])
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
      $display("harness %0d: %0d reads checked", index, reads[index]);
      if (reads[index] < cycles / 20) begin
        $error("harness %0d checked too few reads", index);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
