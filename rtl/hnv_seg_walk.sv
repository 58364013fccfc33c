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

  localparam int unsigned Depth = 4;  // transfers between intake and the back stage
  localparam int unsigned DepthW = $clog2(Depth + 1);
  localparam int unsigned SlotW = $clog2(Depth);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned JobW = DepthW;
  localparam int unsigned OwnerDepth = Depth + 1;  // SGL cursor writes still due
  localparam int unsigned OwnerW = $clog2(OwnerDepth + 1);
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

  typedef struct packed {
    walk_t   walk;
    logic    pool;    // first descriptor comes from the pool
    cursor_t cursor;  // SGL descriptor and offset into it
  } job_t;

  typedef enum logic [1:0] {
    FrIdle,
    FrCursorWait,
    FrIssue
  } front_state_e;

  typedef enum logic [2:0] {
    BkLoad,
    BkPage,
    BkDescReq,
    BkDescWait,
    BkAddrLow,
    BkAddrHigh,
    BkSegSize,
    BkSegEmit
  } back_state_e;

  // INTAKE

  logic                   intake_free;
  logic                   intake_valid;
  logic      [DepthW-1:0] credit_q;
  logic                   intake_load;
  hnv_xfer_t              pend_head;
  logic                   walk_push;
  walk_t                  walk_in;
  logic                   walk_valid;
  walk_t                  walk_head;
  logic      [DepthW-1:0] pend_count;
  logic      [DepthW-1:0] walk_count;
  logic                   walk_pop;
  logic                   job_pop;
  logic      [  JobW-1:0] job_count;

  assign intake_load  = intake_free & xfer_valid_i & (credit_q != DepthW'(Depth));
  assign xfer_ready_o = intake_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (ctrl_i.reinit) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + DepthW'(intake_load) - DepthW'(job_pop);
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

  // FRONT STAGE
  // The front finds the first descriptor of each transfer and issues its
  // pool read while the back stage is still emitting earlier transfers.

  front_state_e front_state_q;
  logic head_direct;  // SGL1 is the only descriptor
  logic head_pool;
  logic head_cursor;  // SGL segment past offset 0
  logic head_owner;  // writes its cursor back
  logic [PageIdxW-1:0] head_page;
  logic hazard;
  logic front_go;
  logic front_take;
  logic front_read;
  logic cursor_read;
  logic back_reads;  // back stage owns the pool port
  logic [JobW-1:0] front_reads_q;  // front reads not yet taken by the back
  logic [JobW-1:0] front_inflight;
  logic dr_free;
  hnv_sgl_desc_t head_sgl1;
  cursor_t cursor_rdata;
  cursor_t head_cursor_value;
  logic cursor_we;
  logic [OwnerW-1:0] owner_count_q;
  logic [OwnerW-1:0] owner_count;
  logic owner_pop;
  logic owner_push;
  logic dr_valid_q;
  hnv_desc_rd_t dr_q;
  logic job_valid;
  job_t job_head;
  logic rsp_push;
  logic rsp_ready;
  logic rsp_valid;
  logic rsp_pop;
  logic [DescW-1:0] rsp_head;
  logic [JobW-1:0] rsp_count;
  logic [TagW-1:0] owner_tag_q[OwnerDepth];

  assign head_sgl1 = hnv_sgl_desc_t'(walk_head.dptr);
  assign head_direct = head_sgl1.sgl_type == SglDataBlock || head_sgl1.sgl_type == SglBitBucket;
  assign head_page = walk_head.position[PosW-1:PageOffW];
  assign head_owner = walk_head.sgl & !head_direct;
  assign head_cursor = head_owner & (walk_head.offset != '0);
  assign head_pool   = walk_head.sgl ? !head_direct :
      (head_page != '0) && !((head_page == PageIdxW'(1)) && walk_head.two_pages);

  // A later transfer of an SGL segment resumes at the cursor that the
  // previous transfer of its tag writes. It is held while that write is due.
  always_comb begin
    hazard = 1'b0;
    for (int i = 0; i < OwnerDepth; i++) begin
      if (OwnerW'(i) < owner_count_q && owner_tag_q[i] == walk_head.tag) begin
        hazard = 1'b1;
      end
    end
  end

  assign dr_free = !dr_valid_q | desc_rd_ready_i;
  assign front_inflight = front_reads_q - rsp_count;
  assign front_go = walk_valid & (!head_pool | (dr_free & !back_reads)) &
      (!head_owner | (owner_count_q != OwnerW'(OwnerDepth)));
  assign front_take = front_go &
      (((front_state_q == FrIdle) & !head_cursor) | (front_state_q == FrIssue));
  assign front_read = front_take & head_pool;
  assign cursor_read = (front_state_q == FrIdle) & walk_valid & head_cursor & !hazard & !cursor_we;
  assign walk_pop = front_take;

  always_comb begin
    head_cursor_value = '0;
    if (head_cursor) begin
      head_cursor_value = cursor_rdata;
    end else if (head_direct) begin
      head_cursor_value.offset = DescLenW'(walk_head.offset);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_state_q <= FrIdle;
      front_reads_q <= '0;
    end else if (ctrl_i.reinit) begin
      front_state_q <= FrIdle;
      front_reads_q <= '0;
    end else begin
      front_reads_q <= front_reads_q + JobW'(front_read) - JobW'(rsp_pop);
      unique case (front_state_q)
        FrIdle: begin
          if (cursor_read) begin
            front_state_q <= FrCursorWait;
          end
        end
        FrCursorWait: front_state_q <= FrIssue;
        FrIssue: begin
          if (front_take) begin
            front_state_q <= FrIdle;
          end
        end
        default: front_state_q <= FrIdle;
      endcase
    end
  end

  // Cursor writes are due in transfer order, so the oldest owner leaves
  // with each write.
  assign owner_pop   = cursor_we;
  assign owner_push  = front_take & head_owner;
  assign owner_count = owner_count_q - OwnerW'(owner_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_count_q <= '0;
      owner_tag_q   <= '{default: '0};
    end else if (ctrl_i.reinit) begin
      owner_count_q <= '0;
    end else begin
      owner_count_q <= owner_count + OwnerW'(owner_push);
      for (int i = 0; i < OwnerDepth; i++) begin
        if (owner_push && OwnerW'(i) == owner_count) begin
          owner_tag_q[i] <= walk_head.tag;
        end else if (owner_pop && i < OwnerDepth - 1) begin
          owner_tag_q[i] <= owner_tag_q[i+1];
        end
      end
    end
  end

  // Every front read belongs to a transfer between the front and back
  // pointers, so a response queue of four always has room and the pool never
  // waits on it.
  hnv_fifo #(
      .T    (logic [DescW-1:0]),
      .Depth(Depth)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (rsp_push),
      .in_ready_o (rsp_ready),
      .in_data_i  (desc_rsp_i),
      .out_valid_o(rsp_valid),
      .out_ready_i(rsp_pop),
      .out_data_o (rsp_head),
      .count_o    (rsp_count)
  );

  // TRANSFER SLOTS
  // Four slots hold every transfer from its fields to the back-stage load.
  // The fill, front and back pointers pass each slot in turn, and the intake
  // credit keeps the fill pointer from overtaking the back pointer.

  logic    [PtrW-1:0] fill_ptr_q;
  logic    [PtrW-1:0] front_ptr_q;
  logic    [PtrW-1:0] back_ptr_q;
  walk_t              slot_walk_q  [Depth];
  logic               slot_pool_q  [Depth];
  cursor_t            slot_cursor_q[Depth];

  assign walk_valid = front_ptr_q != fill_ptr_q;
  assign walk_head  = slot_walk_q[front_ptr_q[SlotW-1:0]];
  assign walk_count = DepthW'(fill_ptr_q - front_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q  <= '0;
      front_ptr_q <= '0;
      back_ptr_q  <= '0;
    end else if (ctrl_i.reinit) begin
      fill_ptr_q  <= '0;
      front_ptr_q <= '0;
      back_ptr_q  <= '0;
    end else begin
      fill_ptr_q  <= fill_ptr_q + PtrW'(walk_push);
      front_ptr_q <= front_ptr_q + PtrW'(walk_pop);
      back_ptr_q  <= back_ptr_q + PtrW'(job_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_push) begin
      slot_walk_q[fill_ptr_q[SlotW-1:0]] <= walk_in;
    end
    if (walk_pop) begin
      slot_pool_q[front_ptr_q[SlotW-1:0]]   <= head_pool;
      slot_cursor_q[front_ptr_q[SlotW-1:0]] <= head_cursor_value;
    end
  end

  // BACK STAGE
  // Each transfer walks its descriptors one at a time. The current one is a
  // PRP page or an SGL data descriptor, and each segment ends at the transfer
  // end, the descriptor end or a 4 KiB host boundary.

  back_state_e                   state_q;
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
  logic                          seg_valid_q;
  hnv_seg_t                      seg_q;
  logic                          seg_to_device_q;
  logic                          seg_free;
  hnv_sgl_desc_t                 load_desc;
  hnv_sgl_desc_t                 rsp_desc;
  logic          [ PageIdxW-1:0] load_page;
  logic          [ PageOffW-1:0] load_in_page;
  logic          [HostAddrW-1:0] load_page_addr;

  assign job_valid = back_ptr_q != front_ptr_q;
  assign job_count = JobW'(front_ptr_q - back_ptr_q);
  assign job_head = '{
          walk: slot_walk_q[back_ptr_q[SlotW-1:0]],
          pool: slot_pool_q[back_ptr_q[SlotW-1:0]],
          cursor: slot_cursor_q[back_ptr_q[SlotW-1:0]]
      };
  assign rsp_desc = hnv_sgl_desc_t'(desc_rsp_i);
  assign back_reads = (state_q == BkDescReq) | (state_q == BkDescWait);
  assign rsp_push = desc_rsp_valid_i & (state_q != BkDescWait);
  assign job_pop = (state_q == BkLoad) & job_valid & (!job_head.pool | rsp_valid);
  assign rsp_pop = job_pop & job_head.pool;
  assign seg_free = !seg_valid_q | (seg_to_device_q ? h2c_seg_ready_i : c2h_seg_ready_i);

  // First descriptor of the job at the queue head. Page 0 is PRP1 and page 1
  // of a two-page command is PRP2. A firmware transfer always asks the pool,
  // which answers with the direct flag when PRP2 is the second page.
  always_comb begin
    load_page    = job_head.walk.position[PosW-1:PageOffW];
    load_in_page = job_head.walk.position[PageOffW-1:0];
    load_desc    = hnv_sgl_desc_t'(job_head.walk.dptr);
    if (job_head.pool) begin
      load_desc = hnv_sgl_desc_t'(rsp_head);
    end
    if (!job_head.pool) begin
      load_page_addr = (load_page == '0) ? job_head.walk.dptr.prp1 : job_head.walk.dptr.prp2;
    end else if (rsp_head[DescW-1]) begin
      load_page_addr = job_head.walk.dptr.prp2;
    end else begin
      load_page_addr = rsp_head[HostAddrW-1:0];
    end
  end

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
      state_q          <= BkLoad;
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
      dr_valid_q       <= 1'b0;
      dr_q             <= '0;
      seg_valid_q      <= 1'b0;
      seg_q            <= '0;
      seg_to_device_q  <= 1'b0;
    end else if (ctrl_i.reinit) begin
      state_q     <= BkLoad;
      dr_valid_q  <= 1'b0;
      seg_valid_q <= 1'b0;
    end else begin
      if (desc_rd_ready_i) begin
        dr_valid_q <= 1'b0;
      end
      if (seg_valid_q && (seg_to_device_q ? h2c_seg_ready_i : c2h_seg_ready_i)) begin
        seg_valid_q <= 1'b0;
      end

      // Front pool read
      if (front_read) begin
        dr_valid_q <= 1'b1;
        dr_q.tag <= walk_head.tag;
        dr_q.index <= walk_head.sgl ? DescIdxW'(head_cursor_value.index) :
            DescIdxW'(head_page - 1'b1);
      end

      unique case (state_q)
        BkLoad: begin
          if (job_pop) begin
            cur_q       <= job_head.walk;
            remaining_q <= job_head.walk.length;
            buf_addr_q  <= job_head.walk.buf_addr;
            first_q     <= 1'b1;
            page_q      <= load_page;
            in_page_q   <= load_in_page;
            cursor_q    <= job_head.cursor;
            direct_q    <= job_head.walk.sgl & !job_head.pool;
            if (!job_head.walk.sgl) begin
              bucket_q    <= 1'b0;
              desc_left_q <= LeftW'(PageBytes) - LeftW'(load_in_page);
              host_addr_q <= {load_page_addr[HostAddrW-1:PageOffW], load_in_page};
              state_q     <= BkSegSize;
            end else begin
              desc_addr_q <= load_desc.address;
              desc_len_q  <= load_desc.length;
              bucket_q    <= load_desc.sgl_type == SglBitBucket;
              state_q     <= BkAddrLow;
            end
          end
        end

        BkPage: begin
          bucket_q    <= 1'b0;
          desc_left_q <= LeftW'(PageBytes) - LeftW'(in_page_q);
          if (page_q == PageIdxW'(1) && cur_q.two_pages) begin
            host_addr_q <= {cur_q.dptr.prp2[HostAddrW-1:PageOffW], in_page_q};
            state_q     <= BkSegSize;
          end else begin
            state_q <= BkDescReq;
          end
        end

        // The response of a back read must not land among the responses of
        // front reads, so it waits until every front read has returned.
        BkDescReq: begin
          if (front_inflight == '0) begin
            dr_valid_q <= 1'b1;
            dr_q.tag   <= cur_q.tag;
            dr_q.index <= cur_q.sgl ? DescIdxW'(cursor_q.index) : DescIdxW'(page_q - 1'b1);
            state_q    <= BkDescWait;
          end
        end

        BkDescWait: begin
          if (desc_rsp_valid_i) begin
            if (!cur_q.sgl) begin
              if (desc_rsp_i[DescW-1]) begin
                host_addr_q <= {cur_q.dptr.prp2[HostAddrW-1:PageOffW], in_page_q};
              end else begin
                host_addr_q <= {desc_rsp_i[HostAddrW-1:PageOffW], in_page_q};
              end
              state_q <= BkSegSize;
            end else begin
              desc_addr_q <= rsp_desc.address;
              desc_len_q  <= rsp_desc.length;
              bucket_q    <= rsp_desc.sgl_type == SglBitBucket;
              state_q     <= BkAddrLow;
            end
          end
        end

        // SGL address plus offset, split over two cycles
        BkAddrLow: begin
          {carry_q, host_addr_q[31:0]} <= {1'b0, desc_addr_q[31:0]} + {1'b0, cursor_q.offset};
          desc_left_q <= clamp_left({1'b0, desc_len_q} - {1'b0, cursor_q.offset});
          if (cursor_q.offset >= desc_len_q) begin
            // zero-length descriptor, or the cursor sits at its end
            cursor_q.index  <= cursor_q.index + 1'b1;
            cursor_q.offset <= '0;
            state_q         <= BkDescReq;
          end else begin
            state_q <= BkAddrHigh;
          end
        end

        BkAddrHigh: begin
          host_addr_q[HostAddrW-1:32] <= desc_addr_q[HostAddrW-1:32] + 32'(carry_q);
          if (bucket_q) begin
            host_addr_q <= '0;
          end
          state_q <= BkSegSize;
        end

        BkSegSize: begin
          chunk_q          <= size;
          chunk_xfer_end_q <= LeftW'(size) == LeftW'(remaining_q);
          chunk_desc_end_q <= LeftW'(size) == desc_left_q;
          state_q          <= BkSegEmit;
        end

        BkSegEmit: begin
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
              state_q <= BkLoad;
            end else if (chunk_desc_end_q) begin
              if (!cur_q.sgl) begin
                page_q    <= page_q + 1'b1;
                in_page_q <= '0;
                state_q   <= BkPage;
              end else begin
                cursor_q.index  <= cursor_q.index + 1'b1;
                cursor_q.offset <= '0;
                state_q         <= BkDescReq;
              end
            end else begin
              state_q <= BkSegSize;
            end
          end
        end

        default: state_q <= BkLoad;
      endcase
    end
  end

  assign desc_rd_valid_o = dr_valid_q;
  assign desc_rd_o       = dr_q;

  // SGL CURSORS
  // Transfers of one tag arrive in offset order, so each one resumes where
  // the last one of its tag stopped. The first transfer of a command starts
  // at offset 0 and never reads a cursor left by an earlier command.

  logic    cursor_req;
  cursor_t cursor_wdata;

  assign cursor_we  = (state_q == BkSegEmit) & seg_free & chunk_xfer_end_q & cur_q.sgl & !direct_q;
  assign cursor_req = cursor_we | cursor_read;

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
      .addr_i (cursor_we ? cur_q.tag : walk_head.tag),
      .wdata_i(cursor_wdata),
      .rdata_o(cursor_rdata)
  );

  // SEGMENT OUTPUT

  assign c2h_seg_valid_o = seg_valid_q & !seg_to_device_q;
  assign h2c_seg_valid_o = seg_valid_q & seg_to_device_q;
  assign c2h_seg_o = seg_q;
  assign h2c_seg_o = seg_q;

  assign idle_o = !intake_valid & (credit_q == '0) & (front_state_q == FrIdle) & !job_valid &
      (state_q == BkLoad) & !seg_valid_q & !dr_valid_q & (front_reads_q == '0);

  // Only the fields that steer the walk are used here
  logic unused_fields;
  assign unused_fields = ^{fld_rsp_i, ctrl_i.enabled, ctrl_i.stop, rsp_desc.reserved,
                           rsp_desc.subtype, load_desc.reserved, load_desc.subtype,
                           head_sgl1.reserved, head_sgl1.subtype, head_sgl1.address,
                           head_sgl1.length, desc_rsp_i, rsp_head, cur_q, rsp_ready, job_count,
                           load_page_addr, walk_head};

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_push |-> 32'(PtrW'(fill_ptr_q - back_ptr_q)) < Depth);
  rsp_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> rsp_ready);
  front_reads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_reads_q >= rsp_count && front_reads_q <= job_count);
  desc_rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_rsp_valid_i |-> state_q == BkDescWait || front_inflight != '0);
  back_read_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == BkDescWait |-> front_inflight == '0 && !front_read);
  cursor_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cursor_we |-> owner_count_q != '0 && owner_tag_q[0] == cur_q.tag);
  cursor_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cursor_we && cursor_read));
  seg_inside_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_q |-> seg_q.length != '0 &&
      32'(seg_q.host_addr[PageOffW-1:0]) + 32'(seg_q.length) <= PageBytes);
  credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(pend_count) + 32'(walk_count) + 32'(intake_valid) + 32'(job_count) <=
      32'(credit_q));
  xfer_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_valid_i |-> xfer_i.length != '0);
`endif

endmodule
