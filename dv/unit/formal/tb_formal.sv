// Random stimulus for the formal harnesses, so that their properties also run in simulation.
module tb_formal;

  import hnv_pkg::*;

  localparam int unsigned NumCtx = 4;

  logic clk;
  logic rst_n;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // FIFOS
  logic [1:0] fifo_flush;
  logic [1:0] fifo_in_valid;
  logic [1:0] fifo_out_ready;
  logic [1:0] fifo_mark;

  hnv_formal_fifo #(
      .Ram    (1'b0),
      .Depth  (4),
      .MaxWait(0)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (fifo_flush[0]),
      .in_valid_i (fifo_in_valid[0]),
      .out_ready_i(fifo_out_ready[0]),
      .mark_i     (fifo_mark[0])
  );

  hnv_formal_fifo #(
      .Ram    (1'b1),
      .Depth  (8),
      .MaxWait(3)
  ) u_fifo_ram (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (fifo_flush[1]),
      .in_valid_i (fifo_in_valid[1]),
      .out_ready_i(fifo_out_ready[1]),
      .mark_i     (fifo_mark[1])
  );

  // ARBITER
  logic [4:0] arb_req;
  logic       arb_advance;

  hnv_formal_rr_arb #(
      .N(5)
  ) u_rr_arb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (arb_req),
      .advance_i(arb_advance)
  );

  // CONTEXT UPDATE
  logic                        reinit;
  logic                        fresh_step;
  logic        [     TagW-1:0] track_tag;
  logic                        init_valid;
  logic        [     TagW-1:0] init_tag;
  hnv_route_e                  init_route;
  hnv_status_t                 init_status;
  logic        [ XferLenW-1:0] init_data_len;
  logic        [NumCtxSrc-1:0] ev_valid;
  hnv_ctx_ev_t [NumCtxSrc-1:0] ev;
  logic                        data_done_ready;
  logic                        cpl_ready;

  hnv_formal_ctx_update #(
      .NumCtx(NumCtx)
  ) u_ctx_update (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .reinit_i         (reinit),
      .fresh_step_i     (fresh_step),
      .track_tag_i      (track_tag),
      .init_valid_i     (init_valid),
      .init_tag_i       (init_tag),
      .init_route_i     (init_route),
      .init_status_i    (init_status),
      .init_data_len_i  (init_data_len),
      .ev_valid_i       (ev_valid),
      .ev_i             (ev),
      .data_done_ready_i(data_done_ready),
      .cpl_ready_i      (cpl_ready)
  );

  // PENDING LISTS
  localparam int unsigned ListQ = 2;

  logic                   list_reinit;
  logic                   list_add_valid;
  logic                   list_add_cq;
  logic        [TagW-1:0] list_add_tag;
  logic                   list_remove;
  logic                   list_remove_cq;
  int unsigned            list_removals;

  hnv_formal_cpl_list #(
      .NumQ   (ListQ),
      .NumTags(NumCtx)
  ) u_cpl_list (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .reinit_i   (list_reinit),
      .add_valid_i(list_add_valid),
      .add_cq_i   (list_add_cq),
      .add_tag_i  (list_add_tag),
      .remove_i   (list_remove),
      .remove_cq_i(list_remove_cq)
  );

  // TAG ALLOCATOR
  logic                   alloc_reinit;
  logic                   alloc_ready;
  logic                   alloc_free_valid;
  logic        [TagW-1:0] alloc_free_tag;
  int unsigned            alloc_hand_outs;

  hnv_formal_tag_alloc #(
      .NumTags(NumCtx)
  ) u_tag_alloc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .reinit_i    (alloc_reinit),
      .tag_ready_i (alloc_ready),
      .free_valid_i(alloc_free_valid),
      .free_tag_i  (alloc_free_tag)
  );

  always @(posedge clk) begin
    if (rst_n && list_remove) begin
      list_removals <= list_removals + 1;
    end
    if (rst_n && u_tag_alloc.hand_out) begin
      alloc_hand_outs <= alloc_hand_outs + 1;
    end
  end

  // STIMULUS
  // Inputs change on the falling edge. An offered event stays until the
  // rising edge that takes it, as the harness assumes.
  logic        [NumCtxSrc-1:0] ev_taken;
  int unsigned                 opens;

  always @(posedge clk) begin
    ev_taken <= ev_valid & u_ctx_update.ev_ready;
    if (rst_n && u_ctx_update.answer_due && u_ctx_update.rsp.ok) begin
      opens <= opens + 1;
    end
  end

  function automatic hnv_ctx_ev_t random_event();
    hnv_ctx_ev_t event_word;
    event_word = '0;
    event_word.tag = TagW'($urandom_range(NumCtx - 1));
    event_word.op = hnv_ctx_ev_e'($urandom_range(int'(CtxEvDescReady), int'(CtxEvAbort)));
    if ($urandom_range(3) != 0) begin
      event_word.op = $urandom_range(1) != 0 ? CtxEvXferStart : CtxEvXferDone;
    end
    event_word.offset = $urandom_range(3) == 0 ? XferOffW'($urandom_range(4096)) : '0;
    event_word.length = $urandom_range(3) == 0 ? XferLenW'($urandom_range(4096)) : '0;
    event_word.xfer_status = hnv_xfer_status_e'($urandom_range(7) == 0 ? $urandom_range(3) : 0);
    event_word.status = $urandom_range(7) == 0 ? hnv_status_t'($urandom) : '0;
    event_word.dw0 = $urandom;
    event_word.firmware = 1'($urandom);
    return event_word;
  endfunction

  task automatic drive();
    fifo_flush     = {$urandom_range(63) == 0, $urandom_range(63) == 0};
    fifo_in_valid  = 2'($urandom);
    fifo_out_ready = 2'($urandom);
    fifo_mark      = {$urandom_range(7) == 0, $urandom_range(7) == 0};

    for (int unsigned index = 0; index < 5; index++) begin
      if ($urandom_range(7) == 0) begin
        arb_req[index] = ~arb_req[index];
      end
    end
    arb_advance     = $urandom_range(3) != 0;

    reinit          = $urandom_range(499) == 0;
    fresh_step      = $urandom_range(7) == 0;
    data_done_ready = $urandom_range(3) != 0;
    cpl_ready       = $urandom_range(3) != 0;

    init_valid      = 1'b0;
    if (u_ctx_update.fresh_count != '0 && $urandom_range(7) == 0) begin
      init_valid = 1'b1;
      init_tag   = TagW'($urandom_range(32'(u_ctx_update.fresh_count) - 1));
    end
    init_route       = hnv_route_e'($urandom_range(2));
    init_status      = $urandom_range(7) == 0 ? hnv_status_t'($urandom) : '0;
    init_data_len    = XferLenW'($urandom_range(65536));

    list_reinit      = $urandom_range(499) == 0;
    list_add_cq      = 1'($urandom);
    list_add_tag     = TagW'($urandom_range(NumCtx - 1));
    list_add_valid   = $urandom_range(1) != 0 && !u_cpl_list.listed[list_add_tag[1:0]];
    list_remove_cq   = 1'($urandom);
    list_remove      = $urandom_range(3) != 0 && u_cpl_list.ready[list_remove_cq];

    alloc_reinit     = $urandom_range(499) == 0;
    alloc_ready      = $urandom_range(1) != 0;
    alloc_free_tag   = TagW'($urandom_range(NumCtx - 1));
    alloc_free_valid = $urandom_range(1) != 0 && u_tag_alloc.held[alloc_free_tag[1:0]];

    for (int unsigned src = 0; src < NumCtxSrc; src++) begin
      if (!ev_valid[src] || ev_taken[src]) begin
        ev_valid[src] = $urandom_range(1) != 0;
        ev[src]       = random_event();
      end
    end
  endtask

  // SEQUENCE
  int cycles;
  int resets;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("resets=%d", resets)) resets = 2;
    opens           = 0;
    list_removals   = 0;
    alloc_hand_outs = 0;
    rst_n           = 1'b0;
    arb_req         = '0;
    ev_valid        = '0;
    ev              = '0;
    track_tag       = TagW'($urandom_range(NumCtx - 1));
    drive();

    for (int round = 0; round <= resets; round++) begin
      rst_n            = 1'b0;
      list_add_valid   = 1'b0;
      list_remove      = 1'b0;
      alloc_free_valid = 1'b0;
      init_valid       = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      for (int cycle = 0; cycle < cycles / (resets + 1); cycle++) begin
        @(negedge clk);
        drive();
      end
    end

    if (opens == 0) begin
      $display("FAIL: no transfer was opened on the context harness");
      $finish;
    end
    if (list_removals == 0 || alloc_hand_outs == 0) begin
      $display("FAIL: the list or allocator harness saw no traffic");
      $finish;
    end
    $display("opened transfers: %0d", opens);
    $display("list removals: %0d, tags handed out: %0d", list_removals, alloc_hand_outs);
    $display("TEST PASSED");
    $finish;
  end

endmodule
