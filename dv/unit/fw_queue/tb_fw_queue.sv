// Routed-command FIFO order, pops, flush and firmware completion events of hnv_fw_queue.
module tb_fw_queue;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int Depth = Cfg.routed_fifo_entries;
  localparam int WatchdogCycles = 200_000;

  logic                         clk;
  logic                         rst_n;
  hnv_ctrl_t                    ctrl;
  logic                         rcmd_valid;
  hnv_rcmd_t                    rcmd;
  logic                         rcmd_ready;
  logic                         head_valid;
  hnv_rcmd_t                    head;
  logic        [RcmdCountW-1:0] count;
  logic                         pop;
  logic                         cpl_valid;
  hnv_fw_cpl_t                  cpl;
  logic                         cpl_ready;
  logic                         ev_valid;
  hnv_ctx_ev_t                  ev;
  logic                         ev_ready;
  logic                         idle;

  int                           errors;
  int                           cycle;
  hnv_rcmd_t                    expected    [$];
  hnv_fw_cpl_t                  expected_cpl[$];
  int                           pushed;
  int                           popped;
  int                           completions;
  bit                           flush_now;

  hnv_fw_queue #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .rcmd_valid_i     (rcmd_valid),
      .rcmd_i           (rcmd),
      .rcmd_ready_o     (rcmd_ready),
      .rcmd_head_valid_o(head_valid),
      .rcmd_head_o      (head),
      .rcmd_count_o     (count),
      .rcmd_pop_i       (pop),
      .fw_cpl_valid_i   (cpl_valid),
      .fw_cpl_i         (cpl),
      .fw_cpl_ready_o   (cpl_ready),
      .ev_valid_o       (ev_valid),
      .ev_o             (ev),
      .ev_ready_i       (ev_ready),
      .idle_o           (idle)
  );

  `include "tb_watchdog.svh"

  function automatic hnv_rcmd_t random_rcmd();
    hnv_rcmd_t value;
    value.tag  = TagW'($urandom);
    value.sqid = QidW'($urandom);
    for (int dword = 0; dword < 16; dword++) value.sqe[32*dword+:32] = $urandom;
    return value;
  endfunction

  // MONITOR
  // Inputs change on the falling edge and outputs are sampled just before
  // the rising edge.

  bit rcmd_taken;
  bit cpl_taken;
  bit out_of_reset;
  int head_missing;

  always begin
    @(negedge clk);
    #4;
    rcmd_taken = 1'b0;
    cpl_taken  = 1'b0;
    if (rst_n) begin
      if (32'(count) != expected.size()) begin
        fail($sformatf("count %0d, expected %0d", count, expected.size()));
      end
      // The head may show a few cycles after the count while it is read
      // back from the RAM.
      if (head_valid && expected.size() == 0) fail("head valid with the FIFO empty");
      head_missing = expected.size() != 0 && !head_valid ? head_missing + 1 : 0;
      if (head_missing > 4) fail("head not shown for a non-empty FIFO");
      if (head_valid && expected.size() != 0 && head !== expected[0]) fail("head differs");
      // Ready may stay low in the first cycle after reset.
      if (out_of_reset && rcmd_ready !== (expected.size() < Depth)) begin
        fail("ready does not follow the fill level");
      end
      out_of_reset = 1'b1;
      if (ctrl.reinit) begin
        expected.delete();
        expected_cpl.delete();
      end else begin
        if (pop && expected.size() != 0) begin
          void'(expected.pop_front());
          popped++;
        end
        if (rcmd_valid && rcmd_ready) begin
          expected.push_back(rcmd);
          rcmd_taken = 1'b1;
          pushed++;
        end
        if (ev_valid && ev_ready) begin
          if (expected_cpl.size() == 0) begin
            fail("unexpected completion event");
          end else begin
            if (ev.op != CtxEvFwCpl || ev.tag != expected_cpl[0].tag ||
                ev.status != expected_cpl[0].status || ev.dw0 != expected_cpl[0].dw0) begin
              fail("completion event fields");
            end
            void'(expected_cpl.pop_front());
            completions++;
          end
        end
        if (cpl_valid && cpl_ready) begin
          expected_cpl.push_back(cpl);
          cpl_taken = 1'b1;
        end
      end
      if (idle !== !ev_valid) fail("idle_o");
    end else begin
      out_of_reset = 1'b0;
      if (cycle > 1 && (rcmd_ready || cpl_ready || ev_valid || head_valid)) begin
        fail("handshake output high in reset");
      end
    end
  end

  // DRIVERS

  always @(negedge clk) begin
    if (!rst_n) begin
      rcmd_valid <= 1'b0;
      cpl_valid  <= 1'b0;
    end else begin
      if (rcmd_taken || !rcmd_valid) begin
        rcmd_valid <= $urandom_range(0, 2) == 0;
        rcmd       <= random_rcmd();
      end
      if (cpl_taken || !cpl_valid) begin
        cpl_valid  <= $urandom_range(0, 2) == 0;
        cpl.tag    <= TagW'($urandom);
        cpl.status <= hnv_status_t'($urandom);
        cpl.dw0    <= $urandom;
      end
    end
    // Pops come in bursts, including pops of an empty FIFO.
    pop         <= $urandom_range(0, 3) == 0;
    ev_ready    <= $urandom_range(0, 2) != 0;
    ctrl.reinit <= flush_now;
  end

  // SEQUENCE

  initial begin
    errors = 0;
    cycle = 0;
    pushed = 0;
    popped = 0;
    completions = 0;
    flush_now = 1'b0;
    head_missing = 0;
    rst_n = 1'b0;
    ctrl = '0;
    pop = 1'b0;
    ev_ready = 1'b0;
    rcmd = '0;
    cpl = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(200, 2000)) @(negedge clk);
      flush_now = 1'b1;
      @(negedge clk);
      flush_now = 1'b0;
      if (round == 10) begin
        repeat ($urandom_range(0, 20)) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        expected.delete();
        expected_cpl.delete();
        rst_n = 1'b1;
      end
    end
    if (pushed < 1000 || popped < 1000 || completions < 1000) fail("too little traffic");
    finish_test();
  end

endmodule
