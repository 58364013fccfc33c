// PRP list and SGL prefetch into the descriptor pool.
module hnv_desc_fetch
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  hnv_ctrl_t                   ctrl_i,
    // commands
    input  logic                        hw_cmd_valid_i,
    input  logic            [ TagW-1:0] hw_cmd_tag_i,
    output logic                        hw_cmd_ready_o,
    input  logic                        fw_fetch_valid_i,
    input  hnv_fw_fetch_t               fw_fetch_i,
    output logic                        fw_fetch_ready_o,
    // context fields
    output logic                        fld_req_valid_o,
    output logic            [ TagW-1:0] fld_req_tag_o,
    input  logic                        fld_req_ready_i,
    input  logic                        fld_rsp_valid_i,
    input  hnv_ctx_fields_t             fld_rsp_i,
    // host reads on the descriptor ID
    output logic                        ar_valid_o,
    output hnv_host_ax_t                ar_o,
    input  logic                        ar_ready_i,
    input  logic                        r_valid_i,
    input  hnv_host_r_t                 r_i,
    output logic                        r_ready_o,
    // commands with descriptors ready, to the dispatcher
    output logic                        ready_valid_o,
    output logic            [ TagW-1:0] ready_tag_o,
    input  logic                        ready_ready_i,
    // context events
    output logic                        ev_valid_o,
    output hnv_ctx_ev_t                 ev_o,
    input  logic                        ev_ready_i,
    // pool release
    input  logic                        data_done_valid_i,
    input  logic            [ TagW-1:0] data_done_tag_i,
    output logic                        data_done_ready_o,
    // descriptor reads from the walker
    input  logic                        desc_rd_valid_i,
    input  hnv_desc_rd_t                desc_rd_i,
    output logic                        desc_rd_ready_o,
    output logic                        desc_rsp_valid_o,
    output logic            [DescW-1:0] desc_rsp_o,
    // firmware event
    output logic                        evt_valid_o,
    output hnv_event_t                  evt_o,
    input  logic                        evt_ready_i,
    output logic                        idle_o
);

  localparam int unsigned Chunks = Cfg.pool_chunks;
  localparam int unsigned ChunkW = $clog2(Chunks);
  localparam int unsigned RowsPerChunk = DataBlockBytes / (PoolRowW / 8);
  localparam int unsigned RowW = $clog2(RowsPerChunk);
  localparam int unsigned MapSlots = Cfg.sgl_desc_max * 16 / DataBlockBytes;
  localparam int unsigned SlotW = $clog2(MapSlots);
  localparam int unsigned CountW = $clog2(Chunks + 1);
  localparam int unsigned EntryCountW = DescIdxW + 1;
  localparam int unsigned PrpPerChunk = DataBlockBytes / 8;
  localparam int unsigned MaxListEntries = Cfg.mdts_bytes / Cfg.page_bytes;
  localparam int unsigned FrontDepth = 4;  // commands between intake and the queues
  localparam int unsigned DirectDepth = 8;
  localparam int unsigned ListDepth = Cfg.num_ctx;
  localparam int unsigned TotalW = XferLenW + 1;
  localparam int unsigned PagesW = TotalW - PageOffW + 1;
  localparam int unsigned FrontW = $clog2(FrontDepth + 1);
  localparam int unsigned DirectCountW = $clog2(DirectDepth + 1);
  localparam int unsigned ListCountW = $clog2(ListDepth + 1);

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic                fw;
    logic [XferLenW-1:0] len;
    logic                to_device;
  } intake_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            fw;
    hnv_status_t     status;
  } result_t;

  // The first SGL segment descriptor is kept as its address, its count and
  // the outcome of the checks on the bits that are dropped.
  typedef struct packed {
    logic [TagW-1:0]        tag;
    logic                   fw;
    logic                   sgl;
    logic                   to_device;
    logic [XferLenW-1:0]    len;
    logic [CountW-1:0]      chunks;
    logic [HostAddrW-1:0]   addr;             // PRP list pointer or segment address
    logic [EntryCountW-1:0] count;            // PRP list entries or segment descriptors
    logic                   seg_last;
    logic                   seg_subtype_bad;
    logic                   seg_length_odd;   // not a multiple of 16 bytes
    logic                   seg_length_over;  // bits above the count field
  } list_cmd_t;

  // INTAKE

  logic                       intake_free;
  logic                       intake_valid;
  intake_t                    intake_in;
  logic                       fw_turn_q;
  logic                       pick_fw;
  logic                       intake_load;
  logic                       intake_room;
  logic    [      FrontW-1:0] front_count_q;
  logic                       front_done;
  logic    [DirectCountW-1:0] direct_count;
  logic    [  ListCountW-1:0] list_count;
  logic    [      FrontW-1:0] pend_count;
  intake_t                    pend_head;
  logic                       start_sent_q;  // context told of the waiting firmware fetch
  logic                       fw_go;

  // The list queue has a place for every context, so only the direct queue
  // can hold the intake back.
  assign intake_room = (front_count_q != FrontW'(FrontDepth)) &&
      (32'(front_count_q) + 32'(direct_count) < DirectDepth);
  assign fw_go = fw_fetch_valid_i & start_sent_q;
  assign intake_load = intake_free & intake_room & (hw_cmd_valid_i | fw_go);
  assign pick_fw = fw_go & (!hw_cmd_valid_i | fw_turn_q);
  assign hw_cmd_ready_o = intake_load & !pick_fw;
  assign fw_fetch_ready_o = intake_load & pick_fw;

  always_comb begin
    intake_in = '0;
    if (pick_fw) begin
      intake_in.tag       = fw_fetch_i.tag;
      intake_in.fw        = 1'b1;
      intake_in.len       = fw_fetch_i.length;
      intake_in.to_device = fw_fetch_i.to_device;
    end else begin
      intake_in.tag = hw_cmd_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_turn_q     <= 1'b0;
      front_count_q <= '0;
    end else if (ctrl_i.reinit) begin
      fw_turn_q     <= 1'b0;
      front_count_q <= '0;
    end else begin
      if (intake_load) begin
        fw_turn_q <= !pick_fw;
      end
      front_count_q <= front_count_q + FrontW'(intake_load) - FrontW'(front_done);
    end
  end

  hnv_fld_stage #(
      .T    (intake_t),
      .Depth(FrontDepth)
  ) u_fld_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .free_o         (intake_free),
      .load_i         (intake_load),
      .data_i         (intake_in),
      .tag_i          (intake_in.tag),
      .held_o         (intake_valid),
      .fld_req_valid_o(fld_req_valid_o),
      .fld_req_tag_o  (fld_req_tag_o),
      .fld_req_ready_i(fld_req_ready_i),
      .fld_rsp_valid_i(fld_rsp_valid_i),
      .pend_head_o    (pend_head),
      .pend_count_o   (pend_count)
  );

  // CLASSIFY
  // The first stage forms the byte span from the PRP1 offset, the second
  // counts pages and picks the path.

  logic                     c1_valid_q;
  logic      [    TagW-1:0] c1_tag_q;
  logic                     c1_fw_q;
  logic                     c1_to_device_q;
  logic      [XferLenW-1:0] c1_len_q;
  hnv_psdt_e                c1_psdt_q;
  hnv_dptr_t                c1_dptr_q;
  logic                     c2_valid_q;
  logic      [    TagW-1:0] c2_tag_q;
  logic                     c2_fw_q;
  logic                     c2_to_device_q;
  logic      [XferLenW-1:0] c2_len_q;
  hnv_psdt_e                c2_psdt_q;
  hnv_dptr_t                c2_dptr_q;
  logic      [  TotalW-1:0] c2_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q     <= 1'b0;
      c1_tag_q       <= '0;
      c1_fw_q        <= 1'b0;
      c1_to_device_q <= 1'b0;
      c1_len_q       <= '0;
      c1_psdt_q      <= PsdtPrp;
      c1_dptr_q      <= '0;
      c2_valid_q     <= 1'b0;
      c2_tag_q       <= '0;
      c2_fw_q        <= 1'b0;
      c2_to_device_q <= 1'b0;
      c2_len_q       <= '0;
      c2_psdt_q      <= PsdtPrp;
      c2_dptr_q      <= '0;
      c2_total_q     <= '0;
    end else if (ctrl_i.reinit) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= fld_rsp_valid_i;
      if (fld_rsp_valid_i) begin
        c1_tag_q       <= pend_head.tag;
        c1_fw_q        <= pend_head.fw;
        c1_to_device_q <= pend_head.fw ? pend_head.to_device : fld_rsp_i.to_device;
        c1_len_q       <= pend_head.fw ? pend_head.len : fld_rsp_i.data_len;
        c1_psdt_q      <= fld_rsp_i.psdt;
        c1_dptr_q      <= fld_rsp_i.dptr;
      end
      c2_valid_q <= c1_valid_q;
      if (c1_valid_q) begin
        c2_tag_q       <= c1_tag_q;
        c2_fw_q        <= c1_fw_q;
        c2_to_device_q <= c1_to_device_q;
        c2_len_q       <= c1_len_q;
        c2_psdt_q      <= c1_psdt_q;
        c2_dptr_q      <= c1_dptr_q;
        c2_total_q     <= TotalW'(c1_dptr_q.prp1[PageOffW-1:0]) + TotalW'(c1_len_q);
      end
    end
  end

  logic                            c2_list;
  logic          [            7:0] c2_sc;
  logic          [     PagesW-1:0] c2_pages;
  logic          [EntryCountW-1:0] c2_entries;
  logic          [     CountW-1:0] c2_chunks;

  hnv_sgl_desc_t                   sgl1;

  assign sgl1 = hnv_sgl_desc_t'(c2_dptr_q);

  always_comb begin
    logic [PagesW-1:0] entries;
    c2_pages   = PagesW'(c2_total_q >> PageOffW) + PagesW'(c2_total_q[PageOffW-1:0] != '0);
    entries    = c2_pages - 1'b1;
    c2_entries = EntryCountW'(entries);
    c2_chunks  = CountW'((entries + PagesW'(PrpPerChunk - 1)) >> $clog2(PrpPerChunk));
    c2_list    = 1'b0;
    c2_sc      = ScSuccess;
    if (c2_len_q == '0) begin
      c2_sc = ScSuccess;
    end else if (c2_psdt_q == PsdtPrp) begin
      if (c2_dptr_q.prp1[1:0] != '0) begin
        c2_sc = ScPrpOffsetInvalid;
      end else if (c2_pages == PagesW'(2)) begin
        if (c2_dptr_q.prp2[PageOffW-1:0] != '0) begin
          c2_sc = ScPrpOffsetInvalid;
        end
      end else if (c2_pages > PagesW'(2)) begin
        if (c2_dptr_q.prp2[2:0] != '0) begin
          c2_sc = ScPrpOffsetInvalid;
        end else if (entries > PagesW'(MaxListEntries)) begin
          c2_sc = ScInvalidField;
        end else begin
          c2_list = 1'b1;
        end
      end
    end else if (c2_psdt_q == PsdtReserved) begin
      c2_sc = ScInvalidField;
    end else begin
      c2_chunks = CountW'(MapSlots);
      if (sgl1.sgl_type == SglSegment || sgl1.sgl_type == SglLastSegment) begin
        c2_list = 1'b1;
      end else if ((sgl1.sgl_type != SglDataBlock && sgl1.sgl_type != SglBitBucket) ||
                   sgl1.subtype != SglSubAddress ||
                   (sgl1.sgl_type == SglBitBucket && c2_to_device_q)) begin
        c2_sc = ScSglTypeInvalid;
      end else if (sgl1.length[1:0] != '0 ||
                   (sgl1.sgl_type == SglDataBlock && sgl1.address[1:0] != '0)) begin
        c2_sc = ScSglGranularity;
      end else if (sgl1.length < 32'(c2_len_q)) begin
        c2_sc = ScDataSglLength;
      end
    end
  end

  // QUEUES
  // Commands without a list wait in their own queue, so they pass commands
  // that wait for pool space. Every queued list command holds a context, so
  // a list queue of num_ctx entries never fills.

  result_t       direct_in;
  logic          direct_valid;
  logic          direct_ready;
  logic          list_ready;
  result_t       direct_head;
  logic          direct_pop;
  list_cmd_t     list_in;
  logic          list_valid;
  list_cmd_t     list_head;
  hnv_sgl_desc_t list_sgl1;
  logic          list_pop;

  always_comb begin
    direct_in         = '0;
    direct_in.tag     = c2_tag_q;
    direct_in.fw      = c2_fw_q;
    direct_in.status  = hnv_error_status(c2_sc);
    list_in           = '0;
    list_in.tag       = c2_tag_q;
    list_in.fw        = c2_fw_q;
    list_in.sgl       = c2_psdt_q != PsdtPrp;
    list_in.to_device = c2_to_device_q;
    list_in.len       = c2_len_q;
    list_in.chunks    = c2_chunks;
    if (c2_psdt_q == PsdtPrp) begin
      list_in.addr  = c2_dptr_q.prp2;
      list_in.count = c2_entries;
    end else begin
      list_in.addr            = sgl1.address;
      list_in.count           = sgl1.length[4+:EntryCountW];
      list_in.seg_last        = sgl1.sgl_type == SglLastSegment;
      list_in.seg_subtype_bad = sgl1.subtype != SglSubAddress;
      list_in.seg_length_odd  = sgl1.length[3:0] != '0;
      list_in.seg_length_over = sgl1.length[31:4+EntryCountW] != '0;
    end
  end

  // The rebuilt descriptor gives the walker checks the same outcome as the
  // one in the SQE.
  always_comb begin
    list_sgl1                        = '0;
    list_sgl1.address                = list_head.addr;
    list_sgl1.length[4+:EntryCountW] = list_head.count;
    list_sgl1.length[0]              = list_head.seg_length_odd;
    list_sgl1.length[4+EntryCountW]  = list_head.seg_length_over;
    list_sgl1.subtype                = list_head.seg_subtype_bad ? 4'hf : SglSubAddress;
    list_sgl1.sgl_type               = list_head.seg_last ? SglLastSegment : SglSegment;
  end

  assign front_done = c2_valid_q;

  hnv_fifo #(
      .T    (result_t),
      .Depth(DirectDepth)
  ) u_direct_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (c2_valid_q & !c2_list),
      .in_ready_o (direct_ready),
      .in_data_i  (direct_in),
      .out_valid_o(direct_valid),
      .out_ready_i(direct_pop),
      .out_data_o (direct_head),
      .count_o    (direct_count)
  );

  hnv_fifo_ram #(
      .T    (list_cmd_t),
      .Depth(ListDepth)
  ) u_list_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (c2_valid_q & c2_list),
      .in_ready_o (list_ready),
      .in_data_i  (list_in),
      .out_valid_o(list_valid),
      .out_ready_i(list_pop),
      .out_data_o (list_head),
      .count_o    (list_count)
  );

  // LIST FETCH AND POOL

  logic        [  CountW-1:0]             free_count;
  logic        [  CountW-1:0]             reserve;
  logic        [  CountW-1:0]             unreserve;
  logic                                   alloc;
  logic        [  ChunkW-1:0]             alloc_chunk;
  logic                                   row_we;
  logic        [  ChunkW-1:0]             row_chunk;
  logic        [    RowW-1:0]             row_index;
  logic        [PoolRowW-1:0]             row_data;
  logic                                   map_we;
  logic        [    TagW-1:0]             map_tag;
  logic                                   map_sgl;
  logic        [     SlotW:0]             map_count;
  logic        [MapSlots-1:0][ChunkW-1:0] map_chunks;
  logic                                   drop;
  logic        [     SlotW:0]             drop_count;
  logic        [MapSlots-1:0][ChunkW-1:0] drop_chunks;
  logic                                   list_done_valid;
  logic                                   list_done_ready;
  logic        [    TagW-1:0]             list_done_tag;
  logic                                   list_done_fw;
  hnv_status_t                            list_done_status;
  logic                                   list_idle;
  logic                                   pool_idle;

  hnv_desc_list #(
      .Cfg(Cfg)
  ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stop_i         (ctrl_i.stop),
      .reinit_i       (ctrl_i.reinit),
      .cmd_valid_i    (list_valid),
      .cmd_ready_o    (list_pop),
      .cmd_tag_i      (list_head.tag),
      .cmd_fw_i       (list_head.fw),
      .cmd_sgl_i      (list_head.sgl),
      .cmd_to_device_i(list_head.to_device),
      .cmd_len_i      (list_head.len),
      .cmd_chunks_i   (list_head.chunks),
      .cmd_list_i     (list_head.addr),
      .cmd_entries_i  (list_head.count),
      .cmd_sgl1_i     (list_sgl1),
      .free_count_i   (free_count),
      .reserve_o      (reserve),
      .unreserve_o    (unreserve),
      .alloc_o        (alloc),
      .alloc_chunk_i  (alloc_chunk),
      .row_we_o       (row_we),
      .row_chunk_o    (row_chunk),
      .row_index_o    (row_index),
      .row_data_o     (row_data),
      .map_we_o       (map_we),
      .map_tag_o      (map_tag),
      .map_sgl_o      (map_sgl),
      .map_count_o    (map_count),
      .map_chunks_o   (map_chunks),
      .drop_o         (drop),
      .drop_count_o   (drop_count),
      .drop_chunks_o  (drop_chunks),
      .ar_valid_o     (ar_valid_o),
      .ar_o           (ar_o),
      .ar_ready_i     (ar_ready_i),
      .r_valid_i      (r_valid_i),
      .r_i            (r_i),
      .r_ready_o      (r_ready_o),
      .done_valid_o   (list_done_valid),
      .done_ready_i   (list_done_ready),
      .done_tag_o     (list_done_tag),
      .done_fw_o      (list_done_fw),
      .done_status_o  (list_done_status),
      .idle_o         (list_idle)
  );

  hnv_desc_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reinit_i         (ctrl_i.reinit),
      .free_count_o     (free_count),
      .reserve_i        (reserve),
      .unreserve_i      (unreserve),
      .alloc_i          (alloc),
      .alloc_chunk_o    (alloc_chunk),
      .row_we_i         (row_we),
      .row_chunk_i      (row_chunk),
      .row_index_i      (row_index),
      .row_data_i       (row_data),
      .map_we_i         (map_we),
      .map_tag_i        (map_tag),
      .map_sgl_i        (map_sgl),
      .map_count_i      (map_count),
      .map_chunks_i     (map_chunks),
      .drop_i           (drop),
      .drop_count_i     (drop_count),
      .drop_chunks_i    (drop_chunks),
      .data_done_valid_i(data_done_valid_i),
      .data_done_tag_i  (data_done_tag_i),
      .data_done_ready_o(data_done_ready_o),
      .desc_rd_valid_i  (desc_rd_valid_i),
      .desc_rd_i        (desc_rd_i),
      .desc_rd_ready_o  (desc_rd_ready_o),
      .desc_rsp_valid_o (desc_rsp_valid_o),
      .desc_rsp_o       (desc_rsp_o),
      .idle_o           (pool_idle)
  );

  // RESULTS
  // The context event goes first. The dispatcher or firmware hears of the
  // command only after it, so the context already shows the descriptors
  // ready when the first transfer is checked.

  logic    start_req;
  logic    start_sel;
  logic    result_req;
  logic    result_held_q;  // result event shown and not yet taken
  logic    result_ready;
  logic    out_valid_q;
  result_t out_q;
  logic    out_ev_q;
  logic    out_next_q;  // ready push or firmware event still owed
  logic    out_ok;
  logic    out_last;
  logic    out_load;
  result_t out_in;

  assign out_ok = out_q.status.sc == ScSuccess;
  assign out_last = out_valid_q & (out_ev_q ? (result_ready & !out_next_q) :
      (out_q.fw ? evt_ready_i : ready_ready_i));
  assign out_load = (!out_valid_q | out_last) & (list_done_valid | direct_valid);
  assign list_done_ready = out_load;
  assign direct_pop = out_load & !list_done_valid;

  always_comb begin
    if (list_done_valid) begin
      out_in        = '0;
      out_in.tag    = list_done_tag;
      out_in.fw     = list_done_fw;
      out_in.status = list_done_status;
    end else begin
      out_in = direct_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
      out_ev_q    <= 1'b0;
      out_next_q  <= 1'b0;
    end else if (ctrl_i.reinit) begin
      out_valid_q <= 1'b0;
      out_ev_q    <= 1'b0;
      out_next_q  <= 1'b0;
    end else begin
      if (out_valid_q && out_ev_q && result_ready) begin
        out_ev_q <= 1'b0;
      end
      if (out_last) begin
        out_valid_q <= 1'b0;
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_q       <= out_in;
        out_ev_q    <= 1'b1;
        out_next_q  <= out_in.fw || out_in.status.sc == ScSuccess;
      end
    end
  end

  // FETCH START
  // A firmware fetch is announced to its context before the intake takes it,
  // so a firmware completion written after FwFetchCtrl reaches the context
  // after the announcement. The announcement waits while a result event is
  // shown, and a result waits while the announcement is shown.

  assign start_req = fw_fetch_valid_i & !start_sent_q;
  assign result_req = out_valid_q & out_ev_q;
  assign start_sel = start_req & !result_held_q;
  assign result_ready = ev_ready_i & !start_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_sent_q  <= 1'b0;
      result_held_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      start_sent_q  <= 1'b0;
      result_held_q <= 1'b0;
    end else begin
      if (start_sel && ev_ready_i) begin
        start_sent_q <= 1'b1;
      end else if (fw_fetch_ready_o) begin
        start_sent_q <= 1'b0;
      end
      result_held_q <= result_req & !start_sel & !ev_ready_i;
    end
  end

  always_comb begin
    ev_o = '0;
    if (start_sel) begin
      ev_o.tag = fw_fetch_i.tag;
      ev_o.op  = CtxEvFetchStart;
    end else begin
      ev_o.tag    = out_q.tag;
      ev_o.op     = out_ok ? CtxEvDescReady : CtxEvDescError;
      ev_o.status = out_ok ? '0 : out_q.status;
    end
    evt_o      = '0;
    evt_o.code = out_ok ? EvtFetchDone : EvtFetchError;
    evt_o.arg  = out_ok ? 24'(out_q.tag) : {out_q.status.sc, 16'(out_q.tag)};
  end

  assign ev_valid_o = start_sel | result_req;
  assign ready_valid_o = out_valid_q & !out_ev_q & out_next_q & !out_q.fw;
  assign ready_tag_o = out_q.tag;
  assign evt_valid_o = out_valid_q & !out_ev_q & out_next_q & out_q.fw;

  // Only the fields that steer the fetch are used here
  logic unused_fields;
  assign unused_fields = ^{fld_rsp_i, sgl1.reserved, ctrl_i.enabled};

  assign idle_o = !intake_valid & (front_count_q == '0) & !direct_valid & (list_count == '0) &
      list_idle & pool_idle & !out_valid_q & !start_sent_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  ev_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_o && !ev_ready_i |=> ev_valid_o && ev_o == $past(
      ev_o
  ));
  ready_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_o && !ready_ready_i |=> ready_valid_o && ready_tag_o == $past(
      ready_tag_o
  ));
  evt_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_o && !evt_ready_i |=> evt_valid_o && evt_o == $past(
      evt_o
  ));
  direct_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c2_valid_q && !c2_list |-> direct_ready);
  list_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c2_valid_q && c2_list |-> list_ready);
  pend_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fld_req_valid_o |-> pend_count < front_count_q);
  prp_chunks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && c2_list && c2_psdt_q == PsdtPrp |-> 32'(c2_chunks) <= MapSlots);
`endif

endmodule
