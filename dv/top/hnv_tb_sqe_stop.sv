// SQE reads that start after a Delete SQ or a failed SQE read, against their bounds.
module hnv_tb_sqe_stop
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input hnv_lite_req_t reg_req_i,
    input hnv_lite_rsp_t reg_rsp_i,
    input hnv_host_req_t host_req_i,
    input hnv_host_rsp_t host_rsp_i
);

  typedef enum int unsigned {
    HaltNone,
    HaltBeats,     // first error beat taken, last beat not yet
    HaltSettling,  // last beat taken, RREADY low since
    HaltOpen       // cycle 0 known, no refetch yet
  } halt_state_e;

  typedef struct {
    int          q;       // -1 outside every SQ
    int unsigned slot;
    bit          error;
    bit          failed;  // the read that halts its SQ
    bit          stale;   // sized before a halt of its SQ, so it raises no event
  } sqe_read_t;

  typedef struct {
    int unsigned q;
    int unsigned slot;
    int unsigned serial;
  } fetch_error_t;

  // SQ MEMORY
  // Taken from the Create SQ writes and, for the admin SQ, from ASQ and AQA
  // at CC.EN. A deleted SQ keeps its pages until its QID is created again.

  longint unsigned sq_base[NumQueuesMax];
  longint unsigned sq_bytes[NumQueuesMax];
  bit              sq_mapped[NumQueuesMax];
  int              sq_of_page[longint unsigned];

  // DELETE AND HALT WINDOWS

  bit              delete_open[NumQueuesMax];
  longint unsigned delete_zero[NumQueuesMax];
  longint unsigned delete_held[NumQueuesMax];  // held cycles up to cycle 0
  int unsigned     delete_reads[NumQueuesMax];

  halt_state_e     halt_state[NumQueuesMax];
  int unsigned     halt_slot[NumQueuesMax];
  longint unsigned halt_last[NumQueuesMax];    // R handshake of the failed last beat
  longint unsigned halt_zero[NumQueuesMax];
  longint unsigned halt_held[NumQueuesMax];
  int unsigned     halt_reads[NumQueuesMax];
  bit              halt_unchecked[NumQueuesMax];
  int unsigned     halt_serial[NumQueuesMax];  // of its own fetch error event
  int unsigned     halts_waiting[$];           // SQs whose cycle 0 is not known yet

  sqe_read_t       sqe_taken[$];     // SQE reads taken at the port, in R order
  fetch_error_t    fetch_errors[$];  // failed reads whose event firmware has not popped
  int unsigned     next_serial;
  longint unsigned held_cycles;      // cycles with ARVALID high and ARREADY low so far
  bit              ar_waiting;

  // REGISTER PORT

  localparam logic [31:0] FwBase = 32'(RegFwBase);

  logic [31:0]     lite_aw_addr[$], lite_w_data[$], lite_ar_addr[$];  // taken, not yet answered
  logic [3:0]      lite_w_strb[$];
  bit              lite_b_waiting;
  logic [31:0]     queue_base_lo, queue_base_hi, queue_cfg, queue_cmd;
  logic [31:0]     aqa, asq_lo, asq_hi, cc;
  bit              enabled;
  hnv_event_t      head_event;
  bit              head_known;       // FwEvtData read since the last pop

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  // SQ MAP

  function automatic void sq_map(int unsigned q, longint unsigned base, longint unsigned bytes);
    if (sq_mapped[q])
      for (longint unsigned page = sq_base[q] >> 12; page <= (sq_base[q] + sq_bytes[q] - 1) >> 12;
           page++)
        if (sq_of_page.exists(page) && sq_of_page[page] == int'(q)) sq_of_page.delete(page);
    sq_base[q] = base;
    sq_bytes[q] = bytes;
    sq_mapped[q] = 1;
    for (longint unsigned page = base >> 12; page <= (base + bytes - 1) >> 12; page++)
      sq_of_page[page] = int'(q);
  endfunction

  function automatic void halt_forget(int unsigned q);
    foreach (halts_waiting[i])
      if (halts_waiting[i] == q) begin
        halts_waiting.delete(i);
        break;
      end
    halt_state[q] = HaltNone;
  endfunction

  // A new SQ of this QID ends both windows of the old one
  function automatic void sq_created(int unsigned q, longint unsigned base,
                                     longint unsigned bytes);
    sq_map(q, base, bytes);
    delete_open[q] = 0;
    halt_forget(q);
  endfunction

  function automatic void sq_deleted(int unsigned q);
    delete_open[q] = 1;
    delete_zero[q] = cycle;
    delete_held[q] = held_cycles;
    delete_reads[q] = 0;
    bound_deletes++;
  endfunction

  // LATE READS

  function automatic void late_note(bit halt, int unsigned q, int unsigned slot,
                                    int unsigned index, longint unsigned zero,
                                    longint unsigned held, bit checked);
    longint unsigned cycles;
    cycles = cycle - zero - held;
    if (late_log_on)
      late_log.push_back('{halt: halt, q: q, slot: slot, index: index, cycles: cycles, held: held,
                           checked: checked});
    if (!checked) begin
      bound_unchecked_reads++;
      return;
    end
    if (halt) begin
      bound_halt_late++;
      if (int'(cycles) > bound_halt_cycles) bound_halt_cycles = int'(cycles);
      if (int'(index) > bound_halt_reads) bound_halt_reads = int'(index);
      if (cycles > HaltReadCycles)
        tb_error($sformatf({"SQE read of halted SQ %0d at slot %0d starts %0d cycles after ",
                            "cycle %0d with %0d held, N_halt is %0d"}, q, slot, cycle - zero,
                           zero, held, HaltReadCycles));
      if (index > HaltReads)
        tb_error($sformatf("SQE read %0d of halted SQ %0d after cycle %0d, K_halt is %0d", index,
                           q, zero, HaltReads));
    end else begin
      bound_delete_late++;
      if (int'(cycles) > bound_delete_cycles) bound_delete_cycles = int'(cycles);
      if (int'(index) > bound_delete_reads) bound_delete_reads = int'(index);
      if (cycles > DeleteReadCycles)
        tb_error($sformatf({"SQE read of deleted SQ %0d at slot %0d starts %0d cycles after ",
                            "cycle %0d with %0d held, N_delete is %0d"}, q, slot, cycle - zero,
                           zero, held, DeleteReadCycles));
      if (index > DeleteReads)
        tb_error($sformatf("SQE read %0d of deleted SQ %0d after cycle %0d, K_delete is %0d",
                           index, q, zero, DeleteReads));
    end
  endfunction

  function automatic void read_started(longint unsigned addr);
    int q;
    int unsigned slot;
    if (!sq_of_page.exists(addr >> 12)) return;
    q = sq_of_page[addr>>12];
    slot = int'((addr - sq_base[q]) / SqeBytes);

    if (delete_open[q] && cycle > delete_zero[q]) begin
      delete_reads[q]++;
      late_note(0, q, slot, delete_reads[q], delete_zero[q], held_cycles - delete_held[q], 1);
    end

    if (halt_state[q] == HaltOpen && cycle > halt_zero[q]) begin
      if (slot == halt_slot[q]) begin
        halt_state[q] = HaltNone;
        bound_refetches++;
      end else begin
        halt_reads[q]++;
        late_note(1, q, slot, halt_reads[q], halt_zero[q], held_cycles - halt_held[q],
                  !halt_unchecked[q]);
      end
    end
  endfunction

  // HALTS
  // The halt bounds hold while fewer than four other failed reads have an
  // event in the queue, from the failed read's first error beat to the
  // cycle after cycle 0. Elsewhere the halt is counted and not checked.

  function automatic int unsigned other_events(int unsigned q);
    int unsigned count;
    count = 0;
    foreach (fetch_errors[i])
      if (!(fetch_errors[i].q == q && fetch_errors[i].serial == halt_serial[q])) count++;
    return count;
  endfunction

  function automatic void event_room(int unsigned q);
    if (other_events(q) >= FetchErrorEvents && !halt_unchecked[q]) begin
      halt_unchecked[q] = 1;
      bound_halts_unchecked++;
    end
  endfunction

  function automatic void halt_begin(int unsigned q, int unsigned slot);
    halt_state[q] = HaltBeats;
    halt_slot[q] = slot;
    halt_unchecked[q] = 0;
    halt_serial[q] = next_serial;
    event_room(q);
    fetch_errors.push_back('{q: q, slot: slot, serial: next_serial});
    next_serial++;
    halts_waiting.push_back(q);
    foreach (sqe_taken[i]) if (sqe_taken[i].q == int'(q)) sqe_taken[i].stale = 1;
    bound_halts++;
  endfunction

  // Cycle 0 is the last cycle before RREADY is high again
  function automatic void halts_settle();
    for (int i = halts_waiting.size() - 1; i >= 0; i--) begin
      int unsigned q;
      q = halts_waiting[i];
      event_room(q);
      if (halt_state[q] != HaltSettling || halt_last[q] >= cycle || !host_req_i.r_ready) continue;
      halt_zero[q] = cycle - 1;
      halt_held[q] = held_cycles;
      halt_reads[q] = 0;
      halt_state[q] = HaltOpen;
      if (halt_zero[q] != halt_last[q]) begin
        bound_halts_moved++;
        bound_halt_moves.push_back(halt_zero[q] - halt_last[q]);
      end
      halts_waiting.delete(i);
    end
  endfunction

  function automatic void sqe_beat(bit error, bit last);
    if (sqe_taken.size() == 0) return;
    if (error && !sqe_taken[0].error) begin
      sqe_taken[0].error = 1;
      if (sqe_taken[0].q >= 0 && !sqe_taken[0].stale && halt_state[sqe_taken[0].q] == HaltNone)
          begin
        sqe_taken[0].failed = 1;
        halt_begin(sqe_taken[0].q, sqe_taken[0].slot);
      end
    end
    if (!last) return;
    if (sqe_taken[0].failed) begin
      halt_state[sqe_taken[0].q] = HaltSettling;
      halt_last[sqe_taken[0].q] = cycle;
    end
    void'(sqe_taken.pop_front());
  endfunction

  // FIRMWARE EVENTS
  // Firmware reads the head event before it pops it, so the popped event
  // is the one read last

  function automatic void event_read(hnv_event_t value);
    head_event = value;
    head_known = 1;
    if (value.code != EvtSqeFetchError) return;
    if (fetch_errors.size() == 0)
      tb_error($sformatf("EvtSqeFetchError %h with no failed SQE read at the host", value.arg));
    else if (value.arg != {8'(fetch_errors[0].q), 4'b0, 12'(fetch_errors[0].slot)})
      tb_error($sformatf("EvtSqeFetchError %h, the next failed read was SQ %0d slot %0d",
                         value.arg, fetch_errors[0].q, fetch_errors[0].slot));
  endfunction

  function automatic void event_popped();
    if (head_known && head_event.code == EvtSqeFetchError && fetch_errors.size() > 0)
      void'(fetch_errors.pop_front());
    head_known = 0;
  endfunction

  // REGISTER WRITES, AT THE RISE OF BVALID

  function automatic void write_answered(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    hnv_fw_queue_cmd_reg_t command;
    hnv_fw_queue_cfg_reg_t queue_config;
    hnv_cc_t control;
    case (addr)
      FwBase + 32'(FwQueueBaseLo): queue_base_lo = merge(queue_base_lo, data, strb);
      FwBase + 32'(FwQueueBaseHi): queue_base_hi = merge(queue_base_hi, data, strb);
      FwBase + 32'(FwQueueCfg): queue_cfg = merge(queue_cfg, data, strb);
      FwBase + 32'(FwQueueCmd): begin
        queue_cmd = merge(queue_cmd, data, strb);
        command = queue_cmd;
        queue_config = queue_cfg;
        if (command.qid < NumQueuesMax && command.op == QopCreateSq)
          sq_created(command.qid, {queue_base_hi, queue_base_lo[31:12], 12'b0},
                     (longint'(queue_config.size) + 1) * SqeBytes);
        if (command.qid < NumQueuesMax && command.op == QopDeleteSq) sq_deleted(command.qid);
      end
      FwBase + 32'(FwEvtPop): event_popped();
      32'(RegAqa): aqa = merge(aqa, data, strb);
      32'(RegAsq): asq_lo = merge(asq_lo, data, strb);
      32'(RegAsq) + 4: asq_hi = merge(asq_hi, data, strb);
      32'(RegCc): begin
        cc = merge(cc, data, strb);
        control = cc;
        if (control.en && !enabled)
          sq_created(0, {asq_hi, asq_lo[31:12], 12'b0}, (longint'(aqa[11:0]) + 1) * SqeBytes);
        enabled = control.en;
      end
      default: ;
    endcase
  endfunction

  // MONITOR
  // Within a cycle: event room and cycle 0 first, then the read that
  // starts, then R beats and the AR handshake, then the held count and the
  // register port. A read in the cycle of BVALID is not after cycle 0.

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_of_page.delete();
      foreach (sq_mapped[q]) begin
        sq_mapped[q] = 0;
        delete_open[q] = 0;
        halt_state[q] = HaltNone;
      end
      halts_waiting.delete();
      sqe_taken.delete();
      fetch_errors.delete();
      held_cycles = 0;
      ar_waiting = 0;
      lite_b_waiting = 0;
      lite_aw_addr.delete();
      lite_w_data.delete();
      lite_w_strb.delete();
      lite_ar_addr.delete();
      queue_base_lo = '0;
      queue_base_hi = '0;
      queue_cfg = '0;
      queue_cmd = '0;
      aqa = '0;
      asq_lo = '0;
      asq_hi = '0;
      cc = '0;
      enabled = 0;
      head_known = 0;
    end else begin
      halts_settle();

      if (host_req_i.ar_valid && !ar_waiting && host_req_i.ar.id == HostIdSqe)
        read_started(host_req_i.ar.addr);

      if (host_rsp_i.r_valid && host_req_i.r_ready && host_rsp_i.r.id == HostIdSqe)
        sqe_beat(host_rsp_i.r.resp[1], host_rsp_i.r.last);

      if (host_req_i.ar_valid && host_rsp_i.ar_ready && host_req_i.ar.id == HostIdSqe) begin
        sqe_read_t taken;
        taken = '{q: -1, slot: 0, error: 0, failed: 0, stale: 0};
        if (sq_of_page.exists(host_req_i.ar.addr >> 12)) begin
          taken.q = sq_of_page[host_req_i.ar.addr>>12];
          taken.slot = int'((host_req_i.ar.addr - sq_base[taken.q]) / SqeBytes);
          taken.stale = halt_state[taken.q] != HaltNone;
        end
        sqe_taken.push_back(taken);
      end

      if (host_req_i.ar_valid && !host_rsp_i.ar_ready) held_cycles++;
      ar_waiting = host_req_i.ar_valid && !host_rsp_i.ar_ready;

      // A master may keep several accesses open, so B and R are matched to
      // the oldest taken write and read
      if (reg_req_i.aw_valid && reg_rsp_i.aw_ready) lite_aw_addr.push_back(reg_req_i.aw_addr);
      if (reg_req_i.w_valid && reg_rsp_i.w_ready) begin
        lite_w_data.push_back(reg_req_i.w_data);
        lite_w_strb.push_back(reg_req_i.w_strb);
      end
      if (reg_req_i.ar_valid && reg_rsp_i.ar_ready) lite_ar_addr.push_back(reg_req_i.ar_addr);
      if (reg_rsp_i.r_valid && reg_req_i.r_ready && lite_ar_addr.size() > 0)
        if (lite_ar_addr.pop_front() == FwBase + 32'(FwEvtData)) event_read(reg_rsp_i.r_data);
      if (reg_rsp_i.b_valid && !lite_b_waiting && lite_aw_addr.size() > 0 &&
          lite_w_data.size() > 0)
        write_answered(lite_aw_addr.pop_front(), lite_w_data.pop_front(), lite_w_strb.pop_front());
      lite_b_waiting = reg_rsp_i.b_valid && !reg_req_i.b_ready;
    end
  end

  final begin
    $display("%s", $sformatf({"SQE read bounds: N_delete worst %s of %0d, K_delete worst %s of ",
                              "%0d (%0d reads after %0d deletions), N_halt worst %s of %0d, ",
                              "K_halt worst %s of %0d (%0d reads after %0d halts, %0d refetches, ",
                              "cycle 0 moved by low RREADY in %0d), %0d halts not checked for ",
                              "four other EvtSqeFetchError events not popped, with %0d reads"},
                             figure(bound_delete_cycles), DeleteReadCycles,
                             figure(bound_delete_reads), DeleteReads, bound_delete_late,
                             bound_deletes, figure(bound_halt_cycles), HaltReadCycles,
                             figure(bound_halt_reads), HaltReads, bound_halt_late, bound_halts,
                             bound_refetches, bound_halts_moved, bound_halts_unchecked,
                             bound_unchecked_reads));
  end

  function automatic string figure(int value);
    return value < 0 ? "none" : $sformatf("%0d", value);
  endfunction

endmodule
