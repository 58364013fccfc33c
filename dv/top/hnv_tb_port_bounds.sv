// Admin and urgent SQE reads behind other SQs, and CQE writes of a halted CQ, against their bounds.
module hnv_tb_port_bounds
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
  import hnv_ref_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input hnv_lite_req_t reg_req_i,
    input hnv_lite_rsp_t reg_rsp_i,
    input hnv_host_req_t host_req_i,
    input hnv_host_rsp_t host_rsp_i
);

  // A head doorbell reaches the SQ flags at most 2 + 134 cycles after its
  // handshake. A read slot and a context are freed 2 cycles after the last
  // R beat or the CQE's B, but how soon the arbiter sees them is not
  // stated, so both are counted with a margin.
  localparam int unsigned CreditLag = 136;
  localparam int unsigned ContextLag = 64;
  localparam int unsigned ReadSlotLag = 8;
  localparam int unsigned AdminContexts = 8;
  localparam int unsigned UrgentContexts = 16;

  typedef struct {
    int          q;  // -1 outside every SQ
    int unsigned count;
  } sqe_read_t;

  typedef struct {
    longint unsigned due;
    int unsigned     cq;
    int unsigned     count;
  } settle_t;

  typedef struct {
    bit              open;
    longint unsigned zero;
    int unsigned     ahead;  // SQE reads of other SQs started from cycle 0
    strict_outcome_e outcome;
  } strict_window_t;

  typedef struct {
    bit              open;
    longint unsigned zero;
    halt_outcome_e   outcome;
    int unsigned     late;    // CQE AWs started in cycles 1 to 4
    int              latest;
  } halt_window_t;

  // SQ STATE AT THE PORTS
  // The fetch pointer moves when an SQE read starts, the head when its last
  // beat is taken.

  bit              sq_mapped[NumQueuesMax];
  longint unsigned sq_base[NumQueuesMax];
  int unsigned     sq_entries[NumQueuesMax];
  int unsigned     sq_cq[NumQueuesMax];
  bit              sq_urgent[NumQueuesMax];
  bit              sq_stopped[NumQueuesMax];    // deleted, or one of its reads failed
  int unsigned     sq_tail[NumQueuesMax];
  int unsigned     sq_fetch[NumQueuesMax];
  int unsigned     sq_head[NumQueuesMax];
  int unsigned     sq_reads_open[NumQueuesMax];
  longint unsigned sq_read_done[NumQueuesMax];  // last beat of its latest read
  int              sq_of_page[longint unsigned];

  // CQ STATE AT THE PORTS

  bit              cq_mapped[NumQueuesMax];
  longint unsigned cq_base[NumQueuesMax];
  int unsigned     cq_entries[NumQueuesMax];
  int unsigned     cq_head[NumQueuesMax];
  int unsigned     cq_tail[NumQueuesMax];        // slot after the last CQE AW taken
  bit              cq_head_lost[NumQueuesMax];   // a head the ports cannot account for
  longint unsigned cq_sqes[NumQueuesMax];        // SQEs read for its SQs
  longint unsigned cq_released[NumQueuesMax];    // head advances the SQ flags have seen
  longint unsigned cq_freed[NumQueuesMax];       // head advances at their write handshake
  bit              cq_unchecked[NumQueuesMax];   // an SQE read of one of its SQs failed
  int unsigned     cq_urgent_sqs[NumQueuesMax];
  int unsigned     cq_other_sqs[NumQueuesMax];
  int              cq_of_page[longint unsigned];

  // POOLS OF THE STRICT CLASSES
  // Contexts in use are SQEs read less CQEs acknowledged. The urgent count
  // holds only while every CQ of an urgent SQ serves urgent SQs alone.

  longint unsigned admin_sqes, admin_freed;
  longint unsigned urgent_sqes, urgent_freed;
  settle_t         releases[$];
  settle_t         frees[$];

  // WINDOWS

  strict_window_t  window[NumQueuesMax];
  halt_window_t    halt[NumQueuesMax];
  sqe_read_t       sqe_taken[$];  // SQE reads taken at the port, in R order
  int              cqe_taken[$];  // CQ of each CQE AW taken, in B order

  // CQ SLOT FIGURES

  int unsigned     slot_reads_checked;
  int unsigned     slot_cqs_unchecked;
  longint          slot_fewest;  // slots left unreserved after a read, below 0 on a failure

  // PORT STATE

  localparam logic [31:0] FwBase = 32'(RegFwBase);

  logic [31:0]     lite_aw_addr, lite_w_data;
  logic [3:0]      lite_w_strb;
  bit              lite_aw_done, lite_w_done, lite_b_waiting;
  logic [31:0]     queue_base_lo, queue_base_hi, queue_cfg, queue_cmd;
  logic [31:0]     aqa, asq_lo, asq_hi, acq_lo, acq_hi, cc;
  bit              enabled, wrr;
  bit              ar_waiting, aw_waiting;
  bit              aw_is_data[$];  // AWs taken whose W burst is not done, in W order
  int unsigned     data_w_owed;    // data writes among them
  int unsigned     w_ahead;        // W bursts done ahead of their AW

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic bit strict_sq(int unsigned q);
    return sq_mapped[q] && (q == 0 || sq_urgent[q]);
  endfunction

  // QUEUE MAPS

  function automatic void sq_unmap(int unsigned q);
    for (longint unsigned page = sq_base[q] >> 12;
         page <= (sq_base[q] + sq_entries[q] * SqeBytes - 1) >> 12; page++)
      if (sq_of_page.exists(page) && sq_of_page[page] == int'(q)) sq_of_page.delete(page);
  endfunction

  function automatic void cq_unmap(int unsigned q);
    for (longint unsigned page = cq_base[q] >> 12;
         page <= (cq_base[q] + cq_entries[q] * CqeBytes - 1) >> 12; page++)
      if (cq_of_page.exists(page) && cq_of_page[page] == int'(q)) cq_of_page.delete(page);
  endfunction

  function automatic void sq_create(int unsigned q, longint unsigned base, int unsigned entries,
                                    int unsigned cq, bit urgent);
    if (sq_mapped[q]) sq_unmap(q);
    sq_mapped[q] = 1;
    sq_base[q] = base;
    sq_entries[q] = entries;
    sq_cq[q] = cq;
    sq_urgent[q] = urgent;
    sq_stopped[q] = 0;
    sq_tail[q] = 0;
    sq_fetch[q] = 0;
    sq_head[q] = 0;
    window[q].open = 0;
    for (longint unsigned page = base >> 12; page <= (base + entries * SqeBytes - 1) >> 12; page++)
      sq_of_page[page] = int'(q);
    if (q == 0 || cq >= NumQueuesMax) return;
    if (urgent) cq_urgent_sqs[cq]++;
    else cq_other_sqs[cq]++;
  endfunction

  function automatic void cq_create(int unsigned q, longint unsigned base, int unsigned entries);
    if (cq_mapped[q]) cq_unmap(q);
    cq_mapped[q] = 1;
    cq_base[q] = base;
    cq_entries[q] = entries;
    cq_head[q] = 0;
    cq_tail[q] = 0;
    cq_head_lost[q] = 0;
    cq_sqes[q] = 0;
    cq_released[q] = 0;
    cq_freed[q] = 0;
    cq_unchecked[q] = 0;
    cq_urgent_sqs[q] = 0;
    cq_other_sqs[q] = 0;
    halt[q].open = 0;
    for (longint unsigned page = base >> 12; page <= (base + entries * CqeBytes - 1) >> 12; page++)
      cq_of_page[page] = int'(q);
  endfunction

  function automatic void cq_delete(int unsigned q);
    if (cq_mapped[q]) cq_unmap(q);
    cq_mapped[q] = 0;
    halt[q].open = 0;
  endfunction

  // Reset, and the drain after a disable, delete every queue
  function automatic void forget_all();
    sq_of_page.delete();
    cq_of_page.delete();
    releases.delete();
    frees.delete();
    foreach (sq_mapped[q]) begin
      sq_mapped[q] = 0;
      sq_reads_open[q] = 0;
      sq_read_done[q] = 0;
      window[q].open = 0;
      cq_mapped[q] = 0;
      halt[q].open = 0;
    end
    foreach (sqe_taken[i]) sqe_taken[i].q = -1;
    foreach (cqe_taken[i]) cqe_taken[i] = -1;
    admin_sqes = 0;
    admin_freed = 0;
    urgent_sqes = 0;
    urgent_freed = 0;
  endfunction

  // STRICT WINDOWS
  // Cycle 0 is the cycle of the tail doorbell's write handshake. A window
  // opens only when every posted SQE of the SQ has been read, so the next
  // read of the SQ is the doorbell's own.

  function automatic bit urgent_pool_known();
    for (int q = 1; q < NumQueuesMax; q++)
      if (cq_urgent_sqs[q] != 0 && cq_other_sqs[q] != 0) return 0;
    return 1;
  endfunction

  function automatic bit read_slot_free(int unsigned q);
    return sq_reads_open[q] == 0 && cycle >= sq_read_done[q] + ReadSlotLag;
  endfunction

  // The SQ's own pool, its read slot and its CQ as the ports show them
  function automatic bit shown_eligible(int unsigned q);
    longint unsigned reserved;
    if (!sq_mapped[q] || sq_stopped[q] || !read_slot_free(q)) return 0;
    if (q == 0) return admin_sqes - admin_freed < AdminContexts;
    if (!urgent_pool_known() || urgent_sqes - urgent_freed >= UrgentContexts) return 0;
    if (!cq_mapped[sq_cq[q]] || cq_head_lost[sq_cq[q]]) return 0;
    reserved = cq_sqes[sq_cq[q]] - cq_released[sq_cq[q]];
    return reserved + 2 <= cq_entries[sq_cq[q]];
  endfunction

  function automatic bit other_strict_busy(int unsigned q);
    for (int unsigned s = 0; s < NumQueuesMax; s++)
      if (s != q && strict_sq(s) && (sq_fetch[s] != sq_tail[s] || !read_slot_free(s))) return 1;
    return 0;
  endfunction

  function automatic void window_miss(int unsigned q, strict_outcome_e outcome);
    if (window[q].outcome == StrictChecked) window[q].outcome = outcome;
  endfunction

  function automatic void window_open(int unsigned q, bit target_busy);
    window[q].open = 1;
    window[q].zero = cycle;
    window[q].ahead = 0;
    window[q].outcome = StrictChecked;
    if (target_busy) window_miss(q, StrictTargetBusy);
    if (!shown_eligible(q)) window_miss(q, StrictNotEligible);
    if (other_strict_busy(q)) window_miss(q, StrictOtherStrict);
  endfunction

  function automatic void window_close(int unsigned q);
    strict_outcome_e outcome;
    outcome = window[q].outcome;
    window[q].open = 0;
    strict_windows[outcome]++;
    if (int'(window[q].ahead) > strict_worst[outcome]) strict_worst[outcome] = window[q].ahead;
    if (outcome != StrictChecked) return;
    if (window[q].ahead > StrictReadsAhead) strict_ahead_checked[StrictReadsAhead+1]++;
    else strict_ahead_checked[window[q].ahead]++;
    if (q == 0) begin
      strict_admin_checked++;
      if (int'(window[q].ahead) > strict_admin_worst) strict_admin_worst = window[q].ahead;
    end else begin
      strict_urgent_checked++;
      if (int'(window[q].ahead) > strict_urgent_worst) strict_urgent_worst = window[q].ahead;
    end
  endfunction

  // Another SQ's read counts against every open window, and fails a clean
  // one as soon as it passes the bound
  function automatic void read_ahead(int q);
    for (int unsigned s = 0; s < NumQueuesMax; s++) begin
      if (!window[s].open || int'(s) == q) continue;
      window[s].ahead++;
      if (window[s].outcome == StrictChecked && window[s].ahead == StrictReadsAhead + 1)
        tb_error($sformatf({"SQ %0d: SQE read %0d of another SQ (SQ %0d) starts at cycle %0d, ",
                            "after its tail doorbell at cycle %0d and before its own SQE read, ",
                            "bound %0d"}, s, window[s].ahead, q, cycle, window[s].zero,
                           StrictReadsAhead));
    end
  endfunction

  // Each cycle of a window up to its own read
  function automatic void window_watch(bit target_busy);
    for (int unsigned q = 0; q < NumQueuesMax; q++) begin
      if (!window[q].open || cycle == window[q].zero) continue;
      if (target_busy) window_miss(q, StrictTargetBusy);
      if (!sq_mapped[q] || sq_stopped[q]) window_miss(q, StrictNotEligible);
      if (other_strict_busy(q)) window_miss(q, StrictOtherStrict);
    end
  endfunction

  // DOORBELLS, AT THE WRITE HANDSHAKE
  // Legality is judged from the ports, with the head of the reads whose
  // last beat has been taken.

  function automatic void sq_doorbell(int unsigned q, int unsigned value, bit target_busy);
    int unsigned advance, room;
    if (!sq_mapped[q] || value >= sq_entries[q]) return;
    advance = ring_dist(sq_tail[q], value, sq_entries[q]);
    room = ring_dist(sq_tail[q], sq_head[q], sq_entries[q]);
    room = (room == 0) ? sq_entries[q] - 1 : room - 1;
    if (advance == 0 || advance > room) return;
    if (wrr && strict_sq(q) && !window[q].open) begin
      if (sq_fetch[q] != sq_tail[q]) strict_waiting++;
      else window_open(q, target_busy);
    end
    sq_tail[q] = value;
  endfunction

  function automatic void cq_doorbell(int unsigned q, int unsigned value);
    int unsigned advance;
    if (!cq_mapped[q] || value >= cq_entries[q]) return;
    advance = ring_dist(cq_head[q], value, cq_entries[q]);
    if (advance == 0) return;
    if (advance > ring_dist(cq_head[q], cq_tail[q], cq_entries[q])) begin
      cq_head_lost[q] = 1;
      return;
    end
    cq_head[q] = value;
    cq_freed[q] += advance;
    releases.push_back('{due: cycle + CreditLag, cq: q, count: advance});
  endfunction

  // Delete SQ and Create SQ at the write handshake, for the abort check of
  // the reference model
  function automatic void queue_cmd_taken(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    hnv_fw_queue_cmd_reg_t command;
    if (addr != FwBase + 32'(FwQueueCmd)) return;
    command = merge(queue_cmd, data, strb);
    if (command.qid >= NumQueuesMax) return;
    if (command.op == QopDeleteSq) sq_delete_taken[command.qid] = cycle;
    if (command.op == QopCreateSq) sq_delete_taken[command.qid] = 0;
  endfunction

  function automatic void write_taken(logic [31:0] addr, logic [31:0] data, bit target_busy);
    int unsigned index;
    if (!enabled || addr < 32'(RegDoorbellBase)) return;
    index = (addr - 32'(RegDoorbellBase)) >> 2;
    if (index >= 2 * NumQueuesMax) return;
    if (index[0]) cq_doorbell(index >> 1, data[15:0]);
    else sq_doorbell(index >> 1, data[15:0], target_busy);
  endfunction

  // REGISTER WRITES, AT THE RISE OF BVALID

  function automatic void write_answered(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    hnv_fw_queue_cmd_reg_t command;
    hnv_fw_queue_cfg_reg_t queue_config;
    hnv_cc_t control;
    longint unsigned base;
    case (addr)
      FwBase + 32'(FwQueueBaseLo): queue_base_lo = merge(queue_base_lo, data, strb);
      FwBase + 32'(FwQueueBaseHi): queue_base_hi = merge(queue_base_hi, data, strb);
      FwBase + 32'(FwQueueCfg): queue_cfg = merge(queue_cfg, data, strb);
      FwBase + 32'(FwQueueCmd): begin
        queue_cmd = merge(queue_cmd, data, strb);
        command = queue_cmd;
        queue_config = queue_cfg;
        base = {queue_base_hi, queue_base_lo[31:12], 12'b0};
        if (command.qid < NumQueuesMax)
          case (command.op)
            QopCreateSq:
            sq_create(command.qid, base, int'(queue_config.size) + 1, queue_config.id,
                      queue_config.prio == QprioUrgent);
            QopCreateCq: cq_create(command.qid, base, int'(queue_config.size) + 1);
            QopDeleteSq: sq_stopped[command.qid] = 1;
            QopDeleteCq: cq_delete(command.qid);
            default: ;
          endcase
      end
      32'(RegAqa): aqa = merge(aqa, data, strb);
      32'(RegAsq): asq_lo = merge(asq_lo, data, strb);
      32'(RegAsq) + 4: asq_hi = merge(asq_hi, data, strb);
      32'(RegAcq): acq_lo = merge(acq_lo, data, strb);
      32'(RegAcq) + 4: acq_hi = merge(acq_hi, data, strb);
      32'(RegCc): begin
        cc = merge(cc, data, strb);
        control = cc;
        if (control.en && !enabled) begin
          forget_all();
          wrr = control.ams == AmsWrrUrgent;
          cq_create(0, {acq_hi, acq_lo[31:12], 12'b0}, int'(aqa[27:16]) + 1);
          sq_create(0, {asq_hi, asq_lo[31:12], 12'b0}, int'(aqa[11:0]) + 1, 0, 0);
        end
        if (!control.en && enabled) forget_all();
        enabled = control.en;
      end
      default: ;
    endcase
  endfunction

  // CQ SLOTS RESERVED
  // SQEs read for the SQs of a CQ, less the slots freed by its head
  // doorbells, must stay within entries minus one. The block reserves at the
  // grant, before the read starts, and frees at the head event, after the
  // doorbell's handshake, so this count never exceeds its own. Dropped reads
  // return their slots without a CQE and are not followed here, so a failed
  // SQE read ends the check of its CQ until the CQ is created again.

  function automatic void check_reserved(int unsigned cq);
    longint open;
    if (cq == 0 || cq >= NumQueuesMax || !cq_mapped[cq] || cq_head_lost[cq] || cq_unchecked[cq])
      return;
    open = longint'(cq_sqes[cq]) - longint'(cq_freed[cq]);
    slot_reads_checked++;
    if (slot_reads_checked == 1 || longint'(cq_entries[cq]) - 1 - open < slot_fewest)
      slot_fewest = longint'(cq_entries[cq]) - 1 - open;
    if (open > longint'(cq_entries[cq]) - 1)
      tb_error($sformatf({"CQ %0d: %0d SQEs read for its SQs and not released by a head ",
                          "doorbell, more than its %0d entries less one"}, cq, open,
                         cq_entries[cq]));
  endfunction

  // SQE READS

  function automatic void sqe_read_started(longint unsigned addr, logic [7:0] len);
    int q;
    int unsigned slot, count, cq;
    q = sq_of_page.exists(addr >> 12) ? sq_of_page[addr>>12] : -1;
    if (q >= 0 && window[q].open) window_close(q);
    read_ahead(q);
    if (q < 0) return;
    slot = int'((addr - sq_base[q]) / SqeBytes);
    count = (int'(len) + 1) / 2;
    sq_fetch[q] = (slot + count) % sq_entries[q];
    sq_reads_open[q]++;
    if (q == 0) begin
      admin_sqes += count;
      return;
    end
    cq = sq_cq[q];
    cq_sqes[cq] += count;
    if (sq_urgent[q]) urgent_sqes += count;
    check_reserved(cq);
  endfunction

  function automatic void sqe_beat(bit error, bit last);
    int q;
    if (sqe_taken.size() == 0) return;
    q = sqe_taken[0].q;
    if (q >= 0 && error) sq_stopped[q] = 1;
    if (q > 0 && error && sq_cq[q] < NumQueuesMax && !cq_unchecked[sq_cq[q]]) begin
      cq_unchecked[sq_cq[q]] = 1;
      slot_cqs_unchecked++;
    end
    if (!last) return;
    if (q >= 0) begin
      sq_head[q] = (sq_head[q] + sqe_taken[0].count) % sq_entries[q];
      if (sq_reads_open[q] > 0) sq_reads_open[q]--;
      sq_read_done[q] = cycle;
    end
    void'(sqe_taken.pop_front());
  endfunction

  // CQE WRITES AND HALTS
  // Cycle 0 of a halt is the handshake of the CQE B that failed. The ports
  // show neither when the engine takes the B nor the room in the W order
  // queue, so the rule is checked where BREADY stays high, every AW and W
  // beat is taken when offered and no data write owes W, up to cycle 4.

  function automatic void cqe_aw_started(longint unsigned addr);
    int q;
    int unsigned cycles;
    halt_outcome_e outcome;
    q = cq_of_page.exists(addr >> 12) ? cq_of_page[addr>>12] : -1;
    if (q < 0 || !halt[q].open || cycle == halt[q].zero) return;
    cycles = int'(cycle - halt[q].zero);
    if (cycles <= HaltedCqeAwCycles) begin
      halt[q].late++;
      halt[q].latest = cycles;
      return;
    end
    outcome = halt[q].outcome;
    halt_aw_late[outcome]++;
    if (int'(cycles) > halt_aw_worst[outcome]) halt_aw_worst[outcome] = cycles;
    if (outcome == HaltChecked)
      tb_error($sformatf({"CQE AW of halted CQ %0d at %h starts at cycle %0d, %0d cycles after ",
                          "its failed B at cycle %0d, bound %0d"}, q, addr, cycle, cycles,
                         halt[q].zero, HaltedCqeAwCycles));
  endfunction

  function automatic void cqe_aw_taken(longint unsigned addr);
    int q;
    q = cq_of_page.exists(addr >> 12) ? cq_of_page[addr>>12] : -1;
    cqe_taken.push_back(q);
    if (q >= 0) cq_tail[q] = (int'((addr - cq_base[q]) / CqeBytes) + 1) % cq_entries[q];
  endfunction

  function automatic void cqe_b(bit error);
    int q;
    if (cqe_taken.size() == 0) return;
    q = cqe_taken.pop_front();
    if (q < 0 || !cq_mapped[q]) return;
    if (!error) begin
      frees.push_back('{due: cycle + ContextLag, cq: q, count: 1});
      return;
    end
    if (halt[q].open) return;
    halt[q].open = 1;
    halt[q].zero = cycle;
    halt[q].outcome = HaltChecked;
    halt[q].late = 0;
    halt[q].latest = -1;
  endfunction

  // The outcome is settled in cycle 4, with the AWs started up to then
  function automatic void halt_watch(bit w_owed);
    halt_outcome_e miss, outcome;
    for (int unsigned q = 0; q < NumQueuesMax; q++) begin
      if (!halt[q].open || cycle > halt[q].zero + HaltedCqeAwCycles) continue;
      miss = HaltChecked;
      if (!host_req_i.b_ready) miss = HaltBHeld;
      else if (host_req_i.aw_valid && !host_rsp_i.aw_ready) miss = HaltAwHeld;
      else if (w_owed) miss = HaltWOwed;
      if (halt[q].outcome == HaltChecked) halt[q].outcome = miss;
      if (cycle != halt[q].zero + HaltedCqeAwCycles) continue;
      outcome = halt[q].outcome;
      halt_windows[outcome]++;
      halt_aw_late[outcome] += halt[q].late;
      if (halt[q].latest > halt_aw_worst[outcome]) halt_aw_worst[outcome] = halt[q].latest;
    end
  endfunction

  // SETTLED RETURNS

  function automatic void settle();
    while (releases.size() > 0 && releases[0].due <= cycle) begin
      if (cq_mapped[releases[0].cq]) cq_released[releases[0].cq] += releases[0].count;
      void'(releases.pop_front());
    end
    while (frees.size() > 0 && frees[0].due <= cycle) begin
      if (frees[0].cq == 0) admin_freed++;
      else if (cq_urgent_sqs[frees[0].cq] != 0) urgent_freed++;
      void'(frees.pop_front());
    end
  endfunction

  // MONITOR
  // Within a cycle: returns, then the register port (so that a read that
  // starts in cycle 0 counts), then AR, R, AW, W and B, then the
  // conditions of the open windows.

  always @(posedge clk_i or negedge rst_ni) begin
    bit target_busy, opened, w_owed;
    if (!rst_ni) begin
      forget_all();
      sqe_taken.delete();
      cqe_taken.delete();
      lite_aw_done = 0;
      lite_w_done = 0;
      lite_b_waiting = 0;
      queue_base_lo = '0;
      queue_base_hi = '0;
      queue_cfg = '0;
      queue_cmd = '0;
      aqa = '0;
      asq_lo = '0;
      asq_hi = '0;
      acq_lo = '0;
      acq_hi = '0;
      cc = '0;
      enabled = 0;
      wrr = 0;
      ar_waiting = 0;
      aw_waiting = 0;
      aw_is_data.delete();
      data_w_owed = 0;
      w_ahead = 0;
    end else begin
      settle();

      // register port
      target_busy = reg_req_i.ar_valid || reg_req_i.aw_valid && !reg_rsp_i.aw_ready ||
          reg_req_i.w_valid && !reg_rsp_i.w_ready;
      if (reg_req_i.aw_valid && reg_rsp_i.aw_ready) begin
        lite_aw_addr = reg_req_i.aw_addr;
        lite_aw_done = 1;
      end
      if (reg_req_i.w_valid && reg_rsp_i.w_ready) begin
        lite_w_data = reg_req_i.w_data;
        lite_w_strb = reg_req_i.w_strb;
        lite_w_done = 1;
      end
      opened = lite_aw_done && lite_w_done;
      if (opened) begin
        queue_cmd_taken(lite_aw_addr, lite_w_data, lite_w_strb);
        write_taken(lite_aw_addr, lite_w_data, target_busy);
        lite_aw_done = 0;
        lite_w_done = 0;
      end
      if (reg_rsp_i.b_valid && !lite_b_waiting)
        write_answered(lite_aw_addr, lite_w_data, lite_w_strb);
      lite_b_waiting = reg_rsp_i.b_valid && !reg_req_i.b_ready;

      // host reads
      if (host_req_i.ar_valid && !ar_waiting && host_req_i.ar.id == HostIdSqe)
        sqe_read_started(host_req_i.ar.addr, host_req_i.ar.len);
      if (host_rsp_i.r_valid && host_req_i.r_ready && host_rsp_i.r.id == HostIdSqe)
        sqe_beat(host_rsp_i.r.resp[1], host_rsp_i.r.last);
      if (host_req_i.ar_valid && host_rsp_i.ar_ready && host_req_i.ar.id == HostIdSqe) begin
        int q;
        q = sq_of_page.exists(host_req_i.ar.addr >> 12) ? sq_of_page[host_req_i.ar.addr>>12] : -1;
        sqe_taken.push_back('{q: q, count: (int'(host_req_i.ar.len) + 1) / 2});
      end
      ar_waiting = host_req_i.ar_valid && !host_rsp_i.ar_ready;

      // host writes
      if (host_req_i.aw_valid && !aw_waiting && host_req_i.aw.id == HostIdCqe)
        cqe_aw_started(host_req_i.aw.addr);
      if (host_req_i.aw_valid && host_rsp_i.aw_ready) begin
        if (host_req_i.aw.id == HostIdCqe) cqe_aw_taken(host_req_i.aw.addr);
        if (w_ahead > 0) w_ahead--;
        else begin
          aw_is_data.push_back(host_req_i.aw.id != HostIdCqe);
          if (host_req_i.aw.id != HostIdCqe) data_w_owed++;
        end
      end
      aw_waiting = host_req_i.aw_valid && !host_rsp_i.aw_ready;
      if (host_req_i.w_valid && host_rsp_i.w_ready && host_req_i.w.last) begin
        if (aw_is_data.size() == 0) w_ahead++;
        else if (aw_is_data.pop_front()) data_w_owed--;
      end
      if (host_rsp_i.b_valid && host_req_i.b_ready && host_rsp_i.b.id == HostIdCqe)
        cqe_b(host_rsp_i.b.resp[1]);
      w_owed = data_w_owed != 0 || w_ahead != 0 || host_req_i.w_valid && !host_rsp_i.w_ready;

      // conditions
      window_watch(reg_req_i.ar_valid || reg_req_i.aw_valid || reg_req_i.w_valid);
      halt_watch(w_owed);
    end
  end

  final begin
    $display("Strict SQE reads ahead: %s", strict_summary());
    $display("Halted CQ, last CQE AW after the failed B: %s", halt_summary());
    $display("%s", $sformatf({"CQ slots reserved: %0d SQE reads checked, fewest slots left %s, ",
                              "%0d CQs unchecked after a failed SQE read"}, slot_reads_checked,
                             slot_reads_checked == 0 ? "none" : $sformatf("%0d", slot_fewest),
                             slot_cqs_unchecked));
  end

endmodule
