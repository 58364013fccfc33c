// Descriptor pool RAM, per-tag chunk map, free chunks and descriptor reads.
module hnv_desc_pool
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    localparam int unsigned Chunks = Cfg.pool_chunks,
    localparam int unsigned ChunkW = $clog2(Chunks),
    localparam int unsigned RowsPerChunk = DataBlockBytes / (PoolRowW / 8),
    localparam int unsigned RowW = $clog2(RowsPerChunk),
    localparam int unsigned MapSlots = Cfg.sgl_desc_max * 16 / DataBlockBytes,
    localparam int unsigned SlotW = $clog2(MapSlots),
    localparam int unsigned CountW = $clog2(Chunks + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    reinit_i,
    // reservations
    output logic         [  CountW-1:0]             free_count_o,
    input  logic         [  CountW-1:0]             reserve_i,          // chunks taken this cycle
    input  logic         [  CountW-1:0]             unreserve_i,        // reserved, never used
    // list fill
    input  logic                                    alloc_i,
    output logic         [  ChunkW-1:0]             alloc_chunk_o,
    input  logic                                    row_we_i,
    input  logic         [  ChunkW-1:0]             row_chunk_i,
    input  logic         [    RowW-1:0]             row_index_i,
    input  logic         [PoolRowW-1:0]             row_data_i,
    input  logic                                    map_we_i,
    input  logic         [    TagW-1:0]             map_tag_i,
    input  logic                                    map_sgl_i,
    input  logic         [     SlotW:0]             map_count_i,
    input  logic         [MapSlots-1:0][ChunkW-1:0] map_chunks_i,
    input  logic                                    drop_i,             // free a failed list
    input  logic         [     SlotW:0]             drop_count_i,
    input  logic         [MapSlots-1:0][ChunkW-1:0] drop_chunks_i,
    // pool release
    input  logic                                    data_done_valid_i,
    input  logic         [    TagW-1:0]             data_done_tag_i,
    output logic                                    data_done_ready_o,
    // descriptor reads
    input  logic                                    desc_rd_valid_i,
    input  hnv_desc_rd_t                            desc_rd_i,
    output logic                                    desc_rd_ready_o,
    output logic                                    desc_rsp_valid_o,
    output logic         [   DescW-1:0]             desc_rsp_o,
    output logic                                    idle_o
);

  localparam int unsigned PoolDepth = Chunks * RowsPerChunk;
  localparam int unsigned PoolAddrW = $clog2(PoolDepth);
  localparam int unsigned QwordW = 64;
  localparam int unsigned LaneW = $clog2(PoolRowW / QwordW);
  localparam int unsigned XlateDepth = 4;
  localparam int unsigned XlateCountW = $clog2(XlateDepth + 1);

  typedef struct packed {
    logic                            sgl;
    logic [SlotW:0]                  count;
    logic [MapSlots-1:0][ChunkW-1:0] chunks;
  } map_word_t;

  typedef struct packed {
    logic                 direct;  // tag holds no pool, answer with the direct flag
    logic [PoolAddrW-1:0] addr;
    logic [LaneW-1:0]     lane;
    logic                 sgl;
  } xlate_t;

  localparam int unsigned MapW = $bits(map_word_t);

  // Inputs are refused while the pool is held in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // FREE CHUNKS

  logic [Chunks-1:0] free_map_q;
  logic [CountW-1:0] free_count_q;
  logic [Chunks-1:0] release_mask;
  logic [CountW-1:0] release_count;
  logic [Chunks-1:0] drop_mask;

  always_comb begin
    alloc_chunk_o = '0;
    for (int c = Chunks - 1; c >= 0; c--) begin
      if (free_map_q[c]) begin
        alloc_chunk_o = ChunkW'(c);
      end
    end
  end

  always_comb begin
    drop_mask = '0;
    for (int s = 0; s < MapSlots; s++) begin
      if (drop_i && (s < int'(drop_count_i))) begin
        drop_mask[drop_chunks_i[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_map_q   <= '1;
      free_count_q <= CountW'(Chunks);
    end else if (reinit_i) begin
      free_map_q   <= '1;
      free_count_q <= CountW'(Chunks);
    end else begin
      free_map_q <= (free_map_q & ~(Chunks'(alloc_i) << alloc_chunk_o)) | release_mask | drop_mask;
      free_count_q <= free_count_q - reserve_i + unreserve_i + release_count +
          (drop_i ? CountW'(drop_count_i) : '0);
    end
  end

  assign free_count_o = free_count_q;

  // TAGS HOLDING CHUNKS

  logic [Cfg.num_ctx-1:0] holds_q;
  logic                   holds_clear;
  logic [       TagW-1:0] holds_clear_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_q <= '0;
    end else if (reinit_i) begin
      holds_q <= '0;
    end else begin
      if (map_we_i) begin
        holds_q[map_tag_i] <= 1'b1;
      end
      if (holds_clear) begin
        holds_q[holds_clear_tag] <= 1'b0;
      end
    end
  end

  // MAP RAM
  // Port priority: list completion write, release read, descriptor read.

  logic                 map_req;
  logic                 map_we;
  logic      [TagW-1:0] map_addr;
  map_word_t            map_wdata;
  map_word_t            map_rdata;
  logic                 release_rd;
  logic                 xlate_map_rd;

  always_comb begin
    map_wdata        = '0;
    map_wdata.sgl    = map_sgl_i;
    map_wdata.count  = map_count_i;
    map_wdata.chunks = map_chunks_i;
  end

  assign map_req = map_we_i | release_rd | xlate_map_rd;
  assign map_we  = map_we_i;

  hnv_ram_sp #(
      .Depth(Cfg.num_ctx),
      .Width(MapW)
  ) u_map_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (map_req),
      .we_i   (map_we),
      .addr_i (map_addr),
      .wdata_i(map_wdata),
      .rdata_o(map_rdata)
  );

  // RELEASE ON DATA DONE

  logic            done_valid_q;
  logic [TagW-1:0] done_tag_q;
  logic            done_holds;
  logic            done_go;
  logic [     1:0] release_pipe_q;

  assign done_holds        = holds_q[done_tag_q];
  assign release_rd        = done_valid_q & done_holds & !map_we_i;
  assign done_go           = done_valid_q & (!done_holds | !map_we_i);
  assign data_done_ready_o = running_q & (!done_valid_q | done_go);
  assign holds_clear       = release_rd;
  assign holds_clear_tag   = done_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q   <= 1'b0;
      done_tag_q     <= '0;
      release_pipe_q <= '0;
    end else if (reinit_i) begin
      done_valid_q   <= 1'b0;
      release_pipe_q <= '0;
    end else begin
      if (data_done_ready_o) begin
        done_valid_q <= data_done_valid_i;
        done_tag_q   <= data_done_tag_i;
      end
      release_pipe_q <= {release_pipe_q[0], release_rd};
    end
  end

  always_comb begin
    release_mask  = '0;
    release_count = '0;
    if (release_pipe_q[1]) begin
      release_count = CountW'(map_rdata.count);
      for (int s = 0; s < MapSlots; s++) begin
        if (s < int'(map_rdata.count)) begin
          release_mask[map_rdata.chunks[s]] = 1'b1;
        end
      end
    end
  end

  // DESCRIPTOR READ TRANSLATION

  logic                                                  xlate_valid_q;
  hnv_desc_rd_t                                          xlate_q;
  logic                                                  xlate_direct;
  logic                                                  xlate_go;
  logic         [$clog2(XlateDepth+1)-1:0]               xlate_credit_q;
  logic                                                  xlate_accept;
  logic         [                     1:0]               mpipe_valid_q;
  logic         [                     1:0]               mpipe_direct_q;
  logic         [                     1:0][DescIdxW-1:0] mpipe_index_q;
  xlate_t                                                xq_in;
  logic                                                  xq_push;
  logic                                                  xq_valid;
  xlate_t                                                xq_head;
  logic                                                  xq_pop;
  logic                                                  pool_rd;
  logic                                                  xq_ready;
  logic         [         XlateCountW-1:0]               xq_count;

  assign xlate_direct = !holds_q[xlate_q.tag];
  assign xlate_map_rd = xlate_valid_q & !xlate_direct & !map_we_i & !release_rd;
  assign xlate_go = xlate_valid_q & (xlate_direct | xlate_map_rd);
  assign xlate_accept = desc_rd_valid_i & desc_rd_ready_o;
  assign desc_rd_ready_o = running_q & (!xlate_valid_q | xlate_go) &
      (xlate_credit_q != XlateCountW'(XlateDepth));

  always_comb begin
    if (map_we_i) begin
      map_addr = map_tag_i;
    end else if (release_rd) begin
      map_addr = done_tag_q;
    end else begin
      map_addr = xlate_q.tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlate_valid_q  <= 1'b0;
      xlate_q        <= '0;
      xlate_credit_q <= '0;
      mpipe_valid_q  <= '0;
      mpipe_direct_q <= '0;
      mpipe_index_q  <= '0;
    end else if (reinit_i) begin
      xlate_valid_q  <= 1'b0;
      xlate_credit_q <= '0;
      mpipe_valid_q  <= '0;
    end else begin
      if (desc_rd_ready_o) begin
        xlate_valid_q <= desc_rd_valid_i;
        xlate_q       <= desc_rd_i;
      end else if (xlate_go) begin
        xlate_valid_q <= 1'b0;
      end
      xlate_credit_q   <= xlate_credit_q + XlateCountW'(xlate_accept) - XlateCountW'(xq_pop);
      mpipe_valid_q    <= {mpipe_valid_q[0], xlate_go};
      mpipe_direct_q   <= {mpipe_direct_q[0], xlate_direct};
      mpipe_index_q[0] <= xlate_q.index;
      mpipe_index_q[1] <= mpipe_index_q[0];
    end
  end

  // PRP entries are eight bytes, four to a row and 64 to a chunk. SGL
  // descriptors are 16 bytes, two to a row and 32 to a chunk.
  always_comb begin
    logic [DescIdxW-1:0] index;
    logic [   SlotW-1:0] slot;
    logic [    RowW-1:0] row;
    index        = mpipe_index_q[1];
    xq_in        = '0;
    xq_in.direct = mpipe_direct_q[1];
    xq_in.sgl    = map_rdata.sgl;
    if (map_rdata.sgl) begin
      slot       = SlotW'(index >> (RowW + 1));
      row        = index[RowW:1];
      xq_in.lane = {index[0], 1'b0};
    end else begin
      slot       = SlotW'(index >> (RowW + 2));
      row        = index[RowW+1:2];
      xq_in.lane = index[1:0];
    end
    xq_in.addr = {map_rdata.chunks[slot], row};
    if (mpipe_direct_q[1]) begin
      xq_in.addr = '0;
      xq_in.lane = '0;
      xq_in.sgl  = 1'b0;
    end
  end

  assign xq_push = mpipe_valid_q[1];

  hnv_fifo #(
      .T    (xlate_t),
      .Depth(XlateDepth)
  ) u_xlate_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit_i),
      .in_valid_i (xq_push),
      .in_ready_o (xq_ready),
      .in_data_i  (xq_in),
      .out_valid_o(xq_valid),
      .out_ready_i(xq_pop),
      .out_data_o (xq_head),
      .count_o    (xq_count)
  );

  // POOL RAM
  // Fill writes win the port, so list data from the host is never held back
  // by descriptor reads.

  logic                            pool_req;
  logic [PoolAddrW-1:0]            pool_addr;
  logic [ PoolRowW-1:0]            pool_rdata;
  logic [          1:0]            ppipe_valid_q;
  logic [          1:0]            ppipe_direct_q;
  logic [          1:0][LaneW-1:0] ppipe_lane_q;
  logic [          1:0]            ppipe_sgl_q;

  assign pool_rd   = xq_valid & !xq_head.direct & !row_we_i;
  assign xq_pop    = xq_valid & (xq_head.direct | !row_we_i);
  assign pool_req  = row_we_i | pool_rd;
  assign pool_addr = row_we_i ? {row_chunk_i, row_index_i} : xq_head.addr;

  hnv_ram_sp #(
      .Depth(PoolDepth),
      .Width(PoolRowW)
  ) u_pool_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pool_req),
      .we_i   (row_we_i),
      .addr_i (pool_addr),
      .wdata_i(row_data_i),
      .rdata_o(pool_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ppipe_valid_q  <= '0;
      ppipe_direct_q <= '0;
      ppipe_lane_q   <= '0;
      ppipe_sgl_q    <= '0;
    end else if (reinit_i) begin
      ppipe_valid_q <= '0;
    end else begin
      ppipe_valid_q  <= {ppipe_valid_q[0], xq_pop};
      ppipe_direct_q <= {ppipe_direct_q[0], xq_head.direct};
      ppipe_lane_q   <= {ppipe_lane_q[0], xq_head.lane};
      ppipe_sgl_q    <= {ppipe_sgl_q[0], xq_head.sgl};
    end
  end

  // DESCRIPTOR RESPONSE

  logic             rsp_valid_q;
  logic [DescW-1:0] rsp_q;
  logic [DescW-1:0] rsp_d;

  always_comb begin
    logic [QwordW-1:0] low;
    logic [QwordW-1:0] high;
    low  = pool_rdata[ppipe_lane_q[1]*QwordW+:QwordW];
    high = pool_rdata[{ppipe_lane_q[1][LaneW-1:1], 1'b1}*QwordW+:QwordW];
    if (ppipe_direct_q[1]) begin
      rsp_d = {1'b1, {(DescW - 1) {1'b0}}};
    end else if (ppipe_sgl_q[1]) begin
      rsp_d = {high, low};
    end else begin
      rsp_d = {{(DescW - QwordW) {1'b0}}, low};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else if (reinit_i) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= ppipe_valid_q[1];
      if (ppipe_valid_q[1]) begin
        rsp_q <= rsp_d;
      end
    end
  end

  assign desc_rsp_valid_o = rsp_valid_q;
  assign desc_rsp_o = rsp_q;

  assign idle_o = !done_valid_q & (release_pipe_q == '0) & !xlate_valid_q &
      (xlate_credit_q == '0) & (ppipe_valid_q == '0) & !rsp_valid_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  alloc_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_map_q[alloc_chunk_o]);
  free_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (release_mask & free_map_q) == '0 && (drop_mask & free_map_q) == '0);
  count_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      free_map_q
  ) >= int'(free_count_q));
  reserve_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(free_count_q) + int'(unreserve_i) + int'(release_count) >= int'(reserve_i));
  count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_count_q) <= Chunks);
  xlate_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xq_push |-> xq_ready && xlate_credit_q != '0 && xq_count <= xlate_credit_q);
  map_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_we_i |-> !holds_q[map_tag_i] && map_count_i != '0);
`endif

endmodule
