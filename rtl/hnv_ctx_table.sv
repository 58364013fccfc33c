// Context RAMs, tag allocation and the context update pipeline.
module hnv_ctx_table
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  hnv_ctrl_t                                       ctrl_i,
    // tag allocation
    output logic                                            tag_valid_o,
    output logic            [           TagW-1:0]           tag_o,
    input  logic                                            tag_ready_i,
    // new contexts from the parser
    input  logic                                            ctx_new_valid_i,
    input  hnv_ctx_new_t                                    ctx_new_i,
    output logic                                            ctx_new_ready_o,
    // field reads
    input  logic            [NumFieldClients-1:0]           fld_req_valid_i,
    input  logic            [NumFieldClients-1:0][TagW-1:0] fld_req_tag_i,
    output logic            [NumFieldClients-1:0]           fld_req_ready_o,
    output logic            [NumFieldClients-1:0]           fld_rsp_valid_o,
    output hnv_ctx_fields_t                                 fld_rsp_o,
    // state events
    input  logic            [      NumCtxSrc-1:0]           ev_valid_i,
    input  hnv_ctx_ev_t     [      NumCtxSrc-1:0]           ev_i,
    output logic            [      NumCtxSrc-1:0]           ev_ready_o,
    output logic            [      NumCtxSrc-1:0]           ev_rsp_valid_o,
    output hnv_ctx_ev_rsp_t                                 ev_rsp_o,
    // hardware commands to the descriptor prefetch
    output logic                                            hw_cmd_valid_o,
    output logic            [           TagW-1:0]           hw_cmd_tag_o,
    input  logic                                            hw_cmd_ready_i,
    // data phase ends
    output logic                                            data_done_valid_o,
    output logic            [           TagW-1:0]           data_done_tag_o,
    input  logic                                            data_done_ready_i,
    // completions
    output logic                                            cpl_valid_o,
    output hnv_cpl_req_t                                    cpl_o,
    input  logic                                            cpl_ready_i,
    input  logic                                            cqe_done_valid_i,
    input  hnv_cqe_done_t                                   cqe_done_i,
    output logic                                            ctx_free_valid_o,
    output hnv_pool_e                                       ctx_free_pool_o,
    // per-SQ command counts
    input  logic                                            sq_count_inc_valid_i,
    input  hnv_sq_adv_t                                     sq_count_inc_i,
    input  logic                                            sq_count_dec_valid_i,
    input  hnv_sq_adv_t                                     sq_count_dec_i,
    output logic            [   NumQueuesMax-1:0]           sq_idle_o,
    output logic                                            idle_o
);

  localparam int unsigned CountW = $clog2(Cfg.num_ctx + 1);
  localparam int unsigned ClientW = $clog2(NumFieldClients);
  // The SQ, CID, pool and routing of a command live in the state RAM, and no
  // field reader uses them, so the fields RAM leaves them out and they read
  // as zero.
  typedef struct packed {
    logic [7:0]          opcode;
    logic [NsIdxW-1:0]   ns_index;
    logic [63:0]         slba;
    logic [15:0]         nlb;
    logic                fua;
    logic                lba_4k;
    hnv_psdt_e           psdt;
    hnv_dptr_t           dptr;
    logic [XferLenW-1:0] data_len;
    logic                to_device;
  } stored_fields_t;

  localparam int unsigned FieldsW = $bits(stored_fields_t);
  localparam int unsigned HwCountW = $clog2(Cfg.num_ctx + 1);
  localparam int unsigned AddrW = $clog2(Cfg.num_ctx);

  logic reinit;
  logic unused_ctrl;

  assign reinit = ctrl_i.reinit;
  assign unused_ctrl = ctrl_i.enabled ^ ctrl_i.stop;

  // TAG ALLOCATION

  logic                   free_valid_q;
  logic      [  TagW-1:0] free_tag_q;
  hnv_pool_e              free_pool_q;
  logic      [  QidW-1:0] free_sqid_q;
  logic      [CountW-1:0] fresh_count;

  hnv_tag_alloc #(
      .NumTags(Cfg.num_ctx)
  ) u_tag_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reinit_i     (reinit),
      .tag_valid_o  (tag_valid_o),
      .tag_o        (tag_o),
      .tag_ready_i  (tag_ready_i),
      .free_valid_i (free_valid_q),
      .free_tag_i   (free_tag_q),
      .fresh_count_o(fresh_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else if (reinit) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= cqe_done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cqe_done_valid_i) begin
      free_tag_q  <= cqe_done_i.tag;
      free_pool_q <= cqe_done_i.pool;
      free_sqid_q <= cqe_done_i.sqid;
    end
  end

  assign ctx_free_valid_o = free_valid_q;
  assign ctx_free_pool_o  = free_pool_q;

  // NEW CONTEXTS

  logic                init_ready;
  logic                hw_in_ready;
  logic [HwCountW-1:0] hw_count;
  logic                new_is_hw;
  logic                new_room;
  logic                init_valid;
  logic                new_accept;

  // Only a hardware command needs a place in the prefetch FIFO, and that FIFO
  // has one for every context. A hardware command therefore never holds the
  // parser, and the routed commands parsed after it, while the back end takes
  // no command requests.
  assign new_is_hw = ctx_new_i.route == RouteHw;
  assign new_room = hw_in_ready || !new_is_hw;
  assign init_valid = ctx_new_valid_i && new_room;
  assign ctx_new_ready_o = new_room && init_ready;
  assign new_accept = ctx_new_valid_i && ctx_new_ready_o;

  // The tag reaches the prefetch a cycle or more after the fields write, so
  // its first field read always sees the new word.
  hnv_fifo_ram #(
      .T    (logic [TagW-1:0]),
      .Depth(Cfg.num_ctx)
  ) u_hw_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit),
      .in_valid_i (new_accept && new_is_hw),
      .in_ready_o (hw_in_ready),
      .in_data_i  (ctx_new_i.tag),
      .out_valid_o(hw_cmd_valid_o),
      .out_ready_i(hw_cmd_ready_i),
      .out_data_o (hw_cmd_tag_o),
      .count_o    (hw_count)
  );

  // FIELDS RAM

  logic           [NumFieldClients-1:0] client_req;
  logic           [NumFieldClients-1:0] client_gnt;
  logic           [        ClientW-1:0] client_idx;
  logic                                 field_read;
  logic           [NumFieldClients-1:0] rsp_stage1;
  logic           [NumFieldClients-1:0] rsp_stage2;
  stored_fields_t                       field_wdata;
  stored_fields_t                       field_rdata;

  // parser writes win the port
  assign client_req = fld_req_valid_i & {NumFieldClients{!new_accept}};

  hnv_rr_arb #(
      .N(NumFieldClients)
  ) u_field_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (client_req),
      .gnt_o    (client_gnt),
      .gnt_idx_o(client_idx),
      .advance_i(|client_gnt)
  );

  assign fld_req_ready_o = client_gnt;
  assign field_read = |client_gnt;

  always_comb begin
    field_wdata.opcode    = ctx_new_i.fields.opcode;
    field_wdata.ns_index  = ctx_new_i.fields.ns_index;
    field_wdata.slba      = ctx_new_i.fields.slba;
    field_wdata.nlb       = ctx_new_i.fields.nlb;
    field_wdata.fua       = ctx_new_i.fields.fua;
    field_wdata.lba_4k    = ctx_new_i.fields.lba_4k;
    field_wdata.psdt      = ctx_new_i.fields.psdt;
    field_wdata.dptr      = ctx_new_i.fields.dptr;
    field_wdata.data_len  = ctx_new_i.fields.data_len;
    field_wdata.to_device = ctx_new_i.fields.to_device;
  end

  hnv_ram_sp #(
      .Depth(Cfg.num_ctx),
      .Width(FieldsW)
  ) u_fields_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (new_accept || field_read),
      .we_i   (new_accept),
      .addr_i (new_accept ? ctx_new_i.tag[AddrW-1:0] : fld_req_tag_i[client_idx][AddrW-1:0]),
      .wdata_i(field_wdata),
      .rdata_o(field_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_stage1 <= '0;
      rsp_stage2 <= '0;
    end else if (reinit) begin
      rsp_stage1 <= '0;
      rsp_stage2 <= '0;
    end else begin
      rsp_stage1 <= client_gnt;
      rsp_stage2 <= rsp_stage1;
    end
  end

  assign fld_rsp_valid_o = rsp_stage2;
  always_comb begin
    fld_rsp_o           = '0;
    fld_rsp_o.opcode    = field_rdata.opcode;
    fld_rsp_o.ns_index  = field_rdata.ns_index;
    fld_rsp_o.slba      = field_rdata.slba;
    fld_rsp_o.nlb       = field_rdata.nlb;
    fld_rsp_o.fua       = field_rdata.fua;
    fld_rsp_o.lba_4k    = field_rdata.lba_4k;
    fld_rsp_o.psdt      = field_rdata.psdt;
    fld_rsp_o.dptr      = field_rdata.dptr;
    fld_rsp_o.data_len  = field_rdata.data_len;
    fld_rsp_o.to_device = field_rdata.to_device;
  end

  // UPDATE PIPELINE

  logic update_idle;

  hnv_ctx_update #(
      .Cfg(Cfg)
  ) u_update (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reinit_i         (reinit),
      .fresh_count_i    (fresh_count),
      .init_valid_i     (init_valid),
      .init_ready_o     (init_ready),
      .init_tag_i       (ctx_new_i.tag),
      .init_route_i     (ctx_new_i.route),
      .init_status_i    (ctx_new_i.status),
      .init_data_len_i  (ctx_new_i.fields.data_len),
      .init_sqid_i      (ctx_new_i.fields.sqid),
      .init_cid_i       (ctx_new_i.fields.cid),
      .init_pool_i      (ctx_new_i.fields.pool),
      .ev_valid_i       (ev_valid_i),
      .ev_i             (ev_i),
      .ev_ready_o       (ev_ready_o),
      .ev_rsp_valid_o   (ev_rsp_valid_o),
      .ev_rsp_o         (ev_rsp_o),
      .data_done_valid_o(data_done_valid_o),
      .data_done_tag_o  (data_done_tag_o),
      .data_done_ready_i(data_done_ready_i),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_o            (cpl_o),
      .cpl_ready_i      (cpl_ready_i),
      .idle_o           (update_idle)
  );

  // PER-SQ COUNTS

  logic                       inc_valid_q;
  hnv_sq_adv_t                inc_q;
  logic                       dec_valid_q;
  hnv_sq_adv_t                dec_q;
  logic        [SqCountW-1:0] sq_count    [Cfg.num_queues];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_valid_q <= 1'b0;
      dec_valid_q <= 1'b0;
    end else if (reinit) begin
      inc_valid_q <= 1'b0;
      dec_valid_q <= 1'b0;
    end else begin
      inc_valid_q <= sq_count_inc_valid_i;
      dec_valid_q <= sq_count_dec_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_count_inc_valid_i) begin
      inc_q <= sq_count_inc_i;
    end
    if (sq_count_dec_valid_i) begin
      dec_q <= sq_count_dec_i;
    end
  end

  for (genvar q = 0; q < Cfg.num_queues; q++) begin : g_sq_count
    logic [SqCountW-1:0] add;
    logic [SqCountW-1:0] sub;

    assign add = (inc_valid_q && inc_q.qid == QidW'(q)) ? SqCountW'(inc_q.count) : '0;
    assign sub = ((dec_valid_q && dec_q.qid == QidW'(q)) ? SqCountW'(dec_q.count) : '0)
        + SqCountW'(free_valid_q && free_sqid_q == QidW'(q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_count[q] <= '0;
      end else if (reinit) begin
        sq_count[q] <= '0;
      end else begin
        sq_count[q] <= sq_count[q] + add - sub;
      end
    end

    assign sq_idle_o[q] = sq_count[q] == '0;
  end

  for (genvar q = Cfg.num_queues; q < NumQueuesMax; q++) begin : g_sq_unused
    assign sq_idle_o[q] = 1'b1;
  end

  // IDLE

  assign idle_o = update_idle && hw_count == '0 && !(|rsp_stage1) && !(|rsp_stage2)
      && !free_valid_q && !inc_valid_q && !dec_valid_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumFieldClients; c++) begin : g_field_client_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fld_req_ready_o[c] |-> fld_req_valid_i[c]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(client_gnt));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_new_valid_i |-> CountW'(ctx_new_i.tag) < fresh_count);

  // only a hardware command needs FIFO room, and it always finds it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_new_valid_i && new_is_hw |-> hw_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_new_valid_i && !new_is_hw && init_ready |-> ctx_new_ready_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hw_cmd_valid_o && !hw_cmd_ready_i && !reinit |=> hw_cmd_valid_o && $stable(
      hw_cmd_tag_o
  ));

  for (genvar q = 0; q < Cfg.num_queues; q++) begin : g_sq_count_sva
    // no count goes below zero or past the number of contexts
    assert property (@(posedge clk_i) disable iff (!rst_ni) sq_count[q] <= SqCountW'(Cfg.num_ctx));
  end
`endif

endmodule
