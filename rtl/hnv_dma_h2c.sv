// Host-to-device DMA: host reads, reassembly and buffer writes.
module hnv_dma_h2c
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
    // host reads
    output logic          ar_valid_o,
    output hnv_host_ax_t  ar_o,
    input  logic          ar_ready_i,
    input  logic          r_valid_i,
    input  hnv_host_r_t   r_i,
    output logic          r_ready_o,
    // data buffer writes
    output logic          buf_aw_valid_o,
    output hnv_buf_ax_t   buf_aw_o,
    input  logic          buf_aw_ready_i,
    output logic          buf_w_valid_o,
    output hnv_buf_w_t    buf_w_o,
    input  logic          buf_w_ready_i,
    input  logic          buf_b_valid_i,
    input  hnv_buf_b_t    buf_b_i,
    output logic          buf_b_ready_o,
    // transfer responses
    output logic          rsp_valid_o,
    output hnv_xfer_rsp_t rsp_o,
    input  logic          rsp_ready_i,
    output logic          idle_o
);

  localparam int unsigned TrackW = $clog2(Cfg.xfer_slots);
  localparam int unsigned Slots = Cfg.host_reads_out;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned RowW = $clog2(DataBlockBytes / BeatBytes);
  localparam int unsigned BeatCountW = RowW + 1;
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned ReqLenW = $clog2(DataBlockBytes) + 1;
  localparam int unsigned BlockW = $clog2(DataBlockBytes);
  localparam int unsigned JobDepth = 4;  // drain jobs between the done queue and the AW
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned SeqDepth = 4;  // read_job and shift job queues
  localparam int unsigned InDepth = 4;  // rows read ahead of the shifter
  localparam int unsigned InCountW = $clog2(InDepth + 1);
  localparam int unsigned WordDepth = 2;
  localparam int unsigned BufWritesOut = 16;
  localparam int unsigned NumDec = 3;
  localparam int unsigned DecArDrop = 0;
  localparam int unsigned DecDrainDrop = 1;
  localparam int unsigned DecBufB = 2;

  typedef struct packed {
    logic [BufAddrW-1:0] buf_addr;
    logic [ReqLenW-1:0]  length;
    logic [LaneW-1:0]    host_lane;
    logic [TrackW-1:0]   xfer;
  } desc_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic             error;
    desc_t            desc;
  } job_t;

  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [BeatCountW-1:0] beats;
  } read_job_t;

  typedef struct packed {
    logic [BeatCountW-1:0] in_beats;
    logic [BeatCountW-1:0] out_beats;
    logic [LaneW-1:0]      shift;
    logic                  lag;
    logic [LaneW-1:0]      first_lane;
    logic [LaneW-1:0]      last_lane;
  } shift_job_t;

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

  // REASSEMBLY SLOTS
  // A slot is a host read ID. It is taken at the AR and returned once the
  // drain has read its last row, or when its data is dropped.
  logic             slot_free;
  logic [SlotW-1:0] slot_pick;
  logic             slot_take;
  logic             drop_release;
  logic [SlotW-1:0] drop_slot;
  logic             read_release;
  logic [SlotW-1:0] read_slot;
  logic [SlotW-1:0] release_slot     [2];
  logic [Slots-1:0] unused_slot_busy;

  assign release_slot[0] = drop_slot;
  assign release_slot[1] = read_slot;

  hnv_slot_pool #(
      .Slots     (Slots),
      .NumRelease(2)
  ) u_slot_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .free_o         (slot_free),
      .pick_o         (slot_pick),
      .take_i         (slot_take),
      .release_valid_i({read_release, drop_release}),
      .release_slot_i (release_slot),
      .busy_o         (unused_slot_busy)
  );

  // HOST READ ISSUE
  logic  [    BlockW-1:0] req_host_block;
  logic  [    BlockW-1:0] req_host_end;
  logic  [BeatCountW-1:0] req_beats;
  logic                   ar_free;
  desc_t                  desc_in;

  assign req_host_block = req_host_addr[BlockW-1:0];
  assign req_host_end = BlockW'(req_host_block + BlockW'(req_length) - 1'b1);
  assign req_beats      = BeatCountW'(req_host_end >> LaneW)
      - BeatCountW'(req_host_block >> LaneW) + 1'b1;

  // Requests still queued at a stop are dropped, since no new host read may issue
  assign ar_free = !ar_valid_o || ar_ready_i;
  assign slot_take = req_valid && !ctrl_i.stop && slot_free && ar_free;
  assign req_ready = slot_take || ctrl_i.stop;

  assign dec_valid[DecArDrop] = req_valid && ctrl_i.stop;
  assign dec_slot[DecArDrop] = req_xfer;
  assign dec_status[DecArDrop] = XferAborted;

  always_comb begin
    desc_in           = '0;
    desc_in.buf_addr  = req_buf_addr;
    desc_in.length    = req_length;
    desc_in.host_lane = req_host_addr[LaneW-1:0];
    desc_in.xfer      = req_xfer;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_o <= 1'b0;
    end else if (ctrl_i.reinit) begin
      ar_valid_o <= 1'b0;
    end else if (slot_take) begin
      ar_valid_o <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_o <= '0;
    end else if (slot_take) begin
      ar_o.id    <= HostIdW'(slot_pick);
      ar_o.addr  <= {req_host_addr[HostAddrW-1:LaneW], LaneW'(0)};
      ar_o.len   <= 8'(req_beats - 1'b1);
      ar_o.size  <= AxiSizeBeat;
      ar_o.burst <= AxiBurstIncr;
      ar_o.cache <= '0;
      ar_o.prot  <= '0;
    end
  end

  // REQUEST DESCRIPTORS
  logic desc_re;
  logic [SlotW-1:0] desc_raddr;
  desc_t desc_out;

  // One fakeregfile although the table is below the flow's flop limit,
  // because 3,264 flops and their 64-way read mux cost more than the macro.
  hnv_ram_1r1w #(
      .Depth   (Slots),
      .Width   ($bits(desc_t)),
      .UseMacro(1'b1)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (slot_take),
      .waddr_i(slot_pick),
      .wdata_i(desc_in),
      .re_i   (desc_re),
      .raddr_i(desc_raddr),
      .rdata_o(desc_out)
  );

  // REASSEMBLY
  logic                 done_valid;
  logic [    SlotW-1:0] done_slot;
  logic                 done_error;
  logic                 done_pop;
  logic                 rd_valid;
  logic                 land_high;
  logic [    SlotW-1:0] rd_slot;
  logic [     RowW-1:0] rd_row;
  logic                 rd_data_valid;
  logic [HostDataW-1:0] rd_data;

  hnv_reasm_ram #(
      .Slots(Slots)
  ) u_reasm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .init_valid_i   (slot_take),
      .init_slot_i    (slot_pick),
      .init_beats_i   (req_beats),
      .r_valid_i      (r_valid_i),
      .r_i            (r_i),
      .r_ready_o      (r_ready_o),
      .land_high_o    (land_high),
      .done_valid_o   (done_valid),
      .done_slot_o    (done_slot),
      .done_error_o   (done_error),
      .done_ready_i   (done_pop),
      .rd_valid_i     (rd_valid),
      .rd_slot_i      (rd_slot),
      .rd_row_i       (rd_row),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data)
  );

  // DRAIN JOBS
  // A complete slot reads its descriptor and waits in the job queue. The
  // count covers jobs whose descriptor read is still in flight.
  logic [           JobCountW-1:0] jobs_q;
  logic [                     1:0] desc_valid_q;
  logic [               SlotW-1:0] desc_slot_q  [2];
  logic [                     1:0] desc_error_q;
  job_t                            job_in;
  job_t                            job;
  logic                            job_valid;
  logic                            job_pop;
  logic                            job_in_ready;
  logic [$clog2(JobDepth + 1)-1:0] job_count;

  assign done_pop   = done_valid && (jobs_q < JobCountW'(JobDepth));
  assign desc_re    = done_pop;
  assign desc_raddr = done_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q         <= '0;
      desc_valid_q   <= '0;
      desc_slot_q[0] <= '0;
      desc_slot_q[1] <= '0;
      desc_error_q   <= '0;
    end else if (ctrl_i.reinit) begin
      jobs_q       <= '0;
      desc_valid_q <= '0;
    end else begin
      jobs_q         <= jobs_q + JobCountW'(done_pop) - JobCountW'(job_pop);
      desc_valid_q   <= {desc_valid_q[0], done_pop};
      desc_slot_q[0] <= done_slot;
      desc_slot_q[1] <= desc_slot_q[0];
      desc_error_q   <= {desc_error_q[0], done_error};
    end
  end

  assign job_in.slot  = desc_slot_q[1];
  assign job_in.error = desc_error_q[1];
  assign job_in.desc  = desc_out;

  hnv_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (desc_valid_q[1]),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (job_count)
  );

  // JOB GEOMETRY
  logic       [LaneW-1:0] job_buf_lane;
  logic       [ BlockW:0] job_buf_end;
  logic       [ BlockW:0] job_host_end;
  shift_job_t             shift_job_in;
  read_job_t              read_job_in;

  assign job_buf_lane = job.desc.buf_addr[LaneW-1:0];
  assign job_buf_end  = (BlockW + 1)'(job_buf_lane) + (BlockW + 1)'(job.desc.length) - 1'b1;
  assign job_host_end = (BlockW + 1)'(job.desc.host_lane) + (BlockW + 1)'(job.desc.length) - 1'b1;

  always_comb begin
    read_job_in             = '0;
    read_job_in.slot        = job.slot;
    read_job_in.beats       = BeatCountW'(job_host_end >> LaneW) + 1'b1;
    shift_job_in            = '0;
    shift_job_in.in_beats   = read_job_in.beats;
    shift_job_in.out_beats  = BeatCountW'(job_buf_end >> LaneW) + 1'b1;
    shift_job_in.shift      = job.desc.host_lane - job_buf_lane;
    shift_job_in.lag        = job.desc.host_lane < job_buf_lane;
    shift_job_in.first_lane = job_buf_lane;
    shift_job_in.last_lane  = job_buf_end[LaneW-1:0];
  end

  // BUFFER WRITE ISSUE
  // Slots with a host read error, or complete at a stop, are dropped without
  // a buffer write.
  logic job_drop;
  logic job_take;
  logic aw_free;
  logic read_job_in_ready;
  logic shift_job_in_ready;
  logic b_queue_in_ready;

  assign aw_free = !buf_aw_valid_o || buf_aw_ready_i;
  assign job_drop = job_valid && (job.error || ctrl_i.stop);
  assign job_take = job_valid && !job_drop && aw_free && read_job_in_ready && shift_job_in_ready
      && b_queue_in_ready;
  assign job_pop = job_drop || job_take;

  assign drop_release = job_drop;
  assign drop_slot = job.slot;

  assign dec_valid[DecDrainDrop] = job_drop;
  assign dec_slot[DecDrainDrop] = job.desc.xfer;
  assign dec_status[DecDrainDrop] = job.error ? XferHostErr : XferAborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_aw_valid_o <= 1'b0;
    end else if (ctrl_i.reinit) begin
      buf_aw_valid_o <= 1'b0;
    end else if (job_take) begin
      buf_aw_valid_o <= 1'b1;
    end else if (buf_aw_ready_i) begin
      buf_aw_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_aw_o <= '0;
    end else if (job_take) begin
      buf_aw_o.id    <= '0;
      buf_aw_o.addr  <= {job.desc.buf_addr[BufAddrW-1:LaneW], LaneW'(0)};
      buf_aw_o.len   <= 8'(shift_job_in.out_beats - 1'b1);
      buf_aw_o.size  <= AxiSizeBeat;
      buf_aw_o.burst <= AxiBurstIncr;
    end
  end

  // REASSEMBLY READS
  read_job_t                            read_job;
  logic                                 read_job_valid;
  logic                                 read_job_pop;
  logic      [          BeatCountW-1:0] rd_row_q;
  logic      [            InCountW-1:0] in_words_q;
  logic                                 rd_last;
  logic                                 in_valid;
  logic      [           HostDataW-1:0] in_data;
  logic                                 in_ready;
  logic                                 in_fire;
  logic      [$clog2(SeqDepth + 1)-1:0] read_job_count;
  logic      [$clog2(SeqDepth + 1)-1:0] shift_job_count;
  logic      [ $clog2(InDepth + 1)-1:0] in_count;
  logic                                 in_fifo_ready;

  hnv_fifo #(
      .T    (read_job_t),
      .Depth(SeqDepth)
  ) u_read_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (job_take),
      .in_ready_o (read_job_in_ready),
      .in_data_i  (read_job_in),
      .out_valid_o(read_job_valid),
      .out_ready_i(read_job_pop),
      .out_data_o (read_job),
      .count_o    (read_job_count)
  );

  // Under a stop a drain read gives way while the landing buffer is nearly
  // full, so a landing entry is always written and host R is never held.
  assign rd_valid  = read_job_valid && (in_words_q < InCountW'(InDepth)) &&
      !(ctrl_i.stop && land_high);
  assign rd_slot = read_job.slot;
  assign rd_row = RowW'(rd_row_q);
  assign rd_last = (rd_row_q == read_job.beats - 1'b1);
  assign read_job_pop = rd_valid && rd_last;

  assign read_release = read_job_pop;
  assign read_slot = read_job.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q   <= '0;
      in_words_q <= '0;
    end else if (ctrl_i.reinit) begin
      rd_row_q   <= '0;
      in_words_q <= '0;
    end else begin
      if (rd_valid) begin
        rd_row_q <= rd_last ? '0 : rd_row_q + 1'b1;
      end
      in_words_q <= in_words_q + InCountW'(rd_valid) - InCountW'(in_fire);
    end
  end

  hnv_fifo #(
      .T    (logic [HostDataW-1:0]),
      .Depth(InDepth)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (rd_data_valid),
      .in_ready_o (in_fifo_ready),
      .in_data_i  (rd_data),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_data),
      .count_o    (in_count)
  );

  assign in_fire = in_valid && in_ready;

  // LANE SHIFT
  shift_job_t                             shift_job;
  logic                                   shift_job_valid;
  logic                                   shift_job_pop;
  logic                                   out_valid;
  logic       [             BufDataW-1:0] out_data;
  logic       [           BeatCountW-1:0] out_index;
  logic                                   out_last;
  logic                                   out_ready;
  hnv_buf_w_t                             word_in;
  logic       [$clog2(WordDepth + 1)-1:0] word_count;

  hnv_fifo #(
      .T    (shift_job_t),
      .Depth(SeqDepth)
  ) u_shift_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (job_take),
      .in_ready_o (shift_job_in_ready),
      .in_data_i  (shift_job_in),
      .out_valid_o(shift_job_valid),
      .out_ready_i(shift_job_pop),
      .out_data_o (shift_job),
      .count_o    (shift_job_count)
  );

  hnv_lane_shift #(
      .DataW (BufDataW),
      .CountW(BeatCountW)
  ) u_shift (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .job_valid_i    (shift_job_valid),
      .job_in_beats_i (shift_job.in_beats),
      .job_out_beats_i(shift_job.out_beats),
      .job_shift_i    (shift_job.shift),
      .job_lag_i      (shift_job.lag),
      .job_done_o     (shift_job_pop),
      .in_valid_i     (in_valid),
      .in_data_i      (in_data),
      .in_ready_o     (in_ready),
      .out_valid_o    (out_valid),
      .out_data_o     (out_data),
      .out_index_o    (out_index),
      .out_last_o     (out_last),
      .out_ready_i    (out_ready)
  );

  always_comb begin
    word_in.data = out_data;
    word_in.last = out_last;
    word_in.strb = '1;
    if (out_index == '0) begin
      word_in.strb = word_in.strb & ({BufStrbW{1'b1}} << shift_job.first_lane);
    end
    if (out_last) begin
      word_in.strb = word_in.strb & ({BufStrbW{1'b1}} >> (LaneW'(BeatBytes - 1) - shift_job.last_lane));
    end
  end

  hnv_fifo #(
      .T    (hnv_buf_w_t),
      .Depth(WordDepth)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (word_in),
      .out_valid_o(buf_w_valid_o),
      .out_ready_i(buf_w_ready_i),
      .out_data_o (buf_w_o),
      .count_o    (word_count)
  );

  // BUFFER WRITE RESPONSES
  // The buffer answers one ID in order, so a queue of transfer slots
  // matches each B to its request.
  logic [                  TrackW-1:0] b_queue_out;
  logic                                b_queue_valid;
  logic                                b_valid_q;
  logic                                b_error_q;
  logic [$clog2(BufWritesOut + 1)-1:0] b_queue_count;

  hnv_fifo #(
      .T    (logic [TrackW-1:0]),
      .Depth(BufWritesOut)
  ) u_b_queue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (job_take),
      .in_ready_o (b_queue_in_ready),
      .in_data_i  (job.desc.xfer),
      .out_valid_o(b_queue_valid),
      .out_ready_i(b_valid_q),
      .out_data_o (b_queue_out),
      .count_o    (b_queue_count)
  );

  assign buf_b_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_error_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= buf_b_valid_i && buf_b_ready_o;
      if (buf_b_valid_i) begin
        b_error_q <= buf_b_i.resp[1];
      end
    end
  end

  assign dec_valid[DecBufB]  = b_valid_q;
  assign dec_slot[DecBufB]   = b_queue_out;
  assign dec_status[DecBufB] = b_error_q ? XferBufErr : XferOk;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.enabled, buf_b_i.id, buf_b_i.resp[0], job_count, read_job_count,
                           shift_job_count, in_count, word_count, b_queue_count, req_host_end[LaneW-1:0],
                           job_host_end[LaneW-1:0], rd_row_q[RowW]};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      buf_aw_valid_o && !buf_aw_ready_i |=> buf_aw_valid_o && $stable(
      buf_aw_o
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      buf_w_valid_o && !buf_w_ready_i |=> buf_w_valid_o && $stable(
      buf_w_o
  ));

  a_r_ready_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit) ctrl_i.stop && $past(
      ctrl_i.stop
  ) |-> r_ready_o);

  a_no_request_at_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      ctrl_i.stop |-> !slot_take && !job_take);

  a_in_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      rd_data_valid |-> in_fifo_ready);

  a_job_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      desc_valid_q[1] |-> job_in_ready);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit) b_valid_q |-> b_queue_valid);

  a_block_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      slot_take |-> {1'b0, req_host_block} + (BlockW + 1)'(req_length)
      <= (BlockW + 1)'(DataBlockBytes));

  a_rows_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      job_take |-> read_job_in.beats <= BeatCountW'(DataBlockBytes / BeatBytes));

  a_no_bit_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      seg_valid_i |-> !seg_i.bit_bucket);
`endif

endmodule
