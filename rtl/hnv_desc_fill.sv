// Packing of list data into the descriptor pool and the end of every list fetch.
module hnv_desc_fill
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    parameter int unsigned ReadsOut = 8,
    localparam int unsigned Chunks = Cfg.pool_chunks,
    localparam int unsigned ChunkW = $clog2(Chunks),
    localparam int unsigned RowsPerChunk = DataBlockBytes / (PoolRowW / 8),
    localparam int unsigned RowW = $clog2(RowsPerChunk),
    localparam int unsigned MapSlots = Cfg.sgl_desc_max * 16 / DataBlockBytes,
    localparam int unsigned SlotW = $clog2(MapSlots),
    localparam int unsigned CountW = $clog2(Chunks + 1),
    localparam int unsigned LaneW = $clog2(PoolRowW / 64),
    localparam int unsigned ReadQwW = $clog2(DataBlockBytes / 8 + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,
    input logic reinit_i,
    // oldest outstanding read
    input logic rd_valid_i,
    input logic rd_marker_i,  // ends the command with rd_sc_i, no beats
    input logic [7:0] rd_sc_i,
    input logic [TagW-1:0] rd_tag_i,
    input logic rd_fw_i,
    input logic rd_sgl_i,
    input logic rd_to_device_i,
    input logic [XferLenW-1:0] rd_len_i,
    input logic [CountW-1:0] rd_chunks_i,  // reserved
    input logic [LaneW-1:0] rd_lane_i,  // first qword in the first beat
    input logic [ReadQwW-1:0] rd_qwords_i,
    input logic rd_last_i,  // last read of the command
    input logic rd_chain_end_i,  // read ends with the chain entry
    output logic rd_pop_o,
    // host read data
    input logic r_valid_i,
    input hnv_host_r_t r_i,
    output logic r_ready_o,
    // chain entries, to the read issue
    output logic chain_valid_o,
    output logic [DescW-1:0] chain_data_o,
    output logic chain_err_o,
    // pool
    output logic [CountW-1:0] unreserve_o,
    output logic alloc_o,
    input logic [ChunkW-1:0] alloc_chunk_i,
    output logic row_we_o,
    output logic [ChunkW-1:0] row_chunk_o,
    output logic [RowW-1:0] row_index_o,
    output logic [PoolRowW-1:0] row_data_o,
    output logic map_we_o,
    output logic [TagW-1:0] map_tag_o,
    output logic map_sgl_o,
    output logic [SlotW:0] map_count_o,
    output logic [MapSlots-1:0][ChunkW-1:0] map_chunks_o,
    output logic drop_o,
    output logic [SlotW:0] drop_count_o,
    output logic [MapSlots-1:0][ChunkW-1:0] drop_chunks_o,
    // finished lists
    output logic done_valid_o,
    input logic done_ready_i,
    output logic [TagW-1:0] done_tag_o,
    output logic done_fw_o,
    output hnv_status_t done_status_o,
    output logic idle_o
);

  localparam int unsigned QwordW = 64;
  localparam int unsigned Lanes = PoolRowW / QwordW;
  localparam int unsigned BeatW = $clog2(DataBlockBytes / BeatBytes + 1);
  localparam int unsigned DoneDepth = 8;
  localparam int unsigned SumW = XferLenW + 2;
  localparam int unsigned RowCountW = RowW + SlotW;
  localparam int unsigned StopCountW = $clog2(ReadsOut + 1);

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            fw;
    hnv_status_t     status;
  } done_t;

  logic rd_valid;
  logic rd_pop;

  assign rd_valid = rd_valid_i;
  assign rd_pop_o = rd_pop;

  // BEAT INTAKE

  logic [$clog2(DoneDepth+1)-1:0] done_count;
  logic                           done_room;
  logic                           s1_valid_q;
  logic                           s1_adv;
  logic                           s1_load;
  logic                           s1_take_marker;
  logic                           s1_take_beat;
  logic                           s1_take_token;
  logic                           stop_last;
  logic [         StopCountW-1:0] stop_reads_q;  // reads ended under a stop, not yet popped
  logic [              BeatW-1:0] beat_q;
  logic                           rerr_q;  // host error seen in this command

  typedef struct packed {
    logic                 marker;
    logic [7:0]           sc;
    logic [TagW-1:0]      tag;
    logic                 fw;
    logic                 sgl;
    logic                 to_device;
    logic [XferLenW-1:0]  len;
    logic [CountW-1:0]    chunks;
    logic                 rerr;
    logic                 cmd_end;
    logic [HostDataW-1:0] data;
    logic [LaneW-1:0]     lo;
    logic [LaneW:0]       count;       // qwords of this beat that are stored
    logic                 chain;
    logic [DescW-1:0]     chain_data;
  } beat_t;

  beat_t s1_q;
  beat_t s1_d;

  // Hold the stream while a row flush is pending or while the finished
  // queue could not take every command still in the pipeline.
  assign done_room      = done_count <= ($clog2(DoneDepth + 1))'(DoneDepth - 5);
  assign s1_load        = (!s1_valid_q | s1_adv) & done_room;
  assign s1_take_marker = s1_load & rd_valid & rd_marker_i;
  assign s1_take_beat   = !stop_i & s1_load & rd_valid & !rd_marker_i & r_valid_i;
  assign s1_take_token  = stop_i & s1_load & rd_valid & !rd_marker_i & (stop_reads_q != '0);
  assign rd_pop         = s1_take_marker | s1_take_token | (s1_take_beat & r_i.last);

  // Under a stop every beat is taken at once and dropped, so a stalled pipeline
  // can never hold the shared R channel. Each read whose last beat has arrived
  // then passes the pipeline as one empty token marked as a read error.
  assign r_ready_o      = stop_i | (s1_load & rd_valid & !rd_marker_i);
  assign stop_last      = stop_i & r_valid_i & r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_reads_q <= '0;
    end else if (reinit_i) begin
      stop_reads_q <= '0;
    end else begin
      stop_reads_q <= stop_reads_q + StopCountW'(stop_last) - StopCountW'(s1_take_token);
    end
  end

  always_comb begin
    logic [LaneW+1:0] end_excl;
    logic [LaneW+1:0] chain_lanes;
    logic [LaneW+1:0] lo;
    logic [LaneW-1:0] last_lane;
    logic [LaneW-1:0] chain_lane;
    s1_d           = '0;
    s1_d.marker    = rd_marker_i;
    s1_d.sc        = rd_sc_i;
    s1_d.tag       = rd_tag_i;
    s1_d.fw        = rd_fw_i;
    s1_d.sgl       = rd_sgl_i;
    s1_d.to_device = rd_to_device_i;
    s1_d.len       = rd_len_i;
    s1_d.chunks    = rd_chunks_i;
    s1_d.data      = r_i.data;
    s1_d.rerr      = rerr_q | (!rd_marker_i & r_i.resp[1]);
    s1_d.cmd_end   = rd_marker_i | (r_i.last & rd_last_i);
    lo             = (beat_q == '0) ? (LaneW + 2)'(rd_lane_i) : '0;
    last_lane      = rd_lane_i + LaneW'(rd_qwords_i) - 1'b1;
    end_excl       = r_i.last ? (LaneW + 2)'(last_lane) + 1'b1 : (LaneW + 2)'(Lanes);
    chain_lanes    = '0;
    if (r_i.last && rd_chain_end_i) begin
      chain_lanes = rd_sgl_i ? (LaneW + 2)'(2) : (LaneW + 2)'(1);
    end
    s1_d.lo    = lo[LaneW-1:0];
    s1_d.count = (LaneW + 1)'(end_excl - chain_lanes - lo);
    s1_d.chain = r_i.last & rd_chain_end_i;
    chain_lane = LaneW'(end_excl - 1'b1);
    if (rd_sgl_i) begin
      s1_d.chain_data = r_i.data[{chain_lane[LaneW-1:1], 1'b0}*QwordW+:DescW];
    end else begin
      s1_d.chain_data = {{(DescW - QwordW) {1'b0}}, r_i.data[chain_lane*QwordW+:QwordW]};
    end
    if (rd_marker_i) begin
      s1_d.count = '0;
      s1_d.chain = 1'b0;
    end else if (stop_i) begin
      s1_d.rerr    = 1'b1;
      s1_d.cmd_end = rd_last_i;
      s1_d.count   = '0;
      s1_d.chain   = rd_chain_end_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      beat_q     <= '0;
      rerr_q     <= 1'b0;
    end else if (reinit_i) begin
      s1_valid_q <= 1'b0;
      beat_q     <= '0;
      rerr_q     <= 1'b0;
    end else begin
      if (s1_adv) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_take_marker || s1_take_beat || s1_take_token) begin
        s1_valid_q <= 1'b1;
        s1_q       <= s1_d;
        rerr_q     <= s1_d.cmd_end ? 1'b0 : s1_d.rerr;
      end
      if (s1_take_beat) begin
        beat_q <= r_i.last ? '0 : beat_q + 1'b1;
      end else if (s1_take_token) begin
        beat_q <= '0;
      end
    end
  end

  assign chain_valid_o = s1_valid_q & s1_adv & s1_q.chain;
  assign chain_data_o  = s1_q.chain_data;
  assign chain_err_o   = s1_q.rerr;

  // QWORD PACKING
  // Entries of each beat are packed behind those already held, so the pool
  // holds the list densely from row 0. A command that ends with more than
  // one row pending needs a second cycle, which holds the beat stage.

  logic [Lanes-2:0][QwordW-1:0] acc_q;
  logic [LaneW-1:0]             acc_count_q;
  logic                         flush_q;
  logic                         s3_load;

  typedef struct packed {
    logic                row;        // a row to write
    logic [PoolRowW-1:0] data;
    logic [LaneW:0]      count;      // qwords in the row
    logic                cmd_end;
    logic                marker;
    logic [7:0]          sc;
    logic [TagW-1:0]     tag;
    logic                fw;
    logic                sgl;
    logic                to_device;
    logic [XferLenW-1:0] len;
    logic [CountW-1:0]   chunks;
    logic                rerr;
  } row_t;

  row_t                           s2_d;
  row_t                           flush_row_q;  // second row of a command end
  row_t                           s3_q;
  logic                           s3_valid_q;
  logic [2*Lanes-2:0][QwordW-1:0] merged;
  logic [  LaneW+1:0]             merged_count;
  logic [  Lanes-1:0][QwordW-1:0] compact;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      compact[k] = s1_q.data[((k+int'(s1_q.lo))%Lanes)*QwordW+:QwordW];
    end
    for (int k = 0; k < 2 * Lanes - 1; k++) begin
      if (k < int'(acc_count_q)) begin
        merged[k] = acc_q[k];
      end else if (k - int'(acc_count_q) < Lanes) begin
        merged[k] = compact[k-int'(acc_count_q)];
      end else begin
        merged[k] = '0;
      end
    end
    merged_count = (LaneW + 2)'(acc_count_q) + (LaneW + 2)'(s1_q.count);
  end

  assign s1_adv  = s1_valid_q & !flush_q;
  assign s3_load = flush_q | s1_valid_q;

  always_comb begin
    s2_d           = '0;
    s2_d.marker    = s1_q.marker;
    s2_d.sc        = s1_q.sc;
    s2_d.tag       = s1_q.tag;
    s2_d.fw        = s1_q.fw;
    s2_d.sgl       = s1_q.sgl;
    s2_d.to_device = s1_q.to_device;
    s2_d.len       = s1_q.len;
    s2_d.chunks    = s1_q.chunks;
    s2_d.rerr      = s1_q.rerr;
    if (flush_q) begin
      s2_d = flush_row_q;
    end else begin
      s2_d.data = merged[Lanes-1:0];
      if (merged_count >= (LaneW + 2)'(Lanes)) begin
        s2_d.row     = 1'b1;
        s2_d.count   = (LaneW + 1)'(Lanes);
        s2_d.cmd_end = s1_q.cmd_end & (merged_count == (LaneW + 2)'(Lanes));
      end else begin
        s2_d.row     = s1_q.cmd_end & (merged_count != '0);
        s2_d.count   = (LaneW + 1)'(merged_count);
        s2_d.cmd_end = s1_q.cmd_end;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      acc_count_q <= '0;
      flush_q     <= 1'b0;
      flush_row_q <= '0;
    end else if (reinit_i) begin
      acc_count_q <= '0;
      flush_q     <= 1'b0;
    end else if (flush_q) begin
      acc_count_q <= '0;
      flush_q     <= 1'b0;
    end else if (s1_valid_q) begin
      if (merged_count >= (LaneW + 2)'(Lanes)) begin
        acc_q               <= merged[2*Lanes-2:Lanes];
        acc_count_q         <= LaneW'(merged_count - (LaneW + 2)'(Lanes));
        flush_q             <= s1_q.cmd_end & (merged_count > (LaneW + 2)'(Lanes));
        flush_row_q         <= s2_d;
        flush_row_q.row     <= 1'b1;
        flush_row_q.data    <= {{QwordW{1'b0}}, merged[2*Lanes-2:Lanes]};
        flush_row_q.count   <= (LaneW + 1)'(merged_count - (LaneW + 2)'(Lanes));
        flush_row_q.cmd_end <= 1'b1;
      end else begin
        acc_q       <= merged[Lanes-2:0];
        acc_count_q <= s1_q.cmd_end ? '0 : LaneW'(merged_count);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_q       <= '0;
    end else if (reinit_i) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s3_load;
      if (s3_load) begin
        s3_q <= s2_d;
      end
    end
  end

  // ROW WRITE AND CHECKS

  logic [RowCountW-1:0]             row_count_q;  // rows written for this command
  logic [      SlotW:0]             used_q;  // chunks taken
  logic [ MapSlots-1:0][ChunkW-1:0] list_q;
  logic [          7:0]             content_sc_q;  // first content error
  logic [     SumW-1:0]             sum_q;  // SGL data bytes, saturating
  logic                             new_chunk;
  logic [    SlotW-1:0]             slot;
  logic [          7:0]             row_sc;
  logic [     SumW-1:0]             row_sum;

  assign slot        = SlotW'(row_count_q >> RowW);
  assign new_chunk   = s3_valid_q & s3_q.row & (row_count_q[RowW-1:0] == '0);

  assign alloc_o     = new_chunk;
  assign row_we_o    = s3_valid_q & s3_q.row;
  assign row_chunk_o = new_chunk ? alloc_chunk_i : list_q[slot];
  assign row_index_o = row_count_q[RowW-1:0];
  assign row_data_o  = s3_q.data;

  function automatic logic [SumW-1:0] clamp_length(input logic [31:0] length);
    if (length[31:SumW-1] != '0) begin
      return {1'b1, {(SumW - 1) {1'b0}}};
    end
    return SumW'(length);
  endfunction

  // Checks of the entries in the row, earliest entry first
  hnv_sgl_desc_t [Lanes/2-1:0] row_desc;

  assign row_desc = s3_q.data;

  always_comb begin
    logic [SumW+1:0] total;
    row_sc  = ScSuccess;
    row_sum = sum_q;
    total   = (SumW + 2)'(sum_q);
    if (!s3_q.sgl) begin
      for (int k = Lanes - 1; k >= 0; k--) begin
        if (k < int'(s3_q.count) && s3_q.data[k*QwordW+:12] != '0) begin
          row_sc = ScPrpOffsetInvalid;
        end
      end
    end else begin
      for (int k = Lanes / 2 - 1; k >= 0; k--) begin
        if (2 * k < int'(s3_q.count)) begin
          if (row_desc[k].sgl_type == SglSegment || row_desc[k].sgl_type == SglLastSegment) begin
            row_sc = ScInvalidSglSegment;
          end else if ((row_desc[k].sgl_type != SglDataBlock &&
                        row_desc[k].sgl_type != SglBitBucket) ||
                       row_desc[k].subtype != SglSubAddress ||
                       (row_desc[k].sgl_type == SglBitBucket && s3_q.to_device)) begin
            row_sc = ScSglTypeInvalid;
          end else if (row_desc[k].length[1:0] != '0 ||
                       (row_desc[k].sgl_type == SglDataBlock &&
                        row_desc[k].address[1:0] != '0)) begin
            row_sc = ScSglGranularity;
          end
        end
      end
      for (int k = 0; k < Lanes / 2; k++) begin
        if (2 * k < int'(s3_q.count)) begin
          total = total + (SumW + 2)'(clamp_length(row_desc[k].length));
        end
      end
      row_sum = (total[SumW+1:SumW] != '0) ? '1 : SumW'(total);
    end
  end

  // FINISH

  typedef struct packed {
    logic [TagW-1:0]                 tag;
    logic                            fw;
    logic                            sgl;
    logic [CountW-1:0]               chunks;
    logic [SlotW:0]                  used;
    logic [MapSlots-1:0][ChunkW-1:0] list;
    logic [7:0]                      sc;
  } finish_t;

  logic    s4_valid_q;
  finish_t s4_q;
  finish_t s4_d;
  logic    s4_ok;
  done_t   done_in;
  logic    done_push;
  logic    done_in_ready;

  always_comb begin
    logic [SlotW:0] used;
    logic [MapSlots-1:0][ChunkW-1:0] list;
    logic [7:0] first_sc;
    used = used_q + (SlotW + 1)'(new_chunk);
    list = list_q;
    if (new_chunk) begin
      list[slot] = alloc_chunk_i;
    end
    first_sc    = (content_sc_q != ScSuccess) ? content_sc_q : (s3_q.row ? row_sc : ScSuccess);
    s4_d        = '0;
    s4_d.tag    = s3_q.tag;
    s4_d.fw     = s3_q.fw;
    s4_d.sgl    = s3_q.sgl;
    s4_d.chunks = s3_q.chunks;
    s4_d.used   = used;
    s4_d.list   = list;
    if (s3_q.rerr) begin
      s4_d.sc = ScDataTransferError;
    end else if (first_sc != ScSuccess) begin
      s4_d.sc = first_sc;
    end else if (s3_q.marker) begin
      s4_d.sc = s3_q.sc;
    end else if (s3_q.sgl && (s3_q.row ? row_sum : sum_q) < SumW'(s3_q.len)) begin
      s4_d.sc = ScDataSglLength;
    end else begin
      s4_d.sc = ScSuccess;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_count_q  <= '0;
      used_q       <= '0;
      list_q       <= '0;
      content_sc_q <= ScSuccess;
      sum_q        <= '0;
      s4_valid_q   <= 1'b0;
      s4_q         <= '0;
    end else if (reinit_i) begin
      row_count_q  <= '0;
      used_q       <= '0;
      content_sc_q <= ScSuccess;
      sum_q        <= '0;
      s4_valid_q   <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q & s3_q.cmd_end;
      if (s3_valid_q && s3_q.cmd_end) begin
        s4_q         <= s4_d;
        row_count_q  <= '0;
        used_q       <= '0;
        content_sc_q <= ScSuccess;
        sum_q        <= '0;
      end else if (s3_valid_q && s3_q.row) begin
        row_count_q <= row_count_q + 1'b1;
        sum_q       <= row_sum;
        if (content_sc_q == ScSuccess) begin
          content_sc_q <= row_sc;
        end
        if (new_chunk) begin
          used_q       <= used_q + 1'b1;
          list_q[slot] <= alloc_chunk_i;
        end
      end
    end
  end

  assign s4_ok         = s4_q.sc == ScSuccess;
  assign map_we_o      = s4_valid_q & s4_ok;
  assign map_tag_o     = s4_q.tag;
  assign map_sgl_o     = s4_q.sgl;
  assign map_count_o   = s4_q.used;
  assign map_chunks_o  = s4_q.list;
  assign drop_o        = s4_valid_q & !s4_ok;
  assign drop_count_o  = s4_q.used;
  assign drop_chunks_o = s4_q.list;
  assign unreserve_o   = s4_valid_q ? s4_q.chunks - CountW'(s4_q.used) : '0;

  always_comb begin
    done_in        = '0;
    done_in.tag    = s4_q.tag;
    done_in.fw     = s4_q.fw;
    done_in.status = hnv_error_status(s4_q.sc);
  end

  assign done_push = s4_valid_q;

  done_t done_head;

  hnv_fifo #(
      .T    (done_t),
      .Depth(DoneDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit_i),
      .in_valid_i (done_push),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  assign done_tag_o = done_head.tag;
  assign done_fw_o = done_head.fw;
  assign done_status_o = done_head.status;

  // Reserved descriptor bits are not checked
  logic unused_reserved;
  assign unused_reserved = ^{row_desc[0].reserved, row_desc[1].reserved};

  assign idle_o = !s1_valid_q & !flush_q & !s3_valid_q & !s4_valid_q & !done_valid_o;

  // ASSERTIONS

`ifndef SYNTHESIS
  done_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && done_head == $past(
      done_head
  ));
  done_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_push |-> done_in_ready);
  r_id_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i && r_ready_o |-> r_i.id == HostIdDesc);
  r_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_take_beat |-> r_i.last == (32'(beat_q) ==
      ((32'(rd_lane_i) + 32'(rd_qwords_i) + 3) >> 2) - 1));
  stop_beat_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_i && r_valid_i |-> rd_valid && 32'(stop_reads_q) < ReadsOut);
  stop_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |-> r_ready_o);
  pop_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pop |-> rd_valid);
  chunk_in_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      new_chunk |-> 32'(used_q) < MapSlots && 32'(used_q) < 32'(s3_q.chunks));
  finish_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q |-> 32'(s4_q.used) <= 32'(s4_q.chunks));
`endif

endmodule
