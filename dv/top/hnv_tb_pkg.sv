package hnv_tb_pkg;
  import hnv_pkg::*;

  // RUN STATE

  longint unsigned cycle = 0;      // cycles since time 0, advanced by tb_top
  int unsigned     errors = 0;
  int unsigned     error_limit = 20;
  int unsigned     epoch = 0;      // bumped at every reset so stale processes exit
  bit              verbose = 0;

  function automatic void tb_error(string msg);
    errors++;
    $display("ERROR [%0d] %s", cycle, msg);
    if (errors >= error_limit) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  function automatic void tb_info(string msg);
    if (verbose) $display("INFO  [%0d] %s", cycle, msg);
  endfunction

  // RANDOM STREAMS
  // Each model, the register port master and the test stimulus draw from a
  // stream of their own, seeded from the test seed and the stream's name.
  // In a Verilator build every process takes $urandom from one generator,
  // and the order in which the models' always blocks run within a time step
  // changes with the compiled design, so a shared generator would hand a
  // value to a different model on the netlist than on the RTL.

  longint unsigned stream_base;
  bit              stream_base_set = 0;

  function automatic longint unsigned stream_seed(string name);
    longint unsigned hash;
    int unsigned     seed;
    if (!stream_base_set) begin
      if (!$value$plusargs("verilator+seed+%d", seed)) seed = $urandom;
      stream_base = 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
      stream_base_set = 1;
    end

    // FNV-1a
    hash = 64'hcbf2_9ce4_8422_2325;
    foreach (name[i]) hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
    return stream_base ^ hash;
  endfunction

  // SplitMix64
  class tb_random;
    local longint unsigned state;

    function new(string name);
      state = stream_seed(name);
    endfunction

    function longint unsigned next();
      longint unsigned mix;
      state += 64'h9e37_79b9_7f4a_7c15;
      mix = state;
      mix = (mix ^ (mix >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      mix = (mix ^ (mix >> 27)) * 64'h94d0_49bb_1331_11eb;
      return mix ^ (mix >> 31);
    endfunction

    function int unsigned urange(int unsigned lo, int unsigned hi);
      if (hi <= lo) return lo;
      return lo + 32'(next() % (64'(hi - lo) + 1));
    endfunction

    function bit chance(int unsigned percent);
      return next() % 100 < 64'(percent);
    endfunction

    // index into a list of count entries, count at least 1
    function int unsigned pick(int unsigned count);
      return 32'(next() % 64'(count));
    endfunction
  endclass

  // KNOBS
  // Latencies are in cycles from the request handshake to the first response
  // beat. 1 means the answer comes in the next cycle.

  int unsigned host_rd_lat_min = 1;
  int unsigned host_rd_lat_max = 1;
  int unsigned host_b_lat_min = 1;
  int unsigned host_b_lat_max = 1;
  int unsigned host_cqe_b_lat_min = 1;
  int unsigned host_cqe_b_lat_max = 1;
  int unsigned host_ready_pct = 100;   // AR, AW and W ready
  int unsigned host_resp_gap_pct = 0;  // idle cycles on R and B
  bit          host_reorder = 0;       // answer ready bursts in random order
  bit          host_interleave = 0;    // interleave R beats of different IDs
  bit          host_w_before_aw = 0;   // accept W beats ahead of their AW
  bit          host_ar_hold = 0;       // AR ready held low

  int unsigned buf_rd_lat_min = 1;
  int unsigned buf_rd_lat_max = 1;
  int unsigned buf_b_lat_min = 1;
  int unsigned buf_b_lat_max = 1;
  int unsigned buf_ready_pct = 100;
  int unsigned buf_resp_gap_pct = 0;
  bit          buf_reorder = 0;

  int unsigned be_cmd_ready_pct = 100;
  int unsigned be_xrsp_ready_pct = 100;
  int unsigned be_lat_min = 1;         // command accept to first transfer request
  int unsigned be_lat_max = 1;
  longint unsigned be_due_at = 0;      // no command is served before this cycle
  int unsigned be_crsp_lat_min = 1;    // last transfer response (request if early) to command response
  int unsigned be_crsp_lat_max = 1;
  int unsigned be_xfer_min = 0;        // transfer size, 0 means the whole command
  int unsigned be_xfer_max = 0;
  int unsigned be_xfer_open_max = 4;   // transfer requests open per tag
  bit          be_buf_unaligned = 0;   // dword-aligned rather than line-aligned buffer addresses
  bit          be_reorder = 1;
  int          be_stray_tag = -1;      // transfer request for no command, offered through reset
  bit          be_stray_now = 0;       // offer the stray request once, outside reset
  int          be_breach_kind = -1;    // the next transfer request breaks this rule, then good ones follow
  int          be_breach_tag = -1;     // tag that the breach named
  bit          be_crsp_early = 0;      // command response once every transfer is taken, not answered

  int unsigned msix_ready_pct = 100;
  int unsigned lite_ready_pct = 100;   // B and R ready on the register port

  int unsigned host_consume_delay = 0; // cycles between a CQE landing and its consumption
  bit          host_cq_hold = 0;       // host stops consuming CQEs
  bit          host_cq_hold_one[NumQueuesMax];  // host stops consuming CQEs of one CQ
  int unsigned host_sqe_rd_lat_extra = 0;  // added to the latency of SQE reads
  int          host_sqe_slow_sq = -1;  // the only SQ whose reads get it, -1 for all
  int unsigned host_desc_rd_lat_extra = 0;  // added to the latency of descriptor reads
  longint unsigned host_desc_rd_release = 0;  // no descriptor read is answered before this cycle
  bit          host_desc_rd_hold = 0;  // no descriptor read is answered while set
  bit          host_r_staged = 0;      // R order of the failed last beat in the skid entry
  bit          host_fail_release = 0;  // a failed SQE read goes but its last beat
  int          host_fail_last_after = -1;  // descriptor beats ahead of that last beat, -1 waits
  bit [1:0]    buf_err_resp = AxiRespSlverr;  // response of an injected data buffer error
  bit          fw_rcmd_hold = 0;       // firmware leaves the routed-command FIFO alone
  bit          fw_event_hold = 0;      // firmware leaves the event queue alone
  bit          fw_auto_resume = 0;     // firmware resumes an SQ after an SQE fetch error
  bit          fw_tags_clear_hold = 0; // the test, not the firmware model, sets tags clear
  int unsigned fw_drain_ack_delay = 0; // cycles from a quiet back end to the drain acknowledge
  bit          fw_ack_tags_clear = 0;  // the drain acknowledge also writes the tags-clear bit
  int unsigned host_db_batch = 1;      // SQEs written per SQ tail doorbell

  int unsigned watchdog_cycles = 400000;
  bit          check_dnr = 1;          // CQE DNR against the prediction

  // HOST ANSWER LIMITS
  // The host model fails a test whose knobs allow a latency past the limit.
  // Every answer owed at the host port is then due within the limit of the
  // last AR, AW or W handshake, and R delivers one beat a cycle from there.
  // The R queue (80 reads of 16 beats) is longer than the B queue (64 data
  // and 64 CQE writes). The last two cycles are the model's output register
  // and the ledger.

  localparam int unsigned HostLatencyLimit = 3200;  // slow SQE reads of delete_sq_in_flight
  localparam int unsigned HostDescReadsOut = 8;     // list reads on ID 65
  localparam int unsigned HostRBeatsOwedMax =
      (HnvDefaultCfg.host_reads_out + HnvDefaultCfg.sqe_reads_out + HostDescReadsOut) * 16;
  localparam int unsigned HostDrainBound = HostLatencyLimit + HostRBeatsOwedMax + 2;  // 4,482

  // SPARSE MEMORIES
  // One associative array of 32-byte lines holds every memory of the bench.
  // Lines never written read as a hash of their address, and both media
  // spaces share one hash so the back end and the prediction agree on them.

  typedef enum int unsigned {
    SpHost     = 0,
    SpBuffer   = 1,
    SpMedia    = 2,   // what the back end holds
    SpExpMedia = 3    // what the reference model expects
  } space_e;

  bit [255:0] mem[longint unsigned];

  function automatic bit [31:0] mix32(longint unsigned x);
    bit [63:0] z;
    z = x + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    z = z ^ (z >> 31);
    return z[31:0] ^ z[63:32];
  endfunction

  function automatic longint unsigned mem_key(space_e space, longint unsigned addr);
    return (longint'(space) << 60) | (addr >> 5);
  endfunction

  function automatic bit [255:0] fill_line(space_e space, longint unsigned line);
    bit [255:0] data;
    longint unsigned salt;
    salt = (space == SpExpMedia) ? longint'(SpMedia) : longint'(space);
    for (int i = 0; i < 8; i++) data[32*i+:32] = mix32((salt << 56) ^ (line << 3) ^ i);
    return data;
  endfunction

  function automatic bit [255:0] line_rd(space_e space, longint unsigned addr);
    longint unsigned key;
    key = mem_key(space, addr);
    if (mem.exists(key)) return mem[key];
    return fill_line(space, addr >> 5);
  endfunction

  function automatic void line_wr(space_e space, longint unsigned addr, bit [255:0] data,
                                  bit [31:0] strb);
    bit [255:0] line;
    if (strb == '1) begin
      mem[mem_key(space, addr)] = data;
      return;
    end
    line = line_rd(space, addr);
    for (int b = 0; b < 32; b++) if (strb[b]) line[8*b+:8] = data[8*b+:8];
    mem[mem_key(space, addr)] = line;
  endfunction

  // 32 bytes from any dword address, byte 0 in bits 7:0
  function automatic bit [255:0] rd32(space_e space, longint unsigned addr);
    bit [511:0] pair;
    int unsigned shift;
    shift = 8 * int'(addr[4:0]);
    pair[255:0] = line_rd(space, addr & ~64'd31);
    if (shift == 0) return pair[255:0];
    pair[511:256] = line_rd(space, (addr & ~64'd31) + 32);
    pair = pair >> shift;
    return pair[255:0];
  endfunction

  // Write the first nbytes of data at addr
  function automatic void wr_bytes(space_e space, longint unsigned addr, bit [255:0] data,
                                   int unsigned nbytes);
    bit [511:0] pair;
    bit [63:0] strb;
    int unsigned off;
    off = int'(addr[4:0]);
    pair = {256'b0, data} << (8 * off);
    strb = ((64'd1 << nbytes) - 1) << off;
    if (nbytes == 32) strb = 64'hffff_ffff << off;
    if (strb[31:0] != 0) line_wr(space, addr & ~64'd31, pair[255:0], strb[31:0]);
    if (strb[63:32] != 0) line_wr(space, (addr & ~64'd31) + 32, pair[511:256], strb[63:32]);
  endfunction

  function automatic void mem_copy(space_e dst_space, longint unsigned dst, space_e src_space,
                                   longint unsigned src, longint unsigned len);
    int unsigned chunk;
    while (len > 0) begin
      chunk = (len > 32) ? 32 : int'(len);
      wr_bytes(dst_space, dst, rd32(src_space, src), chunk);
      dst += chunk;
      src += chunk;
      len -= chunk;
    end
  endfunction

  // Offset of the first differing byte, or -1
  function automatic longint mem_diff(space_e a_space, longint unsigned a, space_e b_space,
                                      longint unsigned b, longint unsigned len);
    bit [255:0] da, db;
    int unsigned chunk;
    longint unsigned done;
    done = 0;
    while (done < len) begin
      chunk = (len - done > 32) ? 32 : int'(len - done);
      da = rd32(a_space, a + done);
      db = rd32(b_space, b + done);
      for (int i = 0; i < chunk; i++) if (da[8*i+:8] != db[8*i+:8]) return longint'(done + i);
      done += chunk;
    end
    return -1;
  endfunction

  function automatic void mem_fill_random(space_e space, longint unsigned addr,
                                          longint unsigned len, bit [31:0] salt);
    bit [255:0] data;
    int unsigned chunk;
    longint unsigned i;
    i = 0;
    while (len > 0) begin
      for (int d = 0; d < 8; d++) data[32*d+:32] = mix32({salt, 32'(i + d)});
      chunk = (len > 32) ? 32 : int'(len);
      wr_bytes(space, addr, data, chunk);
      addr += chunk;
      len -= chunk;
      i += 8;
    end
  endfunction

  // Drop whole lines so that a reused region reads as its hash again
  function automatic void mem_free(space_e space, longint unsigned addr, longint unsigned len);
    longint unsigned line, last;
    line = (addr + 31) & ~64'd31;
    last = (addr + len) & ~64'd31;
    while (line < last) begin
      mem.delete(mem_key(space, line));
      line += 32;
    end
  endfunction

  function automatic longint unsigned media_addr(int unsigned nsid, longint unsigned byte_addr);
    return (longint'(nsid) << 48) | byte_addr;
  endfunction

  // NAMESPACES

  typedef struct {
    bit              active;
    bit              lba_4k;
    longint unsigned nsze;
  } ns_model_t;

  ns_model_t ns_table[HnvDefaultCfg.num_ns];
  bit        ns_route[HnvDefaultCfg.num_ns];  // route to firmware, FwNsCtrl bit 10

  function automatic int unsigned lba_bytes(int unsigned nsid);
    if (nsid == 0 || nsid > HnvDefaultCfg.num_ns) return 512;
    return ns_table[nsid-1].lba_4k ? 4096 : 512;
  endfunction

  // COMMANDS

  localparam int unsigned PageBytes = 4096;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     offset;     // position in the command's data
    bit              bit_bucket;
  } seg_t;

  typedef enum int unsigned {
    CmdBuilt,
    CmdSubmitted,    // SQE in the SQ
    CmdFetched,
    CmdCqeWritten,
    CmdDone          // CQE consumed by the host
  } cmd_state_e;

  class tb_cmd;
    int unsigned     id;
    int unsigned     sqid;
    int unsigned     cid;
    int unsigned     slot;
    longint unsigned seq;             // SQEs placed in its SQ before it
    hnv_sqe_t        sqe;
    bit [7:0]        opcode;
    int unsigned     nsid;
    longint unsigned slba;
    int unsigned     nlb;
    longint unsigned data_len;
    bit              is_read;
    bit              is_write;
    bit              is_admin;
    bit              routed;          // firmware completes it
    bit              uses_sgl;

    seg_t            segs[$];
    longint unsigned data_pages[$];
    longint unsigned list_pages[$];
    int unsigned     page_lo[longint unsigned];  // writable byte range per data page
    int unsigned     page_hi[longint unsigned];

    // prediction
    hnv_status_t     exp_status;
    bit [31:0]       exp_dw0;
    bit              exp_backend;     // reaches the back end
    bit              exp_data;        // data moves at the host
    bit [2:0]        be_sct;          // status the back end returns
    bit [7:0]        be_sc;
    bit              buf_error;       // data buffer answers with an error
    longint unsigned buf_error_offset;  // at this byte of the data

    // tracking
    cmd_state_e      state;
    int unsigned     data_aw_open;
    longint unsigned last_data_b;
    bit              data_b_error;
    bit              be_seen;
    longint unsigned be_hash;         // key of its back-end command fields
    longint unsigned submit_cycle;
    longint unsigned fetch_cycle;     // AR handshake of its SQE read
    longint unsigned db_cycle;
    longint unsigned cqe_cycle;
    hnv_cqe_t        cqe;
    bit              admin_cdw_valid;
    bit              abort_ok;        // may complete as aborted by an SQ deletion
    longint unsigned sqe_data_cycle;  // last R beat of its SQE read
    longint unsigned desc_cycle;      // AR of its first descriptor read
    longint unsigned be_cycle;        // back-end command handshake
    longint unsigned fw_pop_cycle;    // firmware popped it from the routed FIFO
    longint unsigned cqe_aw_cycle;    // AW of its CQE write
    longint unsigned be_crsp_cycle;   // its back-end command response
    bit              fw_moves_data;   // firmware transfers move its data

    // The host can take a CQE by its phase before its B. The stamp is read
    // only through cqe_b_cycle(), which fails the test until the B has come.
    local longint unsigned cqe_b_stamp;  // B of its CQE write, 0 until then

    function new();
      exp_status = '0;
      exp_dw0 = '0;
      state = CmdBuilt;
      be_sct = '0;
      be_sc = '0;
    endfunction

    function void note_cqe_b(longint unsigned stamp);
      cqe_b_stamp = stamp;
    endfunction

    function bit cqe_b_seen();
      return cqe_b_stamp != 0;
    endfunction

    function longint unsigned cqe_b_cycle();
      if (cqe_b_stamp == 0) begin
        tb_error($sformatf("%s: CQE B read before it came", describe()));
        return '1;
      end
      return cqe_b_stamp;
    endfunction

    function string describe();
      return $sformatf("cmd %0d (sq %0d cid %0d opc %02h ns %0d slba %0d nlb %0d len %0d)", id,
                       sqid, cid, opcode, nsid, slba, nlb, data_len);
    endfunction
  endclass

  class tb_cmd_list;
    tb_cmd q[$];
  endclass

  int unsigned     next_cmd_id;
  tb_cmd           cmd_live[int unsigned];        // sqid << 16 | cid
  tb_cmd           data_page_owner[longint unsigned];
  tb_cmd           list_page_owner[longint unsigned];
  tb_cmd_list      be_expect[longint unsigned];   // by hash of the back-end fields
  int unsigned     be_credit[longint unsigned];   // commands taken by the back end, no CQE yet
  int unsigned     cmds_done;
  int unsigned     cmds_submitted;

  function automatic int unsigned cmd_key(int unsigned sqid, int unsigned cid);
    return (sqid << 16) | cid;
  endfunction

  // Commands taken by the back end and not yet completed, by back-end fields
  function automatic bit be_reached(tb_cmd cmd);
    return be_credit.exists(cmd.be_hash) && be_credit[cmd.be_hash] > 0;
  endfunction

  function automatic bit be_expected(tb_cmd cmd);
    if (!be_expect.exists(cmd.be_hash)) return 0;
    foreach (be_expect[cmd.be_hash].q[i]) if (be_expect[cmd.be_hash].q[i] == cmd) return 1;
    return 0;
  endfunction

  function automatic longint unsigned be_key(bit [7:0] opcode, int unsigned nsid,
                                             longint unsigned slba, int unsigned nlb);
    return {32'(mix32({opcode, nsid[23:0]}) ^ mix32(slba)), 16'(nlb), opcode, nsid[7:0]};
  endfunction

  // BACK-END TAGS OF TWINS
  // A command request names its command only by fields, and Reads with
  // equal fields (twins) are told apart by where the block moves their data.
  // The back end keeps the twins that were fetched when the request came,
  // and binds the tag to one of them when the host sees a data access to that
  // command's pages while this tag alone among its twins has a transfer open.
  // A twin bound elsewhere leaves the list, and a tag with one twin left is
  // bound to it.

  class be_twin_tag;
    int unsigned     tag;
    longint unsigned key;
    bit              fua;
    longint unsigned stamp;     // command request handshake
    tb_cmd           twins[$];
    tb_cmd           bound;
    int unsigned     open;      // transfers taken and not yet answered
    bit              crsp_sent;
  endclass

  be_twin_tag be_unbound[int unsigned];  // by tag
  be_twin_tag be_tag_of[int unsigned];   // by command id, the tag it was bound to
  int unsigned be_twin_binds = 0;        // tags bound by host data among two or more twins

  function automatic void be_bind(be_twin_tag entry, tb_cmd cmd);
    tb_cmd single;
    entry.bound = cmd;
    be_tag_of[cmd.id] = entry;
    cmd.be_seen = 1;
    cmd.be_cycle = entry.stamp;
    tb_info($sformatf("back-end tag %0d bound to %s", entry.tag, cmd.describe()));
    if (be_expect.exists(cmd.be_hash)) begin
      foreach (be_expect[cmd.be_hash].q[i])
        if (be_expect[cmd.be_hash].q[i] == cmd) begin
          be_expect[cmd.be_hash].q.delete(i);
          break;
        end
      if (be_expect[cmd.be_hash].q.size() == 0) be_expect.delete(cmd.be_hash);
    end
    be_unbound.delete(entry.tag);

    // the twin is gone from every other list
    foreach (be_unbound[tag])
      foreach (be_unbound[tag].twins[i])
        if (be_unbound[tag].twins[i] == cmd) begin
          be_unbound[tag].twins.delete(i);
          if (be_unbound[tag].twins.size() == 0)
            tb_error($sformatf("back-end tag %0d fits no command left", tag));
          break;
        end
    foreach (be_unbound[tag])
      if (be_unbound[tag].twins.size() == 1) begin
        single = be_unbound[tag].twins[0];
        be_bind(be_unbound[tag], single);
        return;
      end
  endfunction

  // Called at each data access the host sees
  function automatic void be_bind_by_data(tb_cmd cmd);
    be_twin_tag found;
    int unsigned count;
    if (!cmd.exp_backend) return;
    if (cmd.be_seen) begin
      if (be_tag_of.exists(cmd.id) && be_tag_of[cmd.id].open == 0 && !cmd.fw_moves_data)
        tb_error($sformatf("%s: host data access with no transfer of its tag %0d open",
                           cmd.describe(), be_tag_of[cmd.id].tag));
      return;
    end
    count = 0;
    foreach (be_unbound[tag]) begin
      if (be_unbound[tag].open == 0) continue;
      foreach (be_unbound[tag].twins[i])
        if (be_unbound[tag].twins[i] == cmd) begin
          found = be_unbound[tag];
          count++;
        end
    end
    if (count > 1)
      tb_error($sformatf("%s: %0d back-end tags of its twins have transfers open", cmd.describe(),
                         count));
    if (count == 1) begin
      be_twin_binds++;
      be_bind(found, cmd);
    end
  endfunction

  // A transfer of an unbound tag answered OK has moved no host data, so every
  // twin with a byte to move in its range is not the tag's command.
  function automatic void be_eliminate(be_twin_tag entry, longint unsigned offset,
                                       longint unsigned length);
    tb_cmd single;
    for (int i = entry.twins.size() - 1; i >= 0; i--)
      foreach (entry.twins[i].segs[k])
        if (!entry.twins[i].segs[k].bit_bucket &&
            longint'(entry.twins[i].segs[k].offset) < offset + length &&
            longint'(entry.twins[i].segs[k].offset) + longint'(entry.twins[i].segs[k].len) > offset)
            begin
          entry.twins.delete(i);
          break;
        end
    if (entry.twins.size() == 0) begin
      tb_error($sformatf("back-end tag %0d moved no host data for any twin", entry.tag));
    end else if (entry.twins.size() == 1) begin
      single = entry.twins[0];
      be_bind(entry, single);
    end
  endfunction

  // Whether every twin left would get the same faults from the back end
  function automatic bit be_twins_alike(be_twin_tag entry);
    foreach (entry.twins[i])
      if (entry.twins[i].be_sct != entry.twins[0].be_sct ||
          entry.twins[i].be_sc != entry.twins[0].be_sc ||
          entry.twins[i].buf_error != entry.twins[0].buf_error ||
          entry.twins[i].exp_status != entry.twins[0].exp_status)
        return 0;
    return 1;
  endfunction

  // A command that completes while still queued here never reached the back
  // end, which the CQE check reports. It leaves the queue so that no later
  // request is matched to it.
  function automatic void be_expect_release(tb_cmd cmd);
    if (!be_expected(cmd)) return;
    foreach (be_expect[cmd.be_hash].q[i])
      if (be_expect[cmd.be_hash].q[i] == cmd) begin
        be_expect[cmd.be_hash].q.delete(i);
        break;
      end
    if (be_expect[cmd.be_hash].q.size() == 0) be_expect.delete(cmd.be_hash);
    foreach (be_unbound[tag])
      foreach (be_unbound[tag].twins[i])
        if (be_unbound[tag].twins[i] == cmd) begin
          be_unbound[tag].twins.delete(i);
          break;
        end
  endfunction

  // One AXI burst held by a memory model
  class tb_burst;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;        // AXI len, beats minus one
    int unsigned     beat;
    longint unsigned due;        // first cycle it may be answered
    bit [1:0]        resp;
    bit              is_cqe;
    tb_cmd           cmd;
    int unsigned     cq;
    int unsigned     slot;
    bit              phase;
    longint unsigned aw_cycle;
    bit              sq_known;   // an SQE read inside a live SQ, which cq names
    bit              sq_dropped; // read of a halted SQ, whose data the block drops
  endclass

  // Bursts of one ID are answered in their order. Across IDs any burst that
  // is due may go first when reordering is on.
  function automatic int pick_burst(ref tb_burst list[$], input bit reorder,
                                    input tb_random stream);
    bit [255:0] seen;
    int candidates[$];
    seen = '0;
    foreach (list[i]) begin
      if (seen[list[i].id[7:0]]) continue;
      seen[list[i].id[7:0]] = 1'b1;
      if (list[i].due <= cycle + 1) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[stream.pick(candidates.size())];
  endfunction

  function automatic longint unsigned beat_addr(tb_burst burst, int unsigned beat);
    if (beat == 0) return burst.addr;
    return (burst.addr & ~64'd31) + 32 * beat;
  endfunction

  // The R burst for the next cycle stays current until its last beat unless
  // bursts interleave. A gap cycle or no due burst returns 0. The beat is
  // given with the host ID width.
  function automatic bit next_r(ref tb_burst reads[$], ref tb_burst current, input space_e space,
                                input bit reorder, input bit interleave,
                                input int unsigned gap_pct, input tb_random stream,
                                output hnv_host_r_t beat);
    int index;
    beat = '0;
    if (current == null || interleave) begin
      index = pick_burst(reads, reorder, stream);
      if (index >= 0) current = reads[index];
    end
    if (current == null || stream.chance(gap_pct)) return 0;
    beat.id = current.id[7:0];
    beat.data = line_rd(space, beat_addr(current, current.beat) & ~64'd31);
    beat.resp = current.resp;
    beat.last = current.beat == current.len;
    return 1;
  endfunction

  // The B for the next cycle moves to the front, where its handshake pops it.
  // A gap cycle or no due burst returns null.
  function automatic tb_burst next_b(ref tb_burst bresps[$], input bit reorder,
                                     input int unsigned gap_pct, input tb_random stream);
    tb_burst burst;
    int index;
    index = pick_burst(bresps, reorder, stream);
    if (index < 0 || stream.chance(gap_pct)) return null;
    burst = bresps[index];
    bresps.delete(index);
    bresps.push_front(burst);
    return burst;
  endfunction

  function automatic void drop_burst(ref tb_burst list[$], input tb_burst burst);
    foreach (list[i]) if (list[i] == burst) begin
      list.delete(i);
      break;
    end
  endfunction

  // HOST PAGE ALLOCATION

  localparam longint unsigned QueueRegion = 64'h0000_0000_1000_0000;
  localparam longint unsigned DataRegion = 64'h0000_0040_0000_0000;
  localparam int unsigned DataPages = 32768;

  longint unsigned queue_bump;
  int unsigned     free_pages[$];

  function automatic void pages_reset();
    free_pages.delete();
    for (int unsigned i = 0; i < DataPages; i++) free_pages.push_back(i);
    free_pages.shuffle();
    queue_bump = QueueRegion;
  endfunction

  function automatic longint unsigned page_alloc();
    int unsigned index;
    if (free_pages.size() == 0) begin
      tb_error("host data pages exhausted");
      return DataRegion;
    end
    index = free_pages.pop_front();
    return DataRegion + longint'(index) * PageBytes;
  endfunction

  function automatic void page_free(longint unsigned page);
    mem_free(SpHost, page, PageBytes);
    free_pages.push_back(int'((page - DataRegion) / PageBytes));
  endfunction

  function automatic longint unsigned queue_alloc(longint unsigned bytes);
    longint unsigned base;
    base = queue_bump;
    queue_bump += (bytes + PageBytes - 1) & ~64'(PageBytes - 1);
    queue_bump += PageBytes;  // guard page between queues
    return base;
  endfunction

  // QUEUES
  // Doorbell values reach the model with the cycle of their handshake, and a
  // check made in cycle c uses only doorbells accepted before c.

  typedef struct {
    bit              valid;
    longint unsigned base;
    int unsigned     entries;
    int unsigned     cqid;
    int unsigned     prio;
    int unsigned     tail;          // host's own tail, SQEs written
    int unsigned     db_tail_prev;  // doorbell values seen by the block
    int unsigned     db_tail;
    longint unsigned db_stamp;
    int unsigned     rung;          // tail last written to the doorbell
    int unsigned     sqhd;          // from the latest consumed CQE
    int unsigned     next_fetch;    // where the next SQE read must start
    int unsigned     outstanding;
    longint unsigned placed_seq;    // SQEs placed since creation
    longint unsigned db_seq;        // the same count at the latest doorbell
    longint unsigned db_seq_prev;
    longint unsigned head_seq;      // latest SQHD reported, as a count
    tb_cmd           slot_cmd[int unsigned];
  } sq_model_t;

  typedef struct {
    bit              valid;
    longint unsigned base;
    int unsigned     entries;
    int unsigned     vector;
    bit              ien;
    int unsigned     head;          // host consumption point
    bit              phase;         // phase the host expects at head
    int unsigned     db_head_prev;
    int unsigned     db_head;
    longint unsigned db_stamp;
    int unsigned     dut_tail;      // next slot the block must write
    bit              dut_phase;
    int unsigned     arrived;       // CQEs written and not yet consumed
  } cq_model_t;

  sq_model_t sqs[NumQueuesMax];
  cq_model_t cqs[NumQueuesMax];
  int        sq_by_page[longint unsigned];
  int        cq_by_page[longint unsigned];

  function automatic int unsigned sq_db_tail(int unsigned q);
    return (sqs[q].db_stamp < cycle) ? sqs[q].db_tail : sqs[q].db_tail_prev;
  endfunction

  function automatic longint unsigned sq_db_seq(int unsigned q);
    return (sqs[q].db_stamp < cycle) ? sqs[q].db_seq : sqs[q].db_seq_prev;
  endfunction

  function automatic int unsigned cq_db_head(int unsigned q);
    return (cqs[q].db_stamp < cycle) ? cqs[q].db_head : cqs[q].db_head_prev;
  endfunction

  function automatic int unsigned ring_dist(int unsigned from, int unsigned to,
                                            int unsigned entries);
    return (to + entries - from) % entries;
  endfunction

  function automatic void queue_register(bit is_cq, int unsigned q, longint unsigned base,
                                         int unsigned bytes);
    for (longint unsigned page = base >> 12; page <= (base + bytes - 1) >> 12; page++) begin
      if (is_cq) cq_by_page[page] = int'(q);
      else sq_by_page[page] = int'(q);
    end
  endfunction

  function automatic void queue_unregister(bit is_cq, int unsigned q);
    longint unsigned base;
    int unsigned bytes;
    base = is_cq ? cqs[q].base : sqs[q].base;
    bytes = is_cq ? cqs[q].entries * CqeBytes : sqs[q].entries * SqeBytes;
    for (longint unsigned page = base >> 12; page <= (base + bytes - 1) >> 12; page++) begin
      if (is_cq) cq_by_page.delete(page);
      else sq_by_page.delete(page);
    end
  endfunction

  // INTERRUPTS
  // Per vector, the B cycles of CQEs not yet covered by an MSI-X

  longint unsigned vec_credit[NumQueuesMax][$];
  int unsigned     msix_count[NumQueuesMax];
  longint unsigned msix_last[NumQueuesMax];

  // Every credit B on vectors 1 to 128, in arrival order
  typedef struct {
    longint unsigned stamp;
    int unsigned     vector;
  } credit_stamp_t;

  credit_stamp_t   credit_log[$];
  longint unsigned vec_write_log[$];  // B of every FwVectorCtrl write

  // Vector settings as firmware wrote them. A write is used from the next
  // request decision, so until the next handshake the sink accepts the
  // loosest of the old and new settings.
  localparam int unsigned CyclesPer100us = 48000;

  int unsigned     vec_thr[NumQueuesMax];
  int unsigned     vec_time[NumQueuesMax];
  bit              vec_cd[NumQueuesMax];
  int unsigned     vec_thr_loose[NumQueuesMax];
  int unsigned     vec_time_loose[NumQueuesMax];
  bit              vec_cd_loose[NumQueuesMax];
  int unsigned     msix_covered[NumQueuesMax];  // CQEs covered for certain, summed

  function automatic void vec_settings_reset();
    for (int v = 0; v < NumQueuesMax; v++) begin
      vec_thr[v] = 0;
      vec_time[v] = 0;
      vec_cd[v] = 0;
      vec_thr_loose[v] = 0;
      vec_time_loose[v] = 0;
      vec_cd_loose[v] = 0;
    end
  endfunction

  // SQE FETCH COUNTS

  int unsigned     sqe_fetched[NumQueuesMax];   // SQEs, counted at the AR handshake
  int unsigned     sqe_reads[NumQueuesMax];     // SQE reads

  // HOST ERROR INJECTION

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;   // exclusive
    bit [1:0]        resp;
    bit              on_read;
    bit              on_write;
  } host_err_t;

  host_err_t host_errs[$];
  host_err_t buf_errs[$];

  function automatic bit [1:0] err_lookup(bit is_buf, bit is_write, longint unsigned lo,
                                          longint unsigned hi);
    host_err_t list[$];
    list = is_buf ? buf_errs : host_errs;
    foreach (list[i]) begin
      if ((is_write ? list[i].on_write : list[i].on_read) && lo < list[i].hi && list[i].lo < hi)
        return list[i].resp;
    end
    return AxiRespOkay;
  endfunction

  // DATA BUFFER REGIONS
  // The back end model lists the buffer range of every open transfer so that
  // the buffer model can tell a stray access.

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              to_device;
    int unsigned     tag;
  } buf_region_t;

  buf_region_t buf_regions[int unsigned];  // by transfer number

  // TRANSFER TIMING
  // Kept by the back-end model while xfer_log_on is set

  typedef struct {
    tb_cmd           cmd;
    longint unsigned offset;
    longint unsigned length;
    longint unsigned offered;   // cycle in which the request valid rose
    longint unsigned taken;     // cycle of its request handshake
    longint unsigned answered;  // cycle of its transfer response handshake
  } xfer_time_t;

  bit         xfer_log_on = 0;
  xfer_time_t xfer_log[$];

  // Commands the host consumed, kept while done_log_on is set
  bit    done_log_on = 0;
  tb_cmd done_log[$];

  // A read fetches whole beats, so it need only touch a transfer. Returns the
  // transfer number, or -1.
  function automatic int buf_region_touch(longint unsigned lo, longint unsigned hi);
    foreach (buf_regions[i])
      if (!buf_regions[i].to_device && lo < buf_regions[i].hi && buf_regions[i].lo < hi &&
          lo >= (buf_regions[i].lo & ~64'd31) && hi <= ((buf_regions[i].hi + 31) & ~64'd31))
        return int'(i);
    return -1;
  endfunction

  function automatic bit buf_region_ok(longint unsigned lo, longint unsigned hi, bit to_device);
    foreach (buf_regions[i])
      if (buf_regions[i].to_device == to_device && lo >= buf_regions[i].lo &&
          hi <= buf_regions[i].hi)
        return 1;
    return 0;
  endfunction

  // FIRMWARE EVENTS SEEN

  typedef struct {
    hnv_event_t      event_word;
    longint unsigned stamp;
  } fw_event_t;

  fw_event_t fw_events[$];

  longint unsigned fw_delete_stamp[NumQueuesMax];  // B of the latest Delete SQ or CQ write
  longint unsigned fw_resume_stamp[NumQueuesMax];  // B of the latest Resume SQ write
  // FIRMWARE PLANS
  // What the firmware model does with one routed command, by cmd_key

  class tb_fw_xfer;
    longint unsigned offset;
    longint unsigned length;
    longint unsigned buf_addr;
    int unsigned     exp_status;   // in its EvtXferDone
    bit              buf_error;    // the buffer answers SLVERR on its first dword
    int unsigned     region;       // buffer region while it runs
  endclass

  class tb_fw_plan;
    tb_cmd           cmd;
    hnv_status_t     status;       // written to FwCplCtrl
    bit [31:0]       dw0;
    longint unsigned fetch_len;    // 0 for no descriptor fetch
    bit              to_device;
    int              fetch_sc;     // -1 for EvtFetchDone, else the SC of EvtFetchError
    tb_fw_xfer       early[$];     // sent before the fetch
    tb_fw_xfer       xfers[$];     // sent after it
    bit              second_cpl;   // complete twice
    bit              cpl_early;    // complete without waiting for the fetch answer
    bit              pipelined;    // send every transfer before waiting for the first answer
    bit              dropped;      // left without a completion, as a drain requires
    bit              done;
    hnv_sqe_t        seen_sqe;
    int unsigned     seen_sqid;
    int unsigned     tag;

    function new();
      status = '0;
      dw0 = '0;
      fetch_len = 0;
      to_device = 0;
      fetch_sc = -1;
      second_cpl = 0;
      cpl_early = 0;
      pipelined = 0;
      dropped = 0;
      done = 0;
    endfunction
  endclass

  tb_fw_plan       fw_plans[int unsigned];
  longint unsigned fw_buf_next = 64'h9000_0000;  // above the back end's buffer range
  int unsigned     fw_region_next = 32'h4000_0000;

  function automatic int unsigned fw_event_count(hnv_evt_code_e code);
    int unsigned n;
    n = 0;
    foreach (fw_events[i]) if (fw_events[i].event_word.code == code) n++;
    return n;
  endfunction

  // REGISTER ACCESSES AT THE CHANNEL LEVEL
  // One access of the pipelined register master. B and R are matched to
  // accesses in the order their AW and W, or AR, were accepted. The target
  // may accept an access and hold it, so an access counts as taken only in
  // the cycle before its BVALID or RVALID rises.

  class tb_lite_op;
    bit              is_write;
    bit [31:0]       addr;
    bit [31:0]       data;          // written, or read back
    bit [1:0]        resp;
    bit              accepted;      // AW and W, or AR, handshake done
    bit              taken;
    bit              answered;
    longint unsigned post_cycle;
    longint unsigned accept_cycle;
    longint unsigned taken_cycle;   // not seen for a handoff write
    longint unsigned answer_cycle;
  endclass

  // DISABLE TRACKING
  // No new request valid may rise more than DisableBound cycles after the B
  // of the CC.EN = 0 write. The bound checked here is loose and the test
  // reports the cycles actually seen.

  localparam int unsigned DisableBound = 64;
  bit              disable_pending = 0;
  longint unsigned disable_stamp = 0;
  longint unsigned disable_last_rise = 0;

  function automatic void note_request_rise(string what);
    if (!disable_pending || cycle < disable_stamp) return;
    if (cycle > disable_last_rise) disable_last_rise = cycle;
    if (cycle > disable_stamp + DisableBound)
      tb_error($sformatf("%s issued %0d cycles after the disable", what, cycle - disable_stamp));
  endfunction

  // Every request start from the disable on, for the N_stop rules. A start
  // right after the handshake of the request before it is marked.
  typedef struct {
    string           port;
    longint unsigned stamp;
    bit              after_take;
  } disable_start_t;

  disable_start_t disable_starts[$];
  longint unsigned request_starts = 0;  // every start seen, to show the monitor runs

  function automatic void note_disable_start(string port, bit after_take);
    request_starts++;
    if (!disable_pending || cycle < disable_stamp) return;
    disable_starts.push_back('{port: port, stamp: cycle, after_take: after_take});
  endfunction

  int unsigned be_open_commands = 0;  // commands the back-end model holds
  bit          dump_request = 0;       // models print their state while it is set
  bit          be_abort_all = 0;       // abort_all as the back end last saw it

  // Last response cycle seen on each port, for the drain bound
  longint unsigned last_host_rsp = 0;
  longint unsigned last_buf_rsp = 0;
  longint unsigned last_be_crsp = 0;
  int unsigned     host_reads_open = 0;  // data reads at the host
  int unsigned     host_writes_open = 0; // data writes at the host, AW to B
  longint unsigned host_data_bytes = 0;  // data bytes at the host, R beats and W strobes
  int unsigned     host_w_owed = 0;      // writes whose AW was taken and W is not all in
  int unsigned     host_cqe_b_owed = 0;  // CQE writes whose B has not arrived
  int unsigned     host_model_held = 0;  // bursts the host model holds, read, write or B
  int unsigned     host_port_owed = 0;   // R beats, W beats and B owed at the host pins
  longint unsigned host_port_last_take = 0;  // latest AR, AW or W handshake at the host pins
  int unsigned     host_port_stray = 0;  // R beats and B at the host pins that nothing asked for
  int unsigned     host_port_reset_dropped = 0;  // requests open at the host pins when a reset came
  bit              host_port_report = 0; // the host ledger reports what is open, then clears it
  longint unsigned sqe_ar_open[NumQueuesMax][$];  // AR cycles of the SQE reads open per SQ
  bit              sqe_resume_armed[NumQueuesMax];  // Resume SQ written, no SQE read since
  bit              check_resume_order = 0;  // the first read after a resume waits for older ones
  int unsigned     desc_reads_open = 0;  // descriptor reads at the host

  // Figures of the staged R order
  int unsigned     host_desc_beats = 0;     // descriptor beats taken at the port
  int unsigned     host_desc_waiting = 0;   // descriptor beats of open reads not yet taken, staged only
  int unsigned     host_desc_refusals = 0;  // descriptor beats that went into the skid entry
  int unsigned     host_desc_run = 0;       // descriptor beats taken from RREADY high to the last refusal
  int unsigned     host_fail_state = 0;     // failed SQE read: none, waiting, last beat waiting, going
  longint unsigned last_desc_rsp = 0;    // last R beat of a descriptor read
  int unsigned     be_open_xfers = 0;    // transfers the back-end model holds open
  int unsigned     fw_resume_reads_open; // reads of the SQ open at its latest resume

  function automatic int unsigned sqe_reads_open_sq(int unsigned q);
    return sqe_ar_open[q].size();
  endfunction

  // SQE READS OF HALTED AND DELETED SQS
  // A halt runs from the first error beat of an SQE read to the B of the
  // Resume SQ write. The reads that start inside it were sized before the
  // halt, so they lie past the failed read and none starts at its first slot.
  // Such a read may wait at the port until after the firmware has seen the
  // error, even after the resume, so every read of the SQ up to the refetch
  // of the failed slot is taken as dropped.

  bit              sq_halted[NumQueuesMax];
  int unsigned     sq_halt_slot[NumQueuesMax];   // first slot of the failed read
  longint unsigned sq_halt_stamp[NumQueuesMax];  // its first error beat
  bit              sq_dropping[NumQueuesMax];    // no refetch of the failed slot yet
  int unsigned     sq_drop_next[NumQueuesMax];   // where the next dropped read starts
  bit              sq_deleting[NumQueuesMax];    // Delete SQ written, not created since
  longint unsigned sq_delete_b[NumQueuesMax];    // B of that write
  bit              sq_gone[NumQueuesMax];        // EvtSqDeleted read, not created since
  longint unsigned sq_gone_stamp[NumQueuesMax];

  // Every SQE AR valid rise and the last failed SQE beat, for the tests that
  // place a read error against a waiting read
  typedef struct {
    longint unsigned stamp;
    longint unsigned addr;
  } ar_rise_t;

  bit              sqe_ar_log = 0;
  ar_rise_t        sqe_ar_rises[$];
  longint unsigned sqe_error_last = 0;

  // Figures of the end-of-test line
  int unsigned     stop_reads_checked = 0;
  int unsigned     stop_halts = 0;
  int unsigned     stop_dropped_reads = 0;       // reads started after a halt, before the refetch
  longint unsigned stop_dropped_latest = 0;      // cycles after the error beat
  int unsigned     stop_deletes = 0;
  int unsigned     stop_deleting_reads = 0;      // reads started after a Delete SQ B
  longint unsigned stop_deleting_latest = 0;     // cycles after that B

  // Bounds of the SQE reads that start after cycle 0 of a Delete SQ or a
  // halt, applied at the ports by hnv_tb_sqe_stop
  localparam int unsigned DeleteReadCycles = 7;  // N_delete
  localparam int unsigned DeleteReads = 2;       // K_delete
  localparam int unsigned HaltReadCycles = 5;    // N_halt
  localparam int unsigned HaltReads = 2;         // K_halt
  localparam int unsigned FetchErrorEvents = 4;  // EvtSqeFetchError events the fetcher holds

  typedef struct {
    bit              halt;     // 0 after a Delete SQ
    int unsigned     q;
    int unsigned     slot;
    int unsigned     index;    // 1 for the first read after cycle 0
    longint unsigned cycles;   // start less cycle 0 less held
    longint unsigned held;     // H
    bit              checked;  // 0 where the halt assumption does not hold
  } late_read_t;

  bit          late_log_on = 0;
  late_read_t  late_log[$];

  // Worst figures are -1 until a read is measured
  int          bound_delete_cycles = -1;
  int          bound_delete_reads = -1;
  int unsigned bound_deletes = 0;
  int unsigned bound_delete_late = 0;      // reads after cycle 0 of a delete
  int          bound_halt_cycles = -1;
  int          bound_halt_reads = -1;
  int unsigned bound_halts = 0;
  int unsigned bound_halt_late = 0;
  int unsigned bound_halts_moved = 0;      // cycle 0 moved by a run of low RREADY
  longint unsigned bound_halt_moves[$];    // cycles from the failed last beat to the moved cycle 0
  int unsigned bound_refetches = 0;
  int unsigned bound_halts_unchecked = 0;  // four other fetch error events not popped
  int unsigned bound_unchecked_reads = 0;

  // Bounds of the SQ arbitration turn rules and of the completion engine
  // table, applied at the ports by hnv_tb_port_bounds
  localparam int unsigned StrictReadsAhead = 4;  // other SQE reads before an admin or urgent one
  localparam int unsigned HaltedCqeAwCycles = 4; // last CQE AW of a halted CQ after the failed B

  // A doorbell window is checked only where every condition of the rule
  // held. The others are measured and counted by the first condition missed.
  typedef enum int unsigned {
    StrictChecked,
    StrictTargetBusy,    // the register target had another access
    StrictNotEligible,   // the ports do not show the SQ eligible throughout
    StrictOtherStrict,   // another admin or urgent SQ may have been served
    StrictOutcomes
  } strict_outcome_e;

  typedef enum int unsigned {
    HaltChecked,
    HaltBHeld,           // BREADY low between cycle 0 and cycle 4
    HaltAwHeld,          // an AW offered and not taken in that time
    HaltWOwed,           // a data write owing W, or a W beat not taken, in that time
    HaltOutcomes
  } halt_outcome_e;

  int          strict_worst[StrictOutcomes] = '{default: -1};
  int unsigned strict_windows[StrictOutcomes];
  int unsigned strict_admin_checked = 0;
  int unsigned strict_urgent_checked = 0;
  int          strict_admin_worst = -1;  // checked windows of each class
  int          strict_urgent_worst = -1;
  int unsigned strict_waiting = 0;       // doorbells that found SQEs of the SQ not yet fetched
  int unsigned strict_ahead_checked[StrictReadsAhead + 2];  // checked windows by reads ahead

  int          halt_aw_worst[HaltOutcomes] = '{default: -1};
  int unsigned halt_windows[HaltOutcomes];
  int unsigned halt_aw_late[HaltOutcomes];  // CQE AWs of the halted CQ started after cycle 0

  function automatic string worst_text(int value);
    return value < 0 ? "none" : $sformatf("%0d", value);
  endfunction

  function automatic string strict_summary();
    int unsigned measured;
    int          worst;
    measured = 0;
    worst = -1;
    for (int k = StrictTargetBusy; k < StrictOutcomes; k++) begin
      measured += strict_windows[k];
      if (strict_worst[k] > worst) worst = strict_worst[k];
    end
    return $sformatf({"%s of %0d, %0d doorbells checked (%0d admin with worst %s, %0d urgent ",
                      "with worst %s), %0d measured only with worst %s (register target busy ",
                      "%0d, SQ not shown eligible %0d, another admin or urgent SQ %0d), %0d not ",
                      "measured with SQEs waiting"},
                     worst_text(strict_worst[StrictChecked]), StrictReadsAhead,
                     strict_windows[StrictChecked], strict_admin_checked,
                     worst_text(strict_admin_worst), strict_urgent_checked,
                     worst_text(strict_urgent_worst), measured, worst_text(worst), strict_windows[StrictTargetBusy],
                     strict_windows[StrictNotEligible], strict_windows[StrictOtherStrict],
                     strict_waiting);
  endfunction

  function automatic string halt_summary();
    int unsigned measured, late;
    int          worst;
    measured = 0;
    late = 0;
    worst = -1;
    for (int k = HaltBHeld; k < HaltOutcomes; k++) begin
      measured += halt_windows[k];
      late += halt_aw_late[k];
      if (halt_aw_worst[k] > worst) worst = halt_aw_worst[k];
    end
    return $sformatf({"%s of %0d, %0d halts checked with %0d CQE AWs after cycle 0, %0d ",
                      "measured only with %0d AWs and worst %s (B held %0d, AW held %0d, ",
                      "W owed %0d)"}, worst_text(halt_aw_worst[HaltChecked]),
                     HaltedCqeAwCycles, halt_windows[HaltChecked], halt_aw_late[HaltChecked],
                     measured, late, worst_text(worst), halt_windows[HaltBHeld],
                     halt_windows[HaltAwHeld], halt_windows[HaltWOwed]);
  endfunction

  function automatic void sq_stop_clear(int unsigned q);
    sq_halted[q] = 0;
    sq_dropping[q] = 0;
    sq_deleting[q] = 0;
    sq_gone[q] = 0;
  endfunction

  function automatic void sq_halt_begin(int unsigned q, int unsigned slot);
    sq_halted[q] = 1;
    sq_halt_slot[q] = slot;
    sq_halt_stamp[q] = cycle;
    sq_dropping[q] = 1;
    sq_drop_next[q] = sqs[q].next_fetch;
    stop_halts++;
    tb_info($sformatf("SQ %0d halts at slot %0d", q, slot));
  endfunction

  // Returns 1 for a read whose data the block drops, which leaves the
  // fetch model alone
  function automatic bit sqe_read_dropped(int unsigned q, int unsigned slot,
                                          int unsigned count);
    if (!sq_dropping[q] || slot == sq_halt_slot[q]) begin
      sq_dropping[q] = 0;
      return 0;
    end
    if (slot != sq_drop_next[q])
      tb_error($sformatf("SQE read of halted SQ %0d starts at slot %0d, expected %0d", q, slot,
                         sq_drop_next[q]));
    sq_drop_next[q] = (slot + count) % sqs[q].entries;
    stop_dropped_reads++;
    if (cycle - sq_halt_stamp[q] > stop_dropped_latest)
      stop_dropped_latest = cycle - sq_halt_stamp[q];
    tb_info($sformatf("SQE read of halted SQ %0d slots %0d+%0d, dropped", q, slot, count));
    return 1;
  endfunction

  // Called at the AR handshake of every SQE read inside a live SQ
  function automatic void check_sqe_read_stopped(int unsigned q, int unsigned slot);
    stop_reads_checked++;
    if (sq_gone[q])
      tb_error($sformatf("SQE read of SQ %0d at slot %0d after firmware read EvtSqDeleted at %0d",
                         q, slot, sq_gone_stamp[q]));
    if (sq_halted[q] && slot == sq_halt_slot[q])
      tb_error($sformatf("SQE read of SQ %0d at slot %0d, halted there at %0d, before Resume SQ",
                         q, slot, sq_halt_stamp[q]));
    if (sq_deleting[q] && !sq_gone[q]) begin
      stop_deleting_reads++;
      if (cycle - sq_delete_b[q] > stop_deleting_latest)
        stop_deleting_latest = cycle - sq_delete_b[q];
    end
  endfunction

  // BACK-END COMMAND RESPONSES
  // Handshake cycles by back-end key. A CQE of a command that reached the
  // back end must start after one of them, the oldest, since twins with
  // equal keys are told apart only by count.

  longint unsigned be_crsp_done[longint unsigned][$];
  int unsigned     be_crsp_early_count = 0;  // command responses taken with transfers open

  // First failed CQE B per CQ, and the CQ tail the block had written up to then
  longint unsigned cqe_error_stamp[NumQueuesMax];
  int unsigned     cqe_error_tail[NumQueuesMax];

  function automatic void check_cqe_after_crsp(tb_cmd cmd, longint unsigned aw_cycle);
    longint unsigned stamp;
    if (!cmd.exp_backend) return;
    if (!be_crsp_done.exists(cmd.be_hash) || be_crsp_done[cmd.be_hash].size() == 0) begin
      tb_error($sformatf("%s: CQE AW at %0d before the back-end command response",
                         cmd.describe(), aw_cycle));
      return;
    end
    stamp = be_crsp_done[cmd.be_hash].pop_front();
    if (be_crsp_done[cmd.be_hash].size() == 0) be_crsp_done.delete(cmd.be_hash);
    if (stamp >= aw_cycle)
      tb_error($sformatf("%s: CQE AW at %0d, back-end command response at %0d", cmd.describe(),
                         aw_cycle, stamp));
  endfunction

  // RESET OF THE MODEL STATE

  function automatic void model_reset();
    mem.delete();
    be_crsp_done.delete();
    cmd_live.delete();
    data_page_owner.delete();
    list_page_owner.delete();
    be_expect.delete();
    be_credit.delete();
    be_unbound.delete();
    be_tag_of.delete();
    sq_by_page.delete();
    cq_by_page.delete();
    for (int q = 0; q < NumQueuesMax; q++) begin
      sqs[q].valid = 0;
      sqs[q].slot_cmd.delete();
      cqs[q].valid = 0;
      vec_credit[q].delete();
      msix_count[q] = 0;
      msix_last[q] = 0;
      msix_covered[q] = 0;
      sqe_fetched[q] = 0;
      sqe_reads[q] = 0;
      sqe_ar_open[q].delete();
      sqe_resume_armed[q] = 0;
      sq_stop_clear(q);
      cqe_error_stamp[q] = 0;
    end
    vec_settings_reset();
    credit_log.delete();
    vec_write_log.delete();
    host_errs.delete();
    buf_errs.delete();
    buf_regions.delete();
    fw_events.delete();
    fw_plans.delete();
    disable_pending = 0;
    pages_reset();
  endfunction

  // Drop every queue and command after a disable or a reset, keeping memory
  function automatic void queues_forget();
    cmd_live.delete();
    be_crsp_done.delete();
    data_page_owner.delete();
    list_page_owner.delete();
    be_expect.delete();
    be_credit.delete();
    be_unbound.delete();
    be_tag_of.delete();
    sq_by_page.delete();
    cq_by_page.delete();
    for (int q = 0; q < NumQueuesMax; q++) begin
      sqs[q].valid = 0;
      sqs[q].slot_cmd.delete();
      cqs[q].valid = 0;
      vec_credit[q].delete();
      sq_stop_clear(q);
    end
    pages_reset();
  endfunction

  // COVER POINTS
  // Counted here by the models and turned into cover properties by
  // hnv_tb_cover, one per point.

  typedef enum int unsigned {
    CovPrpChainPageEnd,
    CovPrp1OffsetTwoPages,
    CovSglBucketRead,
    CovSqTailWrap,
    CovCqHeadWrap,
    CovCqPhaseWrap,
    CovStSuccess,
    CovStInvalidOpcode,
    CovStInvalidField,
    CovStDataTransfer,
    CovStInternal,
    CovStAbortSqDeletion,
    CovStInvalidNamespace,
    CovStSglSegment,
    CovStSglCount,
    CovStSglLength,
    CovStSglType,
    CovStPrpOffset,
    CovStSglGranularity,
    CovStLbaRange,
    CovStMedia,
    CovPoints
  } cover_e;

  int unsigned cover_count[CovPoints];
  int unsigned cover_cq_1024_cqes = 0;  // CQE writes that left 1,024 unreleased CQEs in a full CQ

  function automatic void cover_hit(cover_e point);
    cover_count[point]++;
  endfunction

  function automatic void cover_cqe(tb_cmd cmd, hnv_cqe_t cqe);
    bit ok, bucket;
    ok = cqe.status.sct == SctGeneric && cqe.status.sc == ScSuccess;
    if (cqe.status.sct == SctMedia) cover_hit(CovStMedia);
    else if (cqe.status.sct == SctGeneric)
      case (cqe.status.sc)
        ScSuccess: cover_hit(CovStSuccess);
        ScInvalidOpcode: cover_hit(CovStInvalidOpcode);
        ScInvalidField: cover_hit(CovStInvalidField);
        ScDataTransferError: cover_hit(CovStDataTransfer);
        ScInternalError: cover_hit(CovStInternal);
        ScAbortSqDeletion: cover_hit(CovStAbortSqDeletion);
        ScInvalidNamespace: cover_hit(CovStInvalidNamespace);
        ScInvalidSglSegment: cover_hit(CovStSglSegment);
        ScInvalidSglCount: cover_hit(CovStSglCount);
        ScDataSglLength: cover_hit(CovStSglLength);
        ScSglTypeInvalid: cover_hit(CovStSglType);
        ScPrpOffsetInvalid: cover_hit(CovStPrpOffset);
        ScSglGranularity: cover_hit(CovStSglGranularity);
        ScLbaOutOfRange: cover_hit(CovStLbaRange);
        default: ;
      endcase
    if (!ok || !cmd.exp_data) return;

    // Every PRP chain sits in the last slot of a list page
    if (!cmd.uses_sgl && cmd.list_pages.size() > 1) cover_hit(CovPrpChainPageEnd);
    if (!cmd.uses_sgl && cmd.sqe.dptr.prp1[11:0] != 0 && cmd.data_pages.size() == 2)
      cover_hit(CovPrp1OffsetTwoPages);
    bucket = 0;
    foreach (cmd.segs[i]) bucket |= cmd.segs[i].bit_bucket;
    if (cmd.uses_sgl && cmd.is_read && bucket) cover_hit(CovSglBucketRead);
  endfunction

endpackage
