// Register slice under random valid and ready, with resets in mid-traffic.
module tb_reg_slice;

  `include "tb_clock_reset.svh"

  typedef struct packed {
    logic [3:0]  tag;
    logic [68:0] payload;
  } beat_t;

  logic  in_valid;
  logic  in_ready;
  beat_t in_data;
  logic  out_valid;
  logic  out_ready;
  beat_t out_data;

  // DEVICE UNDER TEST
  hnv_reg_slice #(
      .T(beat_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // STIMULUS AND CHECKS
  beat_t model[$];
  int    in_percent;
  int    out_percent;
  int    transfers;
  int    streamed;
  bit    stream;
  bit    in_taken;
  bit    started = 1'b0;

  initial begin
    in_valid    = 1'b0;
    in_data     = '0;
    out_ready   = 1'b0;
    in_percent  = 50;
    out_percent = 50;
    transfers   = 0;
    streamed    = 0;
    stream      = 1'b0;
    in_taken    = 1'b0;
  end

  always @(posedge clk) started = 1'b1;

  always @(negedge clk iff started) begin
    if (!rst_n) begin
      model.delete();
      if (in_ready || out_valid) begin
        $error("in_ready %0b out_valid %0b in reset", in_ready, out_valid);
      end
      out_ready = 1'b1;
      in_taken  = 1'b0;
    end else begin

      // OUTPUT CHECKS
      if (out_valid != (model.size() != 0) || in_ready != (model.size() < 2)) begin
        $error("out_valid %0b in_ready %0b with %0d held", out_valid, in_ready, model.size());
      end
      if (out_valid && out_data !== model[0]) begin
        $error("out_data %h, expected %h", out_data, model[0]);
      end
      if (stream && model.size() != 0) begin
        if (!in_ready || !out_valid) begin
          $error("bubble while streaming");
        end
        streamed++;
      end

      // NEXT INPUTS
      if ($urandom_range(99) == 0) begin
        in_percent  = $urandom_range(100);
        out_percent = $urandom_range(100);
        stream      = $urandom_range(3) == 0;
        if (stream) begin
          in_percent  = 100;
          out_percent = 100;
        end
      end
      if (!in_valid || in_taken) begin
        in_valid = $urandom_range(99) < in_percent;
        in_data  = beat_t'({$urandom(), $urandom(), $urandom()});
      end
      out_ready = $urandom_range(99) < out_percent;

      // MODEL UPDATE
      if (out_valid && out_ready) begin
        transfers++;
        void'(model.pop_front());
      end
      in_taken = in_valid && in_ready;
      if (in_taken) begin
        model.push_back(in_data);
      end
    end
  end

  // SEQUENCE
  initial begin
    start_reset();

    run_with_resets();

    $display("%0d transfers, %0d streamed", transfers, streamed);
    if (transfers < cycles / 10 || streamed < cycles / 50) begin
      $error("too little traffic");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
