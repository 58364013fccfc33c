// Read-modify-write pipeline over the context state RAM.
module hnv_ctx_update
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    localparam int unsigned CountW = $clog2(Cfg.num_ctx + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            reinit_i,
    // tags handed out since reset
    input  logic            [   CountW-1:0] fresh_count_i,
    // new contexts
    input  logic                            init_valid_i,
    output logic                            init_ready_o,
    input  logic            [     TagW-1:0] init_tag_i,
    input  hnv_route_e                      init_route_i,
    input  hnv_status_t                     init_status_i,
    input  logic            [ XferLenW-1:0] init_data_len_i,
    input  logic            [     QidW-1:0] init_sqid_i,
    input  logic            [         15:0] init_cid_i,
    input  hnv_pool_e                       init_pool_i,
    // events
    input  logic            [NumCtxSrc-1:0] ev_valid_i,
    input  hnv_ctx_ev_t     [NumCtxSrc-1:0] ev_i,
    output logic            [NumCtxSrc-1:0] ev_ready_o,
    output logic            [NumCtxSrc-1:0] ev_rsp_valid_o,
    output hnv_ctx_ev_rsp_t                 ev_rsp_o,
    // data phase ends
    output logic                            data_done_valid_o,
    output logic            [     TagW-1:0] data_done_tag_o,
    input  logic                            data_done_ready_i,
    // completions
    output logic                            cpl_valid_o,
    output hnv_cpl_req_t                    cpl_o,
    input  logic                            cpl_ready_i,
    output logic                            idle_o
);

  localparam int unsigned SrcW = $clog2(NumCtxSrc);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned PipeEvents = 4;  // issue, s1, s2 and s3 can each push once
  localparam int unsigned EndW = XferLenW + 1;
  localparam int unsigned AddrW = $clog2(Cfg.num_ctx);

  // Stored word: the shared state plus the command facts the pipeline needs, so
  // that ends and completions never go back to the fields RAM.
  typedef struct packed {
    hnv_ctx_state_t      state;
    logic [XferLenW-1:0] data_len;
    logic [QidW-1:0]     sqid;
    logic [15:0]         cid;
    hnv_pool_e           pool;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef struct packed {
    logic [TagW-1:0]     tag;
    hnv_ctx_ev_e         op;
    logic [SrcW-1:0]     src;
    logic                firmware;
    logic [XferOffW-1:0] offset;
    logic [EndW-1:0]     xfer_end;     // offset plus length
    hnv_xfer_status_e    xfer_status;
    hnv_status_t         status;
    logic [31:0]         dw0;
    hnv_route_e          route;
    logic [XferLenW-1:0] data_len;
    logic [QidW-1:0]     sqid;
    logic [15:0]         cid;
    hnv_pool_e           pool;
  } stage_ev_t;

  // ISSUE

  logic                      out_room;
  logic      [NumCtxSrc-1:0] arb_req;
  logic      [NumCtxSrc-1:0] arb_gnt;
  logic      [     SrcW-1:0] arb_idx;
  logic                      issue_valid;
  stage_ev_t                 issue_ev;
  logic                      issue_read;

  logic      [OutCountW-1:0] cpl_count;
  logic      [OutCountW-1:0] done_count;

  logic                      s1_valid;
  stage_ev_t                 s1_ev;
  logic                      s2_valid;
  stage_ev_t                 s2_ev;
  logic                      s3_valid;
  logic      [     TagW-1:0] s3_tag;
  entry_t                    s3_entry;
  logic                      s4_valid;
  logic      [     TagW-1:0] s4_tag;
  entry_t                    s4_entry;
  entry_t                    s5_entry;

  assign out_room = (cpl_count <= OutCountW'(OutDepth - PipeEvents))
      && (done_count <= OutCountW'(OutDepth - PipeEvents));

  assign arb_req = ev_valid_i & {NumCtxSrc{out_room && !init_valid_i}};

  hnv_rr_arb #(
      .N(NumCtxSrc)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .advance_i(|arb_gnt)
  );

  assign init_ready_o = out_room;
  assign ev_ready_o   = arb_gnt;

  always_comb begin
    hnv_ctx_ev_t source;
    source   = ev_i[arb_idx];
    issue_ev = '0;
    if (init_valid_i) begin
      issue_ev.tag = init_tag_i;
      issue_ev.op = CtxEvInit;
      issue_ev.status = init_status_i;
      issue_ev.route = init_route_i;
      issue_ev.data_len = init_data_len_i;
      issue_ev.sqid = init_sqid_i;
      issue_ev.cid = init_cid_i;
      issue_ev.pool = init_pool_i;
    end else begin
      issue_ev.tag = source.tag;
      issue_ev.op = source.op;
      issue_ev.src = arb_idx;
      issue_ev.firmware = source.firmware;
      issue_ev.offset = source.offset;
      issue_ev.xfer_end = EndW'(source.offset) + EndW'(source.length);
      issue_ev.xfer_status = source.xfer_status;
      issue_ev.status = source.status;
      issue_ev.dw0 = source.dw0;
    end
  end

  assign issue_valid = (init_valid_i && out_room) || (|arb_gnt);

  // A read that meets the write-back of the same tag is skipped. The s5
  // forward supplies the word, and the RAM never sees a read-write collision.
  assign issue_read  = issue_valid && !init_valid_i && !(s3_valid && s3_tag == issue_ev.tag);

  // STATE RAM

  logic [EntryW-1:0] ram_rdata;

  hnv_ram_1r1w #(
      .Depth(Cfg.num_ctx),
      .Width(EntryW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s3_valid),
      .waddr_i(s3_tag[AddrW-1:0]),
      .wdata_i(s3_entry),
      .re_i   (issue_read),
      .raddr_i(issue_ev.tag[AddrW-1:0]),
      .rdata_o(ram_rdata)
  );

  // S1 READ IN FLIGHT

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
    end else if (reinit_i) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      s1_ev <= issue_ev;
    end
  end

  // Forward matches are taken one stage early so that s2 only selects.
  logic s1_known;
  logic s1_match3;
  logic s1_match4;
  logic s1_match5;

  // An Init takes no RAM word. The read register may not have been loaded
  // since reset, and in the netlist its X reached the new entry.
  assign s1_known  = s1_ev.op != CtxEvInit && CountW'(s1_ev.tag) < fresh_count_i;
  assign s1_match3 = s2_valid && s2_ev.tag == s1_ev.tag;
  assign s1_match4 = s3_valid && s3_tag == s1_ev.tag;
  assign s1_match5 = s4_valid && s4_tag == s1_ev.tag;

  // S2 MODIFY

  logic s2_known;
  logic s2_match3;
  logic s2_match4;
  logic s2_match5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid <= 1'b0;
    end else if (reinit_i) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_ev <= s1_ev;
      s2_known <= s1_known;
      s2_match3 <= s1_match3;
      s2_match4 <= s1_match4;
      s2_match5 <= s1_match5;
    end
  end

  function automatic logic is_error(input logic [2:0] sct, input logic [7:0] sc);
    return {sct, sc} != {SctGeneric, ScSuccess};
  endfunction

  entry_t      current;
  entry_t      updated;
  logic        xfer_ok;
  logic        finish;
  logic        late_release;
  hnv_status_t xfer_error;

  always_comb begin
    // newest result first
    if (s2_match3) begin
      current = s3_entry;
    end else if (s2_match4) begin
      current = s4_entry;
    end else if (s2_match5) begin
      current = s5_entry;
    end else if (s2_known) begin
      current = entry_t'(ram_rdata);
    end else begin
      current = '0;
    end

    unique case (s2_ev.xfer_status)
      XferBufErr: xfer_error = hnv_status(SctGeneric, ScInternalError);
      XferOk: xfer_error = '0;
      default: xfer_error = hnv_status(SctGeneric, ScDataTransferError);
    endcase

    updated = current;
    xfer_ok = 1'b0;
    finish = 1'b0;
    late_release = 1'b0;

    unique case (s2_ev.op)
      CtxEvInit: begin
        updated = '0;
        updated.data_len = s2_ev.data_len;
        updated.sqid = s2_ev.sqid;
        updated.cid = s2_ev.cid;
        updated.pool = s2_ev.pool;
        unique case (s2_ev.route)
          RouteFw: updated.state.phase = CtxFirmware;
          RouteError: begin
            updated.state.phase = CtxDataDone;
            updated.state.status = s2_ev.status;
            finish = 1'b1;
          end
          default: updated.state.phase = CtxParsed;
        endcase
      end

      // A routed command leaves CtxFwFetch on the fetch answer, so a firmware
      // completion that came first is held until then and the tag is not
      // reused under the fetch. An answer that finds the data phase already
      // ended still frees the pool chunks it filled.
      CtxEvFetchStart: begin
        if (current.state.phase == CtxFirmware) begin
          updated.state.phase = CtxFwFetch;
        end
      end

      CtxEvDescReady: begin
        updated.state.desc_ready = 1'b1;
        if (current.state.phase == CtxParsed) begin
          updated.state.phase = CtxReady;
        end
        if (current.state.phase == CtxFwFetch) begin
          updated.state.phase = CtxFirmware;
        end
        late_release = current.state.phase == CtxDataDone && !current.state.desc_ready;
      end

      // A routed command goes back to CtxFirmware, because firmware gets the
      // error from the prefetch and completes the command itself.
      CtxEvDescError: begin
        if (current.state.phase == CtxFwFetch) begin
          updated.state.phase = CtxFirmware;
        end
        if (current.state.phase == CtxParsed) begin
          updated.state.phase = CtxDataDone;
          if (!is_error(current.state.status.sct, current.state.status.sc)) begin
            updated.state.status = s2_ev.status;
          end
          finish = 1'b1;
        end
      end

      CtxEvCmdIssued: begin
        if (current.state.phase == CtxReady) begin
          updated.state.phase = CtxBackend;
        end
      end

      // A routed command has no data length from its SQE, so firmware keeps its
      // own transfers inside the length it asked the prefetch to cover. The back
      // end never had a command request for a routed tag, so only firmware may
      // start a transfer on one.
      CtxEvXferStart: begin
        xfer_ok = current.state.desc_ready
            && (current.state.phase == CtxBackend
                || (current.state.phase == CtxFirmware && s2_ev.firmware))
            && !current.state.cmd_rsp_seen
            && current.state.open_xfers != '1
            && XferLenW'(s2_ev.offset) == current.state.next_offset
            && (current.state.phase == CtxFirmware
                || s2_ev.xfer_end <= EndW'(current.data_len));
        if (xfer_ok) begin
          updated.state.open_xfers  = current.state.open_xfers + 1'b1;
          updated.state.next_offset = s2_ev.xfer_end[XferLenW-1:0];
        end
      end

      CtxEvXferDone: begin
        if (current.state.open_xfers != '0) begin
          updated.state.open_xfers = current.state.open_xfers - 1'b1;
        end
        if (s2_ev.xfer_status != XferOk && !is_error(
                current.state.status.sct, current.state.status.sc
            )) begin
          updated.state.status = xfer_error;
        end
      end

      CtxEvCmdRsp: begin
        if (current.state.phase == CtxBackend && !current.state.cmd_rsp_seen) begin
          updated.state.cmd_rsp_seen = 1'b1;
          if (is_error(
                  s2_ev.status.sct, s2_ev.status.sc
              ) && !is_error(
                  current.state.status.sct, current.state.status.sc
              )) begin
            updated.state.status = s2_ev.status;
          end
        end
      end

      CtxEvFwCpl: begin
        if ((current.state.phase == CtxFirmware || current.state.phase == CtxFwFetch)
            && !current.state.cmd_rsp_seen) begin
          updated.state.cmd_rsp_seen = 1'b1;
          updated.state.dw0 = s2_ev.dw0;
          if (is_error(
                  s2_ev.status.sct, s2_ev.status.sc
              ) && !is_error(
                  current.state.status.sct, current.state.status.sc
              )) begin
            updated.state.status = s2_ev.status;
          end
        end
      end

      CtxEvAbort: begin
        if (!is_error(current.state.status.sct, current.state.status.sc)) begin
          updated.state.status = s2_ev.status;
        end
      end

      default: begin
      end
    endcase

    // data phase end
    if ((updated.state.phase == CtxBackend || updated.state.phase == CtxFirmware)
        && updated.state.cmd_rsp_seen && updated.state.open_xfers == '0) begin
      updated.state.phase = CtxDataDone;
      finish = 1'b1;
    end
  end

  // S3 WRITE BACK AND OUTPUTS

  logic            s3_finish;
  logic            s3_release;
  logic            s3_answer;
  logic            s3_ok;
  logic            s3_desc_ready;
  logic [SrcW-1:0] s3_src;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else if (reinit_i) begin
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid) begin
      s3_tag <= s2_ev.tag;
      s3_entry <= updated;
      s3_src <= s2_ev.src;
      s3_finish <= finish;
      s3_release <= (finish && updated.state.desc_ready) || late_release;
      s3_answer <= s2_ev.op == CtxEvXferStart;
      s3_ok <= xfer_ok;
      s3_desc_ready <= current.state.desc_ready;
    end
    if (s3_valid) begin
      s4_tag   <= s3_tag;
      s4_entry <= s3_entry;
    end
    if (s4_valid) begin
      s5_entry <= s4_entry;
    end
  end

  always_comb begin
    ev_rsp_valid_o = '0;
    ev_rsp_valid_o[s3_src] = s3_valid && s3_answer;
  end

  assign ev_rsp_o.tag = s3_tag;
  assign ev_rsp_o.ok = s3_ok;
  assign ev_rsp_o.desc_ready = s3_desc_ready;

  hnv_cpl_req_t cpl_push;

  assign cpl_push.tag = s3_tag;
  assign cpl_push.sqid = s3_entry.sqid;
  assign cpl_push.cid = s3_entry.cid;
  assign cpl_push.status = s3_entry.state.status;
  assign cpl_push.dw0 = s3_entry.state.dw0;
  assign cpl_push.pool = s3_entry.pool;

  logic cpl_in_ready;
  logic done_in_ready;

  hnv_fifo #(
      .T    (hnv_cpl_req_t),
      .Depth(OutDepth)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit_i),
      .in_valid_i (s3_valid && s3_finish),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_push),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (cpl_count)
  );

  hnv_fifo #(
      .T    (logic [TagW-1:0]),
      .Depth(OutDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit_i),
      .in_valid_i (s3_valid && s3_release),
      .in_ready_o (done_in_ready),
      .in_data_i  (s3_tag),
      .out_valid_o(data_done_valid_o),
      .out_ready_i(data_done_ready_i),
      .out_data_o (data_done_tag_o),
      .count_o    (done_count)
  );

  assign idle_o = !s1_valid && !s2_valid && !s3_valid && !cpl_valid_o && !data_done_valid_o;

  // ASSERTIONS

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid && s3_finish |-> cpl_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid && s3_release |-> done_in_ready);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_gnt));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(init_valid_i && |ev_ready_o));

  // a context completes once, and never under a firmware fetch
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && updated.state.phase == CtxFwFetch |-> !finish);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && s2_ev.op != CtxEvInit && current.state.phase == CtxDataDone |-> !finish);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i && !reinit_i |=> cpl_valid_o && $stable(
      cpl_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_done_valid_o && !data_done_ready_i && !reinit_i
      |=> data_done_valid_o && $stable(
      data_done_tag_o
  ));
`endif

endmodule
