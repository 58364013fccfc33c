// Gate-level test of the interrupt coalescer netlist at full size.
`timescale 1ns / 1ps

module tb_gate_irq_coalesce;

  localparam integer RequestWait = 16;  // credit to request, with slack
  localparam integer QuietCycles = 60;
  localparam [2:0] CtrlEnabled = 3'b100;  // enabled, stop, reinit

  reg  [ 2:0] ctrl;
  reg         credit_valid;
  reg  [ 7:0] credit_vector;
  reg         vec_valid;
  reg  [24:0] vec;  // vector, threshold, time, disable coalescing
  wire        msix_valid;
  wire [ 7:0] msix_vector;
  reg         msix_ready;
  wire        idle;
  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_irq_coalesce dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .credit_valid_i (credit_valid),
      .credit_vector_i(credit_vector),
      .vec_valid_i    (vec_valid),
      .vec_i          (vec),
      .msix_valid_o   (msix_valid),
      .msix_vector_o  (msix_vector),
      .msix_ready_i   (msix_ready),
      .idle_o         (idle)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) check_known({msix_valid, msix_vector, idle});

  // STIMULUS TASKS
  task automatic configure(input [7:0] vector, input [7:0] threshold, input [7:0] time_units,
                           input no_coalescing);
    begin
      vec_valid = 1'b1;
      vec       = {vector, threshold, time_units, no_coalescing};
      step;
      vec_valid = 1'b0;
      repeat (8) step;
    end
  endtask

  task automatic credit(input [7:0] vector);
    begin
      credit_valid  = 1'b1;
      credit_vector = vector;
      step;
      credit_valid = 1'b0;
    end
  endtask

  task automatic expect_quiet(input integer cycles);
    integer i;
    begin
      for (i = 0; i < cycles; i = i + 1) begin
        if (msix_valid !== 1'b0) begin
          $display("ERROR cycle %0d: request for vector %0d not expected", cycle, msix_vector);
          errors = errors + 1;
        end
        step;
      end
    end
  endtask

  // Waits for the request, keeps it waiting for a few cycles and then takes it.
  task automatic expect_request(input [7:0] vector);
    integer waited;
    integer i;
    begin
      waited = 0;
      while (msix_valid !== 1'b1 && waited < RequestWait) begin
        step;
        waited = waited + 1;
      end
      if (msix_valid !== 1'b1) begin
        $display("ERROR cycle %0d: no request for vector %0d", cycle, vector);
        errors = errors + 1;
      end else begin
        for (i = 0; i < 4; i = i + 1) begin
          if (msix_valid !== 1'b1 || msix_vector !== vector) begin
            $display("ERROR cycle %0d: request valid %b vector %0d, expected vector %0d held",
                     cycle, msix_valid, msix_vector, vector);
            errors = errors + 1;
          end
          step;
        end
        msix_ready = 1'b1;
        step;
        msix_ready = 1'b0;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    ctrl          = 3'b000;
    credit_valid  = 1'b0;
    credit_vector = 8'd0;
    vec_valid     = 1'b0;
    vec           = 25'd0;
    msix_ready    = 1'b0;
    apply_reset;
    ctrl = CtrlEnabled;
    check(idle === 1'b1, "not idle after reset");
    expect_quiet(QuietCycles);

    // THRESHOLD
    configure(8'd7, 8'd2, 8'd200, 1'b0);
    credit(8'd7);
    credit(8'd7);
    expect_quiet(QuietCycles);
    credit(8'd7);
    expect_request(8'd7);
    expect_quiet(QuietCycles);

    // ADMIN VECTOR
    credit(8'd0);
    expect_request(8'd0);

    // COALESCING DISABLED
    configure(8'd9, 8'd255, 8'd200, 1'b1);
    credit(8'd9);
    expect_request(8'd9);

    // ZERO TIME
    configure(8'd128, 8'd255, 8'd0, 1'b0);
    credit(8'd128);
    expect_request(8'd128);
    expect_quiet(QuietCycles);

    check(idle === 1'b1, "not idle at the end");
    finish_test;
  end

endmodule
