// Formal harness for hnv_ctx_update that checks answers and one tracked context.
module hnv_formal_ctx_update
  import hnv_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        reinit_i,
    input logic                        fresh_step_i,       // allocator hands out a tag
    input logic        [     TagW-1:0] track_tag_i,        // held after reset
    input logic                        init_valid_i,
    input logic        [     TagW-1:0] init_tag_i,
    input hnv_route_e                  init_route_i,
    input hnv_status_t                 init_status_i,
    input logic        [ XferLenW-1:0] init_data_len_i,
    input logic        [NumCtxSrc-1:0] ev_valid_i,
    input hnv_ctx_ev_t [NumCtxSrc-1:0] ev_i,
    input logic                        data_done_ready_i,
    input logic                        cpl_ready_i
);

  localparam int unsigned CountW = $clog2(NumCtx + 1);
  localparam int unsigned SrcW = $clog2(NumCtxSrc);
  localparam int unsigned Latency = 3;  // acceptance to write-back and answer
  localparam int unsigned StateLsb = $bits(hnv_pool_e) + 16 + QidW + XferLenW;

  function automatic hnv_cfg_t small_cfg();
    hnv_cfg_t cfg;
    cfg = HnvDefaultCfg;
    cfg.num_ctx = NumCtx;
    return cfg;
  endfunction

  localparam hnv_cfg_t Cfg = small_cfg();

  // TAG ALLOCATOR
  logic [CountW-1:0] fresh_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_count <= '0;
    end else if (reinit_i) begin
      fresh_count <= '0;
    end else if (fresh_step_i && 32'(fresh_count) < NumCtx) begin
      fresh_count <= fresh_count + 1'b1;
    end
  end

  // UNIT
  logic                            init_ready;
  logic            [NumCtxSrc-1:0] ev_ready;
  logic            [NumCtxSrc-1:0] rsp_valid;
  hnv_ctx_ev_rsp_t                 rsp;
  logic                            data_done_valid;
  logic            [     TagW-1:0] data_done_tag;
  logic                            cpl_valid;
  hnv_cpl_req_t                    cpl;
  logic                            idle;

  hnv_ctx_update #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reinit_i         (reinit_i),
      .fresh_count_i    (fresh_count),
      .init_valid_i     (init_valid_i),
      .init_ready_o     (init_ready),
      .init_tag_i       (init_tag_i),
      .init_route_i     (init_route_i),
      .init_status_i    (init_status_i),
      .init_data_len_i  (init_data_len_i),
      .init_sqid_i      ('0),
      .init_cid_i       ('0),
      .init_pool_i      (PoolNormal),
      .ev_valid_i       (ev_valid_i),
      .ev_i             (ev_i),
      .ev_ready_o       (ev_ready),
      .ev_rsp_valid_o   (rsp_valid),
      .ev_rsp_o         (rsp),
      .data_done_valid_o(data_done_valid),
      .data_done_tag_o  (data_done_tag),
      .data_done_ready_i(data_done_ready_i),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .cpl_ready_i      (cpl_ready_i),
      .idle_o           (idle)
  );

  // ACCEPTED EVENTS
  // Each accepted init or event is delayed by the documented latency and
  // lined up with the write-back of the unit.
  typedef struct packed {
    logic            valid;
    logic [TagW-1:0] tag;
    hnv_ctx_ev_e     op;
    logic [SrcW-1:0] src;
    logic            firmware;
  } accepted_t;

  accepted_t accepted;
  accepted_t delayed  [Latency];

  always_comb begin
    accepted = '0;
    if (init_valid_i && init_ready) begin
      accepted.valid = 1'b1;
      accepted.tag   = init_tag_i;
      accepted.op    = CtxEvInit;
    end
    for (int unsigned src = 0; src < NumCtxSrc; src++) begin
      if (ev_valid_i[src] && ev_ready[src]) begin
        accepted.valid = 1'b1;
        accepted.tag   = ev_i[src].tag;
        accepted.op    = ev_i[src].op;
        accepted.src   = SrcW'(src);
        accepted.firmware = ev_i[src].firmware;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < Latency; stage++) begin
        delayed[stage].valid <= 1'b0;
      end
    end else if (reinit_i) begin
      for (int unsigned stage = 0; stage < Latency; stage++) begin
        delayed[stage].valid <= 1'b0;
      end
    end else begin
      delayed[0] <= accepted;
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        delayed[stage] <= delayed[stage-1];
      end
    end
  end

  accepted_t written;
  logic      answer_due;

  assign written    = delayed[Latency-1];
  assign answer_due = written.valid && written.op == CtxEvXferStart;

  // TRACKED CONTEXT
  // The reference starts at the init of the tracked tag and follows every
  // event on it in acceptance order. Opens are taken from the answers.
  logic       tracked;
  logic       ref_valid;
  logic [7:0] ref_open;
  logic       ref_desc_ready;
  logic       next_valid;
  logic [7:0] next_open;
  logic       next_desc_ready;

  assign tracked = written.valid && written.tag == track_tag_i;

  always_comb begin
    next_valid      = ref_valid;
    next_open       = ref_open;
    next_desc_ready = ref_desc_ready;
    if (tracked) begin
      unique case (written.op)
        CtxEvInit: begin
          next_valid      = 1'b1;
          next_open       = '0;
          next_desc_ready = 1'b0;
        end
        CtxEvDescReady: next_desc_ready = 1'b1;
        CtxEvXferStart: begin
          if (rsp.ok) begin
            next_open = ref_open + 1'b1;
          end
        end
        CtxEvXferDone: begin
          if (ref_open != '0) begin
            next_open = ref_open - 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid      <= 1'b0;
      ref_open       <= '0;
      ref_desc_ready <= 1'b0;
    end else if (reinit_i) begin
      ref_valid <= 1'b0;
    end else begin
      ref_valid      <= next_valid;
      ref_open       <= next_open;
      ref_desc_ready <= next_desc_ready;
    end
  end

  // UNIT STATE
  hnv_ctx_state_t written_state;
  hnv_ctx_state_t stored_state;
  logic           known;

  assign written_state = u_dut.s3_entry.state;
  assign stored_state = hnv_ctx_state_t'(
      u_dut.u_state_ram.g_row[0].g_column[0].u_tile.g_array.mem[track_tag_i[$clog2(
      NumCtx
  )-1:0]][StateLsb+:$bits(
      hnv_ctx_state_t
  )]);
  assign known = 32'(track_tag_i) < 32'(fresh_count);

  // PROPERTIES
  a_write_back_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.s3_valid == written.valid && (!written.valid || u_dut.s3_tag == written.tag));

  a_answer_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid == (answer_due ? NumCtxSrc'(1) << written.src : '0));

  a_answer_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !answer_due || rsp.tag == written.tag);

  a_answer_desc_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(answer_due && tracked && ref_valid) || rsp.desc_ready == ref_desc_ready);

  a_open_needs_desc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(answer_due && tracked && ref_valid && rsp.ok) || ref_desc_ready);

  a_open_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracked && next_valid) || written_state.open_xfers == next_open);

  a_finish_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_dut.s3_valid && u_dut.s3_finish && tracked && next_valid) || next_open == '0);

  a_parsed_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ref_valid || stored_state.phase != CtxParsed || ref_open == '0);

  a_routed_open_from_firmware :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(answer_due && rsp.ok && written_state.phase == CtxFirmware) || written.firmware);

  a_fresh_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fresh_count) <= NumCtx);

  a_tracked_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ref_valid || known);

  a_stored_open_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ref_valid || stored_state.open_xfers == ref_open);

  a_stored_desc_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ref_valid || stored_state.desc_ready == ref_desc_ready);

  // INPUT PROTOCOL
  // An offered event is held, unchanged, until it is taken or the unit is
  // reinitialized.
  logic        [NumCtxSrc-1:0] ev_waiting;
  hnv_ctx_ev_t [NumCtxSrc-1:0] ev_offered;
  logic        [     TagW-1:0] track_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_waiting <= '0;
    end else begin
      ev_waiting <= ev_valid_i & ~ev_ready & {NumCtxSrc{!reinit_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    ev_offered  <= ev_i;
    track_tag_q <= track_tag_i;
  end

  for (genvar src = 0; src < NumCtxSrc; src++) begin : g_src
    m_ev_held :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !ev_waiting[src] || (ev_valid_i[src] && ev_i[src] == ev_offered[src]));

    m_ev_legal :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !ev_valid_i[src] || (32'(ev_i[src].tag) < NumCtx && ev_i[src].op != CtxEvInit
        && ev_i[src].op <= CtxEvAbort));
  end

  m_init_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !init_valid_i || (32'(init_tag_i) < 32'(fresh_count) && init_route_i <= RouteError));

  m_track_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      32'(track_tag_i) < NumCtx && track_tag_i == track_tag_q);

  // FORMAL RESET
  // The solver starts from any state, so the first cycle is held in reset.
`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end
`endif

endmodule
