// RAM wrappers in flops and tiled onto macros, with resets between accesses.
module tb_ram;

  `include "tb_clock_reset.svh"

  localparam int NumHarness = 8;

  int reads[NumHarness];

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
  initial begin
    start_reset();

    run_with_resets();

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
