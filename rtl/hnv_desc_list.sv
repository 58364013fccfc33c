// PRP list and SGL segment reads on the descriptor ID.
module hnv_desc_list
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    localparam int unsigned Chunks = Cfg.pool_chunks,
    localparam int unsigned ChunkW = $clog2(Chunks),
    localparam int unsigned RowsPerChunk = DataBlockBytes / (PoolRowW / 8),
    localparam int unsigned RowW = $clog2(RowsPerChunk),
    localparam int unsigned MapSlots = Cfg.sgl_desc_max * 16 / DataBlockBytes,
    localparam int unsigned SlotW = $clog2(MapSlots),
    localparam int unsigned CountW = $clog2(Chunks + 1),
    localparam int unsigned EntryCountW = DescIdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,
    input logic reinit_i,
    // commands with a list
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input logic [TagW-1:0] cmd_tag_i,
    input logic cmd_fw_i,
    input logic cmd_sgl_i,
    input logic cmd_to_device_i,
    input logic [XferLenW-1:0] cmd_len_i,
    input logic [CountW-1:0] cmd_chunks_i,
    input logic [HostAddrW-1:0] cmd_list_i,  // PRP list pointer
    input logic [EntryCountW-1:0] cmd_entries_i,  // PRP list entries
    input logic [DescW-1:0] cmd_sgl1_i,  // first SGL segment descriptor
    // pool
    input logic [CountW-1:0] free_count_i,
    output logic [CountW-1:0] reserve_o,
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
    // host reads
    output logic ar_valid_o,
    output hnv_host_ax_t ar_o,
    input logic ar_ready_i,
    input logic r_valid_i,
    input hnv_host_r_t r_i,
    output logic r_ready_o,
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
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned PageQwords = 4096 / 8;
  localparam int unsigned BlockQwords = DataBlockBytes / 8;
  localparam int unsigned LeftW = $clog2(2 * (Cfg.sgl_desc_max + 1) + 1);
  localparam int unsigned ReadQwW = $clog2(BlockQwords + 1);
  localparam int unsigned BeatW = $clog2(DataBlockBytes / BeatBytes + 1);
  localparam int unsigned ReadsOut = 8;

  typedef struct packed {
    logic                marker;     // ends the command with status, no beats
    logic [7:0]          sc;
    logic [TagW-1:0]     tag;
    logic                fw;
    logic                sgl;
    logic                to_device;
    logic [XferLenW-1:0] len;
    logic [CountW-1:0]   chunks;     // reserved
    logic [LaneW-1:0]    lane;       // first qword in the first beat
    logic [ReadQwW-1:0]  qwords;
    logic                last;       // last read of the command
    logic                chain_end;  // read ends with the chain entry
  } read_t;

  typedef enum logic [2:0] {
    ArIdle,
    ArSetup,
    ArIssue,
    ArWaitChain,
    ArChain,
    ArMarker
  } ar_state_e;

  // READ ISSUE STATE

  ar_state_e                             ar_state_q;
  logic         [              TagW-1:0] a_tag_q;
  logic                                  a_fw_q;
  logic                                  a_sgl_q;
  logic                                  a_to_device_q;
  logic         [          XferLenW-1:0] a_len_q;
  logic         [            CountW-1:0] a_chunks_q;
  logic         [       EntryCountW-1:0] a_remaining_q;  // PRP entries not yet placed in a page
  logic         [         EntryCountW:0] a_stored_q;  // SGL data descriptors so far
  logic         [         EntryCountW:0] a_segments_q;
  logic         [         HostAddrW-1:0] a_addr_q;
  logic         [             LeftW-1:0] a_left_q;
  logic                                  a_chain_q;
  logic         [             DescW-1:0] a_desc_q;  // chain entry or SGL segment descriptor
  logic                                  a_desc_err_q;
  logic         [                   7:0] a_marker_sc_q;

  logic                                  ar_valid_q;
  hnv_host_ax_t                          ar_q;
  logic                                  rd_push;
  read_t                                 rd_in;
  logic                                  rd_in_ready;
  logic                                  rd_valid;
  read_t                                 rd_head;
  logic                                  rd_pop;
  logic         [$clog2(ReadsOut+1)-1:0] rd_count;
  logic                                  chain_valid;
  logic         [             DescW-1:0] chain_data;
  logic                                  chain_err;

  // Read sizing: up to the next 512-byte boundary, which keeps every read
  // inside one 4 KiB page.
  logic         [           ReadQwW-1:0] issue_room;
  logic         [           ReadQwW-1:0] issue_qwords;
  logic         [             BeatW-1:0] issue_beats;
  logic                                  issue_page_end;
  logic                                  issue_slot;

  always_comb begin
    logic [ReadQwW:0] span;
    issue_room     = ReadQwW'(BlockQwords) - ReadQwW'(a_addr_q[8:3]);
    issue_qwords   = (LeftW'(issue_room) < a_left_q) ? issue_room : ReadQwW'(a_left_q);
    span           = (ReadQwW + 1)'(a_addr_q[4:3]) + (ReadQwW + 1)'(issue_qwords) + 3;
    issue_beats    = BeatW'(span >> 2);
    issue_page_end = LeftW'(issue_qwords) == a_left_q;
  end

  assign issue_slot = (!ar_valid_q | ar_ready_i) & rd_in_ready;

  logic [LeftW-1:0] page_capacity;  // list entries from the pointer to the page end

  assign page_capacity = LeftW'(PageQwords) - LeftW'(a_addr_q[11:3]);

  // SGL segment checks, for the first descriptor from the command and for
  // every chained one.
  logic          [          7:0] seg_sc;
  logic          [EntryCountW:0] seg_data;
  logic                          seg_last;
  hnv_sgl_desc_t                 desc;

  assign desc = hnv_sgl_desc_t'(a_desc_q);

  always_comb begin
    logic [EntryCountW:0] count;
    seg_last = desc.sgl_type == SglLastSegment;
    count    = (EntryCountW + 1)'(desc.length[4+:EntryCountW]);
    seg_data = count - (seg_last ? '0 : (EntryCountW + 1)'(1));
    seg_sc   = ScSuccess;
    if (a_desc_err_q || stop_i) begin
      seg_sc = ScDataTransferError;
    end else if (desc.sgl_type == SglDataBlock || desc.sgl_type == SglBitBucket) begin
      seg_sc = ScInvalidSglSegment;
    end else if (desc.sgl_type != SglSegment && desc.sgl_type != SglLastSegment) begin
      seg_sc = ScSglTypeInvalid;
    end else if (desc.subtype != SglSubAddress) begin
      seg_sc = ScSglTypeInvalid;
    end else if (desc.address[3:0] != '0 || desc.length[3:0] != '0 || desc.length == '0) begin
      seg_sc = ScInvalidSglSegment;
    end else if (desc.length[31:4+EntryCountW] != '0 ||
                 a_stored_q + seg_data > (EntryCountW + 1)'(Cfg.sgl_desc_max) ||
                 a_segments_q == (EntryCountW + 1)'(Cfg.sgl_desc_max)) begin
      seg_sc = ScInvalidSglCount;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_state_q    <= ArIdle;
      a_tag_q       <= '0;
      a_fw_q        <= 1'b0;
      a_sgl_q       <= 1'b0;
      a_to_device_q <= 1'b0;
      a_len_q       <= '0;
      a_chunks_q    <= '0;
      a_remaining_q <= '0;
      a_stored_q    <= '0;
      a_segments_q  <= '0;
      a_addr_q      <= '0;
      a_left_q      <= '0;
      a_chain_q     <= 1'b0;
      a_desc_q      <= '0;
      a_desc_err_q  <= 1'b0;
      a_marker_sc_q <= '0;
      ar_valid_q    <= 1'b0;
      ar_q          <= '0;
    end else if (reinit_i) begin
      ar_state_q <= ArIdle;
      ar_valid_q <= 1'b0;
    end else begin
      if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end

      unique case (ar_state_q)
        ArIdle: begin
          if (cmd_valid_i && cmd_ready_o) begin
            a_tag_q       <= cmd_tag_i;
            a_fw_q        <= cmd_fw_i;
            a_sgl_q       <= cmd_sgl_i;
            a_to_device_q <= cmd_to_device_i;
            a_len_q       <= cmd_len_i;
            a_chunks_q    <= stop_i ? '0 : cmd_chunks_i;
            a_remaining_q <= cmd_entries_i;
            a_stored_q    <= '0;
            a_segments_q  <= '0;
            a_addr_q      <= cmd_list_i;
            a_desc_q      <= cmd_sgl1_i;
            a_desc_err_q  <= 1'b0;
            if (stop_i) begin
              a_marker_sc_q <= ScDataTransferError;
              ar_state_q    <= ArMarker;
            end else begin
              ar_state_q <= cmd_sgl_i ? ArChain : ArSetup;
            end
          end
        end

        // A PRP list page holds (4096 - offset) / 8 entries. When more
        // entries remain than that, its last entry chains to the next page.
        ArSetup: begin
          if (LeftW'(a_remaining_q) > page_capacity) begin
            a_left_q      <= page_capacity;
            a_chain_q     <= 1'b1;
            a_remaining_q <= a_remaining_q - EntryCountW'(page_capacity) + 1'b1;
          end else begin
            a_left_q      <= LeftW'(a_remaining_q);
            a_chain_q     <= 1'b0;
            a_remaining_q <= '0;
          end
          ar_state_q <= ArIssue;
        end

        ArIssue: begin
          if (stop_i) begin
            a_marker_sc_q <= ScDataTransferError;
            ar_state_q    <= ArMarker;
          end else if (!stop_i && issue_slot) begin
            ar_valid_q     <= 1'b1;
            ar_q           <= '0;
            ar_q.id        <= HostIdDesc;
            ar_q.addr      <= a_addr_q;
            ar_q.len       <= 8'(issue_beats - 1'b1);
            ar_q.size      <= AxiSizeBeat;
            ar_q.burst     <= AxiBurstIncr;
            a_addr_q[63:9] <= a_addr_q[63:9] + 1'b1;
            a_addr_q[8:0]  <= '0;
            a_left_q       <= a_left_q - LeftW'(issue_qwords);
            if (issue_page_end) begin
              ar_state_q <= a_chain_q ? ArWaitChain : ArIdle;
            end
          end
        end

        ArWaitChain: begin
          if (chain_valid) begin
            a_desc_q     <= chain_data;
            a_desc_err_q <= chain_err;
            ar_state_q   <= ArChain;
          end
        end

        ArChain: begin
          if (!a_sgl_q) begin
            a_addr_q <= a_desc_q[HostAddrW-1:0];
            if (a_desc_err_q || stop_i) begin
              a_marker_sc_q <= ScDataTransferError;
              ar_state_q    <= ArMarker;
            end else if (a_desc_q[2:0] != '0) begin
              a_marker_sc_q <= ScPrpOffsetInvalid;
              ar_state_q    <= ArMarker;
            end else begin
              ar_state_q <= ArSetup;
            end
          end else begin
            a_addr_q     <= a_desc_q[HostAddrW-1:0];
            a_left_q     <= LeftW'(a_desc_q[64+4+:EntryCountW]) << 1;
            a_chain_q    <= !seg_last;
            a_stored_q   <= a_stored_q + seg_data;
            a_segments_q <= a_segments_q + 1'b1;
            if (seg_sc != ScSuccess) begin
              a_marker_sc_q <= seg_sc;
              ar_state_q    <= ArMarker;
            end else begin
              ar_state_q <= ArIssue;
            end
          end
        end

        ArMarker: begin
          if (rd_in_ready) begin
            ar_state_q <= ArIdle;
          end
        end

        default: ar_state_q <= ArIdle;
      endcase
    end
  end

  assign cmd_ready_o = (ar_state_q == ArIdle) & (stop_i | (free_count_i >= cmd_chunks_i));
  assign reserve_o   = (cmd_valid_i & cmd_ready_o & !stop_i) ? cmd_chunks_i : '0;
  assign ar_valid_o  = ar_valid_q;
  assign ar_o        = ar_q;

  // OUTSTANDING READS

  always_comb begin
    rd_in           = '0;
    rd_in.tag       = a_tag_q;
    rd_in.fw        = a_fw_q;
    rd_in.sgl       = a_sgl_q;
    rd_in.to_device = a_to_device_q;
    rd_in.len       = a_len_q;
    rd_in.chunks    = a_chunks_q;
    if (ar_state_q == ArMarker) begin
      rd_in.marker = 1'b1;
      rd_in.sc     = a_marker_sc_q;
      rd_in.last   = 1'b1;
    end else begin
      rd_in.lane      = a_addr_q[3+:LaneW];
      rd_in.qwords    = issue_qwords;
      rd_in.last      = issue_page_end & !a_chain_q;
      rd_in.chain_end = issue_page_end & a_chain_q;
    end
  end

  assign rd_push = (ar_state_q == ArMarker) ? rd_in_ready :
      (ar_state_q == ArIssue) & !stop_i & issue_slot;

  hnv_fifo #(
      .T    (read_t),
      .Depth(ReadsOut)
  ) u_read_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit_i),
      .in_valid_i (rd_push),
      .in_ready_o (rd_in_ready),
      .in_data_i  (rd_in),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_head),
      .count_o    (rd_count)
  );

  logic fill_idle;

  hnv_desc_fill #(
      .Cfg     (Cfg),
      .ReadsOut(ReadsOut)
  ) u_fill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stop_i        (stop_i),
      .reinit_i      (reinit_i),
      .rd_valid_i    (rd_valid),
      .rd_marker_i   (rd_head.marker),
      .rd_sc_i       (rd_head.sc),
      .rd_tag_i      (rd_head.tag),
      .rd_fw_i       (rd_head.fw),
      .rd_sgl_i      (rd_head.sgl),
      .rd_to_device_i(rd_head.to_device),
      .rd_len_i      (rd_head.len),
      .rd_chunks_i   (rd_head.chunks),
      .rd_lane_i     (rd_head.lane),
      .rd_qwords_i   (rd_head.qwords),
      .rd_last_i     (rd_head.last),
      .rd_chain_end_i(rd_head.chain_end),
      .rd_pop_o      (rd_pop),
      .r_valid_i     (r_valid_i),
      .r_i           (r_i),
      .r_ready_o     (r_ready_o),
      .chain_valid_o (chain_valid),
      .chain_data_o  (chain_data),
      .chain_err_o   (chain_err),
      .unreserve_o   (unreserve_o),
      .alloc_o       (alloc_o),
      .alloc_chunk_i (alloc_chunk_i),
      .row_we_o      (row_we_o),
      .row_chunk_o   (row_chunk_o),
      .row_index_o   (row_index_o),
      .row_data_o    (row_data_o),
      .map_we_o      (map_we_o),
      .map_tag_o     (map_tag_o),
      .map_sgl_o     (map_sgl_o),
      .map_count_o   (map_count_o),
      .map_chunks_o  (map_chunks_o),
      .drop_o        (drop_o),
      .drop_count_o  (drop_count_o),
      .drop_chunks_o (drop_chunks_o),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_tag_o    (done_tag_o),
      .done_fw_o     (done_fw_o),
      .done_status_o (done_status_o),
      .idle_o        (fill_idle)
  );

  // Reserved descriptor bits are not checked
  logic unused_reserved;
  assign unused_reserved = ^desc.reserved;

  assign idle_o = (ar_state_q == ArIdle) & !ar_valid_q & !rd_valid & fill_idle;

  // ASSERTIONS

`ifndef SYNTHESIS
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && ar_o == $past(
      ar_o
  ));
  read_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_push |-> rd_in_ready && 32'(rd_count) < ReadsOut);
  ar_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> 32'(ar_o.addr[11:5]) * 32 + (32'(ar_o.len) + 1) * 32 <= 4096);
`endif

endmodule
