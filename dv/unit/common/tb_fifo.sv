// Flop and RAM FIFOs of several depths under random traffic and resets.
module tb_fifo;

  `include "tb_clock_reset.svh"

  localparam int NumHarness = 9;

  logic run;
  int   pushes[NumHarness];
  int   pops  [NumHarness];

  // INSTANCES
  tb_fifo_harness #(
      .Depth (1),
      .Width (8),
      .UseRam(1'b0)
  ) u_flop_1 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[0]),
      .pops  (pops[0])
  );

  tb_fifo_harness #(
      .Depth (2),
      .Width (16),
      .UseRam(1'b0)
  ) u_flop_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[1]),
      .pops  (pops[1])
  );

  tb_fifo_harness #(
      .Depth (3),
      .Width (16),
      .UseRam(1'b0)
  ) u_flop_3 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[2]),
      .pops  (pops[2])
  );

  tb_fifo_harness #(
      .Depth (4),
      .Width (33),
      .UseRam(1'b0)
  ) u_flop_4 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[3]),
      .pops  (pops[3])
  );

  tb_fifo_harness #(
      .Depth (8),
      .Width (16),
      .UseRam(1'b0)
  ) u_flop_8 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[4]),
      .pops  (pops[4])
  );

  tb_fifo_harness #(
      .Depth (2),
      .Width (16),
      .UseRam(1'b1)
  ) u_ram_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[5]),
      .pops  (pops[5])
  );

  tb_fifo_harness #(
      .Depth (13),
      .Width (16),
      .UseRam(1'b1)
  ) u_ram_13 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[6]),
      .pops  (pops[6])
  );

  // Tiled onto 32x46 register files, two rows by two columns.
  tb_fifo_harness #(
      .Depth (64),
      .Width (72),
      .UseRam(1'b1)
  ) u_ram_64 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[7]),
      .pops  (pops[7])
  );

  // Tiled onto two 128x64 register files by depth.
  tb_fifo_harness #(
      .Depth (130),
      .Width (40),
      .UseRam(1'b1)
  ) u_ram_130 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .pushes(pushes[8]),
      .pops  (pops[8])
  );

  // SEQUENCE
  initial begin
    run = 1'b0;
    start_reset();
    run = 1'b1;

    run_with_resets();

    run = 1'b0;
    repeat (600) @(negedge clk);

    for (int index = 0; index < NumHarness; index++) begin
      $display("harness %0d: %0d pushes, %0d pops", index, pushes[index], pops[index]);
      if (pushes[index] < cycles / 10) begin
        $error("harness %0d moved too little traffic", index);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
