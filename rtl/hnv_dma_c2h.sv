// Device-to-host DMA: buffer reads, staging and host writes.
module hnv_dma_c2h
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hnv_ctrl_t     ctrl_i,
    // segments
    input  logic          seg_valid_i,
    input  hnv_seg_t      seg_i,
    output logic          seg_ready_o,
    // data buffer reads
    output logic          buf_ar_valid_o,
    output hnv_buf_ax_t   buf_ar_o,
    input  logic          buf_ar_ready_i,
    input  logic          buf_r_valid_i,
    input  hnv_buf_r_t    buf_r_i,
    output logic          buf_r_ready_o,
    // host writes
    output logic          aw_valid_o,
    output hnv_host_ax_t  aw_o,
    input  logic          aw_ready_i,
    output logic          w_valid_o,
    output hnv_host_w_t   w_o,
    input  logic          w_ready_i,
    input  logic          b_valid_i,
    input  hnv_host_b_t   b_i,
    output logic          b_ready_o,
    // transfer responses
    output logic          rsp_valid_o,
    output hnv_xfer_rsp_t rsp_o,
    input  logic          rsp_ready_i,
    output logic          idle_o
);

  localparam int unsigned TrackW = $clog2(Cfg.xfer_slots);
  localparam int unsigned StageSlots = Cfg.write_stage_slots;
  localparam int unsigned StageW = $clog2(StageSlots);
  localparam int unsigned RowsPerSlot = DataBlockBytes / BeatBytes;
  localparam int unsigned RowW = $clog2(RowsPerSlot);
  localparam int unsigned StageRowW = StageW + RowW;
  localparam int unsigned WriteIds = Cfg.host_writes_out;
  localparam int unsigned WriteIdW = $clog2(WriteIds);
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned BeatCountW = RowW + 1;
  localparam int unsigned ReqLenW = $clog2(DataBlockBytes) + 1;
  localparam int unsigned BlockW = $clog2(DataBlockBytes);
  localparam int unsigned SlotCountW = $clog2(StageSlots + 1);
  localparam int unsigned WordDepth = 4;  // W beats read ahead of the host
  localparam int unsigned WordCountW = $clog2(WordDepth + 1);
  localparam int unsigned WriteJobDepth = 4;
  localparam int unsigned NumDec = 3;
  localparam int unsigned DecArDrop = 0;
  localparam int unsigned DecAwDrop = 1;
  localparam int unsigned DecHostB = 2;

  typedef struct packed {
    logic [StageW-1:0]     stage;
    logic [RowW-1:0]       row_base;
    logic [BeatCountW-1:0] in_beats;
    logic [BeatCountW-1:0] out_beats;
    logic [LaneW-1:0]      shift;
    logic                  lag;
    logic [HostAddrW-1:0]  host_addr;
    logic [ReqLenW-1:0]    length;
    logic [TrackW-1:0]     xfer;
  } pending_t;

  typedef struct packed {
    logic [StageW-1:0]     stage;
    logic [RowW-1:0]       row_base;
    logic [BeatCountW-1:0] beats;
    logic [HostAddrW-1:0]  host_addr;
    logic [ReqLenW-1:0]    length;
    logic [TrackW-1:0]     xfer;
    logic                  buf_error;
  } staged_t;

  typedef struct packed {
    logic [StageW-1:0]     stage;
    logic [RowW-1:0]       row_base;
    logic [BeatCountW-1:0] beats;
    logic [LaneW-1:0]      first_lane;
    logic [LaneW-1:0]      last_lane;
  } write_job_t;

  typedef struct packed {
    logic [BufDataW-1:0] data;
    logic                error;
    logic                last;
  } buf_beat_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // SPLIT AND TRANSFER TRACKING
  logic                             req_valid;
  logic             [HostAddrW-1:0] req_host_addr;
  logic             [ BufAddrW-1:0] req_buf_addr;
  logic             [  ReqLenW-1:0] req_length;
  logic             [   TrackW-1:0] req_xfer;
  logic                             req_ready;
  logic             [   NumDec-1:0] dec_valid;
  logic             [   TrackW-1:0] dec_slot      [NumDec];
  hnv_xfer_status_e                 dec_status    [NumDec];

  hnv_dma_front #(
      .Cfg   (Cfg),
      .NumDec(NumDec)
  ) u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .seg_valid_i    (seg_valid_i),
      .seg_i          (seg_i),
      .seg_ready_o    (seg_ready_o),
      .req_valid_o    (req_valid),
      .req_host_addr_o(req_host_addr),
      .req_buf_addr_o (req_buf_addr),
      .req_length_o   (req_length),
      .req_slot_o     (req_xfer),
      .req_ready_i    (req_ready),
      .dec_valid_i    (dec_valid),
      .dec_slot_i     (dec_slot),
      .dec_status_i   (dec_status),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .rsp_ready_i    (rsp_ready_i),
      .idle_o         (idle_o)
  );

  // STAGING SLOTS
  logic                  stage_free;
  logic [    StageW-1:0] stage_pick;
  logic                  stage_take;
  logic                  stage_drop_release;
  logic [    StageW-1:0] stage_drop_slot;
  logic                  stage_read_release;
  logic [    StageW-1:0] stage_read_slot;
  logic [    StageW-1:0] stage_release_slot [2];
  logic [StageSlots-1:0] unused_stage_busy;

  assign stage_release_slot[0] = stage_drop_slot;
  assign stage_release_slot[1] = stage_read_slot;

  hnv_slot_pool #(
      .Slots     (StageSlots),
      .NumRelease(2)
  ) u_stage_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .free_o         (stage_free),
      .pick_o         (stage_pick),
      .take_i         (stage_take),
      .release_valid_i({stage_read_release, stage_drop_release}),
      .release_slot_i (stage_release_slot),
      .busy_o         (unused_stage_busy)
  );

  // BUFFER READ ISSUE
  logic     [     LaneW-1:0] req_buf_lane;
  logic     [     LaneW-1:0] req_host_lane;
  logic     [    BlockW-1:0] req_host_block;
  logic     [      BlockW:0] buf_end;
  logic     [    BlockW-1:0] host_end;
  logic     [BeatCountW-1:0] req_in_beats;
  logic     [BeatCountW-1:0] req_out_beats;
  logic                      pending_in_ready;
  pending_t                  pending_in;
  logic                      ar_free;

  assign req_buf_lane = req_buf_addr[LaneW-1:0];
  assign req_host_lane = req_host_addr[LaneW-1:0];
  assign req_host_block = req_host_addr[BlockW-1:0];
  assign buf_end = (BlockW + 1)'(req_buf_lane) + (BlockW + 1)'(req_length) - 1'b1;
  assign host_end = BlockW'(req_host_block + BlockW'(req_length) - 1'b1);
  assign req_in_beats = BeatCountW'(buf_end >> LaneW) + 1'b1;
  assign req_out_beats  = BeatCountW'(host_end >> LaneW)
      - BeatCountW'(req_host_block[BlockW-1:LaneW]) + 1'b1;

  always_comb begin
    pending_in           = '0;
    pending_in.stage     = stage_pick;
    pending_in.row_base  = req_host_block[BlockW-1:LaneW];
    pending_in.in_beats  = req_in_beats;
    pending_in.out_beats = req_out_beats;
    pending_in.shift     = req_buf_lane - req_host_lane;
    pending_in.lag       = req_buf_lane < req_host_lane;
    pending_in.host_addr = req_host_addr;
    pending_in.length    = req_length;
    pending_in.xfer      = req_xfer;
  end

  // Requests still queued at a stop are dropped, since no new buffer read may issue
  assign ar_free = !buf_ar_valid_o || buf_ar_ready_i;
  assign stage_take = req_valid && !ctrl_i.stop && stage_free && ar_free && pending_in_ready;
  assign req_ready = stage_take || ctrl_i.stop;

  assign dec_valid[DecArDrop] = req_valid && ctrl_i.stop;
  assign dec_slot[DecArDrop] = req_xfer;
  assign dec_status[DecArDrop] = XferAborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_ar_valid_o <= 1'b0;
    end else if (ctrl_i.reinit) begin
      buf_ar_valid_o <= 1'b0;
    end else if (stage_take) begin
      buf_ar_valid_o <= 1'b1;
    end else if (buf_ar_ready_i) begin
      buf_ar_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_ar_o <= '0;
    end else if (stage_take) begin
      buf_ar_o.id    <= '0;
      buf_ar_o.addr  <= {req_buf_addr[BufAddrW-1:LaneW], LaneW'(0)};
      buf_ar_o.len   <= 8'(req_in_beats - 1'b1);
      buf_ar_o.size  <= AxiSizeBeat;
      buf_ar_o.burst <= AxiBurstIncr;
    end
  end

  // BUFFER READ DATA
  logic                                  pending_valid;
  pending_t                              pending;
  logic                                  pending_pop;
  logic     [$clog2(StageSlots + 1)-1:0] pending_count;

  hnv_fifo #(
      .T    (pending_t),
      .Depth(StageSlots)
  ) u_pending_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (stage_take),
      .in_ready_o (pending_in_ready),
      .in_data_i  (pending_in),
      .out_valid_o(pending_valid),
      .out_ready_i(pending_pop),
      .out_data_o (pending),
      .count_o    (pending_count)
  );

  // BUFFER READ SKID
  // The skid is written only while the stop is set, and only in a flush cycle
  // of the shift, which ends a pending job while no new buffer read can start.
  // Skid entries plus pending jobs therefore never exceed the StageSlots jobs
  // pending at the stop, so every R beat of the drain finds room.
  buf_beat_t                  port_beat;
  buf_beat_t                  skid_beat;
  buf_beat_t                  shift_beat;
  logic                       skid_push;
  logic                       skid_in_ready;
  logic                       skid_valid;
  logic                       skid_pop;
  logic      [SlotCountW-1:0] skid_count;
  logic                       shift_in_valid;
  logic                       shift_in_ready;
  logic                       shift_take;

  assign port_beat.data = buf_r_i.data;
  assign port_beat.error = buf_r_i.resp[1];
  assign port_beat.last = buf_r_i.last;

  assign buf_r_ready_o = (shift_in_ready && !skid_valid) || (ctrl_i.stop && skid_in_ready);
  assign skid_push = buf_r_valid_i && buf_r_ready_o && (skid_valid || !shift_in_ready);
  assign skid_pop = skid_valid && shift_in_ready;

  hnv_fifo #(
      .T    (buf_beat_t),
      .Depth(StageSlots)
  ) u_skid_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (skid_push),
      .in_ready_o (skid_in_ready),
      .in_data_i  (port_beat),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_beat),
      .count_o    (skid_count)
  );

  assign shift_in_valid = skid_valid || buf_r_valid_i;
  assign shift_beat     = skid_valid ? skid_beat : port_beat;
  assign shift_take     = shift_in_valid && shift_in_ready;

  // LANE SHIFT
  logic                  fill_valid;
  logic [  BufDataW-1:0] fill_data;
  logic [BeatCountW-1:0] fill_index;
  logic                  fill_last;
  logic                  r_error_q;
  logic                  r_error;

  hnv_lane_shift #(
      .DataW (BufDataW),
      .CountW(BeatCountW)
  ) u_shift (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .job_valid_i    (pending_valid),
      .job_in_beats_i (pending.in_beats),
      .job_out_beats_i(pending.out_beats),
      .job_shift_i    (pending.shift),
      .job_lag_i      (pending.lag),
      .job_done_o     (pending_pop),
      .in_valid_i     (shift_in_valid),
      .in_data_i      (shift_beat.data),
      .in_ready_o     (shift_in_ready),
      .out_valid_o    (fill_valid),
      .out_data_o     (fill_data),
      .out_index_o    (fill_index),
      .out_last_o     (fill_last),
      .out_ready_i    (1'b1)
  );

  assign r_error = r_error_q || (shift_take && shift_beat.error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_error_q <= 1'b0;
    end else if (ctrl_i.reinit || pending_pop) begin
      r_error_q <= 1'b0;
    end else begin
      r_error_q <= r_error;
    end
  end

  // STAGING RAM
  logic                 fill_we_q;
  logic [StageRowW-1:0] fill_addr_q;
  logic [ BufDataW-1:0] fill_data_q;
  logic                 drain_re;
  logic [StageRowW-1:0] drain_addr;
  logic [HostDataW-1:0] drain_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_we_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      fill_we_q <= 1'b0;
    end else begin
      fill_we_q <= fill_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid) begin
      fill_addr_q <= {pending.stage, RowW'(pending.row_base + RowW'(fill_index))};
      fill_data_q <= fill_data;
    end
  end

  hnv_ram_1r1w #(
      .Depth(StageSlots * RowsPerSlot),
      .Width(HostDataW)
  ) u_stage_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (fill_we_q),
      .waddr_i(fill_addr_q),
      .wdata_i(fill_data_q),
      .re_i   (drain_re),
      .raddr_i(drain_addr),
      .rdata_o(drain_data)
  );

  // STAGED REQUESTS
  staged_t staged_in;
  staged_t staged;
  logic    staged_in_ready;
  logic [$clog2(StageSlots + 1)-1:0] staged_count;
  logic    staged_valid;
  logic    staged_pop;

  always_comb begin
    staged_in           = '0;
    staged_in.stage     = pending.stage;
    staged_in.row_base  = pending.row_base;
    staged_in.beats     = pending.out_beats;
    staged_in.host_addr = pending.host_addr;
    staged_in.length    = pending.length;
    staged_in.xfer      = pending.xfer;
    staged_in.buf_error = r_error;
  end

  hnv_fifo #(
      .T    (staged_t),
      .Depth(StageSlots)
  ) u_staged_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (pending_pop),
      .in_ready_o (staged_in_ready),
      .in_data_i  (staged_in),
      .out_valid_o(staged_valid),
      .out_ready_i(staged_pop),
      .out_data_o (staged),
      .count_o    (staged_count)
  );

  // WRITE IDS
  logic                aw_take;
  logic [WriteIds-1:0] id_busy;
  logic [  TrackW-1:0] id_xfer_q     [WriteIds];
  logic                id_free;
  logic [WriteIdW-1:0] id_pick;
  logic                b_valid_q;
  logic [WriteIdW-1:0] b_id_q;
  logic                b_error_q;
  logic [WriteIdW-1:0] b_release_slot[       1];

  assign b_release_slot[0] = b_id_q;

  hnv_slot_pool #(
      .Slots     (WriteIds),
      .NumRelease(1)
  ) u_id_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .free_o         (id_free),
      .pick_o         (id_pick),
      .take_i         (aw_take),
      .release_valid_i(b_valid_q),
      .release_slot_i (b_release_slot),
      .busy_o         (id_busy)
  );

  // HOST WRITE ISSUE
  // A request with a buffer read error, or one still staged at a stop, is
  // dropped here and never reaches the host.
  logic aw_free;
  logic staged_drop;
  logic write_job_in_ready;
  write_job_t write_job_in;
  logic [BlockW-1:0] staged_block;
  logic [BlockW-1:0] staged_end;

  assign aw_free = !aw_valid_o || aw_ready_i;
  assign staged_drop = staged_valid && (ctrl_i.stop || staged.buf_error);
  assign aw_take = staged_valid && !staged_drop && id_free && aw_free && write_job_in_ready;
  assign staged_pop = aw_take || staged_drop;

  assign stage_drop_release = staged_drop;
  assign stage_drop_slot = staged.stage;

  assign dec_valid[DecAwDrop] = staged_drop;
  assign dec_slot[DecAwDrop] = staged.xfer;
  assign dec_status[DecAwDrop] = staged.buf_error ? XferBufErr : XferAborted;

  assign staged_block = staged.host_addr[BlockW-1:0];
  assign staged_end = BlockW'(staged_block + BlockW'(staged.length) - 1'b1);

  always_comb begin
    write_job_in            = '0;
    write_job_in.stage      = staged.stage;
    write_job_in.row_base   = staged.row_base;
    write_job_in.beats      = staged.beats;
    write_job_in.first_lane = staged_block[LaneW-1:0];
    write_job_in.last_lane  = staged_end[LaneW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
    end else if (ctrl_i.reinit) begin
      aw_valid_o <= 1'b0;
    end else if (aw_take) begin
      aw_valid_o <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_o <= '0;
    end else if (aw_take) begin
      aw_o.id    <= HostIdW'(id_pick);
      aw_o.addr  <= {staged.host_addr[HostAddrW-1:LaneW], LaneW'(0)};
      aw_o.len   <= 8'(staged.beats - 1'b1);
      aw_o.size  <= AxiSizeBeat;
      aw_o.burst <= AxiBurstIncr;
      aw_o.cache <= '0;
      aw_o.prot  <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      id_xfer_q[id_pick] <= staged.xfer;
    end
  end

  // HOST WRITE DATA
  logic                                        write_job_valid;
  logic        [$clog2(WriteJobDepth + 1)-1:0] write_job_count;
  logic        [    $clog2(WordDepth + 1)-1:0] word_count;
  write_job_t                                  write_job;
  logic                                        write_job_pop;
  logic        [               BeatCountW-1:0] drain_row_q;
  logic        [               WordCountW-1:0] words_q;
  logic                                        drain_last;
  logic        [                HostStrbW-1:0] drain_strb;
  logic        [                          1:0] read_valid_q;
  logic        [                HostStrbW-1:0] read_strb_q     [2];
  logic        [                          1:0] read_last_q;
  logic                                        w_fire;
  logic                                        word_in_ready;
  hnv_host_w_t                                 word_in;

  hnv_fifo #(
      .T    (write_job_t),
      .Depth(WriteJobDepth)
  ) u_write_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (aw_take),
      .in_ready_o (write_job_in_ready),
      .in_data_i  (write_job_in),
      .out_valid_o(write_job_valid),
      .out_ready_i(write_job_pop),
      .out_data_o (write_job),
      .count_o    (write_job_count)
  );

  assign drain_re   = write_job_valid && (words_q < WordCountW'(WordDepth));
  assign drain_addr = {write_job.stage, RowW'(write_job.row_base + RowW'(drain_row_q))};
  assign drain_last = (drain_row_q == write_job.beats - 1'b1);
  assign write_job_pop   = drain_re && drain_last;

  assign stage_read_release = write_job_pop;
  assign stage_read_slot    = write_job.stage;

  always_comb begin
    drain_strb = '1;
    if (drain_row_q == '0) begin
      drain_strb = drain_strb & ({HostStrbW{1'b1}} << write_job.first_lane);
    end
    if (drain_last) begin
      drain_strb = drain_strb & ({HostStrbW{1'b1}} >> (LaneW'(BeatBytes - 1) - write_job.last_lane));
    end
  end

  assign w_fire = w_valid_o && w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_row_q  <= '0;
      words_q      <= '0;
      read_valid_q <= '0;
      read_last_q  <= '0;
    end else if (ctrl_i.reinit) begin
      drain_row_q  <= '0;
      words_q      <= '0;
      read_valid_q <= '0;
      read_last_q  <= '0;
    end else begin
      if (drain_re) begin
        drain_row_q <= drain_last ? '0 : drain_row_q + 1'b1;
      end
      words_q      <= words_q + WordCountW'(drain_re) - WordCountW'(w_fire);
      read_valid_q <= {read_valid_q[0], drain_re};
      read_last_q  <= {read_last_q[0], drain_last};
    end
  end

  always_ff @(posedge clk_i) begin
    read_strb_q[0] <= drain_strb;
    read_strb_q[1] <= read_strb_q[0];
  end

  assign word_in.data = drain_data;
  assign word_in.strb = read_strb_q[1];
  assign word_in.last = read_last_q[1];

  hnv_fifo #(
      .T    (hnv_host_w_t),
      .Depth(WordDepth)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (read_valid_q[1]),
      .in_ready_o (word_in_ready),
      .in_data_i  (word_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o),
      .count_o    (word_count)
  );

  // HOST WRITE RESPONSES
  assign b_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_valid_i && b_ready_o;
      if (b_valid_i) begin
        b_id_q    <= WriteIdW'(b_i.id);
        b_error_q <= b_i.resp[1];
      end
    end
  end

  assign dec_valid[DecHostB]  = b_valid_q;
  assign dec_slot[DecHostB]   = id_xfer_q[b_id_q];
  assign dec_status[DecHostB] = b_error_q ? XferHostErr : XferOk;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.enabled, buf_r_i.id, shift_beat.last, b_i.id, b_i.resp[0],
                           buf_r_i.resp[0], fill_last, fill_index[RowW], staged_end[BlockW-1:LaneW],
                           pending_count, staged_count, write_job_count, word_count, skid_count};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_buf_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      buf_ar_valid_o && !buf_ar_ready_i |=> buf_ar_valid_o && $stable(
      buf_ar_o
  ));

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  a_no_request_at_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      ctrl_i.stop |-> !stage_take && !aw_take);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      buf_r_valid_i |-> pending_valid);

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      shift_take |-> shift_beat.last == (u_shift.in_count_q == pending.in_beats - 1'b1));

  a_skid_at_stop_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      skid_push |-> ctrl_i.stop);

  a_skid_never_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      ctrl_i.stop && buf_r_valid_i |-> buf_r_ready_o && skid_in_ready);

  a_skid_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      (SlotCountW + 1)'(skid_count) + (SlotCountW + 1)'(pending_count) <= (SlotCountW + 1)'(StageSlots));

  a_staged_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      pending_pop |-> staged_in_ready);

  a_word_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      read_valid_q[1] |-> word_in_ready);

  a_b_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      b_valid_i |-> b_i.id < HostIdW'(WriteIds) && id_busy[WriteIdW'(b_i.id)]);

  a_block_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      stage_take |-> {1'b0, req_host_block} + (BlockW + 1)'(req_length)
      <= (BlockW + 1)'(DataBlockBytes));
`endif

endmodule
