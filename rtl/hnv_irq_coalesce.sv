// Per-vector interrupt coalescing and MSI-X requests.
module hnv_irq_coalesce
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  hnv_ctrl_t               ctrl_i,
    // credits on CQE acknowledgement
    input  logic                    credit_valid_i,
    input  logic         [VecW-1:0] credit_vector_i,
    // vector configuration
    input  logic                    vec_valid_i,
    input  hnv_vec_cfg_t            vec_i,
    // MSI-X requests
    output logic                    msix_valid_o,
    output logic         [VecW-1:0] msix_vector_o,
    input  logic                    msix_ready_i,
    output logic                    idle_o
);

  localparam int unsigned NumVec = Cfg.num_vectors;
  localparam int unsigned VecIdxW = NumVec > 1 ? $clog2(NumVec) : 1;
  localparam int unsigned TickCycles = 48000;  // 100 us at 480 MHz
  localparam int unsigned PrescaleW = $clog2(TickCycles);
  localparam int unsigned CountW = 9;  // holds THR + 1 = 256
  localparam int unsigned TimerW = 8;

  if (NumVec > (1 << VecW)) begin : g_bad_cfg
    $error("hnv_irq_coalesce: more vectors than the vector field holds");
  end

  logic unused_enabled;

  assign unused_enabled = ctrl_i.enabled;

  // SETTINGS
  logic [7:0] threshold_q[NumVec];
  logic [TimerW-1:0] time_q[NumVec];
  logic [NumVec-1:0] no_coalesce_q;

  // COUNTS AND TIMERS
  logic [CountW-1:0] count_q[NumVec];
  logic [TimerW-1:0] timer_q[NumVec];
  logic [PrescaleW-1:0] prescale_q;
  logic tick_q;
  logic [NumVec-1:0] clear_hit;
  logic [NumVec-1:0] credit_hit;
  logic [CountW-1:0] count_kept[NumVec];
  logic [NumVec-1:0] fire;
  logic [NumVec-1:0] cleared_q;  // count cleared by the last handshake

  // REQUEST
  logic pick_valid;
  logic [VecIdxW-1:0] pick_vector;
  logic load;
  logic handshake;
  logic msix_valid_q;
  logic [VecIdxW-1:0] msix_vector_q;

  // VECTOR SETTINGS
  // Settings are kept across a controller disable, so only rst_ni clears them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        threshold_q[v] <= '0;
        time_q[v]      <= '0;
      end
      no_coalesce_q <= '0;
    end else if (vec_valid_i && 32'(vec_i.vector) < NumVec) begin
      threshold_q[vec_i.vector[VecIdxW-1:0]]   <= vec_i.threshold;
      time_q[vec_i.vector[VecIdxW-1:0]]        <= vec_i.time_100us;
      no_coalesce_q[vec_i.vector[VecIdxW-1:0]] <= vec_i.disable_coalescing;
    end
  end

  // PRESCALER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      tick_q     <= 1'b0;
    end else if (ctrl_i.reinit) begin
      prescale_q <= '0;
      tick_q     <= 1'b0;
    end else begin
      tick_q     <= prescale_q == PrescaleW'(TickCycles - 1);
      prescale_q <= prescale_q == PrescaleW'(TickCycles - 1) ? '0 : prescale_q + 1'b1;
    end
  end

  // COUNTS AND TIMERS
  // The handshake clears the count first, so a credit in the same cycle is
  // kept for the next request.
  assign handshake = msix_valid_q && msix_ready_i;

  always_comb begin
    for (int unsigned v = 0; v < NumVec; v++) begin
      clear_hit[v]  = handshake && 32'(msix_vector_q) == v;
      credit_hit[v] = credit_valid_i && 32'(credit_vector_i) == v;
      count_kept[v] = clear_hit[v] ? '0 : count_q[v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        count_q[v] <= '0;
        timer_q[v] <= '0;
      end
    end else if (ctrl_i.reinit) begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        count_q[v] <= '0;
        timer_q[v] <= '0;
      end
    end else begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        if (credit_hit[v] && count_kept[v] != '1) begin
          count_q[v] <= count_kept[v] + 1'b1;
        end else begin
          count_q[v] <= count_kept[v];
        end

        if (clear_hit[v]) begin
          timer_q[v] <= '0;
        end else if (tick_q && count_q[v] != '0 && timer_q[v] != '1) begin
          timer_q[v] <= timer_q[v] + 1'b1;
        end
      end
    end
  end

  // The firing vector of the handshake cycle still shows the cleared count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= '0;
    end else begin
      cleared_q <= '0;
      if (handshake) begin
        cleared_q[msix_vector_q] <= 1'b1;
      end
    end
  end

  // FIRING VECTOR
  always_comb begin
    for (int unsigned v = 0; v < NumVec; v++) begin
      fire[v] = count_q[v] != '0 && (v == 0 || no_coalesce_q[v] ||
          count_q[v] > CountW'(threshold_q[v]) || timer_q[v] >= time_q[v]);
    end
  end

  // The picked vector is checked again here because its request vector is
  // two cycles old.
  hnv_rr_pick #(
      .N         (NumVec),
      .SkipRecent(1'b1)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(ctrl_i.reinit),
      .hold_i (msix_valid_q && !msix_ready_i),
      .req_i  (fire),
      .drop_i (cleared_q),
      .valid_o(pick_valid),
      .index_o(pick_vector)
  );

  // A new request may follow a handshake in the same cycle, but never for the
  // vector whose count that handshake clears.
  assign load = (!msix_valid_q || msix_ready_i) && pick_valid && fire[pick_vector] &&
      !(msix_valid_q && pick_vector == msix_vector_q) && !ctrl_i.stop && !ctrl_i.reinit;

  // MSI-X REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msix_valid_q  <= 1'b0;
      msix_vector_q <= '0;
    end else if (ctrl_i.reinit) begin
      msix_valid_q <= 1'b0;
    end else if (load) begin
      msix_valid_q  <= 1'b1;
      msix_vector_q <= pick_vector;
    end else if (msix_ready_i) begin
      msix_valid_q <= 1'b0;
    end
  end

  assign msix_valid_o  = msix_valid_q;
  assign msix_vector_o = VecW'(msix_vector_q);
  assign idle_o        = !msix_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_valid_i |->
      32'(credit_vector_i) < NumVec);

  a_msix_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msix_valid_o && !msix_ready_i && !ctrl_i.reinit |=> msix_valid_o && $stable(
      msix_vector_o
  ));

  a_msix_credited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> count_q[pick_vector] != '0);

  a_no_request_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.stop |-> !load);

  for (genvar v = 0; v < NumVec; v++) begin : g_vector_checks
    a_timer_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[v] == '0 |-> timer_q[v] == '0);
  end
`endif

endmodule
