// Back-end command requests, transfer intake and command responses.
module hnv_dispatch
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    parameter type be_req_t = hnv_be_req_t,
    parameter type be_rsp_t = hnv_be_rsp_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  hnv_ctrl_t                  ctrl_i,
    // commands with descriptors ready
    input  logic                       ready_valid_i,
    input  logic            [TagW-1:0] ready_tag_i,
    output logic                       ready_ready_o,
    // context fields
    output logic                       fld_req_valid_o,
    output logic            [TagW-1:0] fld_req_tag_o,
    input  logic                       fld_req_ready_i,
    input  logic                       fld_rsp_valid_i,
    input  hnv_ctx_fields_t            fld_rsp_i,
    // back end
    output be_req_t                    be_req_o,
    input  be_rsp_t                    be_rsp_i,
    // firmware transfers
    input  logic                       fw_xfer_valid_i,
    input  hnv_fw_xfer_t               fw_xfer_i,
    output logic                       fw_xfer_ready_o,
    // context events
    output logic                       ev_valid_o,
    output hnv_ctx_ev_t                ev_o,
    input  logic                       ev_ready_i,
    input  logic                       ev_rsp_valid_i,
    input  hnv_ctx_ev_rsp_t            ev_rsp_i,
    // transfers to the walker
    output logic                       xfer_valid_o,
    output hnv_xfer_t                  xfer_o,
    input  logic                       xfer_ready_i,
    // transfer responses from the DMA
    input  logic                       c2h_rsp_valid_i,
    input  hnv_xfer_rsp_t              c2h_rsp_i,
    output logic                       c2h_rsp_ready_o,
    input  logic                       h2c_rsp_valid_i,
    input  hnv_xfer_rsp_t              h2c_rsp_i,
    output logic                       h2c_rsp_ready_o,
    // firmware event
    output logic                       evt_valid_o,
    output hnv_event_t                 evt_o,
    input  logic                       evt_ready_i,
    output logic                       idle_o
);

  localparam int unsigned CmdDepth = 4;
  localparam int unsigned PendDepth = 8;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned CmdCountW = $clog2(CmdDepth + 1);
  localparam int unsigned PendCountW = $clog2(PendDepth + 1);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned FlightW = $clog2(2 * Cfg.xfer_slots + 64);  // walker and both DMAs

  // event producers
  localparam int unsigned ProdCmdIssued = 0;
  localparam int unsigned ProdXferStart = 1;
  localparam int unsigned ProdXferDone = 2;
  localparam int unsigned ProdCmdRsp = 3;
  localparam int unsigned NumProd = 4;

  typedef struct packed {
    hnv_xfer_t xfer;
    logic      refused;  // failed the intake checks, no context event
    logic      stopped;  // arrived during a disable
  } pend_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    hnv_xfer_status_e status;
    logic             firmware;
    logic             breach;
    logic             no_desc;   // refused because the descriptors were not ready
  } answer_t;

  typedef struct packed {
    hnv_be_xfer_rsp_t rsp;
    logic             counted;  // closes a transfer the context counted
  } xrsp_entry_t;

  logic stop;
  logic reinit;
  logic unused_enabled;

  assign stop = ctrl_i.stop;

  // No input is taken in reset or in the first cycle after it
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end
  assign reinit = ctrl_i.reinit;
  assign unused_enabled = ctrl_i.enabled;

  // EVENT OUTPUT

  logic        [NumProd-1:0] prod_req;
  logic        [NumProd-1:0] prod_gnt;
  logic        [        1:0] prod_idx;
  hnv_ctx_ev_t [NumProd-1:0] prod_ev;
  logic                      ev_in_ready;
  logic        [        1:0] unused_event_count;

  hnv_rr_arb #(
      .N(NumProd)
  ) u_event_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (prod_req & {NumProd{ev_in_ready}}),
      .gnt_o    (prod_gnt),
      .gnt_idx_o(prod_idx),
      .advance_i(|prod_gnt)
  );

  // Every event of this unit passes one queue, so the context table sees them
  // in the order they were raised.
  hnv_fifo #(
      .T    (hnv_ctx_ev_t),
      .Depth(2)
  ) u_event_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (|prod_gnt),
      .in_ready_o (ev_in_ready),
      .in_data_i  (prod_ev[prod_idx]),
      .out_valid_o(ev_valid_o),
      .out_ready_i(ev_ready_i),
      .out_data_o (ev_o),
      .count_o    (unused_event_count)
  );

  // COMMAND FIELD READS

  logic                 cmd_room;
  logic                 fld_handshake;
  logic                 tag_out_valid;
  logic [     TagW-1:0] tag_out;
  logic [CmdCountW-1:0] tag_count;
  logic [CmdCountW-1:0] wait_count;
  logic                 tag_in_ready;

  assign cmd_room = tag_in_ready && (tag_count + wait_count) < CmdCountW'(CmdDepth);
  // Field reads go on during a stop, so a request is never withdrawn and the
  // descriptor prefetch can always empty. Their commands are dropped below.
  assign fld_req_valid_o = ready_valid_i && cmd_room;
  assign fld_req_tag_o = ready_tag_i;
  assign ready_ready_o = fld_req_ready_i && cmd_room;
  assign fld_handshake = fld_req_valid_o && fld_req_ready_i;

  // The field response carries no tag, so requested tags wait here in order.
  hnv_fifo #(
      .T    (logic [TagW-1:0]),
      .Depth(CmdDepth)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (fld_handshake),
      .in_ready_o (tag_in_ready),
      .in_data_i  (ready_tag_i),
      .out_valid_o(tag_out_valid),
      .out_ready_i(fld_rsp_valid_i),
      .out_data_o (tag_out),
      .count_o    (tag_count)
  );

  // COMMAND BUILD

  logic unused_fields;

  assign unused_fields = ^fld_rsp_i;

  hnv_be_cmd_t                   cmd_build;
  logic        [Cfg.num_ctx-1:0] to_device_map;
  logic                          wait_valid;
  hnv_be_cmd_t                   wait_cmd;
  logic                          wait_in_ready;
  logic                          issue_in_ready;

  always_comb begin
    cmd_build = '0;
    cmd_build.tag = tag_out;
    cmd_build.opcode = fld_rsp_i.opcode;
    cmd_build.nsid = 32'(fld_rsp_i.ns_index) + 32'd1;
    cmd_build.slba = fld_rsp_i.slba;
    cmd_build.nlb = fld_rsp_i.nlb;
    cmd_build.fua = fld_rsp_i.fua;
    cmd_build.lba_4k = fld_rsp_i.lba_4k;
  end

  // Transfer requests carry no direction, so it is kept per tag from here.
  always_ff @(posedge clk_i) begin
    if (fld_rsp_valid_i) begin
      to_device_map[tag_out] <= fld_rsp_i.to_device;
    end
  end

  hnv_fifo #(
      .T    (hnv_be_cmd_t),
      .Depth(CmdDepth)
  ) u_wait_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit || stop),
      .in_valid_i (fld_rsp_valid_i && !stop),
      .in_ready_o (wait_in_ready),
      .in_data_i  (cmd_build),
      .out_valid_o(wait_valid),
      .out_ready_i(prod_gnt[ProdCmdIssued]),
      .out_data_o (wait_cmd),
      .count_o    (wait_count)
  );

  // The context must be in the back-end phase before the back end can answer
  // with a transfer, so the event is sent ahead of the command request.
  assign prod_req[ProdCmdIssued] = wait_valid && issue_in_ready && !stop;

  always_comb begin
    prod_ev[ProdCmdIssued] = '0;
    prod_ev[ProdCmdIssued].tag = wait_cmd.tag;
    prod_ev[ProdCmdIssued].op = CtxEvCmdIssued;
  end

  logic              cmd_out_valid;
  logic              cmd_offered_q;  // offered last cycle and not taken
  logic              cmd_drop;
  hnv_be_cmd_t       cmd_out;
  logic        [1:0] unused_cmd_count;

  hnv_fifo #(
      .T    (hnv_be_cmd_t),
      .Depth(2)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit || cmd_drop),
      .in_valid_i (prod_gnt[ProdCmdIssued]),
      .in_ready_o (issue_in_ready),
      .in_data_i  (wait_cmd),
      .out_valid_o(cmd_out_valid),
      .out_ready_i(be_rsp_i.cmd_ready),
      .out_data_o (cmd_out),
      .count_o    (unused_cmd_count)
  );

  // TRANSFER INTAKE

  logic      [1:0] intake_req;
  logic      [1:0] intake_gnt;
  logic            intake_idx;
  logic            hold_valid;
  logic            hold_advance;
  logic            hold_take;
  hnv_xfer_t       hold_xfer;
  logic            hold_refused;
  logic            hold_stopped;
  logic            pend_in_ready;
  pend_t           pend_push;

  assign intake_req = {fw_xfer_valid_i, be_rsp_i.xreq_valid} & {2{running_q}};

  hnv_rr_arb #(
      .N(2)
  ) u_intake_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (intake_req & {2{hold_take}}),
      .gnt_o    (intake_gnt),
      .gnt_idx_o(intake_idx),
      .advance_i(|intake_gnt)
  );

  assign hold_take = !hold_valid || hold_advance;

  hnv_xfer_t intake_xfer;
  logic      intake_refused;

  always_comb begin
    intake_xfer = '0;
    if (intake_idx) begin
      intake_xfer.tag = fw_xfer_i.tag;
      intake_xfer.offset = fw_xfer_i.offset;
      intake_xfer.length = fw_xfer_i.length;
      intake_xfer.buf_addr = fw_xfer_i.buf_addr;
      intake_xfer.to_device = fw_xfer_i.to_device;
      intake_xfer.firmware = 1'b1;
    end else begin
      intake_xfer.tag = be_rsp_i.xreq.tag;
      intake_xfer.offset = be_rsp_i.xreq.offset;
      intake_xfer.length = be_rsp_i.xreq.length;
      intake_xfer.buf_addr = be_rsp_i.xreq.buf_addr;
    end
    intake_refused = intake_xfer.length == '0 || intake_xfer.offset[1:0] != 2'b00
        || intake_xfer.length[1:0] != 2'b00 || intake_xfer.buf_addr[1:0] != 2'b00;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid <= 1'b0;
    end else if (reinit) begin
      hold_valid <= 1'b0;
    end else if (hold_take) begin
      hold_valid <= |intake_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|intake_gnt && hold_take) begin
      hold_xfer <= intake_xfer;
      hold_refused <= intake_refused;
      hold_stopped <= stop;
    end
  end

  // Back-end transfers take their direction from the command.
  always_comb begin
    pend_push.xfer = hold_xfer;
    if (!hold_xfer.firmware) begin
      pend_push.xfer.to_device = to_device_map[hold_xfer.tag];
    end
    pend_push.refused = hold_refused;
    pend_push.stopped = hold_stopped;
  end

  // Checked transfers need a context event, the rest go straight to the queue.
  assign prod_req[ProdXferStart] = hold_valid && !hold_refused && !hold_stopped && pend_in_ready;
  assign hold_advance = hold_valid && pend_in_ready
      && ((hold_refused || hold_stopped) || prod_gnt[ProdXferStart]);

  always_comb begin
    prod_ev[ProdXferStart] = '0;
    prod_ev[ProdXferStart].tag = hold_xfer.tag;
    prod_ev[ProdXferStart].op = CtxEvXferStart;
    prod_ev[ProdXferStart].offset = hold_xfer.offset;
    prod_ev[ProdXferStart].length = hold_xfer.length;
    prod_ev[ProdXferStart].firmware = hold_xfer.firmware;
  end

  // PENDING TRANSFERS

  logic                             pend_valid;
  pend_t                            pend_head;
  logic                             pend_pop;
  logic            [PendCountW-1:0] pend_count;
  logic                             result_valid;
  hnv_ctx_ev_rsp_t                  result;
  logic                             result_in_ready;
  logic            [PendCountW-1:0] result_count;

  hnv_fifo #(
      .T    (pend_t),
      .Depth(PendDepth)
  ) u_pend_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (hold_advance),
      .in_ready_o (pend_in_ready),
      .in_data_i  (pend_push),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop),
      .out_data_o (pend_head),
      .count_o    (pend_count)
  );

  // Answers return in event order and never outnumber the pending entries.
  hnv_fifo #(
      .T    (hnv_ctx_ev_rsp_t),
      .Depth(PendDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (ev_rsp_valid_i),
      .in_ready_o (result_in_ready),
      .in_data_i  (ev_rsp_i),
      .out_valid_o(result_valid),
      .out_ready_i(pend_pop && !(pend_head.refused || pend_head.stopped)),
      .out_data_o (result),
      .count_o    (result_count)
  );

  logic    pend_checked;
  logic    pend_accepted;
  logic    fail_valid;
  answer_t fail_answer;
  logic    fail_taken;

  // TRANSFERS IN FLIGHT
  // A refused or stopped transfer is answered here, but the back end matches
  // a response to the oldest open transfer of its tag. Its answer therefore
  // waits until every transfer sent to the walker before it has been answered,
  // so that it cannot stand for one whose host writes still wait for their B.
  logic               done_taken;
  logic               flight_inc;
  logic               flight_dec;
  logic [FlightW-1:0] flight_q;

  assign flight_inc = xfer_valid_o && xfer_ready_i;
  assign flight_dec = done_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (reinit) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(flight_inc) - FlightW'(flight_dec);
    end
  end

  assign pend_checked = pend_head.refused || pend_head.stopped;
  assign pend_accepted = pend_valid && !pend_checked && result_valid && result.ok;
  assign fail_valid = pend_valid && (pend_checked || (result_valid && !result.ok))
      && flight_q == '0;

  assign xfer_valid_o = pend_accepted;
  assign xfer_o = pend_head.xfer;
  assign pend_pop = (pend_accepted && xfer_ready_i) || fail_taken;

  always_comb begin
    fail_answer.tag = pend_head.xfer.tag;
    fail_answer.status = XferAborted;
    fail_answer.firmware = pend_head.xfer.firmware;
    fail_answer.breach = !pend_head.stopped;
    fail_answer.no_desc = !pend_checked && !result.desc_ready;
  end

  // DMA RESPONSES

  logic          [1:0] dma_req;
  logic          [1:0] dma_gnt;
  logic                dma_idx;
  hnv_xfer_rsp_t       dma_rsp;
  logic                done_in_ready;
  logic                done_valid;
  answer_t             done_push;
  answer_t             done_answer;
  logic          [2:0] unused_done_count;
  logic                dma_take;
  logic                closed_valid;
  hnv_ctx_ev_t         closed_ev;
  logic                closed_pop;

  assign dma_req = {h2c_rsp_valid_i, c2h_rsp_valid_i};

  hnv_rr_arb #(
      .N(2)
  ) u_dma_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dma_req),
      .gnt_o    (dma_gnt),
      .gnt_idx_o(dma_idx),
      .advance_i(dma_take)
  );

  // A back-end transfer closes in the context at the handshake of its transfer
  // response, so its CQE can never overtake that response. A firmware transfer
  // closes when the DMA finishes it, and closed back-end transfers go first.
  assign dma_rsp = dma_idx ? h2c_rsp_i : c2h_rsp_i;
  assign prod_req[ProdXferDone] = closed_valid || (|dma_req && dma_rsp.firmware && done_in_ready);
  assign closed_pop = prod_gnt[ProdXferDone] && closed_valid;
  assign dma_take = |dma_req && done_in_ready
      && (!dma_rsp.firmware || (prod_gnt[ProdXferDone] && !closed_valid));
  assign c2h_rsp_ready_o = dma_take && dma_gnt[0];
  assign h2c_rsp_ready_o = dma_take && dma_gnt[1];

  always_comb begin
    prod_ev[ProdXferDone] = '0;
    prod_ev[ProdXferDone].tag = dma_rsp.tag;
    prod_ev[ProdXferDone].op = CtxEvXferDone;
    prod_ev[ProdXferDone].xfer_status = dma_rsp.status;
    if (closed_valid) begin
      prod_ev[ProdXferDone] = closed_ev;
    end
    done_push.tag = dma_rsp.tag;
    done_push.status = dma_rsp.status;
    done_push.firmware = dma_rsp.firmware;
    done_push.breach = 1'b0;
    done_push.no_desc = 1'b0;
  end

  hnv_fifo #(
      .T    (answer_t),
      .Depth(OutDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (dma_take),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_push),
      .out_valid_o(done_valid),
      .out_ready_i(done_taken),
      .out_data_o (done_answer),
      .count_o    (unused_done_count)
  );

  // COMMAND RESPONSES
  // A response waits while a transfer request of its tag sits in the hold
  // register or is offered at the intake, so that the request's start event
  // reaches the context first. Otherwise the request would be refused as one
  // that came after the response.

  logic crsp_behind_xfer;

  assign crsp_behind_xfer = (hold_valid && !hold_refused && !hold_stopped
      && hold_xfer.tag == be_rsp_i.crsp.tag)
      || (be_rsp_i.xreq_valid && be_rsp_i.xreq.tag == be_rsp_i.crsp.tag);

  assign prod_req[ProdCmdRsp] = be_rsp_i.crsp_valid && running_q && !crsp_behind_xfer;

  always_comb begin
    prod_ev[ProdCmdRsp] = '0;
    prod_ev[ProdCmdRsp].tag = be_rsp_i.crsp.tag;
    prod_ev[ProdCmdRsp].op = CtxEvCmdRsp;
    prod_ev[ProdCmdRsp].status = hnv_status(be_rsp_i.crsp.sct, be_rsp_i.crsp.sc);
  end

  // ANSWERS

  logic        [          1:0] answer_req;
  logic        [          1:0] answer_gnt;
  logic                        answer_idx;
  answer_t                     answer;
  logic                        answer_room;
  logic                        xrsp_in_ready;
  logic                        evt_in_ready;
  xrsp_entry_t                 xrsp_push;
  hnv_event_t                  evt_push;
  logic                        xrsp_valid;
  xrsp_entry_t                 xrsp_out;
  logic                        xrsp_taken;
  logic                        closed_in_ready;
  hnv_ctx_ev_t                 closed_push;
  logic        [OutCountW-1:0] unused_closed_count;
  logic        [OutCountW-1:0] unused_xrsp_count;
  logic        [OutCountW-1:0] unused_evt_count;

  // an answer may need both queues, so both must have room
  assign answer_room = xrsp_in_ready && evt_in_ready;
  assign answer_req  = {done_valid, fail_valid} & {2{answer_room}};

  hnv_rr_arb #(
      .N(2)
  ) u_answer_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (answer_req),
      .gnt_o    (answer_gnt),
      .gnt_idx_o(answer_idx),
      .advance_i(|answer_gnt)
  );

  assign fail_taken = answer_gnt[0];
  assign done_taken = answer_gnt[1];
  assign answer = answer_idx ? done_answer : fail_answer;

  always_comb begin
    xrsp_push.rsp.tag = answer.tag;
    xrsp_push.rsp.status = answer.status;
    xrsp_push.counted = answer_gnt[1];
    evt_push.arg = 24'(answer.tag);
    if (answer.firmware) begin
      evt_push.code = EvtXferDone;
      evt_push.arg[17:16] = answer.status;
    end else begin
      evt_push.code = answer.no_desc ? EvtDescNotReady : EvtBackendBreach;
    end
  end

  hnv_fifo #(
      .T    (xrsp_entry_t),
      .Depth(OutDepth)
  ) u_xrsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (|answer_gnt && !answer.firmware),
      .in_ready_o (xrsp_in_ready),
      .in_data_i  (xrsp_push),
      .out_valid_o(xrsp_valid),
      .out_ready_i(xrsp_taken),
      .out_data_o (xrsp_out),
      .count_o    (unused_xrsp_count)
  );

  // Only a handshake fills the closed queue, so an offered response keeps its
  // room until it is taken.
  assign xrsp_taken = xrsp_valid && closed_in_ready && be_rsp_i.xrsp_ready;

  always_comb begin
    closed_push = '0;
    closed_push.tag = xrsp_out.rsp.tag;
    closed_push.op = CtxEvXferDone;
    closed_push.xfer_status = xrsp_out.rsp.status;
  end

  hnv_fifo #(
      .T    (hnv_ctx_ev_t),
      .Depth(OutDepth)
  ) u_closed_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (xrsp_taken && xrsp_out.counted),
      .in_ready_o (closed_in_ready),
      .in_data_i  (closed_push),
      .out_valid_o(closed_valid),
      .out_ready_i(closed_pop),
      .out_data_o (closed_ev),
      .count_o    (unused_closed_count)
  );

  hnv_fifo #(
      .T    (hnv_event_t),
      .Depth(OutDepth)
  ) u_evt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (|answer_gnt && (answer.firmware || answer.breach)),
      .in_ready_o (evt_in_ready),
      .in_data_i  (evt_push),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o),
      .count_o    (unused_evt_count)
  );

  // A command already offered stays offered under a disable, because a valid
  // request is never withdrawn, and the back end answers it as aborted. Every
  // command not yet offered is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_offered_q <= 1'b0;
    end else begin
      cmd_offered_q <= be_req_o.cmd_valid && !be_rsp_i.cmd_ready && !reinit;
    end
  end

  assign cmd_drop = stop && !(be_req_o.cmd_valid && !be_rsp_i.cmd_ready);

  // BACK-END PORT

  always_comb begin
    be_req_o = '0;
    be_req_o.cmd_valid = cmd_out_valid && (!stop || cmd_offered_q);
    be_req_o.cmd = cmd_out;
    be_req_o.xrsp_valid = xrsp_valid && closed_in_ready;
    be_req_o.xrsp = xrsp_out.rsp;
    be_req_o.xreq_ready = intake_gnt[0];
    be_req_o.crsp_ready = prod_gnt[ProdCmdRsp];
    be_req_o.abort_all = stop;
  end

  assign fw_xfer_ready_o = intake_gnt[1];

  // IDLE

  assign idle_o = !tag_out_valid && !wait_valid && !cmd_out_valid && !hold_valid && !pend_valid
      && !done_valid && !xrsp_valid && !closed_valid && !evt_valid_o && !ev_valid_o;

  // ASSERTIONS

`ifndef SYNTHESIS
  // field responses always find a tag and room
  assert property (@(posedge clk_i) disable iff (!rst_ni) fld_rsp_valid_i |-> tag_out_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fld_rsp_valid_i && !stop |-> wait_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fld_handshake |-> tag_in_ready);

  // context answers never outnumber the transfers waiting for them
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_rsp_valid_i |-> result_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_count <= pend_count);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_valid && !pend_checked && result_valid |-> result.tag == pend_head.xfer.tag);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(prod_gnt));

  // held requests
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_req_o.cmd_valid && !be_rsp_i.cmd_ready && !reinit
      |=> (be_req_o.cmd_valid && $stable(
      be_req_o.cmd
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_req_o.xrsp_valid && !be_rsp_i.xrsp_ready && !reinit
      |=> be_req_o.xrsp_valid && $stable(
      be_req_o.xrsp
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_o && !ev_ready_i && !reinit |=> ev_valid_o && $stable(
      ev_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_valid_o && !xfer_ready_i && !reinit |=> xfer_valid_o && $stable(
      xfer_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_o && !evt_ready_i && !reinit |=> evt_valid_o && $stable(
      evt_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fld_req_valid_o && !fld_req_ready_i |=> fld_req_valid_o && $stable(
      fld_req_tag_o
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_req_o.xreq_ready |-> be_rsp_i.xreq_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_req_o.crsp_ready |-> be_rsp_i.crsp_valid);

  // answers follow the transfers they may stand for
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit)
      fail_taken |-> flight_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit)
      flight_dec |-> flight_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni || reinit)
      flight_inc && !flight_dec |-> flight_q != '1);
`endif

endmodule
