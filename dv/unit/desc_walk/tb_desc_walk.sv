// Descriptor prefetch and segment walker against a host memory model.
module tb_desc_walk;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = HnvDefaultCfg;
  localparam int unsigned Chunks = Cfg.pool_chunks;
  localparam longint unsigned Watchdog = 5_000_000;
  localparam longint unsigned PageBytes = 4096;

  // CLOCK AND RESET

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  hnv_ctrl_t ctrl;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  // DUT

  logic                 hw_cmd_valid;
  logic [TagW-1:0]      hw_cmd_tag;
  logic                 hw_cmd_ready;
  logic                 fw_fetch_valid;
  hnv_fw_fetch_t        fw_fetch;
  logic                 fw_fetch_ready;
  logic [1:0]           fld_req_valid;
  logic [1:0][TagW-1:0] fld_req_tag;
  logic [1:0]           fld_req_ready;
  logic [1:0]           fld_rsp_valid;
  hnv_ctx_fields_t      fld_rsp[2];
  logic                 ar_valid;
  hnv_host_ax_t         ar;
  logic                 ar_ready;
  logic                 r_valid;
  hnv_host_r_t          r;
  logic                 r_ready;
  logic                 ready_valid;
  logic [TagW-1:0]      ready_tag;
  logic                 ready_ready;
  logic                 ev_valid;
  hnv_ctx_ev_t          ev;
  logic                 ev_ready;
  logic                 data_done_valid;
  logic [TagW-1:0]      data_done_tag;
  logic                 data_done_ready;
  logic                 desc_rd_valid;
  hnv_desc_rd_t         desc_rd;
  logic                 desc_rd_ready;
  logic                 desc_rsp_valid;
  logic [DescW-1:0]     desc_rsp;
  logic                 evt_valid;
  hnv_event_t           evt;
  logic                 evt_ready;
  logic                 desc_idle;
  logic                 xfer_valid;
  hnv_xfer_t            xfer;
  logic                 xfer_ready;
  logic                 c2h_valid;
  hnv_seg_t             c2h_seg;
  logic                 c2h_ready;
  logic                 h2c_valid;
  hnv_seg_t             h2c_seg;
  logic                 h2c_ready;
  logic                 walk_idle;

  hnv_desc_fetch #(
      .Cfg(Cfg)
  ) u_desc (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .hw_cmd_valid_i   (hw_cmd_valid),
      .hw_cmd_tag_i     (hw_cmd_tag),
      .hw_cmd_ready_o   (hw_cmd_ready),
      .fw_fetch_valid_i (fw_fetch_valid),
      .fw_fetch_i       (fw_fetch),
      .fw_fetch_ready_o (fw_fetch_ready),
      .fld_req_valid_o  (fld_req_valid[0]),
      .fld_req_tag_o    (fld_req_tag[0]),
      .fld_req_ready_i  (fld_req_ready[0]),
      .fld_rsp_valid_i  (fld_rsp_valid[0]),
      .fld_rsp_i        (fld_rsp[0]),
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
      .idle_o           (desc_idle)
  );

  hnv_seg_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctrl_i          (ctrl),
      .xfer_valid_i    (xfer_valid),
      .xfer_i          (xfer),
      .xfer_ready_o    (xfer_ready),
      .fld_req_valid_o (fld_req_valid[1]),
      .fld_req_tag_o   (fld_req_tag[1]),
      .fld_req_ready_i (fld_req_ready[1]),
      .fld_rsp_valid_i (fld_rsp_valid[1]),
      .fld_rsp_i       (fld_rsp[1]),
      .desc_rd_valid_o (desc_rd_valid),
      .desc_rd_o       (desc_rd),
      .desc_rd_ready_i (desc_rd_ready),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_i      (desc_rsp),
      .c2h_seg_valid_o (c2h_valid),
      .c2h_seg_o       (c2h_seg),
      .c2h_seg_ready_i (c2h_ready),
      .h2c_seg_valid_o (h2c_valid),
      .h2c_seg_o       (h2c_seg),
      .h2c_seg_ready_i (h2c_ready),
      .idle_o          (walk_idle)
  );

  // BACKPRESSURE
  // Each ready is low with this probability in percent, changed per phase.

  int stall_pct = 25;
  int host_latency_max = 40;

  function automatic logic chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic bit coin();
    return $urandom_range(1) == 1;
  endfunction

  // HOST MEMORY
  // Beats of 32 bytes keyed by address / 32. List regions are the only
  // addresses the prefetch may read, and a region can carry an error.

  logic [255:0] mem[longint unsigned];

  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    bit              err;
  } region_t;

  region_t regions[$];
  longint unsigned alloc_next;

  function automatic void mem_write64(input longint unsigned addr, input logic [63:0] value);
    longint unsigned key = addr >> 5;
    logic [255:0] beat;
    beat = mem.exists(key) ? mem[key] : {4{64'hDEAD_0BAD_F00D_0BAD}};
    beat[addr[4:3]*64+:64] = value;
    mem[key] = beat;
  endfunction

  function automatic void add_region(input longint unsigned start, input longint unsigned bytes,
                                     input bit err);
    region_t region;
    region.start = start;
    region.stop  = start + bytes;
    region.err   = err;
    regions.push_back(region);
  endfunction

  // Fresh host space for lists, so regions never overlap.
  function automatic longint unsigned alloc_space(input longint unsigned bytes);
    longint unsigned base = alloc_next;
    alloc_next = alloc_next + ((bytes + 2 * PageBytes) & ~64'(PageBytes - 1));
    return base;
  endfunction

  function automatic logic [63:0] random_page();
    return {12'h0, 20'($urandom), 20'($urandom), 12'h000} | 64'h0000_0100_0000_0000;
  endfunction

  // AR AND R

  typedef struct {
    longint unsigned addr;
    int              beats;
    int              err_beat;
    longint unsigned due;
  } read_t;

  read_t reads[$];
  int    beat_index = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      reads.delete();
      beat_index = 0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t read;
        bit found;
        bit err;
        longint unsigned first;
        longint unsigned last_beat;
        found = 0;
        err = 0;
        first = ar.addr;
        last_beat = (ar.addr & ~64'd31) + 32 * longint'(ar.len);
        if (ar.id != HostIdDesc || ar.size != AxiSizeBeat || ar.burst != AxiBurstIncr) begin
          fail($sformatf("AR attributes id %0d size %0d burst %0d", ar.id, ar.size, ar.burst));
        end
        if (ar.cache != 0 || ar.prot != 0) fail("AR cache or prot not 0");
        if (ar.len > 15) fail("AR longer than 512 bytes");
        if ((first >> 12) != (last_beat >> 12)) fail($sformatf("AR crosses 4 KiB at %h", first));
        if ((first >> 9) != (last_beat >> 9)) fail($sformatf("AR crosses 512 B at %h", first));
        if (first[2:0] != 0) fail($sformatf("AR at %h not a qword multiple", first));
        foreach (regions[i]) begin
          if (first >= regions[i].start && first < regions[i].stop &&
              last_beat < regions[i].stop) begin
            found = 1;
            err   = regions[i].err;

            // a read starts at the list or segment address or at a 512-byte boundary
            if (first != regions[i].start && first[8:0] != 0)
              fail($sformatf("AR at %h starts inside a 512-byte block of the list at %h", first,
                             regions[i].start));
          end
        end
        if (!found) fail($sformatf("AR outside every list region at %h len %0d", first, ar.len));
        read.addr     = first & ~64'd31;
        read.beats    = int'(ar.len) + 1;
        read.err_beat = err ? int'($urandom_range(32'(ar.len))) : -1;
        read.due      = cycle + 2 + longint'($urandom_range(host_latency_max));
        reads.push_back(read);
      end
      ar_ready <= !chance(stall_pct);

      if (r_valid && r_ready) begin
        beat_index++;
        if (beat_index == reads[0].beats) begin
          reads.pop_front();
          beat_index = 0;
        end
      end
      if (!r_valid || r_ready) begin
        if (reads.size() > 0 && reads[0].due <= cycle && !chance(stall_pct)) begin
          longint unsigned key;
          key = (reads[0].addr >> 5) + longint'(beat_index);
          r_valid <= 1'b1;
          r.id    <= HostIdDesc;
          r.data  <= mem.exists(key) ? mem[key] : {4{64'hDEAD_0BAD_F00D_0BAD}};
          r.resp  <= (beat_index == reads[0].err_beat) ? AxiRespSlverr : AxiRespOkay;
          r.last  <= beat_index == reads[0].beats - 1;
        end else begin
          r_valid <= 1'b0;
        end
      end
    end
  end

  // CONTEXT FIELDS
  // Two field clients, each answered in order after a random delay.

  hnv_ctx_fields_t fields[int];

  typedef struct {
    int              tag;
    longint unsigned due;
  } fld_req_t;

  fld_req_t fld_q[2][$];

  for (genvar c = 0; c < 2; c++) begin : g_fields
    always @(posedge clk) begin
      if (!rst_n) begin
        fld_req_ready[c] <= 1'b0;
        fld_rsp_valid[c] <= 1'b0;
        fld_q[c].delete();
      end else begin
        if (fld_req_valid[c] && fld_req_ready[c]) begin
          fld_req_t req;
          req.tag = int'(fld_req_tag[c]);
          req.due = cycle + 2 + longint'($urandom_range(4));
          fld_q[c].push_back(req);
        end
        fld_req_ready[c] <= !chance(stall_pct);
        fld_rsp_valid[c] <= 1'b0;
        if (fld_q[c].size() > 0 && fld_q[c][0].due <= cycle) begin
          fld_rsp_valid[c] <= 1'b1;
          fld_rsp[c]       <= fields[fld_q[c][0].tag];
          fld_q[c].pop_front();
        end
      end
    end
  end

  // COMMAND MODEL
  // The expected result and the byte-to-host map (runs) of every command in
  // flight, built from the PRP and SGL rules alone.

  typedef struct {
    longint unsigned q;       // byte offset in the command data
    longint unsigned length;
    longint unsigned host;
    bit              bucket;
  } run_t;

  typedef enum int {
    TagFree,
    TagIssued,
    TagReady,
    TagHeld
  } tag_state_e;

  tag_state_e      tag_state[int];
  bit              cmd_may_abort[int];  // list fetch may end early under stop
  bit              cmd_fw[int];
  bit              cmd_to_device[int];
  int              cmd_len[int];
  logic [7:0]      cmd_sc[int];
  bit              cmd_ev_seen[int];
  bit              cmd_start_seen[int];
  bit              cmd_hold[int];
  int              cmd_open[int];  // transfers not finished
  longint unsigned cmd_done_at[int];
  run_t            runs[int][$];
  int              done_count = 0;
  int              issued_count = 0;
  int              ok_count = 0;

  int              hw_q[$];
  hnv_fw_fetch_t   fw_q[$];

  function automatic void issue(input int tag, input hnv_ctx_fields_t f, input bit fw,
                                input int len, input bit to_device, input logic [7:0] sc);
    hnv_fw_fetch_t request;
    fields[tag]        = f;
    tag_state[tag]     = TagIssued;
    cmd_fw[tag]        = fw;
    cmd_to_device[tag] = to_device;
    cmd_len[tag]       = len;
    cmd_sc[tag]        = sc;
    cmd_ev_seen[tag]   = 0;
    cmd_start_seen[tag] = 0;
    cmd_open[tag]      = 0;
    cmd_may_abort[tag] = ctrl.stop;
    if (!cmd_hold.exists(tag)) cmd_hold[tag] = 0;
    issued_count++;
    if (fw) begin
      request.tag       = TagW'(tag);
      request.length    = XferLenW'(len);
      request.to_device = to_device;
      fw_q.push_back(request);
    end else begin
      hw_q.push_back(tag);
    end
  endfunction

  function automatic hnv_ctx_fields_t base_fields(input bit fw, input int len,
                                                   input bit to_device, input hnv_psdt_e psdt);
    hnv_ctx_fields_t f;
    f           = '0;
    f.opcode    = to_device ? OpcWrite : OpcRead;
    f.psdt      = psdt;
    f.to_device = to_device;
    f.routed    = fw;
    // Firmware fetches carry their own length, so the field is left stale
    f.data_len  = fw ? XferLenW'($urandom_range(8192)) : XferLenW'(len);
    return f;
  endfunction

  // PRP COMMANDS

  typedef enum int {
    PrpOk,
    PrpBadPrp1,
    PrpBadPrp2,
    PrpBadListPtr,
    PrpBadEntry,
    PrpBadChain,
    PrpReadError,
    PrpEntryReadError  // bad entry inside a failed read
  } prp_err_e;

  function automatic void build_prp(input int tag, input bit fw, input int len,
                                    input bit to_device, input int prp1_off,
                                    input int list_off, input int chain_off,
                                    input prp_err_e err);
    hnv_ctx_fields_t f;
    logic [63:0] pages[$];
    int n;
    logic [7:0] sc;
    longint unsigned cursor;
    int remaining;
    int next;
    run_t run;
    f = base_fields(fw, len, to_device, PsdtPrp);
    n = int'((longint'(prp1_off) + longint'(len) + PageBytes - 1) / PageBytes);
    if (len == 0) n = 0;
    for (int k = 0; k < n; k++) pages.push_back(random_page());
    sc = ScSuccess;
    f.dptr.prp1 = (n > 0 ? pages[0] : random_page()) + 64'(prp1_off);
    if (err == PrpBadPrp1) begin
      f.dptr.prp1 = f.dptr.prp1 | 64'h2;
      sc = ScPrpOffsetInvalid;
    end
    runs[tag].delete();
    for (int k = 0; k < n; k++) begin
      run.q      = (k == 0) ? 0 : longint'(k) * PageBytes - longint'(prp1_off);
      run.host   = (k == 0) ? f.dptr.prp1 : pages[k];
      run.length = (k == 0) ? PageBytes - longint'(prp1_off) : PageBytes;
      if (run.q + run.length > longint'(len)) run.length = longint'(len) - run.q;
      run.bucket = 0;
      runs[tag].push_back(run);
    end
    if (n == 2) begin
      f.dptr.prp2 = pages[1];
      if (err == PrpBadPrp2) begin
        f.dptr.prp2 = f.dptr.prp2 | 64'h800;
        sc = ScPrpOffsetInvalid;
      end
    end else if (n > 2) begin
      cursor = alloc_space(2 * PageBytes) + longint'(list_off);
      f.dptr.prp2 = cursor;
      if (err == PrpBadListPtr) begin
        f.dptr.prp2 = f.dptr.prp2 | 64'h4;
        sc = ScPrpOffsetInvalid;
      end
      remaining = n - 1;
      next = 1;
      while (remaining > 0) begin
        int capacity = int'((PageBytes - cursor % PageBytes) / 8);
        int count = (remaining > capacity) ? capacity - 1 : remaining;
        longint unsigned start = cursor;
        bit read_err = (err == PrpReadError) && (remaining <= capacity || $urandom_range(1) == 1);
        if (err == PrpEntryReadError && next == 1) read_err = 1;
        if (read_err && sc == ScSuccess) sc = ScDataTransferError;
        else read_err = 0;
        for (int k = 0; k < count; k++) begin
          logic [63:0] entry = pages[next];
          if (err == PrpEntryReadError && read_err && k == 0) entry = entry | 64'h10;
          if (err == PrpBadEntry && sc == ScSuccess && $urandom_range(3) == 0) begin
            entry = entry | (64'($urandom_range(1022)) + 1) * 4;
            sc = ScPrpOffsetInvalid;
          end
          mem_write64(cursor, entry);
          cursor += 8;
          next++;
        end
        remaining -= count;
        if (remaining > 0) begin
          longint unsigned chain = alloc_space(2 * PageBytes) + longint'(chain_off);
          if (err == PrpBadChain && sc == ScSuccess) begin
            chain = chain | 64'h4;
            sc = ScPrpOffsetInvalid;
          end
          mem_write64(cursor, chain);
          cursor += 8;
          add_region(start, cursor - start, read_err);
          cursor = chain;
          if (sc != ScSuccess && (err == PrpBadChain || read_err)) break;
        end else begin
          add_region(start, cursor - start, read_err);
        end
      end
      if (err == PrpBadEntry && sc == ScSuccess) begin
        // no entry was picked above: spoil the last one
        mem_write64(cursor - 8, pages[n-1] | 64'h10);
        sc = ScPrpOffsetInvalid;
      end
      if (err == PrpReadError && sc == ScSuccess) sc = ScDataTransferError;
    end
    issue(tag, f, fw, len, to_device, sc);
  endfunction

  // SGL COMMANDS

  typedef enum int {
    SglOk,
    SglBadType,
    SglBadSubtype,
    SglGranularity,
    SglBucketWrite,
    SglShort,
    SglSegAlign,
    SglBadChain,
    SglTooMany,
    SglReadError,
    SglTypeReadError  // unknown type inside a failed segment read
  } sgl_err_e;

  function automatic logic [127:0] sgl_desc(input logic [3:0] kind, input logic [63:0] addr,
                                            input logic [31:0] length);
    hnv_sgl_desc_t d;
    d          = '0;
    d.sgl_type = kind;
    d.subtype  = SglSubAddress;
    d.address  = addr;
    d.length   = length;
    return d;
  endfunction

  function automatic void build_sgl(input int tag, input bit fw, input int len,
                                    input bit to_device, input int max_descs, input bit direct,
                                    input sgl_err_e err);
    hnv_ctx_fields_t f;
    logic [127:0] descs[$];
    logic [7:0] sc;
    longint unsigned total;
    int segments;
    int per_seg[$];
    longint unsigned seg_addr[$];
    run_t run;
    int index;
    f  = base_fields(fw, len, to_device, coin() ? PsdtSglBuf : PsdtSglSeg);
    sc = ScSuccess;
    runs[tag].delete();
    total = 0;

    // Data descriptors until the data is covered, sometimes a little more
    while (total < longint'(len) || (descs.size() < max_descs && $urandom_range(3) == 0)) begin
      bit bucket = !to_device && $urandom_range(9) == 0;
      int length = 4 * $urandom_range(direct ? len / 4 + 64 : 1500);
      logic [63:0] addr = {16'h0, 14'($urandom), 34'($urandom) & ~34'h3} | 64'h10_0000_0000;
      if ($urandom_range(15) == 0) length = 0;
      if (direct && length < len) length = len + 4 * $urandom_range(16);
      run.q      = total;
      run.length = longint'(length);
      run.host   = addr;
      run.bucket = bucket;
      runs[tag].push_back(run);
      descs.push_back(sgl_desc(bucket ? SglBitBucket : SglDataBlock, bucket ? 64'h0 : addr,
                               32'(length)));
      total += longint'(length);
      if (direct) break;
    end
    if (err == SglTooMany) begin
      while (descs.size() <= Cfg.sgl_desc_max) descs.push_back(sgl_desc(SglDataBlock, 64'h1000, 4));
      sc = ScInvalidSglCount;
    end
    if (err == SglShort) begin
      for (int k = descs.size() - 1; k >= 0 && total >= longint'(len); k--) begin
        hnv_sgl_desc_t d = descs[k];
        longint unsigned cut = total - longint'(len) + 4;
        if (cut >= longint'(d.length)) begin
          total -= longint'(d.length);
          d.length = 0;
        end else begin
          total -= cut;
          d.length = d.length - 32'(cut);
        end
        descs[k] = d;
      end
      sc = ScDataSglLength;
    end
    if (err inside {SglBadType, SglBadSubtype, SglGranularity, SglBucketWrite}) begin
      index = $urandom_range(descs.size() - 1);
      begin
        hnv_sgl_desc_t d = descs[index];
        case (err)
          SglBadType: begin
            d.sgl_type = 4'h5;
            sc = ScSglTypeInvalid;
          end
          SglBadSubtype: begin
            d.subtype = 4'h1;
            sc = ScSglTypeInvalid;
          end
          SglGranularity: begin
            if (d.sgl_type == SglDataBlock && coin()) d.address[1:0] = 2'b10;
            else d.length[1:0] = 2'b10;
            sc = ScSglGranularity;
          end
          default: begin
            d.sgl_type = SglBitBucket;
            d.address = '0;
            sc = ScSglTypeInvalid;
            runs[tag][index].bucket = 1;
          end
        endcase
        descs[index] = d;
      end
    end
    if (err == SglBucketWrite && !to_device) sc = ScSuccess;
    if (err == SglTypeReadError) begin
      hnv_sgl_desc_t d = descs[0];
      d.sgl_type = 4'h5;
      descs[0] = d;
      sc = direct ? ScSglTypeInvalid : ScDataTransferError;
    end

    if (direct) begin
      f.dptr = descs[0];
      if (!(err inside {SglOk, SglBadType, SglBadSubtype, SglGranularity, SglBucketWrite,
                        SglShort, SglTypeReadError})) begin
        sc = ScSuccess;
      end
      issue(tag, f, fw, len, to_device, sc);
      return;
    end

    // Split into segments. Every segment but the last ends with a pointer
    // to the next one.
    segments = 1 + $urandom_range(descs.size() > 8 ? 4 : descs.size() - 1);
    for (int s = 0; s < segments; s++) per_seg.push_back(0);
    for (int k = 0; k < descs.size(); k++) begin
      int s = (k < segments) ? k : $urandom_range(segments - 1);
      per_seg[s]++;
    end
    for (int s = 0; s < segments; s++) begin
      int bytes = 16 * (per_seg[s] + 1);
      seg_addr.push_back(alloc_space(longint'(bytes)) + 16 * longint'($urandom_range(255)));
    end
    if (err == SglSegAlign) begin
      int s = $urandom_range(segments - 1);
      seg_addr[s] = seg_addr[s] + 8;
      sc = ScInvalidSglSegment;
    end
    index = 0;
    for (int s = 0; s < segments; s++) begin
      longint unsigned cursor = seg_addr[s];
      bit last = s == segments - 1;
      bit read_err = (err == SglReadError && (last || coin())) ||
          (err == SglTypeReadError && s == 0);
      for (int k = 0; k < per_seg[s]; k++) begin
        mem_write64(cursor, descs[index][63:0]);
        mem_write64(cursor + 8, descs[index][127:64]);
        cursor += 16;
        index++;
      end
      if (!last) begin
        logic [3:0] kind = (s + 1 == segments - 1) ? SglLastSegment : SglSegment;
        if (err == SglBadChain && coin()) kind = SglDataBlock;
        mem_write64(cursor, seg_addr[s+1]);
        mem_write64(cursor + 8, 64'(sgl_desc(kind, 0, 32'(16 * (per_seg[s+1] +
                                                                     (s + 1 < segments - 1 ? 1 : 0))))
                                    >> 64));
        cursor += 16;
        if (kind == SglDataBlock) begin
          sc = ScInvalidSglSegment;
          add_region(seg_addr[s], cursor - seg_addr[s], 0);
          break;
        end
      end
      if (read_err && (err == SglTypeReadError || sc == ScSuccess)) begin
        sc = ScDataTransferError;
        add_region(seg_addr[s], cursor - seg_addr[s], 1);
        break;
      end
      add_region(seg_addr[s], cursor - seg_addr[s], 0);
      if (err == SglSegAlign && seg_addr[s][3]) break;
    end
    if (err == SglBadChain && sc == ScSuccess) begin
      if (segments > 1) begin
        // rebuild the first pointer as a data block
        longint unsigned cursor = seg_addr[0] + 16 * longint'(per_seg[0]);
        mem_write64(cursor + 8, 64'(sgl_desc(SglDataBlock, 0, 16) >> 64));
        sc = ScInvalidSglSegment;
      end
    end
    if (err == SglReadError && sc == ScSuccess) sc = ScDataTransferError;
    f.dptr = sgl_desc((segments == 1) ? SglLastSegment : SglSegment, seg_addr[0],
                      32'(16 * (per_seg[0] + (segments > 1 ? 1 : 0))));
    if (err == SglSegAlign && seg_addr[0][3]) sc = ScInvalidSglSegment;
    issue(tag, f, fw, len, to_device, sc);
  endfunction

  // A first segment descriptor in the SQE that fails its own checks, so no
  // segment is read
  function automatic void build_sgl_bad_first(input int tag, input bit fw,
                                              input logic [3:0] subtype, input logic [63:0] addr,
                                              input logic [31:0] length, input logic [7:0] sc);
    hnv_ctx_fields_t f;
    hnv_sgl_desc_t   d;
    f         = base_fields(fw, 8192, 0, PsdtSglSeg);
    d         = sgl_desc(SglSegment, addr, length);
    d.subtype = subtype;
    f.dptr    = d;
    runs[tag].delete();
    issue(tag, f, fw, 8192, 0, sc);
  endfunction

  // COMMAND DRIVERS

  always @(posedge clk) begin
    if (!rst_n) begin
      hw_cmd_valid   <= 1'b0;
      fw_fetch_valid <= 1'b0;
    end else begin
      if (hw_cmd_valid && hw_cmd_ready) void'(hw_q.pop_front());
      if (fw_fetch_valid && fw_fetch_ready) begin
        if (!cmd_start_seen[int'(fw_fetch.tag)])
          fail($sformatf("firmware fetch of tag %0d taken before its fetch start", fw_fetch.tag));
        void'(fw_q.pop_front());
      end
      if (!hw_cmd_valid || hw_cmd_ready) begin
        hw_cmd_valid <= 1'b0;
        if (hw_q.size() > 0 && !chance(stall_pct)) begin
          hw_cmd_valid <= 1'b1;
          hw_cmd_tag   <= TagW'(hw_q[0]);
        end
      end
      if (!fw_fetch_valid || fw_fetch_ready) begin
        fw_fetch_valid <= 1'b0;
        if (fw_q.size() > 0 && !chance(stall_pct)) begin
          fw_fetch_valid <= 1'b1;
          fw_fetch       <= fw_q[0];
        end
      end
    end
  end

  // RESULT MONITOR

  typedef struct {
    int          tag;
    int          offset;
    int          length;
    logic [31:0] buf_addr;
  } xfer_t;

  xfer_t xfer_plan[int][$];  // transfers of a tag not yet sent
  int    active_tags[$];
  int    held_q[$];

  function automatic void mark_held(input int tag);
    tag_state[tag]   = TagHeld;
    cmd_done_at[tag] = cycle;
    held_q.push_back(tag);
  endfunction

  function automatic void plan_transfers(input int tag);
    int offset = 0;
    int len = cmd_len[tag];
    xfer_plan[tag].delete();
    while (offset < len) begin
      xfer_t x;
      int piece = 4 * (1 + $urandom_range($urandom_range(3) == 0 ? 3000 : 300));
      if (offset + piece > len) piece = len - offset;
      x.tag      = tag;
      x.offset   = offset;
      x.length   = piece;
      x.buf_addr = {$urandom} & ~32'h3;
      xfer_plan[tag].push_back(x);
      offset += piece;
    end
    cmd_open[tag] = xfer_plan[tag].size();
    if (cmd_open[tag] == 0) begin
      mark_held(tag);
    end else begin
      active_tags.push_back(tag);
    end
  endfunction

  function automatic void command_ok(input int tag);
    ok_count++;
    tag_state[tag] = TagReady;
    plan_transfers(tag);
  endfunction

  int fail_by_sc[int];

  function automatic void command_failed(input int tag);
    fail_by_sc[int'(cmd_sc[tag])] = fail_by_sc.exists(int'(cmd_sc[tag])) ?
        fail_by_sc[int'(cmd_sc[tag])] + 1 : 1;
    tag_state[tag] = TagFree;
    done_count++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_ready    <= 1'b0;
      ready_ready <= 1'b0;
      evt_ready   <= 1'b0;
    end else begin
      if (ev_valid && ev_ready) begin
        int tag;
        tag = int'(ev.tag);
        if (ev.op == CtxEvFetchStart) begin
          if (!tag_state.exists(tag) || tag_state[tag] != TagIssued || !cmd_fw[tag] ||
              cmd_start_seen[tag]) begin
            fail($sformatf("unexpected fetch start for tag %0d", tag));
          end
          cmd_start_seen[tag] = 1;
        end else if (!tag_state.exists(tag) || tag_state[tag] != TagIssued || cmd_ev_seen[tag] ||
                     (cmd_fw[tag] && !cmd_start_seen[tag])) begin
          fail($sformatf("unexpected context event for tag %0d", tag));
        end else if (cmd_may_abort[tag] && ev.op == CtxEvDescError &&
                     ev.status.sc == ScDataTransferError) begin
          // a firmware fetch ends with its event
          if (cmd_fw[tag]) cmd_ev_seen[tag] = 1;
          else command_failed(tag);
        end else if (cmd_sc[tag] == ScSuccess) begin
          if (ev.op != CtxEvDescReady) fail($sformatf("tag %0d: expected DescReady", tag));
          cmd_ev_seen[tag] = 1;
        end else begin
          if (ev.op != CtxEvDescError || ev.status.sc != cmd_sc[tag] ||
              ev.status.sct != SctGeneric ||
              ev.status.dnr != (cmd_sc[tag] != ScDataTransferError)) begin
            fail($sformatf("tag %0d: expected error %h, got op %0d status %h dnr %0d", tag,
                           cmd_sc[tag], ev.op, ev.status.sc, ev.status.dnr));
          end
          if (cmd_fw[tag]) cmd_ev_seen[tag] = 1;
          else command_failed(tag);
        end
      end
      if (ready_valid && ready_ready) begin
        int tag;
        tag = int'(ready_tag);
        if (!tag_state.exists(tag) || tag_state[tag] != TagIssued || !cmd_ev_seen[tag] ||
            cmd_fw[tag]) begin
          fail($sformatf("unexpected ready push for tag %0d", tag));
        end else begin
          command_ok(tag);
        end
      end
      if (evt_valid && evt_ready) begin
        int tag;
        tag = int'(evt.arg[15:0]);
        if (!tag_state.exists(tag) || tag_state[tag] != TagIssued || !cmd_fw[tag] ||
            !cmd_ev_seen[tag]) begin
          fail($sformatf("unexpected firmware event for tag %0d", tag));
        end else if (cmd_may_abort[tag] && evt.code == EvtFetchError &&
                     evt.arg[23:16] == ScDataTransferError) begin
          command_failed(tag);
        end else if (cmd_sc[tag] == ScSuccess) begin
          if (evt.code != EvtFetchDone || !cmd_ev_seen[tag]) begin
            fail($sformatf("tag %0d: expected FetchDone after DescReady", tag));
          end
          command_ok(tag);
        end else begin
          if (evt.code != EvtFetchError || evt.arg[23:16] != cmd_sc[tag]) begin
            fail($sformatf("tag %0d: expected FetchError %h, got %0d %h", tag, cmd_sc[tag],
                           evt.code, evt.arg[23:16]));
          end
          command_failed(tag);
        end
      end
      ev_ready    <= !chance(stall_pct);
      ready_ready <= !chance(stall_pct);
      evt_ready   <= !chance(stall_pct);
    end
  end

  // TRANSFER DRIVER

  xfer_t sent[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid <= 1'b0;
      sent.delete();
    end else begin
      if (xfer_valid && xfer_ready) begin
        xfer_valid <= 1'b0;
      end
      if ((!xfer_valid || xfer_ready) && active_tags.size() > 0 && !chance(stall_pct)) begin
        int pick;
        int tag;
        xfer_t x;
        pick = $urandom_range(active_tags.size() - 1);
        tag = active_tags[pick];
        x = xfer_plan[tag].pop_front();
        if (xfer_plan[tag].size() == 0) active_tags.delete(pick);
        xfer_valid         <= 1'b1;
        xfer.tag           <= TagW'(tag);
        xfer.offset        <= XferOffW'(x.offset);
        xfer.length        <= XferLenW'(x.length);
        xfer.buf_addr      <= x.buf_addr;
        xfer.to_device     <= cmd_to_device[tag];
        xfer.firmware      <= cmd_fw[tag];
        sent.push_back(x);
      end
    end
  end

  // SEGMENT CHECKER
  // Segments come out in transfer order. Each must map its bytes exactly as
  // the command's runs do, stay inside one 4 KiB host page and end only at
  // the transfer end, a run end or a page boundary.

  longint unsigned seg_q = 0;
  bit seg_started = 0;
  int segment_count = 0;

  function automatic void check_segment(input hnv_seg_t seg, input bit to_device);
    xfer_t x;
    int tag;
    bit found = 0;
    run_t run;
    longint unsigned seg_end;
    if (sent.size() == 0) begin
      fail("segment without a transfer");
      return;
    end
    x = sent[0];
    tag = x.tag;
    if (!seg_started) begin
      seg_q = longint'(x.offset);
      seg_started = 1;
    end
    segment_count++;
    seg_end = seg_q + longint'(seg.length);
    if (int'(seg.tag) != tag) fail($sformatf("segment tag %0d, expected %0d", seg.tag, tag));
    if (to_device != cmd_to_device[tag]) fail($sformatf("tag %0d: segment on wrong channel", tag));
    if (seg.firmware != cmd_fw[tag]) fail($sformatf("tag %0d: firmware flag", tag));
    if (seg.first != (seg_q == longint'(x.offset))) fail($sformatf("tag %0d: first flag", tag));
    if (seg.last != (seg_end == (longint'(x.offset) + longint'(x.length)))) fail($sformatf("tag %0d: last flag", tag));
    if (seg.length == 0) fail($sformatf("tag %0d: empty segment", tag));
    if (seg_end > (longint'(x.offset) + longint'(x.length))) fail($sformatf("tag %0d: segment past transfer", tag));
    if (seg.buf_addr != x.buf_addr + 32'(seg_q - x.offset)) begin
      fail($sformatf("tag %0d: buffer address %h", tag, seg.buf_addr));
    end
    foreach (runs[tag][i]) begin
      if (!found && runs[tag][i].length != 0 && seg_q >= runs[tag][i].q &&
          seg_q < runs[tag][i].q + runs[tag][i].length) begin
        found = 1;
        run = runs[tag][i];
      end
    end
    if (!found) begin
      fail($sformatf("tag %0d: no run holds byte %0d", tag, seg_q));
    end else begin
      if (seg.bit_bucket != run.bucket) fail($sformatf("tag %0d: bit bucket flag", tag));
      if (seg_end > run.q + run.length) begin
        fail($sformatf("tag %0d: segment at %0d length %0d crosses a run end", tag, seg_q,
                       seg.length));
      end
      if (!run.bucket) begin
        if (seg.host_addr != run.host + (seg_q - run.q)) begin
          fail($sformatf("tag %0d: byte %0d host address %h, expected %h", tag, seg_q,
                         seg.host_addr, run.host + (seg_q - run.q)));
        end
        if (longint'(seg.host_addr[11:0]) + longint'(seg.length) > PageBytes) begin
          fail($sformatf("tag %0d: segment crosses 4 KiB", tag));
        end
        if (!seg.last && seg_end != run.q + run.length &&
            ((seg.host_addr + 64'(seg.length)) % PageBytes) != 0) begin
          fail($sformatf("tag %0d: segment ends early at byte %0d", tag, seg_end));
        end
      end
    end
    seg_q = seg_end;
    if (seg.last) begin
      sent.pop_front();
      seg_started = 0;
      cmd_open[tag]--;
      if (cmd_open[tag] == 0 && xfer_plan[tag].size() == 0) mark_held(tag);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      c2h_ready <= 1'b0;
      h2c_ready <= 1'b0;
    end else begin
      if (c2h_valid && c2h_ready) check_segment(c2h_seg, 1'b0);
      if (h2c_valid && h2c_ready) check_segment(h2c_seg, 1'b1);
      if (c2h_valid && h2c_valid) fail("both segment outputs valid");
      c2h_ready <= !chance(stall_pct);
      h2c_ready <= !chance(stall_pct);
    end
  end

  // POOL RELEASE
  // A command that finished its transfers gets its data done some cycles
  // later, unless the test holds it.

  int release_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      data_done_valid <= 1'b0;
    end else begin
      if (data_done_valid && data_done_ready) begin
        tag_state[int'(data_done_tag)] = TagFree;
        done_count++;
        data_done_valid <= 1'b0;
      end
      for (int k = held_q.size() - 1; k >= 0; k--) begin
        int t;
        t = held_q[k];
        if (!cmd_hold[t] && cycle > cmd_done_at[t] + 5) begin
          release_q.push_back(t);
          held_q.delete(k);
        end
      end
      if ((!data_done_valid || data_done_ready) && release_q.size() > 0 && !chance(stall_pct))
          begin
        data_done_valid <= 1'b1;
        data_done_tag   <= TagW'(release_q.pop_front());
      end
    end
  end

  // STOP AND RESET CHECKS
  // No AR may start once stop has been seen, every R beat is taken at once
  // from then on, and no valid or ready may be high in reset.

  logic ar_valid_last = 1'b0;
  logic stop_last = 1'b0;
  logic rst_last = 1'b1;

  always @(posedge clk) begin
    if (rst_n && ar_valid && !ar_valid_last && stop_last) fail("AR started after stop");
    if (rst_n && r_valid && !r_ready && stop_last && ctrl.stop) fail("R beat held after stop");
    ar_valid_last <= ar_valid;
    stop_last     <= ctrl.stop;
    rst_last      <= rst_n;
    if (!rst_n && !rst_last && (hw_cmd_ready || fw_fetch_ready || fld_req_valid != '0 || ar_valid ||
                   r_ready || ready_valid || ev_valid || data_done_ready || desc_rd_valid ||
                   desc_rd_ready || desc_rsp_valid || evt_valid || xfer_ready || c2h_valid ||
                   h2c_valid)) begin
      fail("valid or ready high in reset");
    end
  end

  // TRACE

  bit trace = 0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (hw_cmd_valid && hw_cmd_ready) $display("%0d hw_cmd %0d", cycle, hw_cmd_tag);
      if (fw_fetch_valid && fw_fetch_ready) $display("%0d fw_fetch %0d", cycle, fw_fetch.tag);
      if (fld_req_valid[0] && fld_req_ready[0]) $display("%0d fld_req %0d", cycle, fld_req_tag[0]);
      if (fld_rsp_valid[0]) $display("%0d fld_rsp prp2 %h len %0d", cycle, fld_rsp[0].dptr.prp2,
                                     fld_rsp[0].data_len);
      if (ar_valid && ar_ready) $display("%0d ar %h len %0d", cycle, ar.addr, ar.len);
      if (r_valid && r_ready) $display("%0d r last %0d resp %0d", cycle, r.last, r.resp);
      if (ev_valid && ev_ready) $display("%0d ev %0d op %0d sc %h", cycle, ev.tag, ev.op,
                                         ev.status.sc);
      if (ready_valid && ready_ready) $display("%0d ready %0d", cycle, ready_tag);
      if (desc_rd_valid && desc_rd_ready) $display("%0d desc_rd %0d %0d", cycle, desc_rd.tag,
                                                   desc_rd.index);
      if (desc_rsp_valid) $display("%0d desc_rsp %h", cycle, desc_rsp);
      if (u_desc.u_list.u_fill.s4_valid_q) $display("%0d finish tag %0d sc %h used %0d", cycle,
          u_desc.u_list.u_fill.s4_q.tag, u_desc.u_list.u_fill.s4_q.sc, u_desc.u_list.u_fill.s4_q.used);
      if (u_desc.u_list.chain_valid) $display("%0d chain %h err %0d", cycle,
          u_desc.u_list.chain_data, u_desc.u_list.chain_err);
    end
  end

  // TEST SEQUENCE

  function automatic int free_tag();
    for (int attempt = 0; attempt < 64; attempt++) begin
      int tag = $urandom_range(Cfg.num_ctx - 1);
      if (!tag_state.exists(tag) || tag_state[tag] == TagFree) return tag;
    end
    return -1;
  endfunction

  task automatic wait_all(input string phase);
    longint unsigned start = cycle;
    while (done_count != issued_count) begin
      @(posedge clk);
      if (cycle - start > 400_000) begin
        $display("TEST FAILED: %s did not finish (%0d of %0d done)", phase, done_count,
                 issued_count);
        $finish;
      end
    end
    repeat (20) @(posedge clk);
    if (!desc_idle || !walk_idle) fail($sformatf("%s: units not idle", phase));
    if (32'(u_desc.u_pool.free_count_q) != Chunks || u_desc.u_pool.free_map_q != '1) begin
      fail($sformatf("%s: pool not fully free (%0d)", phase, u_desc.u_pool.free_count_q));
    end
    $display("%s done at cycle %0d: %0d commands, %0d segments", phase, cycle, issued_count,
             segment_count);
  endtask

  task automatic throttle(input int limit);
    while (issued_count - done_count >= limit) @(posedge clk);
  endtask

  task automatic directed_prp();
    int tag;
    // one page, two pages with a PRP1 offset, lists of 3 and 257 pages
    build_prp(1, 0, 4096, 0, 0, 0, 0, PrpOk);
    build_prp(2, 0, 4096, 1, 512, 0, 0, PrpOk);
    build_prp(3, 0, 8192, 0, 0, 0, 0, PrpOk);
    build_prp(4, 0, 12288, 0, 0, 0, 0, PrpOk);
    build_prp(5, 0, 1 << 20, 0, 4, 0, 0, PrpOk);
    build_prp(6, 0, 1 << 20, 1, 0, 0, 0, PrpOk);
    // list pointer with an offset, and one that forces a chain at the page end
    build_prp(7, 0, 64 * 4096, 0, 100, 8 * 37, 0, PrpOk);
    build_prp(8, 0, 200 * 4096, 0, 0, 4096 - 8 * 40, 0, PrpOk);
    build_prp(9, 0, 200 * 4096, 0, 16, 4096 - 8 * 40, 8 * 3, PrpOk);
    build_prp(10, 0, 100 * 4096, 0, 0, 4096 - 8, 0, PrpOk);
    build_prp(11, 0, 34 * 4096, 0, 0, 4096 - 8 * 33, 0, PrpOk);
    wait_all("prp basic");
    // offset errors and host read errors
    build_prp(12, 1, 8192, 0, 0, 0, 0, PrpBadPrp1);
    build_prp(13, 0, 8192, 0, 0, 0, 0, PrpBadPrp2);
    build_prp(14, 0, 5 * 4096, 0, 0, 0, 0, PrpBadListPtr);
    build_prp(15, 0, 50 * 4096, 0, 0, 64, 0, PrpBadEntry);
    build_prp(16, 0, 100 * 4096, 0, 0, 4096 - 8 * 10, 0, PrpBadChain);
    build_prp(17, 0, 100 * 4096, 0, 0, 0, 0, PrpReadError);
    build_prp(18, 0, 100 * 4096, 0, 0, 4096 - 8 * 10, 0, PrpReadError);
    build_prp(19, 1, 12 * 4096, 1, 0, 0, 0, PrpOk);
    build_prp(20, 1, 6000, 0, 1000, 0, 0, PrpOk);
    build_prp(21, 1, 20000, 0, 0, 0, 0, PrpReadError);
    build_prp(22, 0, 0, 0, 0, 0, 0, PrpOk);

    // a failed list read ranks above a bad entry that it carries
    build_prp(23, 0, 40 * 4096, 0, 0, 0, 0, PrpEntryReadError);
    build_prp(24, 1, 40 * 4096, 1, 0, 0, 0, PrpEntryReadError);
    wait_all("prp errors");
  endtask

  // Eight 1 MiB lists on held tags 100 to 107 take all 32 chunks of the pool.
  task automatic hold_pool();
    longint unsigned start = cycle;
    for (int k = 0; k < 8; k++) begin
      cmd_hold[100+k] = 1;
      build_prp(100 + k, 0, 1 << 20, 0, 4, 0, 0, PrpOk);
    end

    // each list needs 4 of the 32 chunks, so all eight must become ready
    for (int k = 0; k < 8; k++) begin
      while (tag_state[100+k] == TagIssued) begin
        @(posedge clk);
        if (cycle - start > 200_000) begin
          $display("TEST FAILED: eight 4-chunk lists did not all fit in the pool, tag %0d waits",
                   100 + k);
          $finish;
        end
      end
    end
    repeat (50) @(posedge clk);
  endtask

  // Eight 257-page lists take all 32 chunks. A list command behind them
  // waits, and commands without a list pass it.
  task automatic pass_by();
    int waiting_tag = 200;
    int done_before;
    hold_pool();
    build_prp(waiting_tag, 0, 3 * 4096, 0, 0, 0, 0, PrpOk);
    done_before = done_count;
    for (int k = 0; k < 12; k++) begin
      build_prp(300 + k, k % 2 == 1, 4096 + 4 * k, 0, 4 * k, 0, 0, PrpOk);
    end
    while (done_count < done_before + 12) @(posedge clk);
    if (tag_state[waiting_tag] != TagIssued) fail("list command did not wait for the pool");
    cmd_hold[103] = 0;
    while (tag_state[waiting_tag] == TagIssued) @(posedge clk);
    for (int k = 0; k < 8; k++) cmd_hold[100+k] = 0;
    wait_all("pass-by");
  endtask

  // With the pool held by eight lists, forty list commands queue up. Commands
  // without a list that arrive behind all of them must still pass.
  task automatic queue_pass_by();
    int list_tags[$];
    int done_before;
    longint unsigned start;
    hold_pool();

    // waiting list commands, PRP lists and SGL segments from both sources
    for (int k = 0; k < 40; k++) begin
      if (k % 5 == 4) build_sgl(600 + k, k % 3 == 0, 20000, 0, 8, 0, SglOk);
      else build_prp(600 + k, k % 3 == 0, 3 * 4096 + 4 * k, k % 2 == 1, 0, 8 * k, 0, PrpOk);
      list_tags.push_back(600 + k);
    end

    // commands without a list, all behind the list commands
    done_before = done_count;
    for (int k = 0; k < 24; k++) begin
      if (k % 4 == 3) build_sgl(700 + k, k % 3 == 0, 4096 + 4 * k, k % 2 == 1, 1, 1, SglOk);
      else build_prp(700 + k, k % 3 == 0, 4096 + 4 * k, k % 2 == 1, 4 * k, 0, 0, PrpOk);
    end
    start = cycle;
    while (done_count < done_before + 24) begin
      @(posedge clk);
      if (cycle - start > 20_000) begin
        $display("TEST FAILED: commands without a list held behind %0d waiting list commands",
                 list_tags.size());
        $finish;
      end
    end
    foreach (list_tags[k]) begin
      if (tag_state[list_tags[k]] != TagIssued) begin
        fail($sformatf("list command %0d did not wait for the pool", list_tags[k]));
      end
    end
    $display("queue pass-by: 24 commands passed %0d waiting list commands in %0d cycles",
             list_tags.size(), cycle - start);

    for (int k = 0; k < 8; k++) cmd_hold[100+k] = 0;
    wait_all("queue pass-by");
  endtask

  task automatic directed_sgl();
    build_sgl(400, 0, 4096, 0, 1, 1, SglOk);
    build_sgl(401, 0, 8192, 1, 1, 1, SglOk);
    build_sgl(402, 0, 65536, 0, 40, 0, SglOk);
    build_sgl(403, 0, 65536, 1, 40, 0, SglOk);
    build_sgl(404, 1, 30000, 0, 10, 0, SglOk);
    build_sgl(405, 0, 8192, 0, 1, 1, SglShort);
    build_sgl(406, 0, 65536, 0, 40, 0, SglBadType);
    build_sgl(407, 0, 65536, 0, 40, 0, SglBadSubtype);
    build_sgl(408, 0, 65536, 0, 40, 0, SglGranularity);
    build_sgl(409, 0, 65536, 1, 40, 0, SglBucketWrite);
    build_sgl(410, 0, 65536, 0, 40, 0, SglShort);
    build_sgl(411, 0, 65536, 0, 40, 0, SglSegAlign);
    build_sgl(412, 0, 65536, 0, 40, 0, SglBadChain);
    build_sgl(413, 0, 8192, 0, 4, 0, SglTooMany);
    build_sgl(414, 0, 65536, 0, 40, 0, SglReadError);
    build_sgl(415, 1, 65536, 0, 40, 0, SglReadError);
    build_sgl(416, 0, 4096, 1, 1, 1, SglGranularity);

    // a failed segment read ranks above a bad descriptor that it carries
    build_sgl(417, 0, 65536, 0, 40, 0, SglTypeReadError);
    build_sgl(418, 1, 65536, 0, 40, 0, SglTypeReadError);

    // first segment checks on the descriptor in the SQE
    build_sgl_bad_first(420, 0, 4'h1, 64'h10_0000_1000, 32'd64, ScSglTypeInvalid);
    build_sgl_bad_first(421, 1, SglSubAddress, 64'h10_0000_1008, 32'd64, ScInvalidSglSegment);
    build_sgl_bad_first(422, 0, SglSubAddress, 64'h10_0000_1000, 32'd72, ScInvalidSglSegment);
    build_sgl_bad_first(423, 0, SglSubAddress, 64'h10_0000_1000, 32'd0, ScInvalidSglSegment);
    build_sgl_bad_first(424, 1, SglSubAddress, 64'h10_0000_1000, 32'h0001_0040, ScInvalidSglCount);
    build_sgl_bad_first(425, 0, SglSubAddress, 64'h10_0000_1000, 32'h8000_0040, ScInvalidSglCount);
    build_sgl_bad_first(426, 0, SglSubAddress, 64'h10_0000_1000, 32'd16 * 300, ScInvalidSglCount);
    wait_all("sgl directed");
  endtask

  task automatic random_mix(input int count, input bit with_sgl);
    for (int k = 0; k < count; k++) begin
      int tag;
      int pick;
      bit fw = $urandom_range(7) == 0;
      bit to_device = coin();
      int len;
      throttle(24);
      tag = free_tag();
      while (tag < 0) begin
        @(posedge clk);
        tag = free_tag();
      end
      pick = $urandom_range(99);
      if (pick < 40) len = 512 * (1 + $urandom_range(16));
      else if (pick < 80) len = 4 * (1 + $urandom_range(70000));
      else len = 4 * (1 + $urandom_range(262143));
      if (!with_sgl || coin()) begin
        prp_err_e err = ($urandom_range(9) == 0) ? prp_err_e'($urandom_range(6)) : PrpOk;
        int list_off = $urandom_range(3) == 0 ? 8 * $urandom_range(511) : 0;
        int chain_off = $urandom_range(3) == 0 ? 8 * $urandom_range(511) : 0;
        int prp1_off = 4 * $urandom_range(1023);
        build_prp(tag, fw, len, to_device, prp1_off, list_off, chain_off, err);
      end else begin
        sgl_err_e err = ($urandom_range(9) == 0) ? sgl_err_e'($urandom_range(9)) : SglOk;
        bit direct = $urandom_range(3) == 0;
        if (len > 200000) len = 200000;
        build_sgl(tag, fw, len, to_device, 1 + $urandom_range(30), direct, err);
      end
      if ($urandom_range(3) == 0) repeat ($urandom_range(20)) @(posedge clk);
    end
    wait_all(with_sgl ? "random prp and sgl" : "random prp");
  endtask

  // Stop with list fetches in flight, then reinit with chunks still held
  // by commands that never get their data done.
  task automatic stop_reinit();
    int held[$];
    for (int k = 0; k < 4; k++) begin
      cmd_hold[500+k] = 1;
      held.push_back(500 + k);
      build_prp(500 + k, 0, 64 * 4096, 0, 0, 0, 0, PrpOk);
    end
    while (tag_state[500] != TagHeld || tag_state[501] != TagHeld || tag_state[502] != TagHeld ||
           tag_state[503] != TagHeld) begin
      @(posedge clk);
    end
    for (int k = 0; k < 16; k++) begin
      if (k % 4 == 3) build_sgl(520 + k, 0, 40000, 0, 20, 0, SglOk);
      else build_prp(520 + k, k % 5 == 0, 4096 * (1 + $urandom_range(200)), 0,
                     4 * $urandom_range(1023), 8 * $urandom_range(511), 0, PrpOk);
    end
    repeat (150) @(posedge clk);
    ctrl.stop = 1'b1;
    foreach (tag_state[t]) begin
      if (tag_state[t] == TagIssued) cmd_may_abort[t] = 1;
    end
    for (int k = 0; k < 8; k++) begin
      build_prp(540 + k, k == 7, 4096 * (1 + k * 30), 0, 0, 0, 0, PrpOk);
    end
    while (done_count < issued_count - held.size()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!desc_idle || !walk_idle) fail("stop: units not idle before reinit");
    if (32'(u_desc.u_pool.free_count_q) == Chunks) fail("stop: held chunks not accounted");
    ctrl.reinit = 1'b1;
    @(posedge clk);
    ctrl.reinit = 1'b0;
    ctrl.stop   = 1'b0;
    foreach (held[k]) begin
      cmd_hold[held[k]] = 0;
      void'(held_q.size());
      tag_state[held[k]] = TagFree;
      done_count++;
    end
    held_q.delete();
    @(posedge clk);
    // a command in the first cycle after reinit
    build_prp(560, 0, 20 * 4096, 0, 0, 0, 0, PrpOk);
    wait_all("stop and reinit");
  endtask

  // Reset in mid-traffic, then a command in the first cycle after it
  task automatic reset_mid_traffic();
    fork
      random_mix(60, 1);
    join_none
    repeat (3000) @(posedge clk);
    disable fork;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    hw_q.delete();
    fw_q.delete();
    active_tags.delete();
    xfer_plan.delete();
    held_q.delete();
    release_q.delete();
    tag_state.delete();
    cmd_hold.delete();
    seg_started = 0;
    done_count  = issued_count;
    rst_n = 1'b1;
    build_prp(0, 0, 40 * 4096, 0, 8, 8 * 100, 0, PrpOk);
    wait_all("after reset");
    random_mix(100, 1);
  endtask

  string test_name;

  initial begin
    ctrl       = '0;
    alloc_next = 64'h0000_0040_0000_0000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    trace = $test$plusargs("trace");
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    // a command in the first cycle after reset
    build_prp(0, 0, 3 * 4096, 0, 0, 0, 0, PrpOk);
    wait_all("first command");

    if (test_name == "all" || test_name == "prp") begin
      directed_prp();
      pass_by();
      random_mix(400, 0);
    end
    if (test_name == "all" || test_name == "queue") begin
      queue_pass_by();
    end
    if (test_name == "all" || test_name == "sgl") begin
      directed_sgl();
      random_mix(300, 1);
    end
    if (test_name == "all" || test_name == "recovery") begin
      stop_reinit();
      pass_by();
      reset_mid_traffic();
    end
    if (test_name == "all" || test_name == "stress") begin
      stall_pct = 5;
      host_latency_max = 200;
      random_mix(300, 1);
      stall_pct = 60;
      host_latency_max = 10;
      random_mix(200, 1);
    end

    foreach (fail_by_sc[sc]) $display("failed with status %h: %0d", sc, fail_by_sc[sc]);
    if (errors == 0) begin
      $display("TEST PASSED: %0d commands, %0d segments", issued_count, segment_count);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
