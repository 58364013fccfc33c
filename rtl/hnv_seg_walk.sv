// Transfer to host segment conversion.
module hnv_seg_walk
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  hnv_ctrl_t                   ctrl_i,
    // transfers
    input  logic                        xfer_valid_i,
    input  hnv_xfer_t                   xfer_i,
    output logic                        xfer_ready_o,
    // context fields
    output logic                        fld_req_valid_o,
    output logic            [ TagW-1:0] fld_req_tag_o,
    input  logic                        fld_req_ready_i,
    input  logic                        fld_rsp_valid_i,
    input  hnv_ctx_fields_t             fld_rsp_i,
    // descriptor pool
    output logic                        desc_rd_valid_o,
    output hnv_desc_rd_t                desc_rd_o,
    input  logic                        desc_rd_ready_i,
    input  logic                        desc_rsp_valid_i,
    input  logic            [DescW-1:0] desc_rsp_i,
    // segments
    output logic                        c2h_seg_valid_o,
    output hnv_seg_t                    c2h_seg_o,
    input  logic                        c2h_seg_ready_i,
    output logic                        h2c_seg_valid_o,
    output hnv_seg_t                    h2c_seg_o,
    input  logic                        h2c_seg_ready_i,
    output logic                        idle_o
);

  localparam int unsigned Depth = 4;  // transfers between intake and the walk
  localparam int unsigned DepthW = $clog2(Depth + 1);
  localparam int unsigned PosW = XferLenW + 1;  // PRP1 offset plus data offset
  localparam int unsigned PageIdxW = PosW - PageOffW;
  localparam int unsigned CurIdxW = DescIdxW + 1;
  localparam int unsigned DescLenW = 32;
  localparam int unsigned LeftW = XferLenW + 1;  // descriptor bytes left, clamped
  localparam int unsigned PageBytes = 4096;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [XferOffW-1:0] offset;
    logic [XferLenW-1:0] length;
    logic [BufAddrW-1:0] buf_addr;
    logic                to_device;
    logic                firmware;
    logic                sgl;
    logic                two_pages;  // PRP2 is the second page, not a list
    logic [PosW-1:0]     position;   // byte position from the PRP1 page start
    hnv_dptr_t           dptr;
  } walk_t;

  typedef struct packed {
    logic [CurIdxW-1:0]  index;
    logic [DescLenW-1:0] offset;
  } cursor_t;

  typedef enum logic [3:0] {
    WkIdle,
    WkPrpPage,
    WkCursor,
    WkCursorWait,
    WkDescReq,
    WkDescWait,
    WkAddrLow,
    WkAddrHigh,
    WkSegSize,
    WkSegEmit
  } walk_state_e;

  // INTAKE

  logic                   intake_free;
  logic                   intake_valid;
  logic      [DepthW-1:0] credit_q;
  logic                   intake_load;
  hnv_xfer_t              pend_head;
  logic                   walk_push;
  walk_t                  walk_in;
  logic                   walk_valid;
  logic                   walk_ready;
  walk_t                  walk_head;
  logic      [DepthW-1:0] pend_count;
  logic      [DepthW-1:0] walk_count;
  logic                   walk_pop;

  assign intake_load  = intake_free & xfer_valid_i & (credit_q != DepthW'(Depth));
  assign xfer_ready_o = intake_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (ctrl_i.reinit) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + DepthW'(intake_load) - DepthW'(walk_pop);
    end
  end

  hnv_fld_stage #(
      .T    (hnv_xfer_t),
      .Depth(Depth)
  ) u_fld_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .free_o         (intake_free),
      .load_i         (intake_load),
      .data_i         (xfer_i),
      .tag_i          (xfer_i.tag),
      .held_o         (intake_valid),
      .fld_req_valid_o(fld_req_valid_o),
      .fld_req_tag_o  (fld_req_tag_o),
      .fld_req_ready_i(fld_req_ready_i),
      .fld_rsp_valid_i(fld_rsp_valid_i),
      .pend_head_o    (pend_head),
      .pend_count_o   (pend_count)
  );

  // Fields arrive with the transfer they belong to. The PRP byte position
  // and the page count are formed before the transfer is queued.
  always_comb begin
    logic [PosW-1:0] total;
    total = PosW'(fld_rsp_i.dptr.prp1[PageOffW-1:0]) + PosW'(fld_rsp_i.data_len);
    walk_in = '0;
    walk_in.tag = pend_head.tag;
    walk_in.offset = pend_head.offset;
    walk_in.length = pend_head.length;
    walk_in.buf_addr = pend_head.buf_addr;
    walk_in.to_device = pend_head.to_device;
    walk_in.firmware = pend_head.firmware;
    walk_in.sgl = fld_rsp_i.psdt != PsdtPrp;
    walk_in.two_pages = (total > PosW'(PageBytes)) && (total <= PosW'(2 * PageBytes)) &&
        !pend_head.firmware;
    walk_in.position = PosW'(fld_rsp_i.dptr.prp1[PageOffW-1:0]) + PosW'(pend_head.offset);
    walk_in.dptr = fld_rsp_i.dptr;
  end

  assign walk_push = fld_rsp_valid_i;

  hnv_fifo #(
      .T    (walk_t),
      .Depth(Depth)
  ) u_walk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (walk_push),
      .in_ready_o (walk_ready),
      .in_data_i  (walk_in),
      .out_valid_o(walk_valid),
      .out_ready_i(walk_pop),
      .out_data_o (walk_head),
      .count_o    (walk_count)
  );

  // WALK
  // Every transfer walks its descriptors one at a time: the current one is
  // a PRP page or an SGL data descriptor, and each segment ends at the
  // transfer end, the descriptor end or a 4 KiB host boundary.

  walk_state_e                   state_q;
  walk_t                         cur_q;
  logic                          direct_q;  // SGL1 is the only descriptor
  logic          [ PageIdxW-1:0] page_q;  // PRP page index
  logic          [ PageOffW-1:0] in_page_q;  // PRP offset into that page
  cursor_t                       cursor_q;  // SGL descriptor and offset into it
  logic          [HostAddrW-1:0] desc_addr_q;
  logic          [ DescLenW-1:0] desc_len_q;
  logic                          bucket_q;
  logic          [HostAddrW-1:0] host_addr_q;
  logic                          carry_q;
  logic          [    LeftW-1:0] desc_left_q;
  logic          [ XferLenW-1:0] remaining_q;
  logic          [ BufAddrW-1:0] buf_addr_q;
  logic                          first_q;
  logic          [  SegLenW-1:0] chunk_q;
  logic                          chunk_xfer_end_q;
  logic                          chunk_desc_end_q;
  logic          [          1:0] wait_q;
  logic                          dr_valid_q;
  hnv_desc_rd_t                  dr_q;
  logic                          seg_valid_q;
  hnv_seg_t                      seg_q;
  logic                          seg_to_device_q;
  logic                          seg_free;
  logic                          cursor_req;
  logic                          cursor_we;
  cursor_t                       cursor_wdata;
  cursor_t                       cursor_rdata;
  hnv_sgl_desc_t                 rsp_desc;
  hnv_sgl_desc_t                 sgl1;

  assign rsp_desc = hnv_sgl_desc_t'(desc_rsp_i);
  assign sgl1     = hnv_sgl_desc_t'(walk_head.dptr);
  assign walk_pop = (state_q == WkIdle) & walk_valid;
  assign seg_free = !seg_valid_q | (seg_to_device_q ? h2c_seg_ready_i : c2h_seg_ready_i);

  // Sizing: the least of transfer bytes left, descriptor bytes left and
  // bytes to the next 4 KiB host boundary.
  logic [SegLenW-1:0] room;
  logic [  LeftW-1:0] size_candidate;
  logic [SegLenW-1:0] size;

  always_comb begin
    room           = SegLenW'(PageBytes) - SegLenW'(host_addr_q[PageOffW-1:0]);
    size_candidate = (LeftW'(remaining_q) < desc_left_q) ? LeftW'(remaining_q) : desc_left_q;
    size           = (size_candidate < LeftW'(room)) ? SegLenW'(size_candidate) : room;
  end

  function automatic logic [LeftW-1:0] clamp_left(input logic [DescLenW:0] left);
    if (left[DescLenW:LeftW-1] != '0) begin
      return {1'b1, {(LeftW - 1) {1'b0}}};
    end
    return LeftW'(left);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= WkIdle;
      cur_q            <= '0;
      direct_q         <= 1'b0;
      page_q           <= '0;
      in_page_q        <= '0;
      cursor_q         <= '0;
      desc_addr_q      <= '0;
      desc_len_q       <= '0;
      bucket_q         <= 1'b0;
      host_addr_q      <= '0;
      carry_q          <= 1'b0;
      desc_left_q      <= '0;
      remaining_q      <= '0;
      buf_addr_q       <= '0;
      first_q          <= 1'b0;
      chunk_q          <= '0;
      chunk_xfer_end_q <= 1'b0;
      chunk_desc_end_q <= 1'b0;
      wait_q           <= '0;
      dr_valid_q       <= 1'b0;
      dr_q             <= '0;
      seg_valid_q      <= 1'b0;
      seg_q            <= '0;
      seg_to_device_q  <= 1'b0;
    end else if (ctrl_i.reinit) begin
      state_q     <= WkIdle;
      dr_valid_q  <= 1'b0;
      seg_valid_q <= 1'b0;
    end else begin
      if (desc_rd_ready_i) begin
        dr_valid_q <= 1'b0;
      end
      if (seg_valid_q && (seg_to_device_q ? h2c_seg_ready_i : c2h_seg_ready_i)) begin
        seg_valid_q <= 1'b0;
      end

      unique case (state_q)
        WkIdle: begin
          if (walk_valid) begin
            cur_q       <= walk_head;
            remaining_q <= walk_head.length;
            buf_addr_q  <= walk_head.buf_addr;
            first_q     <= 1'b1;
            page_q      <= walk_head.position[PosW-1:PageOffW];
            in_page_q   <= walk_head.position[PageOffW-1:0];
            direct_q    <= sgl1.sgl_type == SglDataBlock || sgl1.sgl_type == SglBitBucket;
            if (!walk_head.sgl) begin
              state_q <= WkPrpPage;
            end else if (sgl1.sgl_type == SglDataBlock || sgl1.sgl_type == SglBitBucket) begin
              desc_addr_q     <= sgl1.address;
              desc_len_q      <= sgl1.length;
              bucket_q        <= sgl1.sgl_type == SglBitBucket;
              cursor_q.index  <= '0;
              cursor_q.offset <= DescLenW'(walk_head.offset);
              state_q         <= WkAddrLow;
            end else begin
              state_q <= WkCursor;
            end
          end
        end

        // Page 0 is PRP1 and page 1 of a two-page command is PRP2. Other
        // pages come from the pool. A firmware transfer always asks the pool,
        // which answers with the direct flag when PRP2 is the second page.
        WkPrpPage: begin
          bucket_q    <= 1'b0;
          desc_left_q <= LeftW'(PageBytes) - LeftW'(in_page_q);
          if (page_q == '0) begin
            host_addr_q <= {cur_q.dptr.prp1[HostAddrW-1:PageOffW], in_page_q};
            state_q     <= WkSegSize;
          end else if (page_q == PageIdxW'(1) && cur_q.two_pages) begin
            host_addr_q <= {cur_q.dptr.prp2[HostAddrW-1:PageOffW], in_page_q};
            state_q     <= WkSegSize;
          end else begin
            dr_valid_q <= 1'b1;
            dr_q.tag   <= cur_q.tag;
            dr_q.index <= DescIdxW'(page_q - 1'b1);
            state_q    <= WkDescWait;
          end
        end

        WkCursor: begin
          if (cur_q.offset == '0) begin
            cursor_q <= '0;
            state_q  <= WkDescReq;
          end else begin
            wait_q  <= '0;
            state_q <= WkCursorWait;
          end
        end

        WkCursorWait: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'd1) begin
            cursor_q <= cursor_rdata;
            state_q  <= WkDescReq;
          end
        end

        WkDescReq: begin
          dr_valid_q <= 1'b1;
          dr_q.tag   <= cur_q.tag;
          dr_q.index <= DescIdxW'(cursor_q.index);
          state_q    <= WkDescWait;
        end

        WkDescWait: begin
          if (desc_rsp_valid_i) begin
            if (!cur_q.sgl) begin
              if (desc_rsp_i[DescW-1]) begin
                host_addr_q <= {cur_q.dptr.prp2[HostAddrW-1:PageOffW], in_page_q};
              end else begin
                host_addr_q <= {desc_rsp_i[HostAddrW-1:PageOffW], in_page_q};
              end
              state_q <= WkSegSize;
            end else begin
              desc_addr_q <= rsp_desc.address;
              desc_len_q  <= rsp_desc.length;
              bucket_q    <= rsp_desc.sgl_type == SglBitBucket;
              state_q     <= WkAddrLow;
            end
          end
        end

        // SGL address plus offset, split over two cycles
        WkAddrLow: begin
          {carry_q, host_addr_q[31:0]} <= {1'b0, desc_addr_q[31:0]} + {1'b0, cursor_q.offset};
          desc_left_q <= clamp_left({1'b0, desc_len_q} - {1'b0, cursor_q.offset});
          if (cursor_q.offset >= desc_len_q) begin
            // zero-length descriptor, or the cursor sits at its end
            cursor_q.index  <= cursor_q.index + 1'b1;
            cursor_q.offset <= '0;
            state_q         <= WkDescReq;
          end else begin
            state_q <= WkAddrHigh;
          end
        end

        WkAddrHigh: begin
          host_addr_q[HostAddrW-1:32] <= desc_addr_q[HostAddrW-1:32] + 32'(carry_q);
          if (bucket_q) begin
            host_addr_q <= '0;
          end
          state_q <= WkSegSize;
        end

        WkSegSize: begin
          chunk_q          <= size;
          chunk_xfer_end_q <= LeftW'(size) == LeftW'(remaining_q);
          chunk_desc_end_q <= LeftW'(size) == desc_left_q;
          state_q          <= WkSegEmit;
        end

        WkSegEmit: begin
          if (seg_free) begin
            seg_valid_q                       <= 1'b1;
            seg_to_device_q                   <= cur_q.to_device;
            seg_q.tag                         <= cur_q.tag;
            seg_q.host_addr                   <= host_addr_q;
            seg_q.buf_addr                    <= buf_addr_q;
            seg_q.length                      <= chunk_q;
            seg_q.bit_bucket                  <= bucket_q;
            seg_q.first                       <= first_q;
            seg_q.last                        <= chunk_xfer_end_q;
            seg_q.firmware                    <= cur_q.firmware;
            first_q                           <= 1'b0;
            remaining_q                       <= remaining_q - XferLenW'(chunk_q);
            desc_left_q                       <= desc_left_q - LeftW'(chunk_q);
            buf_addr_q                        <= buf_addr_q + BufAddrW'(chunk_q);
            cursor_q.offset                   <= cursor_q.offset + DescLenW'(chunk_q);
            host_addr_q[PageOffW-1:0]         <= '0;
            host_addr_q[HostAddrW-1:PageOffW] <= host_addr_q[HostAddrW-1:PageOffW] + 1'b1;
            if (bucket_q) begin
              host_addr_q <= '0;
            end
            if (chunk_xfer_end_q) begin
              state_q <= WkIdle;
            end else if (chunk_desc_end_q) begin
              if (!cur_q.sgl) begin
                page_q    <= page_q + 1'b1;
                in_page_q <= '0;
                state_q   <= WkPrpPage;
              end else begin
                cursor_q.index  <= cursor_q.index + 1'b1;
                cursor_q.offset <= '0;
                state_q         <= WkDescReq;
              end
            end else begin
              state_q <= WkSegSize;
            end
          end
        end

        default: state_q <= WkIdle;
      endcase
    end
  end

  assign desc_rd_valid_o = dr_valid_q;
  assign desc_rd_o       = dr_q;

  // SGL CURSORS
  // Transfers of one tag arrive in offset order, so each one resumes where
  // the last one of its tag stopped. The first transfer of a command starts
  // at offset 0 and never reads a cursor left by an earlier command.

  logic cursor_end;

  assign cursor_end = (state_q == WkSegEmit) & seg_free & chunk_xfer_end_q & cur_q.sgl & !direct_q;
  assign cursor_we  = cursor_end;
  assign cursor_req = cursor_we | ((state_q == WkCursor) & (cur_q.offset != '0));

  always_comb begin
    cursor_wdata = cursor_q;
    cursor_wdata.offset = cursor_q.offset + DescLenW'(chunk_q);
    if (chunk_desc_end_q) begin
      cursor_wdata.index  = cursor_q.index + 1'b1;
      cursor_wdata.offset = '0;
    end
  end

  hnv_ram_sp #(
      .Depth(Cfg.num_ctx),
      .Width($bits(cursor_t))
  ) u_cursor_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cursor_req),
      .we_i   (cursor_we),
      .addr_i (cur_q.tag),
      .wdata_i(cursor_wdata),
      .rdata_o(cursor_rdata)
  );

  // SEGMENT OUTPUT

  assign c2h_seg_valid_o = seg_valid_q & !seg_to_device_q;
  assign h2c_seg_valid_o = seg_valid_q & seg_to_device_q;
  assign c2h_seg_o = seg_q;
  assign h2c_seg_o = seg_q;

  assign idle_o = !intake_valid & (credit_q == '0) & (state_q == WkIdle) & !seg_valid_q &
      !dr_valid_q;

  // Only the fields that steer the walk are used here
  logic unused_fields;
  assign unused_fields = ^{fld_rsp_i, ctrl_i.enabled, ctrl_i.stop, rsp_desc.reserved,
                           rsp_desc.subtype, sgl1.reserved, sgl1.subtype, desc_rsp_i, cur_q};

  // ASSERTIONS

`ifndef SYNTHESIS
  desc_rd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_rd_valid_o && !desc_rd_ready_i |=> desc_rd_valid_o && desc_rd_o == $past(
      desc_rd_o
  ));
  c2h_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2h_seg_valid_o && !c2h_seg_ready_i |=> c2h_seg_valid_o && c2h_seg_o == $past(
      c2h_seg_o
  ));
  h2c_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      h2c_seg_valid_o && !h2c_seg_ready_i |=> h2c_seg_valid_o && h2c_seg_o == $past(
      h2c_seg_o
  ));
  walk_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_push |-> walk_ready);
  desc_rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_rsp_valid_i |-> state_q == WkDescWait);
  seg_inside_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_q |-> seg_q.length != '0 &&
      32'(seg_q.host_addr[PageOffW-1:0]) + 32'(seg_q.length) <= PageBytes);
  credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(pend_count) + 32'(walk_count) + 32'(intake_valid) <= 32'(credit_q));
  xfer_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_valid_i |-> xfer_i.length != '0);
`endif

endmodule
