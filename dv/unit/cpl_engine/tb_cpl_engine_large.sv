// Completion engine testbench at the full queue and context count.
module tb_cpl_engine_large;

  tb_cpl_engine #(
      .NumQueuesTb(129),
      .NumTagsTb  (1024)
  ) u_tb ();

endmodule
