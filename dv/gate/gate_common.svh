  // Shared by the gate-level benches, included inside the bench module.
  localparam integer HalfPeriod = 1;
  localparam integer WatchdogCycles = 50000;  // far above the longest bench
  localparam integer HandshakeWait = 16;
  localparam integer HoldCycles = 2;  // ready held low while a request is offered

  reg     clk;
  reg     rst_n;
  integer errors;
  integer cycle;
  reg     out_of_reset;
  reg     released_q;

  // CLOCK
  // Monitors sample the netlist on the same edge as its flops. This works
  // because every cell flop is clocked through at least one net after clk,
  // so it switches a delta later than the monitor runs.
  initial begin
    clk          = 1'b0;
    cycle        = 0;
    errors       = 0;
    out_of_reset = 1'b0;
    released_q   = 1'b0;
    rst_n        = 1'b0;
  end
  always #HalfPeriod clk = !clk;
  always @(posedge clk) begin
    cycle      <= cycle + 1;
    released_q <= out_of_reset;
  end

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

  // Zero-delay cells take several delta cycles to pass an input change set
  // at the falling edge to an output, so a bench waits 100 ps before it reads
  // an output that depends on its own inputs in the same cycle.
  task automatic settle;
    #0.1;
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

  // For valid and ready outputs that must be low while rst_ni is low.
  task automatic check_low_in_reset(input [1023:0] handshakes);
    if (!rst_n && handshakes !== 1024'd0) begin
      $display("ERROR cycle %0d: valid or ready output high in reset", cycle);
      errors = errors + 1;
    end
  endtask

  // PSEUDO-RANDOM STEP
  // Xorshift32, for testbenches that draw their stimulus themselves.
  function automatic [31:0] xorshift(input [31:0] state);
    reg [31:0] x;
    begin
      x        = state;
      x        = x ^ (x << 13);
      x        = x ^ (x >> 17);
      x        = x ^ (x << 5);
      xorshift = x;
    end
  endfunction

  // PACKED PORT WORDS
  // Layouts of hnv_xfer_t and hnv_ctx_fields_t, most significant field first.
  function automatic [84:0] xfer_word(input [9:0] tag, input [19:0] offset, input [20:0] length,
                                      input [31:0] buf_addr, input to_device, input firmware);
    xfer_word = {tag, offset, length, buf_addr, to_device, firmware};
  endfunction

  function automatic [273:0] fields_word(input [7:0] opcode, input [4:0] ns_index,
                                         input [63:0] slba, input [15:0] nlb, input [1:0] psdt,
                                         input [63:0] prp1, input [63:0] prp2,
                                         input [20:0] data_len, input to_device);
    // sqid, cid, fua, lba_4k, pool and routed stay 0
    fields_word = {8'd0, 16'd0, opcode, ns_index, slba, nlb, 1'b0, 1'b0, psdt, prp2, prp1,
                   data_len, to_device, 2'd0, 1'b0};
  endfunction

  // For inputs that the unit must refuse in reset and in the first cycle
  // after the release, such as the ready of a block port.
  task automatic check_low_until_running(input [1023:0] handshakes);
    if (!released_q && handshakes !== 1024'd0) begin
      $display("ERROR cycle %0d: input taken before the first cycle after reset", cycle);
      errors = errors + 1;
    end
  endtask

  // HANDSHAKE MACROS
  // A request is checked while its ready is held low, then taken.
`define GATE_TAKE(valid, matches, ready, what) \
    repeat (HandshakeWait) if ((valid) !== 1'b1) step; \
    repeat (HoldCycles) begin \
      check((valid) === 1'b1 && (matches), what); \
      step; \
    end \
    ready = 1'b1; \
    step; \
    ready = 1'b0;

  // An input is offered until the unit takes it.
`define GATE_OFFER(valid, ready, what) \
    valid = 1'b1; \
    settle; \
    repeat (HandshakeWait) if ((ready) !== 1'b1) begin \
      step; \
      settle; \
    end \
    check((ready) === 1'b1, what); \
    step; \
    valid = 1'b0;

  // A condition that must hold for a number of cycles.
`define GATE_QUIET(condition, cycles, what) \
    repeat (cycles) begin \
      check(condition, what); \
      step; \
    end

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
