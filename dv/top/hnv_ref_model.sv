package hnv_ref_pkg;
  import hnv_pkg::*;
  import hnv_tb_pkg::*;

  // ADMIN OPCODES
  // NVM Express Base Specification, Revision 2.0, section 5

  localparam bit [7:0] AdmDeleteSq = 8'h00;
  localparam bit [7:0] AdmCreateSq = 8'h01;
  localparam bit [7:0] AdmDeleteCq = 8'h04;
  localparam bit [7:0] AdmCreateCq = 8'h05;
  localparam bit [7:0] AdmIdentify = 8'h06;

  localparam bit [7:0] ScCqInvalid = 8'h00;  // command specific
  localparam bit [7:0] ScQidInvalid = 8'h01;
  localparam bit [7:0] ScQsizeInvalid = 8'h02;
  localparam bit [7:0] ScReadError = 8'h81;  // media

  localparam int unsigned ExtentBytes = 65536;
  localparam longint unsigned ExtentRegion = 64'h0000_0080_0000_0000;
  localparam int unsigned Extents = 4096;

  // LAYOUT OF ONE COMMAND
  // Everything the builder may vary. Errors are injected one per command so
  // that their outcome is fixed by the specification.

  typedef enum int unsigned {
    InjNone,
    InjHostData,      // SLVERR on a data page at the host
    InjHostDecerr,    // DECERR on a data page
    InjDescRead,      // SLVERR on the first PRP list entry or SGL segment
    InjBuffer,        // data buffer error on the first transfer
    InjBackend,       // back end answers with a media error
    InjListOffset,    // one PRP list entry carries an offset
    InjPrp2Offset,    // second page pointer with an offset
    InjListPtr,       // PRP list pointer not qword aligned
    InjPrp1Byte,      // PRP1 not dword aligned
    InjChainPtr       // a list chain pointer not qword aligned
  } inject_e;

  typedef struct {
    int          prp1_off;      // byte offset of the data in its first page, -1 random
    int          list_off;      // byte offset of the PRP list, -1 random
    int          chain_off;     // byte offset of each chained list page, -1 random
    bit          sgl;
    int unsigned sgl_blocks;    // data descriptors, 0 random
    bit          sgl_buckets;   // reads only: some blocks are bit buckets
    bit          sgl_chain;     // put descriptors into chained segments
    int unsigned sgl_first_len; // if set, one data block of this length and a bit bucket
    inject_e     inject;
    int          bad_entry;     // list entry to spoil, -1 random
    bit          fua;
  } layout_t;

  // SGL EXTENTS
  // SGL data blocks need contiguous host memory, so they come from 64 KiB
  // extents rather than single pages.

  int unsigned free_extents[$];

  // END-OF-TEST COUNTS

  int unsigned     cqes_checked = 0;
  int unsigned     sqhd_checked = 0;
  int unsigned     read_segments_compared = 0;
  int unsigned     aborts_accepted = 0;
  int unsigned     resume_reads_checked = 0;  // first SQE reads after a resume
  int unsigned     msix_rises_checked = 0;

  // Handshake cycle of the latest Delete SQ write per SQ since its creation,
  // 0 while none, as the register port shows it
  longint unsigned sq_delete_taken[NumQueuesMax];

  // REFERENCE MODEL
  // Static methods, so that a call is never expanded in place.

  class hnv_ref_model;

    // STIMULUS
    // The builder, the host driver and the tests draw from one stream. Their
    // processes are resumed in an order that depends only on the testbench
    // and the port values, so the draws reach them in the same order on the
    // RTL and on the netlist.

    static tb_random stimulus = new("stimulus");

    static function automatic int unsigned urange(int unsigned lo, int unsigned hi);
      return stimulus.urange(lo, hi);
    endfunction

    static function automatic bit chance(int unsigned percent);
      return stimulus.chance(percent);
    endfunction

    static function automatic hnv_status_t status_of(bit [2:0] sct, bit [7:0] sc);
      hnv_status_t status;
      status = '0;
      status.sct = sct;
      status.sc = sc;
      return status;
    endfunction

    static function automatic string status_str(hnv_status_t status);
      return $sformatf("sct %0h sc %02h", status.sct, status.sc);
    endfunction

    static function automatic layout_t layout_default();
      layout_t layout;
      layout.prp1_off = 0;
      layout.list_off = 0;
      layout.chain_off = 0;
      layout.sgl = 0;
      layout.sgl_blocks = 0;
      layout.sgl_buckets = 0;
      layout.sgl_chain = 0;
      layout.sgl_first_len = 0;
      layout.inject = InjNone;
      layout.bad_entry = -1;
      layout.fua = 0;
      return layout;
    endfunction

    static function automatic layout_t layout_random();
      layout_t layout;
      layout = layout_default();
      layout.prp1_off = chance(50) ? 4 * urange(0, 1023) : 0;
      layout.list_off = chance(50) ? 8 * urange(0, 511) : 0;
      layout.chain_off = chance(30) ? -1 : 0;
      layout.fua = chance(10);
      return layout;
    endfunction

    static function automatic void extents_reset();
      free_extents.delete();
      for (int unsigned i = 0; i < Extents; i++) free_extents.push_back(i);
      free_extents.shuffle();
    endfunction

    static function automatic longint unsigned extent_alloc();
      if (free_extents.size() == 0) begin
        tb_error("host SGL extents exhausted");
        return ExtentRegion;
      end
      return ExtentRegion + longint'(free_extents.pop_front()) * ExtentBytes;
    endfunction

    // PARSER PREDICTION

    static function automatic bit is_hw_opcode(bit [7:0] opcode);
      return opcode == OpcRead || opcode == OpcWrite || opcode == OpcFlush;
    endfunction

    static function automatic bit predict_routed(int unsigned sqid, hnv_sqe_t sqe);
      if (sqid == 0) return 1;
      if (sqe.cdw0.fuse != 0) return 1;
      if (!is_hw_opcode(sqe.cdw0.opcode)) return 1;
      if (sqe.cdw0.opcode == OpcFlush && sqe.nsid == NsidBroadcast) return 1;
      if (sqe.nsid != 0 && sqe.nsid <= HnvDefaultCfg.num_ns && ns_table[sqe.nsid-1].active &&
          ns_route[sqe.nsid-1])
        return 1;
      return 0;
    endfunction

    // Status of the checks made on the SQE alone, in their order of priority
    static function automatic hnv_status_t predict_parse(hnv_sqe_t sqe);
      int unsigned nsid;
      longint unsigned data_len, pages, slba, nlb;
      bit [63:0] prp1, prp2;
      nsid = sqe.nsid;
      if (nsid == 0 || nsid > HnvDefaultCfg.num_ns || !ns_table[nsid-1].active)
        return status_of(SctGeneric, ScInvalidNamespace);
      if (sqe.cdw0.psdt == PsdtReserved) return status_of(SctGeneric, ScInvalidField);
      if (sqe.cdw0.opcode == OpcFlush) return status_of(SctGeneric, ScSuccess);
      nlb = sqe.cdw12[15:0];
      slba = {sqe.cdw11, sqe.cdw10};
      data_len = (nlb + 1) * lba_bytes(nsid);
      if (data_len > HnvDefaultCfg.mdts_bytes) return status_of(SctGeneric, ScInvalidField);
      if (slba + nlb + 1 > ns_table[nsid-1].nsze || slba + nlb + 1 < slba)
        return status_of(SctGeneric, ScLbaOutOfRange);
      if (sqe.cdw0.psdt != PsdtPrp) return status_of(SctGeneric, ScSuccess);
      prp1 = sqe.dptr.prp1;
      prp2 = sqe.dptr.prp2;
      if (prp1[1:0] != 0) return status_of(SctGeneric, ScPrpOffsetInvalid);
      pages = (prp1[11:0] + data_len + PageBytes - 1) / PageBytes;
      if (pages == 2 && prp2[11:0] != 0) return status_of(SctGeneric, ScPrpOffsetInvalid);
      if (pages > 2 && prp2[2:0] != 0) return status_of(SctGeneric, ScPrpOffsetInvalid);
      return status_of(SctGeneric, ScSuccess);
    endfunction

    // What the firmware model answers for a routed command
    static function automatic hnv_status_t fw_policy_status(int unsigned sqid, hnv_sqe_t sqe);
      if (sqid == 0) begin
        case (sqe.cdw0.opcode)
          AdmCreateCq, AdmCreateSq, AdmDeleteCq, AdmDeleteSq:
          return status_of(SctGeneric, ScSuccess);
          default: return status_of(SctGeneric, ScInvalidOpcode);
        endcase
      end
      if (sqe.cdw0.fuse == 0 && sqe.cdw0.opcode == OpcFlush) return status_of(SctGeneric, ScSuccess);
      return status_of(SctGeneric, ScInvalidOpcode);
    endfunction

    static function automatic bit [31:0] fw_policy_dw0(int unsigned sqid, hnv_sqe_t sqe);
      if (sqid == 0) return 32'h0;
      return mix32({16'(sqid), sqe.cdw0.cid});
    endfunction

    // BUILDERS

    static function automatic tb_cmd cmd_alloc(int unsigned sqid);
      tb_cmd cmd;
      cmd = new();
      cmd.id = next_cmd_id++;
      cmd.sqid = sqid;
      cmd.sqe = '0;
      return cmd;
    endfunction

    static function automatic void own_data_page(tb_cmd cmd, longint unsigned page, int unsigned lo,
                                          int unsigned hi);
      if (data_page_owner.exists(page >> 12)) tb_error($sformatf("page %h owned twice", page));
      data_page_owner[page>>12] = cmd;
      cmd.page_lo[page>>12] = lo;
      cmd.page_hi[page>>12] = hi;
    endfunction

    static function automatic void own_list_page(tb_cmd cmd, longint unsigned page);
      list_page_owner[page>>12] = cmd;
      cmd.list_pages.push_back(page);
    endfunction

    static function automatic void host_wr64(longint unsigned addr, bit [63:0] value);
      wr_bytes(SpHost, addr, {192'b0, value}, 8);
    endfunction

    static function automatic void host_wr_desc(longint unsigned addr, hnv_sgl_desc_t desc);
      wr_bytes(SpHost, addr, {128'b0, desc}, 16);
    endfunction

    // PRP data pages and list
    static function automatic void build_prp(tb_cmd cmd, layout_t layout, bit full);
      int unsigned off, pages, k, slots, spoil;
      bit spoil_list;
      longint unsigned page, list_page, pos, next_pos, remaining, first;
      longint unsigned data_pages[$];

      off = (layout.prp1_off < 0) ? 4 * urange(0, 1023) : layout.prp1_off;
      if (layout.inject == InjPrp1Byte) off = off | 2;
      pages = int'((off + cmd.data_len + PageBytes - 1) / PageBytes);
      if (!full) pages = (pages > 2) ? 1 : pages;

      for (int i = 0; i < pages; i++) data_pages.push_back(page_alloc());
      cmd.data_pages = data_pages;
      cmd.sqe.dptr.prp1 = data_pages[0] + off;

      // segments and writable ranges
      remaining = cmd.data_len;
      pos = 0;
      for (int i = 0; i < pages && remaining > 0; i++) begin
        first = (i == 0) ? off & ~3 : 0;
        k = (remaining < PageBytes - first) ? int'(remaining) : PageBytes - int'(first);
        cmd.segs.push_back('{addr: data_pages[i] + first, len: k, offset: int'(pos), bit_bucket: 0});
        own_data_page(cmd, data_pages[i], int'(first), int'(first) + k);
        remaining -= k;
        pos += k;
      end

      if (pages == 2) begin
        cmd.sqe.dptr.prp2 = data_pages[1];
        if (layout.inject == InjPrp2Offset) cmd.sqe.dptr.prp2 += 4 * urange(1, 1023);
      end else if (pages > 2) begin
        spoil = (layout.bad_entry < 0) ? urange(0, pages - 2) : layout.bad_entry;
        spoil_list = layout.inject == InjListOffset;
        pos = (layout.list_off < 0) ? 8 * urange(0, 511) : layout.list_off;
        list_page = page_alloc();
        own_list_page(cmd, list_page);
        cmd.sqe.dptr.prp2 = list_page + pos;
        if (layout.inject == InjListPtr) cmd.sqe.dptr.prp2 += 4;
        if (layout.inject == InjDescRead)
          host_errs.push_back('{lo: list_page + pos, hi: list_page + pos + 8, resp: AxiRespSlverr,
                                on_read: 1, on_write: 0});
        k = 1;
        while (k < pages) begin
          slots = int'((PageBytes - pos) / 8);
          if (pages - k > slots) begin
            for (int s = 0; s < slots - 1; s++) begin
              host_wr64(list_page + pos, data_pages[k] + ((spoil_list && k - 1 == spoil) ? 64'h200 : 0));
              pos += 8;
              k++;
            end
            page = page_alloc();
            own_list_page(cmd, page);
            next_pos = (layout.chain_off < 0) ? 8 * urange(0, 511) : layout.chain_off;
            host_wr64(list_page + pos, page + next_pos + (layout.inject == InjChainPtr ? 4 : 0));
            list_page = page;
            pos = next_pos;
          end else begin
            while (k < pages) begin
              host_wr64(list_page + pos, data_pages[k] + ((spoil_list && k - 1 == spoil) ? 64'h200 : 0));
              pos += 8;
              k++;
            end
          end
        end
      end
    endfunction

    // SGL data blocks, bit buckets and segments
    static function automatic void build_sgl(tb_cmd cmd, layout_t layout);
      hnv_sgl_desc_t descs[$];
      longint unsigned remaining, pos, base, seg_page, seg_addr;
      int unsigned blocks, len, off, per_seg, count;
      hnv_sgl_desc_t desc;

      blocks = (layout.sgl_blocks == 0) ? urange(1, 8) : layout.sgl_blocks;
      if (layout.sgl_first_len != 0) blocks = 2;
      if (blocks > cmd.data_len / 4) blocks = int'(cmd.data_len / 4);
      remaining = cmd.data_len;
      pos = 0;
      for (int b = 0; b < blocks; b++) begin
        if (b == blocks - 1) len = int'(remaining);
        else len = 4 * urange(1, int'((remaining - 4 * (blocks - b - 1)) / 4));
        if (layout.sgl_first_len != 0) len = (b == 0) ? layout.sgl_first_len : int'(remaining);
        if (len > ExtentBytes - 4096) len = ExtentBytes - 4096;
        desc = '0;
        if (layout.sgl_first_len != 0 ? b == 1 :
            layout.sgl_buckets && cmd.is_read && chance(30)) begin
          desc.sgl_type = SglBitBucket;
          desc.length = len;
          cmd.segs.push_back('{addr: 0, len: len, offset: int'(pos), bit_bucket: 1});
        end else begin
          base = extent_alloc();
          off = 4 * urange(0, 1023);
          desc.sgl_type = SglDataBlock;
          desc.address = base + off;
          desc.length = len;
          cmd.segs.push_back('{addr: base + off, len: len, offset: int'(pos), bit_bucket: 0});
          for (longint unsigned p = (base + off) >> 12; p <= (base + off + len - 1) >> 12; p++) begin
            longint unsigned lo, hi;
            lo = (p << 12) < base + off ? base + off - (p << 12) : 0;
            hi = ((p + 1) << 12) > base + off + len ? base + off + len - (p << 12) : PageBytes;
            own_data_page(cmd, p << 12, int'(lo), int'(hi));
          end
          cmd.data_pages.push_back(base);
        end
        descs.push_back(desc);
        remaining -= len;
        pos += len;
        if (remaining == 0) break;
      end
      if (remaining != 0) begin
        // the last block was clipped by the extent size, add blocks until done
        while (remaining > 0) begin
          len = (remaining > ExtentBytes - 4096) ? ExtentBytes - 4096 : int'(remaining);
          base = extent_alloc();
          desc = '0;
          desc.sgl_type = SglDataBlock;
          desc.address = base;
          desc.length = len;
          cmd.segs.push_back('{addr: base, len: len, offset: int'(pos), bit_bucket: 0});
          for (longint unsigned p = base >> 12; p <= (base + len - 1) >> 12; p++)
            own_data_page(cmd, p << 12, 0,
                          ((p + 1) << 12) > base + len ? int'(base + len - (p << 12)) : PageBytes);
          cmd.data_pages.push_back(base);
          descs.push_back(desc);
          remaining -= len;
          pos += len;
        end
      end

      cmd.uses_sgl = 1;
      cmd.sqe.cdw0.psdt = PsdtSglBuf;
      foreach (descs[i])
        tb_info($sformatf("cmd %0d SGL descriptor %0d: type %0d address %h length %0d", cmd.id, i,
                          descs[i].sgl_type, descs[i].address, descs[i].length));
      if (descs.size() == 1 && !layout.sgl_chain) begin
        cmd.sqe.dptr = descs[0];
        return;
      end

      // segments of per_seg descriptors, each in its own list page
      per_seg = layout.sgl_chain ? urange(1, 4) : descs.size();
      count = 0;
      seg_page = page_alloc();
      own_list_page(cmd, seg_page);
      seg_addr = seg_page + 16 * urange(0, 4096 / 16 - per_seg - 1);
      desc = '0;
      desc.sgl_type = (descs.size() <= per_seg) ? SglLastSegment : SglSegment;
      desc.address = seg_addr;
      desc.length = 16 * ((descs.size() <= per_seg) ? descs.size() : per_seg + 1);
      cmd.sqe.dptr = desc;
      if (layout.inject == InjDescRead)
        host_errs.push_back('{lo: seg_addr, hi: seg_addr + 16, resp: AxiRespSlverr, on_read: 1,
                              on_write: 0});
      while (count < descs.size()) begin
        if (descs.size() - count <= per_seg) begin
          while (count < descs.size()) begin
            host_wr_desc(seg_addr, descs[count++]);
            seg_addr += 16;
          end
        end else begin
          for (int i = 0; i < per_seg; i++) begin
            host_wr_desc(seg_addr, descs[count++]);
            seg_addr += 16;
          end
          seg_page = page_alloc();
          own_list_page(cmd, seg_page);
          desc = '0;
          desc.sgl_type = (descs.size() - count <= per_seg) ? SglLastSegment : SglSegment;
          desc.address = seg_page + 16 * urange(0, 4096 / 16 - per_seg - 1);
          desc.length = 16 * ((descs.size() - count <= per_seg) ? descs.size() - count : per_seg + 1);
          host_wr_desc(seg_addr, desc);
          seg_addr = desc.address;
        end
      end
    endfunction

    // Read or Write with its data layout and prediction
    static function automatic tb_cmd build_rw(int unsigned sqid, bit [7:0] opcode, int unsigned nsid,
                                       longint unsigned slba, int unsigned nlb, layout_t layout);
      tb_cmd cmd;
      hnv_rw_cdw12_t cdw12;
      hnv_status_t parse_status;
      bit full;

      cmd = cmd_alloc(sqid);
      cmd.opcode = opcode;
      cmd.nsid = nsid;
      cmd.slba = slba;
      cmd.nlb = nlb;
      cmd.is_read = (opcode == OpcRead);
      cmd.is_write = (opcode == OpcWrite);
      cmd.data_len = longint'(nlb + 1) * lba_bytes(nsid);

      cmd.sqe.cdw0.opcode = opcode;
      cmd.sqe.nsid = nsid;
      cmd.sqe.cdw10 = slba[31:0];
      cmd.sqe.cdw11 = slba[63:32];
      cdw12 = '0;
      cdw12.nlb = nlb[15:0];
      cdw12.fua = layout.fua;
      cmd.sqe.cdw12 = cdw12;

      // parse checks first decide whether a data layout is worth building
      full = cmd.data_len <= HnvDefaultCfg.mdts_bytes;
      if (layout.sgl) begin
        if (full) build_sgl(cmd, layout);
        else cmd.sqe.cdw0.psdt = PsdtSglBuf;
      end else begin
        build_prp(cmd, layout, full);
      end
      predict(cmd, layout);
      if (!cmd.exp_data) return cmd;

      if (cmd.is_write) begin
        foreach (cmd.segs[i])
          if (!cmd.segs[i].bit_bucket)
            mem_fill_random(SpHost, cmd.segs[i].addr, cmd.segs[i].len, mix32({cmd.id, 32'(i)}));
      end

      // host data errors on the first data segment, if there is one
      if (layout.inject inside {InjHostData, InjHostDecerr}) begin
        int first;
        first = -1;
        foreach (cmd.segs[i]) if (!cmd.segs[i].bit_bucket) begin
          first = i;
          break;
        end
        if (first < 0) begin
          layout.inject = InjNone;
          predict(cmd, layout);
        end else begin
          host_errs.push_back('{lo: cmd.segs[first].addr,
                                hi: cmd.segs[first].addr + cmd.segs[first].len,
                                resp: (layout.inject == InjHostData) ? AxiRespSlverr : AxiRespDecerr,
                                on_read: cmd.is_write, on_write: cmd.is_read});
        end
      end
      return cmd;
    endfunction

    static function automatic tb_cmd build_flush(int unsigned sqid, int unsigned nsid);
      tb_cmd cmd;
      cmd = cmd_alloc(sqid);
      cmd.opcode = OpcFlush;
      cmd.nsid = nsid;
      cmd.sqe.cdw0.opcode = OpcFlush;
      cmd.sqe.nsid = nsid;
      // dwords 10 to 12 reach the back end unchanged, so they name the command there
      cmd.slba = {32'h00f1_0000, 32'(cmd.id)};
      cmd.sqe.cdw10 = cmd.slba[31:0];
      cmd.sqe.cdw11 = cmd.slba[63:32];
      predict(cmd, layout_default());
      return cmd;
    endfunction

    // Any other SQE, routed or not, with no data layout
    static function automatic tb_cmd build_raw(int unsigned sqid, hnv_sqe_t sqe);
      tb_cmd cmd;
      cmd = cmd_alloc(sqid);
      cmd.sqe = sqe;
      cmd.opcode = sqe.cdw0.opcode;
      cmd.nsid = sqe.nsid;
      cmd.is_admin = (sqid == 0);
      predict(cmd, layout_default());
      return cmd;
    endfunction

    // Routed command whose data firmware moves. Its data lives in the model
    // media at a private address of namespace 1, which only the firmware
    // model and the checks use.
    static function automatic tb_cmd build_routed_data(int unsigned sqid, bit [7:0] opcode,
                                                longint unsigned data_len, bit to_host,
                                                layout_t layout);
      tb_cmd cmd;
      longint unsigned dwords;
      cmd = cmd_alloc(sqid);
      cmd.opcode = opcode;
      cmd.sqe.cdw0.opcode = opcode;
      cmd.is_admin = (sqid == 0);
      cmd.sqe.nsid = (sqid == 0) ? NsidBroadcast : 32'd1;
      cmd.nsid = 1;
      cmd.slba = 64'h0080_0000 + 64'(cmd.id) * 512;
      cmd.data_len = data_len;
      cmd.is_read = to_host;
      cmd.is_write = !to_host;
      dwords = data_len / 4 - 1;
      cmd.sqe.cdw10 = {dwords[15:0], 16'h0002};  // NUMDL, log page 02h
      cmd.sqe.cdw11 = {16'h0, dwords[31:16]};    // NUMDU
      if (layout.sgl) build_sgl(cmd, layout);
      else build_prp(cmd, layout, 1);
      cmd.routed = predict_routed(sqid, cmd.sqe);
      if (!cmd.routed) tb_error($sformatf("%s: built for firmware but not routed", cmd.describe()));
      cmd.exp_backend = 0;
      cmd.exp_data = 1;
      cmd.exp_status = status_of(SctGeneric, ScSuccess);
      cmd.exp_dw0 = 0;
      if (!to_host)
        foreach (cmd.segs[i])
          if (!cmd.segs[i].bit_bucket)
            mem_fill_random(SpHost, cmd.segs[i].addr, cmd.segs[i].len, mix32({cmd.id, 32'(i)}));
      return cmd;
    endfunction

    // COALESCING PREDICTION
    // Requests on a vector after credits arrive one at a time, each after the
    // previous one has been counted, with no timer expiry in between

    static function automatic int unsigned coalesce_requests(int unsigned vector,
                                                      int unsigned credits);
      if (vector == 0 || vec_cd[vector] || vec_time[vector] == 0) return credits;
      return credits / (vec_thr[vector] + 1);
    endfunction

    // Credits still waiting for a request after the same sequence
    static function automatic int unsigned coalesce_left(int unsigned vector, int unsigned credits);
      if (vector == 0 || vec_cd[vector] || vec_time[vector] == 0) return 0;
      return credits % (vec_thr[vector] + 1);
    endfunction

    static function automatic tb_cmd build_create_cq(int unsigned qid, longint unsigned base,
                                              int unsigned entries, int unsigned vector, bit ien);
      hnv_sqe_t sqe;
      sqe = '0;
      sqe.cdw0.opcode = AdmCreateCq;
      sqe.dptr.prp1 = base;
      sqe.cdw10 = {16'(entries - 1), 16'(qid)};
      sqe.cdw11 = {16'(vector), 14'b0, ien, 1'b1};
      return build_raw(0, sqe);
    endfunction

    static function automatic tb_cmd build_create_sq(int unsigned qid, longint unsigned base,
                                              int unsigned entries, int unsigned cqid,
                                              int unsigned prio);
      hnv_sqe_t sqe;
      sqe = '0;
      sqe.cdw0.opcode = AdmCreateSq;
      sqe.dptr.prp1 = base;
      sqe.cdw10 = {16'(entries - 1), 16'(qid)};
      sqe.cdw11 = {16'(cqid), 13'b0, 2'(prio), 1'b1};
      return build_raw(0, sqe);
    endfunction

    static function automatic tb_cmd build_delete(bit is_cq, int unsigned qid);
      hnv_sqe_t sqe;
      sqe = '0;
      sqe.cdw0.opcode = is_cq ? AdmDeleteCq : AdmDeleteSq;
      sqe.cdw10 = 32'(qid);
      return build_raw(0, sqe);
    endfunction

    // PREDICTION

    static function automatic void predict(tb_cmd cmd, layout_t layout);
      hnv_status_t status;
      cmd.exp_backend = 0;
      cmd.exp_data = 0;
      cmd.exp_dw0 = 0;
      cmd.routed = predict_routed(cmd.sqid, cmd.sqe);
      if (cmd.routed) begin
        cmd.exp_status = fw_policy_status(cmd.sqid, cmd.sqe);
        cmd.exp_dw0 = fw_policy_dw0(cmd.sqid, cmd.sqe);
        return;
      end

      status = predict_parse(cmd.sqe);
      if (status.sc != ScSuccess || status.sct != SctGeneric) begin
        cmd.exp_status = status;
        return;
      end

      // descriptor stage
      if (layout.inject == InjChainPtr && !cmd.uses_sgl && cmd.list_pages.size() > 1) begin
        cmd.exp_status = status_of(SctGeneric, ScPrpOffsetInvalid);
        return;
      end
      if (layout.inject == InjListOffset && !cmd.uses_sgl && cmd.list_pages.size() > 0) begin
        cmd.exp_status = status_of(SctGeneric, ScPrpOffsetInvalid);
        return;
      end
      if (layout.inject == InjDescRead && (cmd.list_pages.size() > 0)) begin
        cmd.exp_status = status_of(SctGeneric, ScDataTransferError);
        return;
      end

      // back end and data
      cmd.exp_backend = 1;
      cmd.exp_data = cmd.data_len > 0;
      cmd.exp_status = status_of(SctGeneric, ScSuccess);
      case (layout.inject)
        InjHostData, InjHostDecerr: cmd.exp_status = status_of(SctGeneric, ScDataTransferError);
        InjBuffer: begin
          // the error sits on the first byte that the block moves
          foreach (cmd.segs[i])
            if (!cmd.segs[i].bit_bucket && !cmd.buf_error) begin
              cmd.buf_error = 1;
              cmd.buf_error_offset = cmd.segs[i].offset;
              cmd.exp_status = status_of(SctGeneric, ScInternalError);
            end
        end
        InjBackend: begin
          cmd.be_sct = SctMedia;
          cmd.be_sc = ScReadError;
          cmd.exp_status = status_of(SctMedia, ScReadError);
        end
        default: ;
      endcase
    endfunction

    // DNR is set on the errors that the parser and the descriptor prefetch
    // find in the command itself. A retry cannot succeed there, while a data
    // transfer, buffer or deletion error may pass on a retry.
    static function automatic bit predict_dnr(tb_cmd cmd);
      if (cmd.routed || cmd.exp_status.sct != SctGeneric) return cmd.exp_status.dnr;
      case (cmd.exp_status.sc)
        ScInvalidField, ScInvalidNamespace, ScLbaOutOfRange, ScPrpOffsetInvalid,
        ScInvalidSglSegment, ScInvalidSglCount, ScDataSglLength, ScSglTypeInvalid,
        ScSglGranularity:
        return 1;
        default: return 0;
      endcase
    endfunction

    // The SQ head moves at the last beat of an SQE read, so the SQE just
    // below the reported head must have arrived before the CQE AW. A slot
    // that holds a later command had its SQE consumed already.
    static function automatic void check_sqhd_arrived(tb_cmd cmd, int unsigned sqhd,
                                                      longint unsigned head,
                                                      longint unsigned aw_cycle);
      int unsigned entries, slot;
      tb_cmd below;
      entries = sqs[cmd.sqid].entries;
      slot = int'((head - 1) % entries);
      if (!sqs[cmd.sqid].slot_cmd.exists(slot)) return;
      below = sqs[cmd.sqid].slot_cmd[slot];
      if (below.seq != head - 1) return;
      sqhd_checked++;
      if (below.sqe_data_cycle == 0 || below.sqe_data_cycle >= aw_cycle)
        tb_error($sformatf({"%s: SQHD %0d at CQE AW %0d passes slot %0d, whose SQE read ",
                            "had not returned (last beat %0d)"}, cmd.describe(), sqhd, aw_cycle,
                           slot, below.sqe_data_cycle));
    endfunction

    // CQE CHECK
    // Called when the CQE write reaches host memory

    static function automatic void check_cqe(tb_cmd cmd, hnv_cqe_t cqe, longint unsigned aw_cycle);
      int unsigned entries;
      longint unsigned lower, head;
      longint diff;

      cqes_checked++;

      // SQE that reached the parser after its SQ began deletion. A deletion
      // starts no earlier than the handshake of its Delete SQ write, and a
      // descriptor read shows that the parser was done with the command.
      if (cmd.abort_ok && !cmd.be_seen && cqe.status.sct == SctGeneric &&
          cqe.status.sc == ScAbortSqDeletion) begin
        aborts_accepted++;
        if (sq_delete_taken[cmd.sqid] == 0 || sq_delete_taken[cmd.sqid] >= aw_cycle)
          tb_error($sformatf("%s: aborted by SQ deletion with no Delete SQ taken before its CQE AW",
                             cmd.describe()));
        else if (cmd.desc_cycle != 0 && cmd.desc_cycle < sq_delete_taken[cmd.sqid])
          tb_error($sformatf({"%s: aborted by SQ deletion, but its descriptor read at %0d came ",
                              "before the Delete SQ write at %0d"}, cmd.describe(),
                             cmd.desc_cycle, sq_delete_taken[cmd.sqid]));
        cmd.exp_status = status_of(SctGeneric, ScAbortSqDeletion);
        cmd.exp_data = 0;
        if (cmd.exp_backend && be_expect.exists(cmd.be_hash)) begin
          foreach (be_expect[cmd.be_hash].q[i])
            if (be_expect[cmd.be_hash].q[i] == cmd) begin
              be_expect[cmd.be_hash].q.delete(i);
              break;
            end
          if (be_expect[cmd.be_hash].q.size() == 0) be_expect.delete(cmd.be_hash);
        end
        cmd.exp_backend = 0;
      end

      if (cqe.status.sct != cmd.exp_status.sct || cqe.status.sc != cmd.exp_status.sc)
        tb_error($sformatf("%s: CQE status %s, expected %s", cmd.describe(),
                           status_str(cqe.status), status_str(cmd.exp_status)));
      if (cqe.status.more || cqe.status.crd != 0)
        tb_error($sformatf("%s: CQE status has More or CRD set", cmd.describe()));
      if (cqe.status.dnr != predict_dnr(cmd))
        tb_error($sformatf("%s: CQE DNR %0d, expected %0d", cmd.describe(), cqe.status.dnr,
                           predict_dnr(cmd)));
      if (cqe.dw0 != cmd.exp_dw0)
        tb_error($sformatf("%s: CQE dw0 %h, expected %h", cmd.describe(), cqe.dw0, cmd.exp_dw0));
      if (cqe.dw1 != 0) tb_error($sformatf("%s: CQE dw1 %h", cmd.describe(), cqe.dw1));

      // SQHD, taken as a count of SQEs, lies past the command and the last
      // reported head and not beyond the tail the block has seen
      entries = sqs[cmd.sqid].entries;
      lower = (cmd.seq + 1 > sqs[cmd.sqid].head_seq) ? cmd.seq + 1 : sqs[cmd.sqid].head_seq;
      head = lower + ring_dist(int'(lower % entries), cqe.sqhd, entries);
      if (head > sq_db_seq(cmd.sqid))
        tb_error($sformatf("%s: SQHD %0d not between slot %0d and tail %0d", cmd.describe(),
                           cqe.sqhd, cmd.slot, sq_db_tail(cmd.sqid)));
      else begin
        sqs[cmd.sqid].head_seq = head;
        check_sqhd_arrived(cmd, cqe.sqhd, head, aw_cycle);
      end

      // every data write acknowledged before the CQE write started
      if (cmd.data_aw_open != 0)
        tb_error($sformatf("%s: CQE written with %0d data writes unacknowledged", cmd.describe(),
                           cmd.data_aw_open));
      else if (cmd.is_read && cmd.last_data_b >= aw_cycle && cmd.last_data_b != 0)
        tb_error($sformatf("%s: CQE AW at %0d, data B at %0d", cmd.describe(), aw_cycle,
                           cmd.last_data_b));
      if (cmd.exp_backend) begin
        if (!cmd.be_seen) begin
          tb_error($sformatf("%s: CQE before a back-end tag was seen to serve the command",
                             cmd.describe()));
        end
        if (be_reached(cmd)) begin
          be_credit[cmd.be_hash]--;
          if (be_credit[cmd.be_hash] == 0) be_credit.delete(cmd.be_hash);
        end
        be_expect_release(cmd);
      end

      // data
      if (cmd.exp_status.sc == ScSuccess && cmd.exp_status.sct == SctGeneric && cmd.exp_data) begin
        foreach (cmd.segs[i]) begin
          if (cmd.segs[i].bit_bucket) continue;
          if (cmd.is_read) begin
            diff = mem_diff(SpHost, cmd.segs[i].addr, SpExpMedia,
                            media_addr(cmd.nsid, cmd.slba * lba_bytes(cmd.nsid) + cmd.segs[i].offset),
                            cmd.segs[i].len);
            read_segments_compared++;
            if (diff >= 0) begin
              longint unsigned last;
              last = diff;
              for (longint unsigned b = diff; b < cmd.segs[i].len; b += 4)
                if (rd32(SpHost, cmd.segs[i].addr + b)[31:0] !=
                    rd32(SpExpMedia, media_addr(cmd.nsid, cmd.slba * lba_bytes(cmd.nsid) +
                                                cmd.segs[i].offset + b))[31:0])
                  last = b + 3;
              // show the first wrong dwords and where their value belongs
              for (longint unsigned b = diff & ~64'd3; b < (diff & ~64'd3) + 32 && b < cmd.segs[i].len;
                   b += 4)
                $display("  data offset %0d: host %h expected %h", cmd.segs[i].offset + b,
                         rd32(SpHost, cmd.segs[i].addr + b)[31:0],
                         rd32(SpExpMedia, media_addr(cmd.nsid, cmd.slba * lba_bytes(cmd.nsid) +
                                                     cmd.segs[i].offset + b))[31:0]);
              for (longint unsigned b = 0; b < cmd.data_len; b += 4)
                if (rd32(SpExpMedia, media_addr(cmd.nsid, cmd.slba * lba_bytes(cmd.nsid) + b))[31:0]
                    == rd32(SpHost, cmd.segs[i].addr + (diff & ~64'd3))[31:0])
                  $display("  the first wrong dword belongs at data offset %0d", b);
              tb_error($sformatf({"%s: read data differs in bytes %0d to %0d of segment %0d ",
                                  "(host %h, length %0d, data offset %0d)"}, cmd.describe(), diff,
                                 last, i, cmd.segs[i].addr + diff, cmd.segs[i].len,
                                 cmd.segs[i].offset));
              break;
            end
          end else begin
            mem_copy(SpExpMedia,
                     media_addr(cmd.nsid, cmd.slba * lba_bytes(cmd.nsid) + cmd.segs[i].offset),
                     SpHost, cmd.segs[i].addr, cmd.segs[i].len);
          end
        end
      end
    endfunction

    // Release the host memory of a finished command
    static function automatic void cmd_release(tb_cmd cmd);
      foreach (cmd.page_lo[p]) data_page_owner.delete(p);
      foreach (cmd.list_pages[i]) begin
        list_page_owner.delete(cmd.list_pages[i] >> 12);
        page_free(cmd.list_pages[i]);
      end
      if (cmd.uses_sgl) begin
        foreach (cmd.data_pages[i]) begin
          mem_free(SpHost, cmd.data_pages[i], ExtentBytes);
          free_extents.push_back(int'((cmd.data_pages[i] - ExtentRegion) / ExtentBytes));
        end
      end else begin
        foreach (cmd.data_pages[i]) page_free(cmd.data_pages[i]);
      end
      // error ranges of this command
      for (int i = host_errs.size() - 1; i >= 0; i--) begin
        foreach (cmd.segs[s])
          if (host_errs[i].lo >= cmd.segs[s].addr &&
              host_errs[i].lo < cmd.segs[s].addr + cmd.segs[s].len) begin
            host_errs.delete(i);
            break;
          end
      end
      for (int i = host_errs.size() - 1; i >= 0; i--) begin
        foreach (cmd.list_pages[l])
          if ((host_errs[i].lo >> 12) == (cmd.list_pages[l] >> 12)) begin
            host_errs.delete(i);
            break;
          end
      end
    endfunction

    // FINAL MEDIA
    // Lines that either side has written must agree. Returns the lines compared.

    static function automatic int unsigned media_compare();
      int unsigned mismatches;
      longint unsigned addr;
      longint unsigned keys[$];
      mismatches = 0;
      foreach (mem[key]) begin
        if ((key >> 60) == longint'(SpMedia) || (key >> 60) == longint'(SpExpMedia)) keys.push_back(key);
      end
      foreach (keys[i]) begin
        addr = (keys[i] & 64'h0fff_ffff_ffff_ffff) << 5;
        if (line_rd(SpMedia, addr) != line_rd(SpExpMedia, addr)) begin
          if (mismatches < 5)
            tb_error($sformatf("media differs at namespace %0d byte %h", addr >> 48,
                               addr & 64'hffff_ffff_ffff));
          mismatches++;
        end
      end
      if (mismatches > 5) tb_error($sformatf("media differs in %0d lines in all", mismatches));
      return keys.size();
    endfunction
  endclass

endpackage
