// MSI-X request sink standing in for the PCIe controller.
module hnv_msix_sink
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
  import hnv_ref_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  logic [VecW-1:0] vector_i,
    output logic            ready_o
);

  // COALESCER BOUNDS
  // A CQE B handshake at the host port in cycle b is counted by the
  // coalescer in cycle b + CreditDelay: one cycle in the host port's B
  // register slice and one in the completion engine. A handshake in cycle h
  // covers the credits counted before h, and a credit counted in h starts
  // the next count.

  localparam int unsigned CreditDelay = 2;
  localparam int unsigned TimerScan = 131;  // T_timer
  localparam int unsigned DueBound = 8;  // T_due

  longint unsigned released;  // first cycle out of reset, the prescaler start
  bit              phase_known;  // cleared by a drain, which restarts the prescaler unseen
  longint unsigned time_high[NumQueuesMax];  // largest TIME since the handshake
  longint unsigned valid_first[NumQueuesMax];  // first valid cycle since the handshake
  longint unsigned valid_last[NumQueuesMax];
  bit              late_reported[NumQueuesMax];
  longint unsigned due_from[NumQueuesMax];  // cycle the vector became due, 0 while not due
  int unsigned     due_wait[NumQueuesMax];  // free port cycles since due_from
  int unsigned     handshake_thr[NumQueuesMax];  // settings at the last handshake or reset
  int unsigned     handshake_time[NumQueuesMax];
  bit              handshake_cd[NumQueuesMax];
  tb_random        stream = new("msix sink");

  function automatic longint unsigned credit_cycle(longint unsigned stamp);
    return stamp + CreditDelay;
  endfunction

  // PRESCALER EXPIRY
  // Ticks fall at released + k x 48,000 (k from 1), a cycle either way. The
  // earliest expiry counts a tick in the start cycle and the latest does not.
  // Without a known phase the first unit may be anything up to 48,000 cycles.

  function automatic longint unsigned first_tick(longint unsigned after);
    longint k;
    k = (longint'(after) - longint'(released) + CyclesPer100us - 1) / CyclesPer100us;
    if (k < 1) k = 1;
    return released + k * CyclesPer100us;
  endfunction

  function automatic longint unsigned expiry_low(longint unsigned start, int unsigned ticks);
    longint unsigned low;
    if (!phase_known) return start + longint'(ticks - 1) * CyclesPer100us - 2;
    low = first_tick(start - 1) - 1 + longint'(ticks - 1) * CyclesPer100us;
    return (low < start) ? start : low;
  endfunction

  function automatic longint unsigned expiry_high(longint unsigned start, int unsigned ticks);
    if (!phase_known) return start + longint'(ticks) * CyclesPer100us + 2;
    return first_tick(start + 2) + 1 + longint'(ticks - 1) * CyclesPer100us;
  endfunction

  // TIMER FLOOR
  // A request that rose with at most THR credits counted must come from the
  // timer, so it cannot be valid before the earliest expiry counted from the
  // first credit after the previous handshake. A credit in the cycle of a
  // FwVectorCtrl write may raise a request at once, so a write since the
  // handshake lifts the check.

  function automatic void check_coalescing(int unsigned vector);
    longint unsigned rise, start, floor;
    int unsigned possible;
    if (vector == 0 || vec_cd_loose[vector] || vec_time_loose[vector] == 0) return;
    if (vec_credit[vector].size() == 0) return;
    foreach (vec_write_log[i]) if (vec_write_log[i] >= msix_last[vector]) return;
    rise = valid_first[vector];
    possible = 0;
    foreach (vec_credit[vector][i]) if (credit_cycle(vec_credit[vector][i]) < rise) possible++;
    if (possible > vec_thr_loose[vector]) return;
    start = credit_cycle(vec_credit[vector][0]);
    floor = expiry_low(start, vec_time_loose[vector]);
    if (rise < floor)
      tb_error($sformatf({"MSI-X on vector %0d rose with %0d CQEs counted and THR %0d, ",
                          "%0d cycles after its timer started, earliest expiry after %0d, ",
                          "timer %0d units"}, vector, possible, vec_thr_loose[vector],
                         rise - start, floor - start, vec_time_loose[vector]));
  endfunction

  // TIMER DEADLINE
  // A timer request is valid by T_timer + N cycles after the latest expiry.
  // N counts the credits on vectors 1 to 128 and the FwVectorCtrl writes from
  // the earliest expiry on, plus one when an earlier write may still wait for
  // the table. The rule holds only while no other vector requests, and a
  // drain clears the timers.

  function automatic int unsigned window_events(longint unsigned from);
    int unsigned count, run;
    longint unsigned write_before;
    count = 0;
    for (int i = credit_log.size() - 1; i >= 0 && credit_cycle(credit_log[i].stamp) >= from; i--)
      count++;
    write_before = 0;
    for (int i = vec_write_log.size() - 1; i >= 0; i--) begin
      if (vec_write_log[i] >= from) count++;
      else begin
        write_before = vec_write_log[i];
        break;
      end
    end

    // a write waits while every cycle brings a credit
    if (write_before != 0) begin
      run = 0;
      foreach (credit_log[i]) begin
        if (credit_cycle(credit_log[i].stamp) >= write_before &&
            credit_cycle(credit_log[i].stamp) < from)
          run++;
      end
      if (run >= from - write_before) count++;
    end
    return count;
  endfunction

  function automatic void check_timer_late(int unsigned vector);
    longint unsigned start, low, deadline;
    int unsigned events;
    if (vector == 0 || late_reported[vector] || disable_pending) return;
    if (vec_cd_loose[vector] || vec_time_loose[vector] == 0 || vec_credit[vector].size() == 0)
      return;
    if (valid_first[vector] != 0) return;
    start = credit_cycle(vec_credit[vector][0]);
    if (start < msix_last[vector]) return;
    deadline = expiry_high(start, int'(time_high[vector])) + TimerScan;
    if (cycle <= deadline) return;
    low = expiry_low(start, vec_time_loose[vector]);
    foreach (valid_last[other]) if (other != vector && valid_last[other] >= low) return;
    events = window_events(low);
    if (cycle <= deadline + events) return;
    late_reported[vector] = 1;
    tb_error($sformatf({"no MSI-X on vector %0d %0d cycles after its first credit, ",
                        "timer %0d units, T_timer + N allows %0d"}, vector, cycle - start,
                       time_high[vector], deadline + events - start));
  endfunction

  // DUE DEADLINE
  // While a vector's settings have not changed since its handshake, a credit
  // that makes it due (count above THR, CD set, TIME = 0 or vector 0) raises
  // its request within T_due cycles in which no other request is valid. The
  // cycle of the request is one of them, and a request that has not come by
  // the T_due-th free cycle is late. Vector 0 ignores its settings.

  // The count belongs to one due cycle. A drain or a reset can drop the
  // credits without a handshake, so the count restarts whenever the vector
  // stops being due or becomes due in another cycle.

  function automatic void check_due(int unsigned vector);
    longint unsigned due;
    int unsigned index;
    bit settled;
    settled = vector == 0 ||
        (vec_thr[vector] == handshake_thr[vector] && vec_thr_loose[vector] == vec_thr[vector] &&
         vec_time[vector] == handshake_time[vector] &&
         vec_time_loose[vector] == vec_time[vector] && vec_cd[vector] == handshake_cd[vector] &&
         vec_cd_loose[vector] == vec_cd[vector]);
    index = (vector == 0 || vec_cd[vector] || vec_time[vector] == 0) ? 0 : vec_thr[vector];
    if (disable_pending || valid_first[vector] != 0 || !settled ||
        vec_credit[vector].size() <= index) begin
      due_from[vector] = 0;
      due_wait[vector] = 0;
      return;
    end

    due = credit_cycle(vec_credit[vector][index]);
    if (due < msix_last[vector]) due = msix_last[vector];
    if (due != due_from[vector]) begin
      due_from[vector] = due;
      due_wait[vector] = 0;
    end
    if (cycle <= due) return;

    if (!(valid_i && vector_i != vector)) due_wait[vector]++;
    if (due_wait[vector] == DueBound)
      tb_error($sformatf({"no MSI-X on vector %0d %0d cycles after it became due, ",
                          "%0d free cycles, T_due %0d"}, vector, cycle - due, due_wait[vector],
                         DueBound));
  endfunction

  // REQUEST RISE
  // A request is made when its valid rises, so a CQE must be counted by
  // then. The handshake may come much later while ready is low.

  function automatic void check_rise(int unsigned vector);
    if (vec_credit[vector].size() == 0 || credit_cycle(vec_credit[vector][0]) >= cycle)
      tb_error($sformatf("MSI-X on vector %0d raised with no CQE counted before it", vector));
    msix_rises_checked++;
  endfunction

  // HANDSHAKE

  function automatic void take(int unsigned vector);
    int unsigned covered;
    check_coalescing(vector);
    covered = 0;
    while (vec_credit[vector].size() > 0 && credit_cycle(vec_credit[vector][0]) < cycle) begin
      void'(vec_credit[vector].pop_front());
      covered++;
    end
    if (covered == 0)
      tb_error($sformatf("MSI-X on vector %0d with no CQE counted before it", vector));
    tb_info($sformatf("MSI-X vector %0d covers %0d CQEs", vector, covered));
    msix_count[vector]++;
    msix_covered[vector] += covered;
    msix_last[vector] = cycle;
    time_high[vector] = vec_time[vector];
    valid_first[vector] = 0;
    late_reported[vector] = 0;
    due_from[vector] = 0;
    due_wait[vector] = 0;
    vec_thr_loose[vector] = vec_thr[vector];
    vec_time_loose[vector] = vec_time[vector];
    vec_cd_loose[vector] = vec_cd[vector];
    handshake_thr[vector] = vec_thr[vector];
    handshake_time[vector] = vec_time[vector];
    handshake_cd[vector] = vec_cd[vector];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o <= 1'b0;
      released = 0;
      phase_known = 0;
      vec_settings_reset();
      foreach (time_high[v]) begin
        time_high[v] = 0;
        valid_first[v] = 0;
        valid_last[v] = 0;
        late_reported[v] = 0;
        due_from[v] = 0;
        due_wait[v] = 0;
        handshake_thr[v] = 0;
        handshake_time[v] = 0;
        handshake_cd[v] = 0;
      end
    end else begin
      if (released == 0) begin
        released = cycle;
        phase_known = 1;
      end
      if (disable_pending) phase_known = 0;
      if (valid_i && vector_i < HnvDefaultCfg.num_vectors) begin
        if (valid_first[vector_i] == 0) begin
          valid_first[vector_i] = cycle;
          check_rise(vector_i);
        end
        valid_last[vector_i] = cycle;
      end
      foreach (time_high[v]) begin
        if (vec_time[v] > time_high[v]) time_high[v] = vec_time[v];
        if (v < HnvDefaultCfg.num_vectors) begin
          check_timer_late(v);
          check_due(v);
        end
      end
      if (valid_i && ready_o) begin
        if (vector_i >= HnvDefaultCfg.num_vectors)
          tb_error($sformatf("MSI-X vector %0d out of range", vector_i));
        else take(vector_i);
      end
      ready_o <= stream.chance(msix_ready_pct);
    end
  end

endmodule
