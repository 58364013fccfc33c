// Segment to data request splitter shared by both DMA directions.
module hnv_dma_split
  import hnv_pkg::*;
#(
    parameter  int unsigned TrackW  = 4,
    localparam int unsigned ReqLenW = $clog2(DataBlockBytes) + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  hnv_ctrl_t                 ctrl_i,
    // segments
    input  logic                      seg_valid_i,
    input  hnv_seg_t                  seg_i,
    output logic                      seg_ready_o,
    // transfer tracker
    input  logic                      open_ready_i,
    input  logic      [   TrackW-1:0] open_slot_i,
    output logic                      open_valid_o,
    output logic                      inc_valid_o,
    output logic      [   TrackW-1:0] inc_slot_o,
    output logic                      close_valid_o,
    output logic      [   TrackW-1:0] close_slot_o,
    output logic                      abort_valid_o,
    output logic      [   TrackW-1:0] abort_slot_o,
    // data requests
    output logic                      req_valid_o,
    output logic      [HostAddrW-1:0] req_host_addr_o,
    output logic      [ BufAddrW-1:0] req_buf_addr_o,
    output logic      [  ReqLenW-1:0] req_length_o,
    output logic      [   TrackW-1:0] req_slot_o,
    input  logic                      req_ready_i,
    output logic                      idle_o
);

  localparam int unsigned BlockW = $clog2(DataBlockBytes);
  localparam int unsigned PageW = PageOffW;
  localparam int unsigned HostPageW = HostAddrW - PageW;
  localparam int unsigned BufPageW = BufAddrW - PageW;
  localparam int unsigned PageBytes = 1 << PageW;

  // SEGMENT REGISTER
  logic                 seg_q;
  logic [HostPageW-1:0] host_page_q;
  logic [HostPageW-1:0] host_page_next_q;
  logic [    PageW-1:0] host_low_q;
  logic [ BufPageW-1:0] buf_page_q;
  logic [ BufPageW-1:0] buf_page_next_q;
  logic [    PageW-1:0] buf_low_q;
  logic [  SegLenW-1:0] remaining_q;
  logic                 bucket_q;
  logic                 stopped_q;
  logic                 last_q;
  logic [   TrackW-1:0] slot_q;
  logic                 active_q;

  // PIECE LENGTH
  // A piece ends at the next 512-byte host block or 4 KiB buffer page, so the
  // buffer side of every request is one AXI burst.
  logic [  SegLenW-1:0] host_room;
  logic [  SegLenW-1:0] buf_room;
  logic [  SegLenW-1:0] piece;
  logic [      PageW:0] host_low_next;
  logic [      PageW:0] buf_low_next;
  logic                 piece_final;

  assign host_room = SegLenW'(DataBlockBytes) - SegLenW'(host_low_q[BlockW-1:0]);
  assign buf_room  = SegLenW'(PageBytes) - SegLenW'(buf_low_q);

  always_comb begin
    piece = remaining_q;
    if (host_room <= piece && host_room <= buf_room) begin
      piece = host_room;
    end else if (buf_room <= piece) begin
      piece = buf_room;
    end
  end

  assign host_low_next = {1'b0, host_low_q} + piece;
  assign buf_low_next  = {1'b0, buf_low_q} + piece;
  // HANDSHAKES
  // Bit buckets and segments caught by a stop are consumed in one step
  // without a request.
  logic skip;
  logic req_free;
  logic step;
  logic load;

  assign skip = bucket_q || stopped_q || ctrl_i.stop;
  assign piece_final = skip || (piece == remaining_q);
  assign req_free = !req_valid_o || req_ready_i;
  assign step = seg_q && (skip || req_free);
  assign seg_ready_o = active_q && (!seg_q || (step && piece_final))
      && (!seg_i.first || open_ready_i);
  assign load = seg_valid_i && seg_ready_o;
  assign open_valid_o = load && seg_i.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      seg_q    <= 1'b0;
    end else if (ctrl_i.reinit) begin
      active_q <= 1'b1;
      seg_q    <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (load) begin
        seg_q <= 1'b1;
      end else if (step && piece_final) begin
        seg_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_page_q      <= '0;
      host_page_next_q <= '0;
      host_low_q       <= '0;
      buf_page_q       <= '0;
      buf_page_next_q  <= '0;
      buf_low_q        <= '0;
      remaining_q      <= '0;
      bucket_q         <= 1'b0;
      last_q           <= 1'b0;
      slot_q           <= '0;
    end else if (load) begin
      host_page_q      <= seg_i.host_addr[HostAddrW-1:PageW];
      host_page_next_q <= seg_i.host_addr[HostAddrW-1:PageW] + 1'b1;
      host_low_q       <= seg_i.host_addr[PageW-1:0];
      buf_page_q       <= seg_i.buf_addr[BufAddrW-1:PageW];
      buf_page_next_q  <= seg_i.buf_addr[BufAddrW-1:PageW] + 1'b1;
      buf_low_q        <= seg_i.buf_addr[PageW-1:0];
      remaining_q      <= seg_i.length;
      bucket_q         <= seg_i.bit_bucket;
      last_q           <= seg_i.last;
      if (seg_i.first) begin
        slot_q <= open_slot_i;
      end
    end else if (step) begin
      remaining_q <= remaining_q - piece;
      host_low_q  <= host_low_next[PageW-1:0];
      buf_low_q   <= buf_low_next[PageW-1:0];
      if (host_low_next[PageW]) begin
        host_page_q <= host_page_next_q;
      end
      if (buf_low_next[PageW]) begin
        buf_page_q <= buf_page_next_q;
      end
    end
  end

  // REQUEST REGISTER
  logic emit;

  assign emit = step && !skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o <= 1'b0;
    end else if (ctrl_i.reinit) begin
      req_valid_o <= 1'b0;
    end else if (emit) begin
      req_valid_o <= 1'b1;
    end else if (req_ready_i) begin
      req_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_host_addr_o <= '0;
      req_buf_addr_o  <= '0;
      req_length_o    <= '0;
      req_slot_o      <= '0;
    end else if (emit) begin
      req_host_addr_o <= {host_page_q, host_low_q};
      req_buf_addr_o  <= {buf_page_q, buf_low_q};
      req_length_o    <= ReqLenW'(piece);
      req_slot_o      <= slot_q;
    end
  end

  // TRACKER EVENTS
  // A stop in the middle of a segment drops its remaining pieces and marks
  // the transfer aborted.
  assign inc_valid_o   = emit;
  assign inc_slot_o    = slot_q;
  assign close_valid_o = step && piece_final && last_q;
  assign close_slot_o  = slot_q;
  assign abort_valid_o = step && (stopped_q || ctrl_i.stop);
  assign abort_slot_o  = slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      stopped_q <= 1'b0;
    end else if (load) begin
      stopped_q <= ctrl_i.stop;
    end else if (ctrl_i.stop && seg_q) begin
      stopped_q <= 1'b1;
    end
  end

  assign idle_o = !seg_q && !req_valid_o;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.enabled, seg_i.tag, seg_i.firmware};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_host_addr_o
  ) && $stable(
      req_buf_addr_o
  ) && $stable(
      req_length_o
  ) && $stable(
      req_slot_o
  ));

  a_seg_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_i |-> seg_i.length != 0 && seg_i.length <= SegLenW'(PageBytes)
      && seg_i.length[1:0] == 2'b00 && seg_i.host_addr[1:0] == 2'b00
      && seg_i.buf_addr[1:0] == 2'b00);

  // Segments of one transfer arrive together, from first to last
  logic framing_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framing_open_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      framing_open_q <= 1'b0;
    end else if (load) begin
      framing_open_q <= !seg_i.last;
    end
  end

  a_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> seg_i.first == !framing_open_q);

  a_piece_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> piece != 0 && piece <= SegLenW'(DataBlockBytes));
`endif

endmodule
