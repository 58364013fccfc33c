// Command parser against a reference decode, with directed and random SQEs.
module tb_cmd_parser;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned NumRandom = 4000;
  localparam int unsigned Watchdog = 400000;

  typedef struct {
    logic [63:0] nsze;
    bit          active;
    bit          lba_4k;
    bit          route_fw;
  } ns_model_t;

  logic                               clk;
  logic                               rst_n;
  hnv_ctrl_t                          ctrl;
  logic                               sqe_valid;
  hnv_staged_sqe_t                    sqe;
  logic                               sqe_ready;
  logic                               ns_valid;
  hnv_ns_entry_t                      ns_entry;
  logic            [NumQueuesMax-1:0] sq_deleting;
  logic                               tag_valid;
  logic            [        TagW-1:0] tag;
  logic                               tag_ready;
  logic                               ctx_new_valid;
  hnv_ctx_new_t                       ctx_new;
  logic                               ctx_new_ready;
  logic                               rcmd_valid;
  hnv_rcmd_t                          rcmd;
  logic                               rcmd_ready;
  logic                               idle;

  ns_model_t                          ns_model       [Cfg.num_ns];
  hnv_ctx_new_t                       expected       [         $];
  hnv_sqe_t                           expected_sqe   [         $];
  logic            [        TagW-1:0] rcmd_tags      [         $];
  hnv_sqe_t                           rcmd_sqes      [         $];
  logic            [        TagW-1:0] tags_given     [         $];
  int                                 errors;
  int                                 checked;
  int                                 status_seen    [string];
  int                                 stall_pct;
  int                                 ns_routed_sent;
  bit                                 drop_outputs;
  bit                                 rcmd_blocked;
  string                              test_name;

  // CLOCK AND DUT
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hnv_cmd_parser #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .sqe_valid_i    (sqe_valid),
      .sqe_i          (sqe),
      .sqe_ready_o    (sqe_ready),
      .ns_valid_i     (ns_valid),
      .ns_i           (ns_entry),
      .sq_deleting_i  (sq_deleting),
      .tag_valid_i    (tag_valid),
      .tag_i          (tag),
      .tag_ready_o    (tag_ready),
      .ctx_new_valid_o(ctx_new_valid),
      .ctx_new_o      (ctx_new),
      .ctx_new_ready_i(ctx_new_ready),
      .rcmd_valid_o   (rcmd_valid),
      .rcmd_o         (rcmd),
      .rcmd_ready_i   (rcmd_ready),
      .idle_o         (idle)
  );

  // REFERENCE DECODE

  function automatic hnv_ctx_new_t reference(input hnv_staged_sqe_t s, input bit deleting);
    hnv_ctx_new_t        r;
    logic         [ 7:0] opcode;
    logic         [31:0] nsid;
    logic         [64:0] last_plus_one;
    longint              length;
    longint              offset;
    longint              pages;
    bit                  ns_ok;
    bit                  lba_4k;
    opcode = s.sqe.cdw0.opcode;
    nsid = s.sqe.nsid;
    r = '0;
    r.fields.sqid = s.sqid;
    r.fields.cid = s.sqe.cdw0.cid;
    r.fields.opcode = opcode;
    r.fields.ns_index = NsIdxW'(nsid - 1);
    r.fields.slba = {s.sqe.cdw11, s.sqe.cdw10};
    r.fields.nlb = s.sqe.cdw12[15:0];
    r.fields.fua = s.sqe.cdw12[30];
    r.fields.psdt = hnv_psdt_e'(s.sqe.cdw0.psdt);
    r.fields.dptr = s.sqe.dptr;
    r.fields.pool = s.pool;

    if (s.sqid == 0 || s.sqe.cdw0.fuse != 0 || !(opcode inside {OpcRead, OpcWrite, OpcFlush}) ||
        (opcode == OpcFlush && nsid == 32'hffff_ffff)) begin
      r.route = RouteFw;
      r.fields.routed = 1'b1;
      r.fields.to_device = opcode[1:0] == 2'b01;
      return r;
    end

    ns_ok = nsid >= 1 && nsid <= Cfg.num_ns && ns_model[nsid-1].active;

    // a routed namespace skips every field check, SQ deletion included
    if (ns_ok && ns_model[nsid-1].route_fw) begin
      r.route = RouteFw;
      r.fields.routed = 1'b1;
      r.fields.to_device = opcode[1:0] == 2'b01;
      return r;
    end

    lba_4k = (nsid >= 1 && nsid <= Cfg.num_ns) ? ns_model[nsid-1].lba_4k : 1'b0;
    length = (longint'(s.sqe.cdw12[15:0]) + 1) * (lba_4k ? 4096 : 512);
    r.fields.lba_4k = lba_4k;
    r.fields.to_device = opcode == OpcWrite;
    if (opcode != OpcFlush && length <= longint'(Cfg.mdts_bytes))
      r.fields.data_len = XferLenW'(length);
    r.route = RouteError;

    last_plus_one = 65'({s.sqe.cdw11, s.sqe.cdw10}) + 65'(s.sqe.cdw12[15:0]) + 65'd1;
    offset = longint'(s.sqe.dptr.prp1[11:0]);
    pages = (offset + length + 4095) / 4096;

    if (deleting) begin
      r.status = hnv_status(SctGeneric, ScAbortSqDeletion);
    end else if (!ns_ok) begin
      r.status = hnv_status(SctGeneric, ScInvalidNamespace);
    end else if (s.sqe.cdw0.psdt == 2'b11) begin
      r.status = hnv_status(SctGeneric, ScInvalidField);
    end else if (opcode != OpcFlush && length > longint'(Cfg.mdts_bytes)) begin
      r.status = hnv_status(SctGeneric, ScInvalidField);
    end else if (opcode != OpcFlush && last_plus_one > 65'(ns_model[nsid-1].nsze)) begin
      r.status = hnv_status(SctGeneric, ScLbaOutOfRange);
    end else if (opcode != OpcFlush && s.sqe.cdw0.psdt == 2'b00 &&
                 (s.sqe.dptr.prp1[1:0] != 0 ||
                  (pages == 2 && s.sqe.dptr.prp2[11:0] != 0) ||
                  (pages > 2 && s.sqe.dptr.prp2[2:0] != 0))) begin
      r.status = hnv_status(SctGeneric, ScPrpOffsetInvalid);
    end else begin
      r.route = RouteHw;
    end
    // every parser error except an SQ deletion fails again on a retry
    r.status.dnr = r.route == RouteError && !deleting;
    return r;
  endfunction

  function automatic string status_name(input hnv_ctx_new_t c);
    if (c.route == RouteFw) return "routed";
    if (c.route == RouteHw) return "hardware";
    case (c.status.sc)
      ScAbortSqDeletion:  return "abort_sq_deletion";
      ScInvalidNamespace: return "invalid_namespace";
      ScInvalidField:     return "invalid_field";
      ScLbaOutOfRange:    return "lba_out_of_range";
      ScPrpOffsetInvalid: return "prp_offset_invalid";
      default:            return "other";
    endcase
  endfunction

  // CHECKERS

  task automatic fail(input string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endtask

  always @(posedge clk) begin
    if (rst_n && !drop_outputs && ctx_new_valid && ctx_new_ready) begin
      hnv_ctx_new_t exp;
      hnv_sqe_t     exp_sqe;
      if (expected.size() == 0) begin
        fail("ctx_new with nothing expected");
      end else begin
        exp = expected.pop_front();
        exp_sqe = expected_sqe.pop_front();
        exp.tag = ctx_new.tag;
        if (ctx_new.route != exp.route || ctx_new.status != exp.status) begin
          fail($sformatf(
               "route/status got %0d/%h expected %0d/%h (cid %h opcode %h)",
               ctx_new.route,
               ctx_new.status,
               exp.route,
               exp.status,
               exp.fields.cid,
               exp.fields.opcode
               ));
        end else if (exp.route == RouteHw && ctx_new != exp) begin
          fail($sformatf("fields got %p expected %p", ctx_new, exp));
        end else if (ctx_new.fields.sqid != exp.fields.sqid ||
                     ctx_new.fields.cid != exp.fields.cid ||
                     ctx_new.fields.pool != exp.fields.pool ||
                     ctx_new.fields.routed != exp.fields.routed ||
                     ctx_new.fields.opcode != exp.fields.opcode) begin
          fail($sformatf("identity fields got %p expected %p", ctx_new, exp));
        end
        if (tags_given.size() == 0 || ctx_new.tag != tags_given.pop_front()) begin
          fail("context does not carry the tag it took");
        end
        if (exp.route == RouteFw) begin
          rcmd_tags.push_back(ctx_new.tag);
          rcmd_sqes.push_back(exp_sqe);
        end
        status_seen[status_name(exp)]++;
        checked++;
      end
    end

    if (rst_n && !drop_outputs && rcmd_valid && rcmd_ready) begin
      if (rcmd_tags.size() == 0) begin
        fail("routed command before its context");
      end else begin
        logic     [TagW-1:0] exp_tag;
        hnv_sqe_t            exp_sqe;
        exp_tag = rcmd_tags.pop_front();
        exp_sqe = rcmd_sqes.pop_front();
        if (rcmd.tag != exp_tag || rcmd.sqe != exp_sqe) fail("routed command mismatch");
      end
    end
  end

  // TAG SOURCE AND SINKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid     <= 1'b0;
      tag           <= '0;
      ctx_new_ready <= 1'b0;
      rcmd_ready    <= 1'b0;
    end else begin
      if (tag_valid && tag_ready) begin
        tag <= tag + 1'b1;
        if (!drop_outputs) tags_given.push_back(tag);
      end
      tag_valid     <= ($urandom_range(99) >= stall_pct);
      ctx_new_ready <= ($urandom_range(99) >= stall_pct);
      rcmd_ready    <= !rcmd_blocked && ($urandom_range(99) >= stall_pct);
    end
  end

  // DRIVER

  task automatic program_ns(input int index, input logic [63:0] nsze, input bit active,
                            input bit lba_4k, input bit route_fw = 1'b0);
    ns_model[index] = '{nsze: nsze, active: active, lba_4k: lba_4k, route_fw: route_fw};
    @(negedge clk);
    ns_valid = 1'b1;
    ns_entry = '{
        index: NsIdxW'(index),
        nsze: nsze,
        active: active,
        lba_4k: lba_4k,
        route_fw: route_fw
    };
    @(negedge clk);
    ns_valid = 1'b0;
  endtask

  task automatic send(input hnv_staged_sqe_t s);
    hnv_ctx_new_t exp;
    exp = reference(s, sq_deleting[s.sqid]);
    if (exp.route == RouteFw && s.sqid != 0 && s.sqe.cdw0.fuse == 0 &&
        s.sqe.cdw0.opcode inside {OpcRead, OpcWrite} && s.sqe.nsid != 32'hffff_ffff) begin
      ns_routed_sent++;
    end
    expected.push_back(exp);
    expected_sqe.push_back(s.sqe);
    @(negedge clk);
    while ($urandom_range(99) < stall_pct) @(negedge clk);
    sqe_valid = 1'b1;
    sqe = s;
    @(posedge clk);
    while (!sqe_ready) @(posedge clk);
    @(negedge clk);
    sqe_valid = 1'b0;
    sqe = hnv_staged_sqe_t'({$urandom, $urandom, $urandom});
  endtask

  function automatic hnv_staged_sqe_t base_sqe(input logic [7:0] opcode, input int nsid,
                                               input logic [63:0] slba, input int nlb);
    hnv_staged_sqe_t s;
    s = '0;
    s.sqid = 8'(1 + $urandom_range(127));
    s.pool = ($urandom_range(1) == 1) ? PoolNormal : PoolUrgent;
    s.sqe.cdw0.opcode = opcode;
    s.sqe.cdw0.cid = 16'($urandom);
    s.sqe.nsid = 32'(nsid);
    s.sqe.cdw10 = slba[31:0];
    s.sqe.cdw11 = slba[63:32];
    s.sqe.cdw12 = {1'b0, 1'($urandom), 14'($urandom), 16'(nlb)};
    s.sqe.dptr.prp1 = {32'($urandom), 20'($urandom), 12'h000};
    s.sqe.dptr.prp2 = {32'($urandom), 20'($urandom), 12'h000};
    s.sqe.cdw13 = $urandom;
    return s;
  endfunction

  function automatic hnv_staged_sqe_t random_sqe();
    hnv_staged_sqe_t        s;
    int                     pick;
    logic            [63:0] slba;
    int                     nsid;
    pick = $urandom_range(99);
    nsid = (pick < 90) ? 1 + $urandom_range(Cfg.num_ns - 1) : $urandom_range(40);
    if (pick < 3) nsid = -1;
    slba = ($urandom_range(1) == 1) ? 64'($urandom) : {32'($urandom_range(3)), 32'($urandom)};
    if (nsid >= 1 && nsid <= Cfg.num_ns && $urandom_range(3) == 0) begin
      slba = ns_model[nsid-1].nsze - 64'($urandom_range(300));
    end
    s = base_sqe(
        $urandom_range(
            9
        ) < 8 ? 8'($urandom_range(
            2
        )) : 8'($urandom),
        nsid,
        slba,
        $urandom_range(
            3
        ) == 0 ? $urandom_range(
            65535
        ) : $urandom_range(
            300)
    );
    if ($urandom_range(19) == 0) s.sqid = 0;
    if ($urandom_range(29) == 0) s.sqe.cdw0.fuse = 2'($urandom_range(1, 3));
    s.sqe.cdw0.psdt = ($urandom_range(9) == 0) ? 2'($urandom) : 2'b00;
    if ($urandom_range(3) == 0) s.sqe.dptr.prp1[11:0] = 12'($urandom) & 12'hffc;
    if ($urandom_range(15) == 0) s.sqe.dptr.prp1[1:0] = 2'($urandom);
    if ($urandom_range(7) == 0) s.sqe.dptr.prp2[11:0] = 12'($urandom);
    if ($urandom_range(7) == 0) s.sqe.dptr.prp2[2:0] = 3'($urandom);
    return s;
  endfunction

  task automatic wait_drained();
    int timeout;
    timeout = 0;
    while ((expected.size() != 0 || rcmd_tags.size() != 0 || !idle) && timeout < 20000) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= 20000) fail("outputs did not drain");
  endtask

  // DIRECTED CASES

  task automatic directed();
    hnv_staged_sqe_t s;

    // routing
    s = base_sqe(OpcRead, 1, 0, 7);
    s.sqid = 0;
    send(s);
    s = base_sqe(OpcWrite, 1, 0, 7);
    s.sqe.cdw0.fuse = 2'b01;
    send(s);
    s = base_sqe(8'h05, 1, 0, 7);
    send(s);
    s = base_sqe(OpcFlush, -1, 0, 0);
    send(s);
    s = base_sqe(OpcFlush, 1, 0, 0);
    send(s);
    s = base_sqe(OpcFlush, 0, 0, 0);
    send(s);

    // namespaces: 1 active 512 B, 2 active 4 KiB, 3 inactive, 0 and 33 invalid
    send(base_sqe(OpcRead, 1, 0, 7));
    send(base_sqe(OpcRead, 2, 0, 0));
    send(base_sqe(OpcRead, 3, 0, 0));
    send(base_sqe(OpcRead, 0, 0, 0));
    send(base_sqe(OpcRead, 33, 0, 0));

    // PSDT reserved, SGL passes to the prefetch
    s = base_sqe(OpcRead, 1, 0, 0);
    s.sqe.cdw0.psdt = 2'b11;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 0);
    s.sqe.cdw0.psdt = 2'b01;
    s.sqe.dptr.prp1[3:0] = 4'h3;
    send(s);

    // MDTS boundary for both LBA sizes
    send(base_sqe(OpcRead, 1, 0, 2047));
    send(base_sqe(OpcRead, 1, 0, 2048));
    send(base_sqe(OpcWrite, 2, 0, 255));
    send(base_sqe(OpcWrite, 2, 0, 256));

    // LBA range: last block, one past, carry into the high word
    send(base_sqe(OpcRead, 1, ns_model[0].nsze - 8, 7));
    send(base_sqe(OpcRead, 1, ns_model[0].nsze - 8, 8));
    send(base_sqe(OpcRead, 4, 64'h0000_0001_ffff_fff0, 15));
    send(base_sqe(OpcRead, 4, 64'h0000_0001_ffff_fff0, 16));
    send(base_sqe(OpcRead, 4, 64'hffff_ffff_ffff_fff0, 31));

    // PRP offsets: one page, exactly two pages, list
    s = base_sqe(OpcRead, 1, 0, 7);
    s.sqe.dptr.prp1[1:0] = 2'b10;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 7);
    s.sqe.dptr.prp1[11:0] = 12'h004;
    s.sqe.dptr.prp2[11:0] = 12'h008;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 7);
    s.sqe.dptr.prp1[11:0] = 12'h200;
    s.sqe.dptr.prp2[11:0] = 12'h008;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 7);
    s.sqe.dptr.prp1[11:0] = 12'h200;
    s.sqe.dptr.prp2[11:0] = 12'h000;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 15);
    s.sqe.dptr.prp1[11:0] = 12'h200;
    s.sqe.dptr.prp2[11:0] = 12'h008;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 15);
    s.sqe.dptr.prp2[11:0] = 12'h004;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 16);
    s.sqe.dptr.prp2[11:0] = 12'h004;
    send(s);
    s = base_sqe(OpcRead, 1, 0, 16);
    s.sqe.dptr.prp2[11:0] = 12'h008;
    send(s);

    // deletion outranks the other checks
    sq_deleting[77] = 1'b1;
    s = base_sqe(OpcRead, 0, 0, 0);
    s.sqid = 77;
    send(s);
    s = base_sqe(8'h09, 1, 0, 0);
    s.sqid = 77;
    send(s);
    wait_drained();
    sq_deleting[77] = 1'b0;

    // routed namespace 5: ahead of range, MDTS, PSDT and deletion checks
    send(base_sqe(OpcRead, 5, 0, 7));
    send(base_sqe(OpcWrite, 5, ns_model[4].nsze, 7));
    send(base_sqe(OpcRead, 5, 0, 65535));
    send(base_sqe(OpcFlush, 5, 0, 0));
    send(base_sqe(8'h81, 5, 0, 0));
    s = base_sqe(OpcWrite, 5, 0, 0);
    s.sqe.cdw0.psdt = 2'b11;
    send(s);
    s = base_sqe(OpcRead, 5, 0, 7);
    s.sqe.dptr.prp1[1:0] = 2'b01;
    send(s);
    sq_deleting[77] = 1'b1;
    s = base_sqe(OpcRead, 5, 0, 0);
    s.sqid = 77;
    send(s);
    wait_drained();
    sq_deleting[77] = 1'b0;

    // route bit on an inactive namespace 6 is ignored
    send(base_sqe(OpcRead, 6, 0, 0));
    send(base_sqe(OpcFlush, 6, 0, 0));

    // clearing the bit returns namespace 5 to the hardware path, then set it again
    wait_drained();
    program_ns(4, ns_model[4].nsze, 1'b1, ns_model[4].lba_4k, 1'b0);
    send(base_sqe(OpcRead, 5, 0, 0));
    send(base_sqe(OpcRead, 5, ns_model[4].nsze, 0));
    wait_drained();
    program_ns(4, ns_model[4].nsze, 1'b1, ns_model[4].lba_4k, 1'b1);
    send(base_sqe(OpcRead, 5, ns_model[4].nsze, 0));
    wait_drained();
  endtask

  // STOP WITH A FULL ROUTED-COMMAND OUTPUT
  // The FIFO takes nothing, so a routed command waits at the output with more
  // behind it. The stop must drop them all and bring the parser to idle
  // without a reinitialization.

  task automatic stop_rcmd_full();
    localparam int unsigned Routed = 8;
    localparam int unsigned IdleBound = 16;
    logic [TagW-1:0] tag_before;
    int              waited;
    bit              all_sent;

    stall_pct = 0;
    rcmd_blocked = 1'b1;
    all_sent = 1'b0;
    fork
      begin
        hnv_staged_sqe_t routed;
        for (int i = 0; i < Routed; i++) begin
          routed = base_sqe(8'h08, 1, 0, 0);
          routed.sqid = 8'd1;
          send(routed);
        end
        all_sent = 1'b1;
      end
    join_none

    // pipeline full behind the waiting command
    waited = 0;
    while (!(rcmd_valid && !sqe_ready && sqe_valid) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail("routed command did not come to wait at the output");
    repeat (50) @(posedge clk);
    if (!rcmd_valid || idle) fail("routed command stopped waiting while the FIFO was full");
    if (rcmd_tags.size() != 1) fail("expected exactly one routed command to have its context");

    // stop with the FIFO still full
    @(negedge clk);
    tag_before = tag;
    ctrl.stop  = 1'b1;
    fork
      forever begin
        @(posedge clk);
        if (rcmd_valid) fail("routed command offered under stop");
        if (ctx_new_valid) fail("context offered under stop");
      end
    join_none

    waited = 0;
    while (!(idle && all_sent) && waited < Routed * IdleBound) begin
      @(posedge clk);
      waited++;
    end
    if (!idle || !all_sent) fail("parser not idle under stop with the routed-command FIFO full");
    else $display("idle %0d cycles after the stop", waited);

    // FIFO room again, still under stop
    @(negedge clk);
    rcmd_blocked = 1'b0;
    repeat (IdleBound) @(posedge clk);
    if (!idle) fail("parser left idle under stop");
    if (tag != tag_before) fail("tag taken under stop");
    disable fork;

    // reinitialization, then routed and checked traffic again
    drop_outputs = 1'b1;
    @(negedge clk);
    ctrl.reinit = 1'b1;
    @(negedge clk);
    ctrl.reinit = 1'b0;
    ctrl.stop   = 1'b0;
    expected.delete();
    expected_sqe.delete();
    rcmd_tags.delete();
    rcmd_sqes.delete();
    tags_given.delete();
    drop_outputs = 1'b0;
    stall_pct = 20;
    for (int i = 0; i < 4; i++) send(base_sqe(8'h08, 1, 0, 0));
    for (int i = 0; i < 200; i++) send(random_sqe());
    wait_drained();
  endtask

  task automatic finish_test();
    $display("%0d commands checked", checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // MAIN

  initial begin
    errors = 0;
    checked = 0;
    ns_routed_sent = 0;
    stall_pct = 30;
    drop_outputs = 1'b0;
    rcmd_blocked = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rst_n = 1'b0;
    ctrl = '0;
    sqe_valid = 1'b0;
    sqe = '0;
    ns_valid = 1'b0;
    ns_entry = '0;
    sq_deleting = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ctrl.enabled = 1'b1;

    // Namespace table
    program_ns(0, 64'd100000, 1'b1, 1'b0);
    program_ns(1, 64'd50000, 1'b1, 1'b1);
    program_ns(2, 64'd100000, 1'b0, 1'b0);
    program_ns(3, 64'h0000_0002_0000_0000, 1'b1, 1'b0);
    for (int i = 4; i < Cfg.num_ns; i++) begin
      program_ns(i, {32'($urandom_range(3)), 32'($urandom)}, $urandom_range(7) != 0, 1'($urandom),
                 $urandom_range(7) == 0);
    end
    program_ns(4, 64'd100000, 1'b1, 1'b0, 1'b1);
    program_ns(5, 64'd100000, 1'b0, 1'b0, 1'b1);

    if (test_name == "stop_rcmd_full") begin
      stop_rcmd_full();
      finish_test();
    end

    directed();

    // Random traffic with backpressure, two SQs being deleted
    sq_deleting[5]  = 1'b1;
    sq_deleting[90] = 1'b1;
    for (int i = 0; i < NumRandom; i++) begin
      if (i % 1000 == 0) stall_pct = (i / 1000) * 25 % 80;
      send(random_sqe());
    end
    wait_drained();
    sq_deleting = '0;

    // Full rate: count cycles per command without stalls
    begin
      longint start_cycle;
      longint cycles;
      stall_pct   = 0;
      start_cycle = $time / 10;
      for (int i = 0; i < 200; i++) send(base_sqe(OpcRead, 1, 0, 7));
      wait_drained();
      cycles = $time / 10 - start_cycle;
      $display("200 commands in %0d cycles", cycles);
      if (cycles > 200 * 16) fail("below one command per 16 cycles");
    end

    // Disable: new commands are dropped without taking a tag
    stall_pct = 20;
    ctrl.stop = 1'b1;
    begin
      logic [TagW-1:0] tag_before;
      tag_before = tag;
      for (int i = 0; i < 20; i++) begin
        @(negedge clk);
        sqe_valid = 1'b1;
        sqe = random_sqe();
        @(posedge clk);
        while (!sqe_ready) @(posedge clk);
        @(negedge clk);
        sqe_valid = 1'b0;
      end
      repeat (20) @(negedge clk);
      if (tag != tag_before || !idle) fail("work taken during stop");
    end

    // Reinit in mid-traffic, then traffic in the first cycle after it
    ctrl.stop = 1'b0;
    repeat (3) @(negedge clk);
    fork
      for (int i = 0; i < 50; i++) send(random_sqe());
    join_none
    repeat (40) @(negedge clk);
    disable fork;
    sqe_valid = 1'b0;
    drop_outputs = 1'b1;
    ctrl.reinit = 1'b1;
    @(negedge clk);
    ctrl.reinit = 1'b0;
    if (!idle) fail("not idle after reinit");
    if (ctx_new_valid || rcmd_valid) fail("output valid after reinit");
    expected.delete();
    expected_sqe.delete();
    rcmd_tags.delete();
    rcmd_sqes.delete();
    tags_given.delete();
    drop_outputs = 1'b0;
    send(base_sqe(OpcRead, 1, 0, 0));
    program_ns(0, 64'd1000, 1'b1, 1'b1);
    for (int i = 0; i < 200; i++) send(random_sqe());
    wait_drained();

    // Reset in mid-traffic
    fork
      for (int i = 0; i < 50; i++) send(random_sqe());
    join_none
    repeat (30) @(negedge clk);
    disable fork;
    sqe_valid = 1'b0;
    drop_outputs = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    foreach (ns_model[i]) ns_model[i] = '{nsze: 0, active: 0, lba_4k: 0, route_fw: 0};
    expected.delete();
    expected_sqe.delete();
    rcmd_tags.delete();
    rcmd_sqes.delete();
    rst_n = 1'b1;
    drop_outputs = 1'b0;
    tags_given.delete();
    @(posedge clk);
    send(base_sqe(OpcWrite, 2, 0, 0));
    program_ns(1, 64'd1000, 1'b1, 1'b0);
    for (int i = 0; i < 200; i++) send(random_sqe());
    wait_drained();

    foreach (status_seen[name]) $display("  %-20s %0d", name, status_seen[name]);
    foreach (status_seen[name]) begin
      if (status_seen[name] == 0) fail($sformatf("no %s", name));
    end
    if (status_seen.size() < 7) fail("an outcome was never produced");
    $display("%0d Read or Write commands routed by their namespace", ns_routed_sent);
    if (ns_routed_sent == 0) fail("no command routed by its namespace");
    finish_test();
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
