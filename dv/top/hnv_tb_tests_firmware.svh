  // FIRMWARE, ARBITRATION AND INTERRUPT TESTS

  // DISPATCH

  task automatic run_test_firmware(input string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
