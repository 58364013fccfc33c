// Formal harness for the free chunks and counter of hnv_desc_pool against the owners of every chunk.
module hnv_formal_desc_pool
  import hnv_pkg::*;
#(
    parameter  int unsigned Chunks   = 4,
    parameter  int unsigned NumCtx   = 4,
    localparam int unsigned ChunkW   = $clog2(Chunks),
    localparam int unsigned CountW   = $clog2(Chunks + 1),
    localparam int unsigned MapSlots = 4,
    localparam int unsigned SlotW    = $clog2(MapSlots),
    localparam int unsigned RowW     = $clog2(DataBlockBytes / (PoolRowW / 8))
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    reinit_i,
    input logic         [  CountW-1:0]             reserve_i,
    input logic         [  CountW-1:0]             unreserve_i,
    input logic                                    alloc_i,
    input logic                                    row_we_i,
    input logic         [  ChunkW-1:0]             row_chunk_i,
    input logic         [    RowW-1:0]             row_index_i,
    input logic                                    map_we_i,
    input logic         [    TagW-1:0]             map_tag_i,
    input logic                                    map_sgl_i,
    input logic         [     SlotW:0]             map_count_i,
    input logic         [MapSlots-1:0][ChunkW-1:0] map_chunks_i,
    input logic                                    drop_i,
    input logic         [     SlotW:0]             drop_count_i,
    input logic         [MapSlots-1:0][ChunkW-1:0] drop_chunks_i,
    input logic                                    data_done_valid_i,
    input logic         [    TagW-1:0]             data_done_tag_i,
    input logic                                    desc_rd_valid_i,
    input hnv_desc_rd_t                            desc_rd_i
);

  function automatic hnv_cfg_t small_cfg();
    hnv_cfg_t cfg;
    cfg = HnvDefaultCfg;
    cfg.num_ctx = NumCtx;
    cfg.pool_chunks = Chunks;
    cfg.sgl_desc_max = MapSlots * DataBlockBytes / 16;
    return cfg;
  endfunction

  localparam hnv_cfg_t Cfg = small_cfg();
  localparam int unsigned TagAddrW = $clog2(NumCtx);

  logic [CountW-1:0] free_count;
  logic [ChunkW-1:0] alloc_chunk;
  logic              data_done_ready;
  logic              desc_rd_ready;
  logic              desc_rsp_valid;
  logic [ DescW-1:0] desc_rsp;
  logic              idle;

  // UNIT
  // The pool RAM holds only descriptor data, so its read data is left free.
  hnv_desc_pool #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reinit_i         (reinit_i),
      .free_count_o     (free_count),
      .reserve_i        (reserve_i),
      .unreserve_i      (unreserve_i),
      .alloc_i          (alloc_i),
      .alloc_chunk_o    (alloc_chunk),
      .row_we_i         (row_we_i),
      .row_chunk_i      (row_chunk_i),
      .row_index_i      (row_index_i),
      .row_data_i       ('0),
      .map_we_i         (map_we_i),
      .map_tag_i        (map_tag_i),
      .map_sgl_i        (map_sgl_i),
      .map_count_i      (map_count_i),
      .map_chunks_i     (map_chunks_i),
      .drop_i           (drop_i),
      .drop_count_i     (drop_count_i),
      .drop_chunks_i    (drop_chunks_i),
      .data_done_valid_i(data_done_valid_i),
      .data_done_tag_i  (data_done_tag_i),
      .data_done_ready_o(data_done_ready),
      .desc_rd_valid_i  (desc_rd_valid_i),
      .desc_rd_i        (desc_rd_i),
      .desc_rd_ready_o  (desc_rd_ready),
      .desc_rsp_valid_o (desc_rsp_valid),
      .desc_rsp_o       (desc_rsp),
      .idle_o           (idle)
  );

  // LIST MASKS
  logic [Chunks-1:0] map_mask;
  logic [Chunks-1:0] drop_mask;
  logic              map_distinct;
  logic              drop_distinct;

  always_comb begin
    map_mask      = '0;
    drop_mask     = '0;
    map_distinct  = 1'b1;
    drop_distinct = 1'b1;
    for (int unsigned s = 0; s < MapSlots; s++) begin
      if (s < 32'(map_count_i)) begin
        map_distinct = map_distinct && !map_mask[map_chunks_i[s]];
        map_mask[map_chunks_i[s]] = 1'b1;
      end
      if (s < 32'(drop_count_i)) begin
        drop_distinct = drop_distinct && !drop_mask[drop_chunks_i[s]];
        drop_mask[drop_chunks_i[s]] = 1'b1;
      end
    end
  end

  // REFERENCE
  // Every chunk is free, being filled, held by one tag, or on its way back.
  logic [CountW-1:0] reserved;
  logic [Chunks-1:0] filling;
  logic [NumCtx-1:0][Chunks-1:0] held;
  logic [1:0][Chunks-1:0] returning;
  logic [1:0][TagAddrW-1:0] returning_tag;
  logic [1:0] returning_valid;
  logic [Chunks-1:0] owned;
  logic [Chunks-1:0] held_any;
  logic [CountW-1:0] owned_count;
  logic release_start;
  logic [TagAddrW-1:0] release_tag;

  assign release_start = u_dut.release_rd;
  assign release_tag   = u_dut.done_tag_q[TagAddrW-1:0];

  always_comb begin
    held_any = '0;
    for (int unsigned t = 0; t < NumCtx; t++) begin
      held_any = held_any | held[t];
    end
    owned = filling | held_any | returning[0] | returning[1];
    owned_count = '0;
    for (int unsigned c = 0; c < Chunks; c++) begin
      owned_count = owned_count + CountW'(owned[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved        <= '0;
      filling         <= '0;
      held            <= '0;
      returning       <= '0;
      returning_tag   <= '0;
      returning_valid <= '0;
    end else if (reinit_i) begin
      reserved        <= '0;
      filling         <= '0;
      held            <= '0;
      returning       <= '0;
      returning_valid <= '0;
    end else begin
      reserved <= reserved + reserve_i - unreserve_i - CountW'(alloc_i);

      filling <= filling & ~(map_we_i ? map_mask : '0) & ~(drop_i ? drop_mask : '0) |
          (alloc_i ? Chunks'(1) << alloc_chunk : '0);
      for (int unsigned t = 0; t < NumCtx; t++) begin
        if (release_start && release_tag == TagAddrW'(t)) begin
          held[t] <= '0;
        end else if (map_we_i && map_tag_i == TagW'(t)) begin
          held[t] <= map_mask;
        end
      end

      returning[0]       <= release_start ? held[release_tag] : '0;
      returning[1]       <= returning[0];
      returning_tag[0]   <= release_tag;
      returning_tag[1]   <= returning_tag[0];
      returning_valid[0] <= release_start;
      returning_valid[1] <= returning_valid[0];
    end
  end

  // PROPERTIES
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_count) <= Chunks);

  a_count_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_count) + 32'(reserved) + 32'(owned_count) == Chunks);

  a_free_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.free_map_q == ~owned);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_i || (u_dut.free_map_q[alloc_chunk] && !owned[alloc_chunk]));

  a_release_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.release_pipe_q == returning_valid &&
      (!returning_valid[1] || u_dut.release_mask == returning[1]));

  // INDUCTION INVARIANTS
  // The map word of every holding tag, and the word on its way through the
  // map RAM read, name exactly the chunks that the reference gives the tag.
  localparam int unsigned MapW = 1 + SlotW + 1 + MapSlots * ChunkW;

  function automatic logic [Chunks-1:0] word_mask(input logic [MapW-1:0] word);
    logic [SlotW:0] count;
    word_mask = '0;
    count = word[MapSlots*ChunkW+:SlotW+1];
    for (int unsigned s = 0; s < MapSlots; s++) begin
      if (s < 32'(count)) begin
        word_mask[word[s*ChunkW+:ChunkW]] = 1'b1;
      end
    end
  endfunction

  function automatic int unsigned ones(input logic [Chunks-1:0] mask);
    ones = 0;
    for (int unsigned c = 0; c < Chunks; c++) begin
      ones += 32'(mask[c]);
    end
  endfunction

  function automatic logic word_matches(input logic [MapW-1:0] word, input logic [Chunks-1:0] mask);
    return word_mask(word) == mask && 32'(word[MapSlots*ChunkW+:SlotW+1]) == ones(mask);
  endfunction

  logic        [NumCtx-1:0][MapW-1:0] map_word;
  logic        [  MapW-1:0]           tile_rdata;
  int unsigned                        parts_count;

  for (genvar t = 0; t < NumCtx; t++) begin : g_map
    assign map_word[t] = u_dut.u_map_ram.g_row[0].g_column[0].u_tile.g_array.mem[t];
  end
  assign tile_rdata = u_dut.u_map_ram.row_rdata[0];

  always_comb begin
    parts_count = ones(filling) + ones(returning[0]) + ones(returning[1]);
    for (int unsigned t = 0; t < NumCtx; t++) begin
      parts_count += ones(held[t]);
    end
  end

  a_owners_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) parts_count == 32'(owned_count));

  a_done_tag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_dut.done_valid_q || 32'(u_dut.done_tag_q) < NumCtx);

  a_read0_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !returning_valid[0] || (u_dut.u_map_ram.read_q && returning[0] != '0 &&
      word_matches(
      tile_rdata, returning[0]
  )));

  a_read1_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !returning_valid[1] || (returning[1] != '0 && word_matches(
      u_dut.map_rdata, returning[1]
  )));

  for (genvar t = 0; t < NumCtx; t++) begin : g_tag
    a_holds_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.holds_q[t] == (held[t] != '0));

    a_word_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held[t] == '0 || word_matches(
        map_word[t], held[t]
    ));
  end

  // INPUT PROTOCOL
  // Reservations never exceed the free count, and an allocation or an unused
  // reservation is returned only against a reservation. A finished or failed
  // list names distinct chunks that it filled. A list is written only for a
  // tag that holds no chunks and whose data done is not in the pool, as the
  // tag lifecycle guarantees.
  logic map_tag_busy;

  assign map_tag_busy = (u_dut.done_valid_q && u_dut.done_tag_q == map_tag_i) ||
      (data_done_valid_i && data_done_tag_i == map_tag_i) ||
      (returning_valid[0] && returning_tag[0] == map_tag_i[TagAddrW-1:0]) ||
      (returning_valid[1] && returning_tag[1] == map_tag_i[TagAddrW-1:0]);

  m_reserve_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_i <= free_count && 32'(unreserve_i) + 32'(alloc_i) <= 32'(reserved));

  m_map_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !map_we_i || (32'(map_tag_i) < NumCtx && held[map_tag_i[TagAddrW-1:0]] == '0 &&
      !map_tag_busy && map_count_i != '0 && 32'(map_count_i) <= MapSlots && map_distinct &&
      (map_mask & ~filling) == '0));

  m_drop_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !drop_i || (32'(drop_count_i) <= MapSlots && drop_distinct && (drop_mask & ~filling) == '0 &&
      (!map_we_i || (drop_mask & map_mask) == '0)));

  m_tags_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (!data_done_valid_i || 32'(data_done_tag_i) < NumCtx) &&
      (!desc_rd_valid_i || 32'(desc_rd_i.tag) < NumCtx));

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
