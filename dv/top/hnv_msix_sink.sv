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
  // block counts a credit a few cycles after its B, so a request covers for
  // certain only credits older than CreditSlack. A younger one may still be
  // counted later and raise one more request, by threshold or by timer, so it
  // stays as a grace credit until a later request has surely covered it.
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
    vec_thr_loose[vector] = vec_thr[vector];
    vec_time_loose[vector] = vec_time[vector];
    vec_cd_loose[vector] = vec_cd[vector];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o <= 1'b0;
      vec_settings_reset();
    end else begin
      if (valid_i && ready_o) begin
        if (vector_i >= HnvDefaultCfg.num_vectors)
          tb_error($sformatf("MSI-X vector %0d out of range", vector_i));
        else take(vector_i);
      end
      ready_o <= chance(msix_ready_pct);
    end
  end

endmodule
