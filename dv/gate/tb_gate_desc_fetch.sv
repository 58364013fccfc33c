// Gate-level test of the descriptor prefetch netlist on pseudo-random commands.
`timescale 1ns / 1ps

module tb_gate_desc_fetch;

  localparam integer FetchBits = 32;
  localparam integer FieldBits = 274;
  localparam integer ArBits = 92;
  localparam integer RBits = 267;
  localparam integer EvBits = 105;
  localparam integer DescBits = 128;
  localparam integer Slots = 32;  // host regions, one per command in flight
  localparam integer RegionQwords = 2048;  // four 4 KiB pages
  localparam integer EntriesMax = 256;
  localparam integer CommandsMax = 512;
  localparam integer ReadsMax = 8192;
  localparam integer ReadQueue = 64;
  localparam integer DescQueue = 64;
  localparam integer QuietCycles = 8;
  localparam [31:0] Seed = 32'h6d5e_0f21;
  localparam [63:0] RegionBase = 64'h0000_0abc_0000_0000;
  localparam [7:0] HostIdDesc = 8'd65;
  localparam [7:0] OpRead = 8'h02;
  localparam [7:0] OpWrite = 8'h01;
  localparam [1:0] PsdtPrp = 2'b00;
  localparam [1:0] PsdtSglBuf = 2'b01;
  localparam [1:0] PsdtSglSeg = 2'b10;
  localparam [1:0] PsdtReserved = 2'b11;
  localparam [3:0] SglDataBlock = 4'h0;
  localparam [3:0] SglBitBucket = 4'h1;
  localparam [3:0] SglSegment = 4'h2;
  localparam [3:0] SglLastSegment = 4'h3;
  localparam [3:0] EvDescReady = 4'd1;
  localparam [3:0] EvDescError = 4'd2;
  localparam [3:0] EvFetchStart = 4'd9;
  localparam [7:0] EvtFetchDone = 8'h0a;
  localparam [7:0] EvtFetchError = 8'h0b;
  localparam [7:0] ScSuccess = 8'h00;
  localparam [7:0] ScInvalidField = 8'h02;
  localparam [7:0] ScDataTransferError = 8'h04;
  localparam [7:0] ScInvalidSglSegment = 8'h0d;
  localparam [7:0] ScInvalidSglCount = 8'h0e;
  localparam [7:0] ScDataSglLength = 8'h0f;
  localparam [7:0] ScSglTypeInvalid = 8'h11;
  localparam [7:0] ScPrpOffsetInvalid = 8'h13;
  localparam [7:0] ScSglGranularity = 8'h1e;
  localparam [2:0] CtrlEnabled = 3'b100;  // enabled, stop, reinit
  localparam [2:0] CtrlStop = 3'b110;
  localparam [2:0] CtrlReinit = 3'b111;
  localparam [2:0] CtrlOff = 3'b000;

  reg  [          2:0] ctrl;
  reg                  hw_cmd_valid;
  reg  [          9:0] hw_cmd_tag;
  wire                 hw_cmd_ready;
  reg                  fw_fetch_valid;
  reg  [FetchBits-1:0] fw_fetch;  // tag, length, to device
  wire                 fw_fetch_ready;
  wire                 fld_req_valid;
  wire [          9:0] fld_req_tag;
  reg                  fld_req_ready;
  reg                  fld_rsp_valid;
  reg  [FieldBits-1:0] fld_rsp;
  wire                 ar_valid;
  wire [   ArBits-1:0] ar;
  reg                  ar_ready;
  reg                  r_valid;
  reg  [    RBits-1:0] r;
  wire                 r_ready;
  wire                 ready_valid;
  wire [          9:0] ready_tag;
  reg                  ready_ready;
  wire                 ev_valid;
  wire [   EvBits-1:0] ev;
  reg                  ev_ready;
  reg                  data_done_valid;
  reg  [          9:0] data_done_tag;
  wire                 data_done_ready;
  reg                  desc_rd_valid;
  reg  [         17:0] desc_rd;  // tag, index
  wire                 desc_rd_ready;
  wire                 desc_rsp_valid;
  wire [ DescBits-1:0] desc_rsp;
  wire                 evt_valid;
  wire [         31:0] evt;  // code, argument
  reg                  evt_ready;
  wire                 idle;

  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_desc_fetch dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .hw_cmd_valid_i   (hw_cmd_valid),
      .hw_cmd_tag_i     (hw_cmd_tag),
      .hw_cmd_ready_o   (hw_cmd_ready),
      .fw_fetch_valid_i (fw_fetch_valid),
      .fw_fetch_i       (fw_fetch),
      .fw_fetch_ready_o (fw_fetch_ready),
      .fld_req_valid_o  (fld_req_valid),
      .fld_req_tag_o    (fld_req_tag),
      .fld_req_ready_i  (fld_req_ready),
      .fld_rsp_valid_i  (fld_rsp_valid),
      .fld_rsp_i        (fld_rsp),
      .ar_valid_o       (ar_valid),
      .ar_o             (ar),
      .ar_ready_i       (ar_ready),
      .r_valid_i        (r_valid),
      .r_i              (r),
      .r_ready_o        (r_ready),
      .ready_valid_o    (ready_valid),
      .ready_tag_o      (ready_tag),
      .ready_ready_i    (ready_ready),
      .ev_valid_o       (ev_valid),
      .ev_o             (ev),
      .ev_ready_i       (ev_ready),
      .data_done_valid_i(data_done_valid),
      .data_done_tag_i  (data_done_tag),
      .data_done_ready_o(data_done_ready),
      .desc_rd_valid_i  (desc_rd_valid),
      .desc_rd_i        (desc_rd),
      .desc_rd_ready_o  (desc_rd_ready),
      .desc_rsp_valid_o (desc_rsp_valid),
      .desc_rsp_o       (desc_rsp),
      .evt_valid_o      (evt_valid),
      .evt_o            (evt),
      .evt_ready_i      (evt_ready),
      .idle_o           (idle)
  );

  // RANDOM SOURCE
  // One xorshift generator, called only from the driver, so that both
  // simulators see the same stimulus.
  reg [31:0] rng;

  function integer rand_below(input integer range);
    begin
      rng = xorshift(rng);
      rand_below = (range > 0) ? rng % range : 0;
    end
  endfunction

  function automatic [DescBits-1:0] sgl_descriptor(input [3:0] sgl_type, input [3:0] subtype,
                                                   input [31:0] length, input [63:0] address);
    sgl_descriptor = {sgl_type, subtype, 24'd0, length, address};
  endfunction

  // Statuses of the prefetch, with DNR as the status table gives it
  function automatic [14:0] status_of(input [7:0] sc);
    status_of = {sc != ScDataTransferError && sc != ScSuccess, 6'd0, sc};
  endfunction

  // HOST MEMORY
  // Each command in flight owns a region of four pages for its lists.
  reg     [63:0] host_qword[0:Slots*RegionQwords-1];
  reg            slot_busy [             0:Slots-1];
  integer        slot_cmd  [             0:Slots-1];
  integer        slot_entry[  0:Slots*EntriesMax-1];  // qword of each pool entry

  function automatic [63:0] region_address(input integer slot, input integer qword);
    region_address = RegionBase + 64'(slot) * RegionQwords * 8 + 64'(qword) * 8;
  endfunction

  // COMMAND MODEL
  integer cmd_count;
  integer cmds_closed;
  integer cmds_closed_oldest;  // every older command has its result
  integer tag_cmd[0:1023];
  reg [9:0] cmd_tag[0:CommandsMax-1];
  integer cmd_slot[0:CommandsMax-1];
  reg cmd_fw[0:CommandsMax-1];
  reg [20:0] cmd_length[0:CommandsMax-1];
  reg cmd_to_device[0:CommandsMax-1];
  reg [273:0] cmd_fields[0:CommandsMax-1];
  reg [7:0] cmd_sc[0:CommandsMax-1];  // model status without host errors
  reg cmd_list[0:CommandsMax-1];
  reg cmd_sgl[0:CommandsMax-1];
  reg cmd_inject[0:CommandsMax-1];  // host errors on its list reads
  integer cmd_entries[0:CommandsMax-1];
  integer cmd_first_read[0:CommandsMax-1];
  integer cmd_reads[0:CommandsMax-1];
  integer cmd_reads_issued[0:CommandsMax-1];
  integer cmd_err_page[0:CommandsMax-1];  // page of the first failed read
  reg cmd_taken[0:CommandsMax-1];
  reg cmd_fld_asked[0:CommandsMax-1];
  reg cmd_started[0:CommandsMax-1];
  reg cmd_result[0:CommandsMax-1];
  reg cmd_ok[0:CommandsMax-1];
  reg cmd_told[0:CommandsMax-1];
  integer cmd_pool_reads[0:CommandsMax-1];  // descriptor reads not yet answered
  reg cmd_stopped[0:CommandsMax-1];  // open while stop was high
  reg [7:0] cmd_result_sc[0:CommandsMax-1];

  integer result_count[0:31];

  // Expected list reads, in issue order per command
  integer read_count;
  reg [63:0] read_addr[0:ReadsMax-1];
  integer read_qwords[0:ReadsMax-1];
  integer read_page[0:ReadsMax-1];

  // A list read stops at the next 512-byte boundary.
  task automatic add_reads(input [63:0] address, input integer qwords, input integer page);
    integer left;
    integer room;
    reg [63:0] current;
    begin
      current = address;
      left = qwords;
      while (left > 0) begin
        room = (512 - current[8:0]) / 8;
        if (room > left) room = left;
        read_addr[read_count]   = current;
        read_qwords[read_count] = room;
        read_page[read_count]   = page;
        read_count              = read_count + 1;
        left                    = left - room;
        current                 = {current[63:9] + 1'b1, 9'd0};
      end
    end
  endtask

  function automatic integer region_qword(input integer slot, input [63:0] address);
    region_qword = slot * RegionQwords + ((address - region_address(slot, 0)) >> 3);
  endfunction

  // PRP LIST WALK
  // A page holds entries from the pointer to its end. When more entries
  // remain, its last one chains to the next page. Data entries must have
  // bits 11:0 clear and a chain entry bits 2:0.
  task automatic walk_prp(input integer c, input [63:0] pointer, input integer entries);
    integer remaining;
    integer capacity;
    integer j;
    integer q;
    integer page;
    reg [63:0] address;
    reg chained;
    begin
      remaining = entries;
      address = pointer;
      page = 0;
      chained = 1'b1;
      while (chained) begin
        capacity = (4096 - address[11:0]) / 8;
        q = region_qword(cmd_slot[c], address);
        chained = remaining > capacity;
        add_reads(address, chained ? capacity : remaining, page);
        for (j = 0; j < (chained ? capacity - 1 : remaining); j = j + 1) begin
          if (host_qword[q+j][11:0] != 0 && cmd_sc[c] == ScSuccess) cmd_sc[c] = ScPrpOffsetInvalid;
          slot_entry[cmd_slot[c]*EntriesMax+cmd_entries[c]] = q + j;
          cmd_entries[c] = cmd_entries[c] + 1;
        end
        if (chained) begin
          remaining = remaining - (capacity - 1);
          address = host_qword[q+capacity-1];
          page = page + 1;
          if (address[2:0] != 0) begin
            if (cmd_sc[c] == ScSuccess) cmd_sc[c] = ScPrpOffsetInvalid;
            chained = 1'b0;
          end
        end
      end
    end
  endtask

  // SGL WALK
  // Content errors come in list order, then a segment error, then a short
  // list.
  task automatic walk_sgl(input integer c, input [127:0] first);
    reg [127:0] segment;
    reg [127:0] data;
    reg [7:0] segment_sc;
    reg [7:0] content_sc;
    reg [7:0] entry_sc;
    reg last;
    integer count;
    integer data_count;
    integer stored;
    integer page;
    integer j;
    integer q;
    integer sum;
    begin
      segment = first;
      segment_sc = ScSuccess;
      content_sc = ScSuccess;
      stored = 0;
      page = 0;
      sum = 0;
      last = 1'b0;
      while (!last && segment_sc == ScSuccess) begin
        last = segment[127:124] == SglLastSegment;
        count = segment[76:68];
        data_count = last ? count : count - 1;
        if (segment[127:124] == SglDataBlock || segment[127:124] == SglBitBucket) begin
          segment_sc = ScInvalidSglSegment;
        end else if (segment[127:124] != SglSegment && !last) begin
          segment_sc = ScSglTypeInvalid;
        end else if (segment[123:120] != 4'd0) begin
          segment_sc = ScSglTypeInvalid;
        end else if (segment[3:0] != 0 || segment[67:64] != 0 || segment[95:64] == 0) begin
          segment_sc = ScInvalidSglSegment;
        end else if (segment[95:77] != 0 || stored + data_count > EntriesMax) begin
          segment_sc = ScInvalidSglCount;
        end else begin
          stored = stored + data_count;
          q = region_qword(cmd_slot[c], segment[63:0]);
          add_reads(segment[63:0], 2 * count, page);
          for (j = 0; j < data_count; j = j + 1) begin
            data = {host_qword[q+2*j+1], host_qword[q+2*j]};
            entry_sc = ScSuccess;
            if (data[127:124] == SglSegment || data[127:124] == SglLastSegment) begin
              entry_sc = ScInvalidSglSegment;
            end else if ((data[127:124] != SglDataBlock && data[127:124] != SglBitBucket) ||
                         data[123:120] != 0 ||
                         (data[127:124] == SglBitBucket && cmd_to_device[c])) begin
              entry_sc = ScSglTypeInvalid;
            end else if (data[65:64] != 0 || (data[127:124] == SglDataBlock && data[1:0] != 0)) begin
              entry_sc = ScSglGranularity;
            end
            if (content_sc == ScSuccess) content_sc = entry_sc;
            sum = sum + data[95:64];
            slot_entry[cmd_slot[c]*EntriesMax+cmd_entries[c]] = q + 2 * j;
            cmd_entries[c] = cmd_entries[c] + 1;
          end
          if (!last) segment = {host_qword[q+2*count-1], host_qword[q+2*count-2]};
          page = page + 1;
        end
      end
      if (content_sc != ScSuccess) cmd_sc[c] = content_sc;
      else if (segment_sc != ScSuccess) cmd_sc[c] = segment_sc;
      else if (sum < cmd_length[c]) cmd_sc[c] = ScDataSglLength;
    end
  endtask


  // COMMAND GENERATION
  // The kind of command is drawn first, then its pointers and lists. The
  // model status follows from the walks above, not from the kind.
  reg [ 1:0] cmd_psdt[0:CommandsMax-1];
  reg [63:0] cmd_prp1[0:CommandsMax-1];
  reg [63:0] cmd_prp2[0:CommandsMax-1];

  function [31:0] rand_word(input integer unused);
    begin
      rand_word = rand_below(1);
      rand_word = rng;
    end
  endfunction

  function automatic [63:0] data_page(input [31:0] word);
    data_page = {20'h00f0e, word, 12'd0};
  endfunction

  // Data entries are whole pages. A chain entry points into the next page of
  // the region, near its start or a few entries before its end.
  task automatic fill_prp_list(input integer c, input integer entries, input integer bad);
    integer page;
    integer offset;
    integer capacity;
    integer remaining;
    integer j;
    integer q;
    integer near_end;
    integer short_offset;
    integer bad_entry;
    integer bad_bit;
    begin
      remaining = entries;
      page = 0;
      near_end = rand_below(2);
      short_offset = rand_below(24);
      offset = (near_end == 0) ? 510 - short_offset : 2 * short_offset;
      cmd_prp2[c] = region_address(cmd_slot[c], offset);
      while (remaining > 0) begin
        capacity = 512 - offset;
        q = cmd_slot[c] * RegionQwords + page * 512 + offset;
        if (remaining > capacity && page < 3) begin
          for (j = 0; j < capacity - 1; j = j + 1) host_qword[q+j] = data_page(rand_word(0));
          near_end = rand_below(2);
          short_offset = rand_below(24);
          offset = (near_end == 0 && page < 2) ? 510 - short_offset : short_offset;
          host_qword[q+capacity-1] = region_address(cmd_slot[c], (page + 1) * 512 + offset);
          bad_bit = rand_below(3);
          if (bad == 2 && page == 0) host_qword[q+capacity-1][bad_bit] = 1'b1;
          remaining = remaining - (capacity - 1);
          page = page + 1;
        end else begin
          for (j = 0; j < remaining; j = j + 1) host_qword[q+j] = data_page(rand_word(0));
          bad_entry = rand_below(remaining);
          if (bad == 1) host_qword[q+bad_entry][11] = 1'b1;
          remaining = 0;
        end
      end
    end
  endtask

  // Segments sit in pages 0 to 2, some across a 512-byte boundary. The data
  // length covers every data descriptor, one dword more, or less. Error
  // kinds 1 to 6 break a data descriptor, 7 to 11 a chain descriptor, 12 to
  // 15 and 17 the descriptor in the SQE and 16 the length.
  task automatic fill_sgl(input integer c, input integer error);
    integer segments;
    integer s;
    integer j;
    integer offset  [0:2];
    integer count   [0:2];
    integer data_count;
    integer q;
    integer sum;
    integer bad_segment;
    integer bad_entry;
    integer roll;
    integer extra;
    reg [31:0] length;
    reg [127:0] descriptor;
    begin
      segments = 1 + rand_below(3);
      bad_segment = rand_below(segments);
      sum = 0;
      for (s = 0; s < segments; s = s + 1) begin
        data_count = 1 + rand_below(10);
        count[s] = data_count + ((s < segments - 1) ? 1 : 0);
        roll = rand_below(2);
        extra = rand_below(40);
        offset[s] = (roll == 0) ? 64 - 2 * (extra % 4) : 2 * extra;
        q = cmd_slot[c] * RegionQwords + s * 512 + offset[s];
        bad_entry = rand_below(data_count);
        for (j = 0; j < data_count; j = j + 1) begin
          length = 4 * (1 + rand_below(512));
          descriptor = sgl_descriptor(SglDataBlock, 4'd0, length, {24'h0000fe, rand_word(0), 8'd0});
          roll = rand_below(4);
          if (!cmd_to_device[c] && roll == 0) descriptor[127:124] = SglBitBucket;
          roll = rand_below(9);
          if (s == bad_segment && j == bad_entry) begin
            case (error)
              1: descriptor[127:124] = SglSegment + roll % 2;
              2: descriptor[127:124] = 4'h5 + roll;
              3: descriptor[123:120] = 4'd1;
              4: descriptor[65] = 1'b1;
              5: descriptor[1:0] = 2'd2;
              6: descriptor[127:124] = SglBitBucket;
              default: ;
            endcase
          end
          {host_qword[q+2*j+1], host_qword[q+2*j]} = descriptor;
          sum = sum + length;
        end
      end

      // Chain descriptors, each at the end of the segment before
      for (s = 1; s < segments; s = s + 1) begin
        descriptor = sgl_descriptor(
            s == segments - 1 ? SglLastSegment : SglSegment,
            4'd0,
            32'(count[s] * 16),
            region_address(
                cmd_slot[c], s * 512 + offset[s])
        );
        if (s == 1) begin
          case (error)
            7: descriptor[3:0] = 4'h8;
            8: descriptor[67:64] = 4'h4;
            9: descriptor[127:124] = SglDataBlock;
            10: descriptor[127:124] = 4'h7;
            11: descriptor[95:64] = 32'h0000_4000;
            default: ;
          endcase
        end
        q = cmd_slot[c] * RegionQwords + (s - 1) * 512 + offset[s-1] + 2 * count[s-1] - 2;
        {host_qword[q+1], host_qword[q]} = descriptor;
      end

      descriptor = sgl_descriptor(
          segments == 1 ? SglLastSegment : SglSegment,
          4'd0,
          32'(count[0] * 16),
          region_address(
              cmd_slot[c], offset[0])
      );
      case (error)
        12: descriptor[95:64] = 32'd0;
        13: descriptor[67:64] = 4'h8;
        14: descriptor[123:120] = 4'h2;
        15: descriptor[95:64] = 32'd4800;
        17: descriptor[3] = 1'b1;
        default: ;
      endcase
      {cmd_prp2[c], cmd_prp1[c]} = descriptor;
      extra = rand_below(sum / 8 + 1);
      cmd_length[c] = sum - 4 * extra;
      if (error == 16) cmd_length[c] = sum + 4;
    end
  endtask

  // The classify rules of the prefetch, then the walk of a list
  task automatic classify(input integer c);
    integer pages;
    reg [127:0] first;
    begin
      cmd_sc[c] = ScSuccess;
      cmd_list[c] = 1'b0;
      cmd_sgl[c] = cmd_psdt[c] == PsdtSglBuf || cmd_psdt[c] == PsdtSglSeg;
      cmd_entries[c] = 0;
      cmd_first_read[c] = read_count;
      first = {cmd_prp2[c], cmd_prp1[c]};
      pages = (cmd_prp1[c][11:0] + cmd_length[c] + 4095) / 4096;
      if (cmd_length[c] == 0) begin
        cmd_sc[c] = ScSuccess;
      end else if (cmd_psdt[c] == PsdtPrp) begin
        if (cmd_prp1[c][1:0] != 0) cmd_sc[c] = ScPrpOffsetInvalid;
        else if (pages == 2 && cmd_prp2[c][11:0] != 0) cmd_sc[c] = ScPrpOffsetInvalid;
        else if (pages > 2 && cmd_prp2[c][2:0] != 0) cmd_sc[c] = ScPrpOffsetInvalid;
        else if (pages > EntriesMax + 1) cmd_sc[c] = ScInvalidField;
        else if (pages > 2) begin
          cmd_list[c] = 1'b1;
          walk_prp(c, cmd_prp2[c], pages - 1);
        end
      end else if (cmd_psdt[c] == PsdtReserved) begin
        cmd_sc[c] = ScInvalidField;
      end else if (first[127:124] == SglSegment || first[127:124] == SglLastSegment) begin
        cmd_list[c] = 1'b1;
        walk_sgl(c, first);
      end else if ((first[127:124] != SglDataBlock && first[127:124] != SglBitBucket) ||
                   first[123:120] != 0 ||
                   (first[127:124] == SglBitBucket && cmd_to_device[c])) begin
        cmd_sc[c] = ScSglTypeInvalid;
      end else if (first[65:64] != 0 || (first[127:124] == SglDataBlock && first[1:0] != 0)) begin
        cmd_sc[c] = ScSglGranularity;
      end else if (first[95:64] < cmd_length[c]) begin
        cmd_sc[c] = ScDataSglLength;
      end
      cmd_reads[c] = read_count - cmd_first_read[c];
    end
  endtask

  task automatic create_command(input integer slot, input fw, input integer inject_percent);
    integer c;
    integer kind;
    integer offset;
    integer entries;
    integer roll;
    integer bad;
    reg [63:0] page;
    begin
      c = cmd_count;
      cmd_slot[c] = slot;
      cmd_tag[c] = {5'(rand_below(32)), 5'(slot)};
      cmd_fw[c] = fw;
      cmd_to_device[c] = rand_below(2);
      roll = rand_below(100);
      cmd_inject[c] = roll < inject_percent;
      slot_busy[slot] = 1'b1;
      slot_cmd[slot] = c;
      tag_cmd[cmd_tag[c]] = c;
      cmd_psdt[c] = PsdtPrp;
      kind = rand_below(20);
      offset = 4 * rand_below(1024);
      page = data_page(rand_word(0));
      roll = rand_below(1024);
      cmd_prp1[c] = page + offset;
      cmd_prp2[c] = data_page(rand_word(0));
      cmd_length[c] = 4 * (1 + rand_below((4096 - offset) / 4));
      bad = rand_below(10);
      case (kind)
        0, 1: ;
        2, 3: begin
          cmd_length[c] = 8192 - offset - 4 * roll;
          if (bad < 3) cmd_prp2[c][8] = 1'b1;
        end
        4: cmd_prp1[c][1] = 1'b1;
        5, 6, 7, 8, 9: begin
          entries = 2 + rand_below(kind == 9 ? EntriesMax - 1 : 40);
          cmd_length[c] = (entries + 1) * 4096 - offset - 4 * roll;
          if (fw && bad == 9) begin
            cmd_length[c] = 21'h18_0000;
          end else if (bad == 8) begin
            cmd_prp2[c][2] = 1'b1;
          end else begin
            fill_prp_list(c, entries, bad < 6 ? 0 : bad - 5);
          end
        end
        10, 11: begin
          cmd_psdt[c] = PsdtSglBuf;
          {cmd_prp2[c], cmd_prp1[c]} = sgl_descriptor(
              bad < 6 ? SglDataBlock : SglBitBucket,
              4'd0,
              cmd_length[c] + 4 * (roll % 4),
              page + offset
          );
          case (bad)
            2: cmd_prp2[c][33:32] = 2'd1;
            3: cmd_prp1[c][0] = 1'b1;
            4: cmd_prp2[c][63:60] = 4'h9;
            5: cmd_prp2[c][59:56] = 4'h3;
            default: ;
          endcase
          if (bad == 1) cmd_length[c] = cmd_prp2[c][31:0] + 4;
        end
        12, 13, 14, 15, 16, 17: begin
          cmd_psdt[c] = kind < 15 ? PsdtSglBuf : PsdtSglSeg;
          fill_sgl(c, bad < 4 ? 0 : 1 + (roll % 17));
        end
        18: cmd_psdt[c] = PsdtReserved;
        default: begin
          cmd_psdt[c]   = 2'(roll % 3);
          cmd_length[c] = 0;
        end
      endcase
      classify(c);

      // Firmware fetches take their length and direction from the request,
      // so the fields carry others.
      if (fw) begin
        cmd_fields[c] = fields_word(
            cmd_to_device[c] ? OpWrite : OpRead,
            5'd1,
            64'd0,
            16'd0,
            cmd_psdt[c],
            cmd_prp1[c],
            cmd_prp2[c],
            cmd_length[c] ^ 21'h0_0150,
            !cmd_to_device[c]
        );
      end else begin
        cmd_fields[c] = fields_word(
            cmd_to_device[c] ? OpWrite : OpRead,
            5'd1,
            64'd0,
            16'd0,
            cmd_psdt[c],
            cmd_prp1[c],
            cmd_prp2[c],
            cmd_length[c],
            cmd_to_device[c]
        );
      end
      cmd_reads_issued[c] = 0;
      cmd_err_page[c] = -1;
      cmd_taken[c] = 1'b0;
      cmd_fld_asked[c] = 1'b0;
      cmd_started[c] = 1'b0;
      cmd_result[c] = 1'b0;
      cmd_ok[c] = 1'b0;
      cmd_told[c] = 1'b0;
      cmd_pool_reads[c] = 0;
      cmd_stopped[c] = ctrl[1];
      cmd_count = cmd_count + 1;
    end
  endtask

  // HOST READS, IN ORDER ON ONE ID
  integer        aq_head;
  integer        aq_tail;
  integer        aq_cmd     [0:ReadQueue-1];
  integer        aq_read    [0:ReadQueue-1];
  reg     [63:0] aq_addr    [0:ReadQueue-1];
  integer        aq_beats   [0:ReadQueue-1];
  integer        aq_sent    [0:ReadQueue-1];
  integer        aq_err_beat[0:ReadQueue-1];
  integer        aq_due     [0:ReadQueue-1];

  function automatic [63:0] host_read(input [63:0] address);
    reg [63:0] offset;
    begin
      offset = (address - RegionBase) >> 3;
      host_read = (offset < Slots * RegionQwords) ? host_qword[offset] : 64'd0;
    end
  endfunction

  // POOL READS AND RELEASES
  integer         pq_head;  // descriptor reads to offer
  integer         pq_tail;
  integer         pq_cmd                                                       [  0:DescQueue-1];
  integer         pq_index                                                     [  0:DescQueue-1];
  integer         xq_head;  // answers owed, in request order
  integer         xq_tail;
  integer         xq_cmd                                                       [  0:DescQueue-1];
  reg     [127:0] xq_data                                                      [  0:DescQueue-1];
  integer         dq_head;  // releases, in the order the commands were told
  integer         dq_tail;
  integer         dq_cmd                                                       [0:CommandsMax-1];
  integer         tq_head;  // told commands whose pool reads are not drawn yet
  integer         tq_tail;
  integer         tq_cmd                                                       [0:CommandsMax-1];

  // Expected answer to a descriptor read. A tag without pool chunks
  // answers with the direct flag alone.
  function automatic [127:0] pool_answer(input integer c, input integer index);
    integer q;
    begin
      q = slot_entry[cmd_slot[c]*EntriesMax+index];
      if (!cmd_list[c]) pool_answer = {1'b1, 127'd0};
      else if (cmd_sgl[c]) pool_answer = {host_qword[q+1], host_qword[q]};
      else pool_answer = {64'd0, host_qword[q]};
    end
  endfunction

  // DRIVER AND MONITOR STATE
  integer         ready_percent;
  integer         valid_percent;
  integer         latency_max;
  integer         inject_percent;
  integer         fw_percent;
  integer         hw_cmd_c;
  integer         fw_fetch_c;
  reg             hw_fire;
  reg             fw_fire;
  reg             r_fire;
  reg             ar_fire;
  reg             desc_fire;
  reg             done_fire;
  reg             ev_shown;
  reg             ready_shown;
  reg             evt_shown;
  reg             fld_pipe_valid                                   [0:1];
  integer         fld_pipe_cmd                                     [0:1];
  reg             ar_held;
  reg     [ 91:0] ar_last;
  reg             ev_held;
  reg     [104:0] ev_last;
  reg             ready_held;
  reg     [  9:0] ready_last;
  reg             evt_held;
  reg     [ 31:0] evt_last;
  reg             fld_held;
  reg     [  9:0] fld_last;
  integer         told_ok;
  integer         stop_age;
  integer         stopped_lists;  // list fetches ended by the stop
  reg             ar_valid_q;
  integer         pool_checked;
  integer         i;

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    check_known({
                hw_cmd_ready,
                fw_fetch_ready,
                fld_req_valid,
                ar_valid,
                r_ready,
                ready_valid,
                ev_valid,
                data_done_ready,
                desc_rd_ready,
                desc_rsp_valid,
                evt_valid,
                idle
                });
    check_low_in_reset({
                       hw_cmd_ready,
                       fw_fetch_ready,
                       fld_req_valid,
                       ar_valid,
                       r_ready,
                       ready_valid,
                       ev_valid,
                       data_done_ready,
                       desc_rd_ready,
                       desc_rsp_valid,
                       evt_valid
                       });
    check_low_until_running({hw_cmd_ready, fw_fetch_ready, data_done_ready, desc_rd_ready});
  end

  // MONITOR
  // The firmware fetch handshake and the ready and event outputs are looked
  // at before the context event of the same edge, so an order of one edge
  // is caught.
  always @(posedge clk) begin
    hw_fire   = 1'b0;
    fw_fire   = 1'b0;
    r_fire    = 1'b0;
    ar_fire   = 1'b0;
    desc_fire = 1'b0;
    done_fire = 1'b0;
    if (out_of_reset) begin
      stop_age = ctrl[1] ? stop_age + 1 : 0;
      if (ctrl[1]) mark_stopped;

      // No list read rises at an edge where stop is high
      check(stop_age < 2 || ar_valid !== 1'b1 || ar_valid_q, "list read started in stop");
      check_held;
      fld_pipe_valid[1] = fld_pipe_valid[0];
      fld_pipe_cmd[1]   = fld_pipe_cmd[0];
      fld_pipe_valid[0] = 1'b0;
      if (hw_cmd_valid && hw_cmd_ready === 1'b1) take_command(hw_cmd_c);
      if (fw_fetch_valid && fw_fetch_ready === 1'b1) begin
        check(cmd_started[fw_fetch_c], "firmware fetch taken before its announcement");
        fw_fire = 1'b1;
        take_command(fw_fetch_c);
      end
      if (fld_req_valid === 1'b1 && fld_req_ready) take_field_read;
      if (ar_valid === 1'b1 && ar_ready) take_ar;
      if (r_valid && r_ready === 1'b1) take_r;
      if (ready_valid === 1'b1 && !ready_shown) show_ready;
      if (ready_valid === 1'b1 && ready_ready) take_told(tag_cmd[ready_tag]);
      if (evt_valid === 1'b1 && !evt_shown) show_event;
      if (evt_valid === 1'b1 && evt_ready) take_told(tag_cmd[evt[9:0]]);
      if (ev_valid === 1'b1 && !ev_shown) show_context_event;
      if (ev_valid === 1'b1 && ev_ready) take_context_event;
      if (desc_rd_valid && desc_rd_ready === 1'b1) take_pool_read;
      if (desc_rsp_valid === 1'b1) check_pool_answer;
      if (data_done_valid && data_done_ready === 1'b1) begin
        done_fire = 1'b1;
        close_command(dq_cmd[dq_head%CommandsMax]);
        dq_head = dq_head + 1;
      end
    end
    ar_valid_q = ar_valid === 1'b1;
  end

  task automatic mark_stopped;
    integer c;
    for (c = cmds_closed_oldest; c < cmd_count; c = c + 1) begin
      if (!cmd_result[c]) cmd_stopped[c] = 1'b1;
    end
  endtask

  task automatic close_command(input integer c);
    begin
      slot_busy[cmd_slot[c]] = 1'b0;
      cmds_closed = cmds_closed + 1;
    end
  endtask

  // A valid that was not taken stays up with the same payload.
  task automatic check_held;
    begin
      if (ar_held) check(ar_valid === 1'b1 && ar === ar_last, "list read changed before taken");
      if (ev_held) check(ev_valid === 1'b1 && ev === ev_last, "context event changed before taken");
      if (ready_held)
        check(ready_valid === 1'b1 && ready_tag === ready_last, "ready tag changed before taken");
      if (evt_held)
        check(evt_valid === 1'b1 && evt === evt_last, "firmware event changed before taken");
      if (fld_held)
        check(fld_req_valid === 1'b1 && fld_req_tag === fld_last,
              "field read changed before taken");
      ar_held    = ar_valid === 1'b1 && !ar_ready;
      ar_last    = ar;
      ev_held    = ev_valid === 1'b1 && !ev_ready;
      ev_last    = ev;
      ready_held = ready_valid === 1'b1 && !ready_ready;
      ready_last = ready_tag;
      evt_held   = evt_valid === 1'b1 && !evt_ready;
      evt_last   = evt;
      fld_held   = fld_req_valid === 1'b1 && !fld_req_ready;
      fld_last   = fld_req_tag;
    end
  endtask

  task automatic take_command(input integer c);
    begin
      if (!cmd_fw[c]) hw_fire = 1'b1;
      check(!cmd_taken[c], "command taken twice");
      cmd_taken[c] = 1'b1;
    end
  endtask

  // The fields are answered two cycles after the request handshake.
  task automatic take_field_read;
    integer c;
    begin
      c = tag_cmd[fld_req_tag];
      check(cmd_taken[c] && !cmd_fld_asked[c] && cmd_tag[c] === fld_req_tag,
            "field read for a tag not taken");
      cmd_fld_asked[c]  = 1'b1;
      fld_pipe_valid[0] = 1'b1;
      fld_pipe_cmd[0]   = c;
    end
  endtask

  // A list read is the next read of the command that owns the region, and
  // no read follows the page of a failed read.
  task automatic take_ar;
    integer slot;
    integer c;
    integer k;
    integer beats;
    reg [63:0] offset;
    begin
      offset = ar[83:20] - RegionBase;
      slot   = offset >> 14;
      if (ar[83:20] < RegionBase || offset >= Slots * RegionQwords * 8 || !slot_busy[slot]) begin
        check(0, "list read outside every list");
      end else begin
        c = slot_cmd[slot];
        k = cmd_first_read[c] + cmd_reads_issued[c];
        if (cmd_reads_issued[c] >= cmd_reads[c]) begin
          check(0, "list read beyond the list");
        end else begin
          beats = (read_addr[k][4:3] + read_qwords[k] + 3) / 4;
          check(ar === {HostIdDesc, read_addr[k], 8'(beats - 1), 3'd5, 2'b01, 4'd0, 3'd0},
                "list read differs from the walk");
          check(cmd_err_page[c] < 0 || read_page[k] <= cmd_err_page[c],
                "list read after a failed read");
          aq_cmd[aq_tail%ReadQueue]      = c;
          aq_read[aq_tail%ReadQueue]     = k;
          aq_addr[aq_tail%ReadQueue]     = {read_addr[k][63:5], 5'd0};
          aq_beats[aq_tail%ReadQueue]    = beats;
          aq_sent[aq_tail%ReadQueue]     = 0;
          aq_err_beat[aq_tail%ReadQueue] = -1;
          aq_due[aq_tail%ReadQueue]      = cycle;
          aq_tail                        = aq_tail + 1;
          cmd_reads_issued[c]            = cmd_reads_issued[c] + 1;
          ar_fire                        = 1'b1;
        end
      end
    end
  endtask

  task automatic take_r;
    integer slot;
    integer c;
    begin
      r_fire = 1'b1;
      slot = aq_head % ReadQueue;
      c = aq_cmd[slot];
      if (r[2] && (cmd_err_page[c] < 0 || read_page[aq_read[slot]] < cmd_err_page[c])) begin
        cmd_err_page[c] = read_page[aq_read[slot]];
      end
      aq_sent[slot] = aq_sent[slot] + 1;
      if (aq_sent[slot] == aq_beats[slot]) aq_head = aq_head + 1;
    end
  endtask

  function automatic integer reads_owed(input integer c);
    integer k;
    begin
      reads_owed = 0;
      for (k = cmd_first_read[c]; k < cmd_first_read[c] + cmd_reads[c]; k = k + 1) begin
        if (cmd_err_page[c] < 0 || read_page[k] <= cmd_err_page[c]) reads_owed = reads_owed + 1;
      end
    end
  endfunction

  function automatic [7:0] expected_sc(input integer c);
    expected_sc = (cmd_err_page[c] >= 0) ? ScDataTransferError : cmd_sc[c];
  endfunction

  // The result follows the last beat of the walk. A failed read makes it
  // Data Transfer Error, otherwise the model status holds.
  task automatic show_context_event;
    integer c;
    integer k;
    reg [7:0] sc;
    begin
      ev_shown = 1'b1;
      c = tag_cmd[ev[104:95]];
      if (ev[94:91] === EvFetchStart) begin
        check(
            cmd_fw[c] && cmd_tag[c] === ev[104:95] && !cmd_started[c] && fw_fetch_valid &&
              fw_fetch_c == c && ev[90:0] === 91'd0,
            "fetch announcement differs");
      end else begin
        // A list fetch that the stop meets ends with Data Transfer Error
        sc = expected_sc(c);
        if (cmd_stopped[c] && cmd_list[c] && ev[40:33] === ScDataTransferError) begin
          sc = ScDataTransferError;
        end
        check(cmd_tag[c] === ev[104:95] && cmd_fld_asked[c] && !cmd_result[c],
              "result for a tag without a fetch");
        check(
            ev[94:91] === (sc == ScSuccess ? EvDescReady : EvDescError) &&
              ev[47:33] === (sc == ScSuccess ? 15'd0 : status_of(
            sc)) && ev[90:48] === 43'd0 && ev[32:0] === 33'd0,
            "result event differs from the model");
        if (ev[40:33] !== sc)
          $display("cycle %0d: tag %0d status %h, model %h", cycle, ev[104:95], ev[40:33], sc);
        check(cmd_reads_issued[c] == reads_owed(c) || (cmd_stopped[c] && sc == ScDataTransferError),
              "result before the last list read");
        for (k = aq_head; k < aq_tail; k = k + 1) begin
          check(aq_cmd[k%ReadQueue] != c, "result before the last list beat");
        end
      end
    end
  endtask

  task automatic take_context_event;
    integer c;
    begin
      ev_shown = 1'b0;
      c = tag_cmd[ev[104:95]];
      if (ev[94:91] === EvFetchStart) begin
        cmd_started[c] = 1'b1;
      end else begin
        cmd_result[c] = 1'b1;
        cmd_ok[c] = ev[94:91] === EvDescReady;
        cmd_result_sc[c] = ev[40:33];
        if (cmd_stopped[c] && cmd_list[c] && ev[40:33] === ScDataTransferError && expected_sc(
                c
            ) != ScDataTransferError) begin
          stopped_lists = stopped_lists + 1;
        end
        while (cmds_closed_oldest < cmd_count && cmd_result[cmds_closed_oldest]) begin
          cmds_closed_oldest = cmds_closed_oldest + 1;
        end
        result_count[ev[40:33]%32] = result_count[ev[40:33]%32] + 1;
        if (!cmd_fw[c] && !cmd_ok[c]) close_command(c);
      end
    end
  endtask

  // The dispatcher and firmware hear of a command only after its context
  // event was taken.
  task automatic show_ready;
    integer c;
    begin
      ready_shown = 1'b1;
      c = tag_cmd[ready_tag];
      check(!cmd_fw[c] && cmd_tag[c] === ready_tag && cmd_result[c] && cmd_ok[c] && !cmd_told[c],
            "ready tag without a taken successful result");
    end
  endtask

  task automatic show_event;
    integer c;
    reg [7:0] sc;
    begin
      evt_shown = 1'b1;
      c = tag_cmd[evt[9:0]];
      sc = cmd_result_sc[c];
      check(cmd_fw[c] && cmd_tag[c] === evt[9:0] && cmd_result[c] && !cmd_told[c],
            "firmware event without a taken result");
      if (sc == ScSuccess) begin
        check(evt === {EvtFetchDone, 14'd0, cmd_tag[c]}, "EvtFetchDone differs");
      end else begin
        check(evt === {EvtFetchError, sc, 6'd0, cmd_tag[c]}, "EvtFetchError differs");
      end
    end
  endtask

  task automatic take_told(input integer c);
    begin
      if (cmd_fw[c]) evt_shown = 1'b0;
      else ready_shown = 1'b0;
      cmd_told[c] = 1'b1;
      if (cmd_ok[c]) begin
        told_ok = told_ok + 1;
        tq_cmd[tq_tail%CommandsMax] = c;
        tq_tail = tq_tail + 1;
      end else begin
        close_command(c);
      end
    end
  endtask

  task automatic take_pool_read;
    integer c;
    begin
      desc_fire = 1'b1;
      c = pq_cmd[pq_head%DescQueue];
      xq_cmd[xq_tail%DescQueue] = c;
      xq_data[xq_tail%DescQueue] = pool_answer(c, pq_index[pq_head%DescQueue]);
      xq_tail = xq_tail + 1;
      pq_head = pq_head + 1;
    end
  endtask

  // No cycle is given for an answer, so only their order is checked
  task automatic check_pool_answer;
    integer c;
    begin
      if (xq_head == xq_tail) begin
        check(0, "descriptor answer without a read");
      end else begin
        c = xq_cmd[xq_head%DescQueue];
        check(desc_rsp === xq_data[xq_head%DescQueue], "descriptor answer differs");
        cmd_pool_reads[c] = cmd_pool_reads[c] - 1;
        pool_checked = pool_checked + 1;
        xq_head = xq_head + 1;
      end
    end
  endtask

  // DRIVER
  // Called once a cycle after the falling edge. The draws of a cycle come
  // first and in a fixed order, so that no draw hides behind a
  // short-circuit operator. Each valid is held until its handshake.
  task automatic drive(input creating);
    integer c;
    integer k;
    integer n;
    integer lane;
    integer slot;
    integer roll_create;
    integer roll_port;
    integer roll_slot;
    integer roll_r;
    integer roll_desc;
    integer roll_done;
    reg [63:0] address;
    begin
      roll_create = rand_below(100);
      roll_port   = rand_below(100);
      roll_slot   = rand_below(Slots);
      roll_r      = rand_below(100);
      roll_desc   = rand_below(100);
      roll_done   = rand_below(100);

      // New command on the port drawn, in a free region
      if (hw_fire) hw_cmd_valid = 1'b0;
      if (fw_fire) fw_fetch_valid = 1'b0;
      slot = -1;
      for (k = 0; k < Slots; k = k + 1) begin
        if (slot < 0 && !slot_busy[(roll_slot+k)%Slots]) slot = (roll_slot + k) % Slots;
      end
      if (creating && slot >= 0 && cmd_count < CommandsMax && roll_create < valid_percent) begin
        if (roll_port < fw_percent && !fw_fetch_valid) begin
          create_command(slot, 1'b1, inject_percent);
          fw_fetch_c = cmd_count - 1;
          fw_fetch = {cmd_tag[fw_fetch_c], cmd_length[fw_fetch_c], cmd_to_device[fw_fetch_c]};
          fw_fetch_valid = 1'b1;
        end else if (roll_port >= fw_percent && !hw_cmd_valid) begin
          create_command(slot, 1'b0, inject_percent);
          hw_cmd_c = cmd_count - 1;
          hw_cmd_tag = cmd_tag[hw_cmd_c];
          hw_cmd_valid = 1'b1;
        end
      end

      // Field answers, two cycles after the request
      fld_rsp_valid = fld_pipe_valid[1];
      if (fld_pipe_valid[1]) fld_rsp = cmd_fields[fld_pipe_cmd[1]];

      // List reads: latency and error of a new read, then R beats in order
      if (ar_fire) begin
        k = (aq_tail - 1) % ReadQueue;
        aq_due[k] = cycle + rand_below(latency_max + 1);
        n = rand_below(100);
        if (cmd_inject[aq_cmd[k]] && n < 50) aq_err_beat[k] = rand_below(aq_beats[k]);
      end
      if (r_fire || !r_valid) begin
        r_valid = 1'b0;
        k = aq_head % ReadQueue;
        if (aq_head < aq_tail && aq_due[k] <= cycle && roll_r < valid_percent) begin
          address = aq_addr[k] + 32 * aq_sent[k];
          for (lane = 0; lane < 4; lane = lane + 1) begin
            r[3+lane*64+:64] = host_read(address + 8 * lane);
          end
          r[266:259] = HostIdDesc;
          r[2:1] = (aq_sent[k] == aq_err_beat[k]) ? 2'b10 : 2'b00;
          r[0] = aq_sent[k] == aq_beats[k] - 1;
          r_valid = 1'b1;
        end
      end

      fld_req_ready = rand_below(100) < ready_percent;
      ar_ready      = rand_below(100) < ready_percent;
      ready_ready   = rand_below(100) < ready_percent;
      ev_ready      = rand_below(100) < ready_percent;
      evt_ready     = rand_below(100) < ready_percent;

      // Pool reads of each told command, then its release
      while (tq_head < tq_tail) begin
        c = tq_cmd[tq_head%CommandsMax];
        n = rand_below(4);
        for (k = 0; k < n; k = k + 1) begin
          pq_cmd[pq_tail%DescQueue] = c;
          pq_index[pq_tail%DescQueue] = cmd_list[c] ? rand_below(cmd_entries[c]) : 0;
          pq_tail = pq_tail + 1;
        end
        cmd_pool_reads[c] = n;
        dq_cmd[dq_tail%CommandsMax] = c;
        dq_tail = dq_tail + 1;
        tq_head = tq_head + 1;
      end
      if (desc_fire || !desc_rd_valid) begin
        desc_rd_valid = 1'b0;
        if (pq_head < pq_tail && roll_desc < valid_percent) begin
          desc_rd = {cmd_tag[pq_cmd[pq_head%DescQueue]], 8'(pq_index[pq_head%DescQueue])};
          desc_rd_valid = 1'b1;
        end
      end
      if (done_fire || !data_done_valid) begin
        data_done_valid = 1'b0;
        if (dq_head < dq_tail && cmd_pool_reads[dq_cmd[dq_head%CommandsMax]] == 0 &&
            roll_done < valid_percent) begin
          data_done_tag   = cmd_tag[dq_cmd[dq_head%CommandsMax]];
          data_done_valid = 1'b1;
        end
      end
    end
  endtask

  task automatic run_cycles(input integer cycles, input creating);
    repeat (cycles) begin
      step;
      drive(creating);
    end
  endtask

  task automatic drain;
    begin
      while (cmds_closed < cmd_count) run_cycles(1, 1'b0);
    end
  endtask

  task automatic traffic(input integer commands, input integer ready, input integer valid,
                         input integer latency, input integer inject, input integer firmware);
    integer target;
    begin
      ready_percent  = ready;
      valid_percent  = valid;
      latency_max    = latency;
      inject_percent = inject;
      fw_percent     = firmware;
      target         = cmd_count + commands;
      while (cmd_count < target) run_cycles(1, 1'b1);
    end
  endtask

  // SEQUENCE
  initial begin
    rng                = Seed;
    ctrl               = CtrlOff;
    hw_cmd_valid       = 1'b0;
    hw_cmd_tag         = 10'd0;
    fw_fetch_valid     = 1'b0;
    fw_fetch           = {FetchBits{1'b0}};
    fld_req_ready      = 1'b0;
    fld_rsp_valid      = 1'b0;
    fld_rsp            = {FieldBits{1'b0}};
    ar_ready           = 1'b0;
    r_valid            = 1'b0;
    r                  = {RBits{1'b0}};
    ready_ready        = 1'b0;
    ev_ready           = 1'b0;
    data_done_valid    = 1'b0;
    data_done_tag      = 10'd0;
    desc_rd_valid      = 1'b0;
    desc_rd            = 18'd0;
    evt_ready          = 1'b0;
    cmd_count          = 0;
    cmds_closed        = 0;
    read_count         = 0;
    aq_head            = 0;
    aq_tail            = 0;
    pq_head            = 0;
    pq_tail            = 0;
    xq_head            = 0;
    xq_tail            = 0;
    dq_head            = 0;
    dq_tail            = 0;
    tq_head            = 0;
    tq_tail            = 0;
    hw_cmd_c           = 0;
    fw_fetch_c         = 0;
    hw_fire            = 1'b0;
    fw_fire            = 1'b0;
    r_fire             = 1'b0;
    ar_fire            = 1'b0;
    desc_fire          = 1'b0;
    done_fire          = 1'b0;
    ev_shown           = 1'b0;
    ready_shown        = 1'b0;
    evt_shown          = 1'b0;
    ar_held            = 1'b0;
    ev_held            = 1'b0;
    ready_held         = 1'b0;
    evt_held           = 1'b0;
    fld_held           = 1'b0;
    told_ok            = 0;
    stop_age           = 0;
    stopped_lists      = 0;
    ar_valid_q         = 1'b0;
    cmds_closed_oldest = 0;
    pool_checked       = 0;
    ready_percent      = 100;
    valid_percent      = 100;
    latency_max        = 0;
    inject_percent     = 0;
    fw_percent         = 0;
    for (i = 0; i < 2; i = i + 1) fld_pipe_valid[i] = 1'b0;
    for (i = 0; i < 2; i = i + 1) fld_pipe_cmd[i] = 0;
    for (i = 0; i < Slots; i = i + 1) slot_busy[i] = 1'b0;
    for (i = 0; i < 32; i = i + 1) result_count[i] = 0;
    for (i = 0; i < 1024; i = i + 1) tag_cmd[i] = 0;
    for (i = 0; i < Slots * RegionQwords; i = i + 1) host_qword[i] = 64'd0;

    // COMMAND ACROSS RESET
    create_command(0, 1'b0, 0);
    hw_cmd_c     = 0;
    hw_cmd_tag   = cmd_tag[0];
    hw_cmd_valid = 1'b1;
    ctrl         = CtrlEnabled;
    apply_reset;
    drive(1'b0);

    // Fast host first, then failed list reads and reordered delays, then
    // back-pressure on every handshake.
    traffic(100, 95, 95, 0, 0, 25);
    drain;
    traffic(100, 70, 70, 16, 25, 25);
    drain;
    traffic(80, 25, 40, 32, 25, 25);
    drain;

    // No cycle is given for idle, so it is checked a few cycles after the last result
    run_cycles(QuietCycles, 1'b0);
    check(idle === 1'b1, "not idle after the traffic");

    // STOP IN MID-TRAFFIC
    // List reads already issued return, commands keep coming, and list
    // fetches end with Data Transfer Error.
    traffic(24, 90, 90, 24, 0, 25);
    ctrl = CtrlStop;
    traffic(16, 90, 90, 24, 0, 25);
    drain;
    check(stopped_lists != 0, "no list fetch ended by the stop");
    run_cycles(QuietCycles, 1'b0);
    check(idle === 1'b1, "not idle after the stop");
    ctrl = CtrlReinit;
    run_cycles(1, 1'b0);

    // COMMAND IN THE FIRST CYCLE AFTER REINIT
    ctrl = CtrlEnabled;
    create_command(0, 1'b0, 0);
    hw_cmd_c     = cmd_count - 1;
    hw_cmd_tag   = cmd_tag[hw_cmd_c];
    hw_cmd_valid = 1'b1;
    traffic(20, 60, 70, 16, 25, 25);
    drain;

    run_cycles(QuietCycles, 1'b0);
    check(idle === 1'b1, "not idle at the end");
    check(xq_head == xq_tail && pq_head == pq_tail && aq_head == aq_tail, "requests left over");
    check(
        result_count[ScDataTransferError] != 0 && result_count[ScPrpOffsetInvalid] != 0 &&
          result_count[ScInvalidSglSegment % 32] != 0 && told_ok != 0,
        "a kind of result never seen");
    $display("commands %0d, list reads %0d, pool answers %0d, successes %0d, ended by the stop %0d",
             cmd_count, read_count, pool_checked, result_count[0], stopped_lists);
    for (i = 0; i < 32; i = i + 1) begin
      if (result_count[i] != 0) $display("status %h: %0d results", i[7:0], result_count[i]);
    end
    finish_test;
  end

endmodule
