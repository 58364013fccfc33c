package hnv_tb_env_pkg;
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
  import hnv_ref_pkg::*;

  class hnv_env extends hnv_ref_model;
    virtual hnv_tb_if vif;

    `include "hnv_tb_host.svh"
    `include "hnv_tb_fw.svh"

    // RESET AND PROCESSES
    // Reset falls at once and rises right after a clock edge. Every model
    // and the block share it, as the interconnects on the ports do.

    task automatic apply_reset(input int unsigned cycles = 16);
      epoch++;
      vif.rst_n <= 1'b0;
      if (!lite_manual) vif.reg_req <= '0;
      repeat (cycles) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    task automatic start_processes();
      int unsigned my_epoch;
      my_epoch = epoch;
      fork
        cq_consumer(my_epoch);
        fw_run(my_epoch);
        stall_watch(my_epoch);
      join_none
    endtask

    // STALL WATCHDOG
    // Fails when commands are open and none has completed for a while

    task automatic dump_models();
      dump_request = 1;
      @(posedge vif.clk);
      dump_request = 0;
      @(posedge vif.clk);
    endtask

    function automatic void dump_state();
      foreach (sqs[q])
        if (sqs[q].valid)
          $display("  SQ %0d: entries %0d tail %0d rung %0d sqhd %0d next fetch %0d open %0d", q,
                   sqs[q].entries, sqs[q].tail, sqs[q].rung, sqs[q].sqhd, sqs[q].next_fetch,
                   sqs[q].outstanding);
      foreach (cqs[q])
        if (cqs[q].valid)
          $display("  CQ %0d: entries %0d head %0d phase %0d doorbell %0d block tail %0d arrived %0d",
                   q, cqs[q].entries, cqs[q].head, cqs[q].phase, cqs[q].db_head, cqs[q].dut_tail,
                   cqs[q].arrived);
      foreach (cmd_live[k])
        $display("  open: %s slot %0d state %s back end %0d", cmd_live[k].describe(),
                 cmd_live[k].slot, cmd_live[k].state.name(), cmd_live[k].be_seen);
    endfunction

    task automatic abort_with_state(input string reason);
      dump_state();
      dump_models();
      $display("TEST FAILED (%s)", reason);
      $finish;
    endtask

    task automatic stall_watch(input int unsigned my_epoch);
      int unsigned seen;
      longint unsigned last;
      if (!$value$plusargs("STALL=%d", watchdog_cycles)) watchdog_cycles = 400000;
      seen = cmds_done;
      last = cycle;
      forever begin
        repeat (1000) @(posedge vif.clk);
        if (epoch != my_epoch) return;
        if (cmds_done != seen || cmd_live.num() == 0 || host_cq_hold) begin
          seen = cmds_done;
          last = cycle;
        end else if (cycle - last > watchdog_cycles) begin
          tb_error($sformatf("no completion for %0d cycles with %0d commands open",
                             cycle - last, cmd_live.num()));
          abort_with_state("stall");
        end
      end
    endtask

    function automatic void default_namespaces();
      foreach (ns_table[i]) begin
        ns_table[i].active = 0;
        ns_table[i].lba_4k = 0;
        ns_table[i].nsze = 0;
      end
      ns_table[0] = '{active: 1, lba_4k: 1, nsze: 64'h100_0000};  // 64 GiB
      ns_table[1] = '{active: 1, lba_4k: 0, nsze: 64'h100_0000};  // 8 GiB
      ns_table[2] = '{active: 0, lba_4k: 1, nsze: 64'h1000};      // inactive
      ns_table[3] = '{active: 1, lba_4k: 1, nsze: 64'd1024};      // small, for range checks
      ns_table[4] = '{active: 1, lba_4k: 0, nsze: 64'd4096};
      ns_table[31] = '{active: 1, lba_4k: 0, nsze: 64'h1_0000_0000};
    endfunction

    // Reset, program the firmware view and enable with an admin queue
    task automatic bring_up(input bit wrr = 0, input int unsigned admin_entries = 32);
      apply_reset();
      start_processes();
      repeat (4) @(posedge vif.clk);
      fw_bring_up();
      host_enable(admin_entries, admin_entries, wrr);
    endtask

    // HOST PORT AT THE END
    // The interconnect is reset with the block, so a test that ends in reset
    // owes nothing at the host port, and the ledger and the model must both
    // be empty. During a disable every request already taken must still be
    // answered and every W beat sent, so the check runs as after a drain.

    task automatic host_port_check(input string name);
      longint unsigned start, drained;
      int unsigned owed;
      bit [31:0] control, status;
      string state;
      if (!vif.rst_n) begin
        host_port_report = 1;
        @(posedge vif.clk);
        if (host_port_report) tb_error("host ledger did not report in reset");
        if (host_model_held != 0)
          tb_error($sformatf("host model holds %0d bursts in reset", host_model_held));
        $display("%s: host port checked in reset, %0d open requests dropped by resets", name,
                 host_port_reset_dropped);
        return;
      end

      state = "register port driven by the test";
      if (!lite_manual) begin
        reg_read(32'(RegCc), control);
        reg_read(32'(RegCsts), status);
        state = control[0] ? (status[0] ? "enabled" : "enabling") :
            (status[0] ? "in a disable" : "disabled");
      end

      // The model answers without gaps and takes every request and W beat at
      // once, so the bound leaves the block no stall. No document bounds a
      // stall of RREADY, BREADY or owed W beats outside a disable.
      host_resp_gap_pct = 0;
      host_ready_pct = 100;
      owed = host_port_owed + host_model_held;
      start = cycle;
      while ((host_port_owed != 0 || host_model_held != 0) && vif.rst_n &&
             cycle - (host_port_last_take > start ? host_port_last_take : start) < HostDrainBound)
        @(posedge vif.clk);
      drained = cycle - start;
      if (!vif.rst_n) tb_error("reset during the host port drain");
      host_port_report = 1;
      @(posedge vif.clk);
      if (host_port_report) tb_error("host ledger did not report");
      if (host_model_held != 0)
        tb_error($sformatf("host model still holds %0d bursts", host_model_held));
      $display("%s", $sformatf({"%s: host port checked with the block %s, drained in %0d of ",
                                "%0d cycles, %0d answers owed at the start, %0d not asked for"},
                               name, state, drained, HostDrainBound, owed, host_port_stray));
    endtask

    // TEST END

    task automatic finish_test(input string name);
      int unsigned leftover, waited, media_lines;
      host_wait_idle();
      host_port_check(name);
      // a coalescing timer may hold the last interrupts for up to 100 us
      waited = 0;
      do begin
        repeat (1000) @(posedge vif.clk);
        waited += 1000;
        leftover = 0;
        for (int v = 0; v < NumQueuesMax; v++) leftover += vec_credit[v].size();
      end while (leftover != 0 && waited < 100000);
      foreach (cmd_live[k])
        tb_error($sformatf("%s: missing CQE (state %s)", cmd_live[k].describe(),
                           cmd_live[k].state.name()));
      if (leftover != 0)
        tb_error($sformatf("%0d acknowledged CQEs never raised an MSI-X", leftover));
      media_lines = media_compare();
      $display("%s: %0d commands submitted, %0d completed, %0d cycles", name, cmds_submitted,
               cmds_done, cycle);
      $display("%s", $sformatf({"Checked: %0d CQEs, %0d SQHD against the SQE reads returned, ",
                                "%0d read segments, %0d aborts by SQ deletion, %0d media ",
                                "lines, %0d SQE reads after a resume, %0d MSI-X requests ",
                                "at their rise"}, cqes_checked, sqhd_checked,
                               read_segments_compared, aborts_accepted, media_lines,
                               resume_reads_checked, msix_rises_checked));
      if (cmds_submitted != 0 && cqes_checked == 0)
        tb_error($sformatf("%0d commands submitted and no CQE checked", cmds_submitted));
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
    endtask

    `include "hnv_tb_tests.svh"
    `include "hnv_tb_tests_recovery.svh"
    `include "hnv_tb_tests_firmware.svh"
    `include "hnv_tb_tests_acceptance.svh"
    `include "hnv_tb_tests_coverage.svh"
    `include "hnv_tb_tests_backend.svh"
    `include "hnv_tb_tests_queues.svh"
    `include "hnv_tb_tests_checks.svh"
    `include "hnv_tb_tests_target.svh"
    `include "hnv_tb_tests_drain.svh"

    task automatic run(input string name);
      vif.rst_n <= 1'b0;
      vif.reg_req <= '0;
      lite_manual = 0;
      verbose = $test$plusargs("VERBOSE");
      model_reset();
      extents_reset();
      default_namespaces();
      run_test(name);
      finish_test(name);
    endtask
  endclass

endpackage
