  // Shared by the gate-level benches with an AXI4-Lite register port.
  // The address is already offered when this is called after a reset.
  task automatic read_response(input [31:0] data, input [1:0] resp);
    begin
      ar_valid = 1'b1;
      repeat (Wait) if (ar_ready !== 1'b1) step;
      check(ar_ready === 1'b1, "read address not taken");
      step;
      ar_valid = 1'b0;
      r_ready  = 1'b1;
      repeat (Wait) if (r_valid !== 1'b1) step;
      check(r_valid === 1'b1 && r_resp === resp, "read response missing or differs");
      if (r_data !== data) begin
        $display("ERROR cycle %0d: read of %h returned %h, expected %h", cycle, ar_addr, r_data,
                 data);
        errors = errors + 1;
      end
      step;
      r_ready = 1'b0;
    end
  endtask
