// MSI-X request sink standing in for the PCIe controller.
module hnv_msix_sink
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  logic [VecW-1:0] vector_i,
    output logic            ready_o
);

  // An interrupt must follow the B of a CQE that credited its vector. The
  // block counts a credit some cycles after its B, and the specification
  // states no bound for that delay, so a request covers for certain only
  // credits older than CreditSlack. A younger one may still be counted later
  // and raise one more request, by threshold or by timer, so it stays as a
  // grace credit until a later request has surely covered it.
  localparam int unsigned CreditSlack = 64;

  // Earliest cycle in which the vector's timer can have started. It starts
  // at the first credit after the previous handshake, and a credit comes
  // after its B. A grace credit may have been counted just after that
  // handshake, so then only the handshake itself is a safe start.
  function automatic longint unsigned timer_start(int unsigned vector);
    if (vec_grace[vector].size() != 0 || vec_credit[vector].size() == 0)
      return msix_last[vector];
    return (vec_credit[vector][0] > msix_last[vector]) ? vec_credit[vector][0] :
                                                          msix_last[vector];
  endfunction

  // A request that covers no more than THR credits must come from the
  // timer, which cannot have run TIME units before (TIME - 1) x 48,000
  // cycles from its start because its first unit may be short.
  function automatic void check_coalescing(int unsigned vector, int unsigned possible);
    longint unsigned floor, start;
    if (vector == 0 || vec_cd_loose[vector] || vec_time_loose[vector] == 0) return;
    if (possible > vec_thr_loose[vector]) return;
    floor = longint'(vec_time_loose[vector] - 1) * CyclesPer100us;
    start = timer_start(vector);
    if (cycle - start < floor)
      tb_error($sformatf({"MSI-X on vector %0d covers at most %0d CQEs with THR %0d, ",
                          "%0d cycles after its timer could start, timer %0d units"}, vector,
                         possible, vec_thr_loose[vector], cycle - start,
                         vec_time_loose[vector]));
  endfunction

  // A timer request is due by T_timer + N cycles after the timer has run
  // TIME units, and the timer starts at the count of the first credit after
  // the handshake. Only credits whose B came at or after the handshake surely
  // started it, and each may be counted up to CreditSlack cycles after its
  // B. N counts every credit and FwVectorCtrl write that may fall between the
  // earliest expiry and now. The rule holds only while no other vector is due
  // or requesting, and a drain clears the timers.
  localparam int unsigned TimerScan = 131;  // T_timer

  longint unsigned time_high[NumQueuesMax];  // largest TIME since the handshake
  longint unsigned valid_first[NumQueuesMax];  // first valid cycle since the handshake
  longint unsigned valid_last[NumQueuesMax];
  bit              late_reported[NumQueuesMax];

  function automatic int unsigned window_events(longint unsigned from);
    int unsigned count;
    count = 0;
    for (int i = credit_log.size() - 1; i >= 0 && credit_log[i].stamp + CreditSlack >= from; i--)
      count++;
    for (int i = vec_write_log.size() - 1; i >= 0 && vec_write_log[i] + CreditSlack >= from; i--)
      count++;
    return count;
  endfunction

  function automatic void check_timer_late(int unsigned vector);
    longint unsigned first_sure, expiry_low, deadline;
    int unsigned events;
    if (vector == 0 || late_reported[vector] || disable_pending) return;
    if (vec_cd_loose[vector] || vec_time_loose[vector] == 0 || vec_credit[vector].size() == 0)
      return;
    if (valid_first[vector] != 0) return;
    first_sure = vec_credit[vector][0];
    deadline = first_sure + CreditSlack + time_high[vector] * CyclesPer100us + TimerScan;
    if (cycle <= deadline) return;
    expiry_low = msix_last[vector] + longint'(vec_time_loose[vector] - 1) * CyclesPer100us;
    foreach (valid_last[other])
      if (other != vector && valid_last[other] != 0 && valid_last[other] + 4 >= expiry_low) return;
    events = window_events(expiry_low);
    if (cycle <= deadline + events) return;
    late_reported[vector] = 1;
    tb_error($sformatf({"no MSI-X on vector %0d %0d cycles after the B of its first CQE, ",
                        "timer %0d units, T_timer + N allows %0d"}, vector, cycle - first_sure,
                       time_high[vector], deadline + events - first_sure));
  endfunction

  function automatic void take(int unsigned vector);
    int unsigned older, possible;
    longint unsigned stamp;
    possible = vec_grace[vector].size();
    foreach (vec_credit[vector][i]) if (vec_credit[vector][i] < cycle) possible++;
    check_coalescing(vector, possible);
    older = 0;
    while (vec_credit[vector].size() > 0 && vec_credit[vector][0] < cycle) begin
      stamp = vec_credit[vector].pop_front();
      older++;
      if (stamp + CreditSlack >= cycle) vec_grace[vector].push_back(stamp);
    end
    if (older == 0) begin
      if (vec_grace[vector].size() > 0) void'(vec_grace[vector].pop_front());
      else tb_error($sformatf("MSI-X on vector %0d with no acknowledged CQE", vector));
    end
    while (vec_grace[vector].size() > 0 && vec_grace[vector][0] + CreditSlack < cycle)
      void'(vec_grace[vector].pop_front());
    tb_info($sformatf("MSI-X vector %0d covers %0d CQEs", vector, older));
    msix_count[vector]++;
    msix_covered[vector] += older;
    msix_last[vector] = cycle;
    time_high[vector] = vec_time[vector];
    valid_first[vector] = 0;
    late_reported[vector] = 0;
    vec_thr_loose[vector] = vec_thr[vector];
    vec_time_loose[vector] = vec_time[vector];
    vec_cd_loose[vector] = vec_cd[vector];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o <= 1'b0;
      vec_settings_reset();
      foreach (time_high[v]) begin
        time_high[v] = 0;
        valid_first[v] = 0;
        valid_last[v] = 0;
        late_reported[v] = 0;
      end
    end else begin
      if (valid_i && vector_i < HnvDefaultCfg.num_vectors) begin
        if (valid_first[vector_i] == 0) valid_first[vector_i] = cycle;
        valid_last[vector_i] = cycle;
      end
      foreach (time_high[v]) begin
        if (vec_time[v] > time_high[v]) time_high[v] = vec_time[v];
        check_timer_late(v);
      end
      if (valid_i && ready_o) begin
        if (vector_i >= HnvDefaultCfg.num_vectors)
          tb_error($sformatf("MSI-X vector %0d out of range", vector_i));
        else take(vector_i);
      end
      ready_o <= chance(msix_ready_pct);
    end
  end

endmodule
