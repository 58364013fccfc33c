// Per-vector interrupt coalescing and MSI-X requests, with the vector tables in RAM.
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
  localparam int unsigned CountW = 9;  // saturates at 256, above any THR
  localparam int unsigned TickW = 9;  // twice the longest TIME, so the elapsed time never wraps
  localparam int unsigned Lanes = 4;  // vectors checked per scan step
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Rows = (NumVec + Lanes - 1) / Lanes;
  localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
  localparam int unsigned Slots = Rows * Lanes;  // vectors rounded up to whole rows

  if (NumVec > (1 << VecW)) begin : g_bad_cfg
    $error("hnv_irq_coalesce: more vectors than the vector field holds");
  end

  if (NumVec <= Lanes) begin : g_bad_lanes
    $error("hnv_irq_coalesce: the scanner needs more vectors than lanes");
  end

  typedef struct packed {
    logic [7:0] threshold;
    logic       immediate;  // CD set or TIME = 0
  } credit_setting_t;

  typedef struct packed {
    logic [7:0] threshold;
    logic [7:0] time_100us;
    logic       disable_coalescing;
  } scan_setting_t;

  typedef struct packed {
    logic               valid;
    logic [VecIdxW-1:0] vector;
    logic [CountW-1:0]  count;
    logic               first;   // start written with this count
    logic [TickW-1:0]   start;
  } writeback_t;

  logic unused_enabled;

  assign unused_enabled = ctrl_i.enabled;

  // VECTOR FLAGS
  logic [NumVec-1:0] configured_q;  // setting written since rst_ni
  logic [NumVec-1:0] armed_q;  // count above 0
  logic [NumVec-1:0] pending_q;  // request due
  logic [NumVec-1:0] armed_set;
  logic [NumVec-1:0] pending_set;
  logic [NumVec-1:0] clear_hit;
  logic [NumVec-1:0] cleared_q;  // count cleared by the last handshake
  logic [Slots-1:0] configured_slots;
  logic [Slots-1:0] armed_slots;
  logic [NumVec-1:0] scan_set;
  logic [NumVec-1:0] armed_live;

  // SETTINGS
  logic vec_write;
  logic [VecIdxW-1:0] vec_index;
  credit_setting_t vec_credit_setting;
  scan_setting_t vec_scan_setting;

  // TIME BASE
  logic [PrescaleW-1:0] prescale_q;
  logic [TickW-1:0] now_q;

  // CREDIT PIPELINE
  logic [VecIdxW-1:0] credit_index;
  logic credit1_valid_q;
  logic [VecIdxW-1:0] credit1_vector_q;
  logic credit1_configured_q;
  logic [TickW-1:0] credit1_now_q;
  logic credit2_valid_q;
  logic credit2_covered_q;  // covered by a handshake since it arrived
  logic credit_counted;
  logic [VecIdxW-1:0] credit2_vector_q;
  logic credit2_configured_q;
  logic [TickW-1:0] credit2_now_q;
  logic [CountW-1:0] credit_count_rdata;
  credit_setting_t credit_setting_rdata;
  credit_setting_t credit_setting;
  logic credit_armed;
  logic [CountW-1:0] credit_base;
  logic [CountW-1:0] credit_count;
  logic credit_fire;
  writeback_t writeback;
  writeback_t writeback1_q;
  writeback_t writeback2_q;

  // SCANNER
  logic [RowW-1:0] scan_row_q;
  logic [RowW-1:0] scan1_row_q;
  logic [RowW-1:0] scan2_row_q;
  logic [Lanes-1:0] scan_configured;
  logic [Lanes-1:0] scan1_configured_q;
  logic [Lanes-1:0] scan2_configured_q;
  logic [CountW-1:0] scan_count_rdata[Lanes];
  logic [TickW-1:0] scan_start_rdata[Lanes];
  scan_setting_t scan_setting_rdata[Lanes];
  logic [Lanes-1:0] scan_fire;
  logic [VecIdxW-1:0] scan_vector[Lanes];

  // REQUEST
  logic pick_valid;
  logic [VecIdxW-1:0] pick_vector;
  logic load;
  logic handshake;
  logic msix_valid_q;
  logic [VecIdxW-1:0] msix_vector_q;

  // VECTOR SETTINGS
  // The settings live in RAM, which has no reset, so a vector that was never
  // written reads as THR 0, TIME 0 and CD 0 through its configured flag. Settings
  // are kept across a controller disable, so only rst_ni clears the flags.
  assign vec_write = vec_valid_i && 32'(vec_i.vector) < NumVec;
  assign vec_index = vec_i.vector[VecIdxW-1:0];

  assign vec_credit_setting.threshold = vec_i.threshold;
  assign vec_credit_setting.immediate = vec_i.disable_coalescing || vec_i.time_100us == '0;
  assign vec_scan_setting.threshold = vec_i.threshold;
  assign vec_scan_setting.time_100us = vec_i.time_100us;
  assign vec_scan_setting.disable_coalescing = vec_i.disable_coalescing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      configured_q <= '0;
    end else if (vec_write) begin
      configured_q[vec_index] <= 1'b1;
    end
  end

  hnv_ram_1r1w #(
      .Depth         (NumVec),
      .Width         ($bits(credit_setting_t)),
      .AllowCollision(1'b1)
  ) u_credit_setting (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (vec_write),
      .waddr_i(vec_index),
      .wdata_i(vec_credit_setting),
      .re_i   (credit_valid_i),
      .raddr_i(credit_index),
      .rdata_o(credit_setting_rdata)
  );

  // TIME BASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      now_q      <= '0;
    end else if (ctrl_i.reinit) begin
      prescale_q <= '0;
      now_q      <= '0;
    end else if (prescale_q == PrescaleW'(TickCycles - 1)) begin
      prescale_q <= '0;
      now_q      <= now_q + 1'b1;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // CREDIT READ
  assign credit_index = credit_vector_i[VecIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit1_valid_q   <= 1'b0;
      credit2_valid_q   <= 1'b0;
      credit2_covered_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      credit1_valid_q   <= 1'b0;
      credit2_valid_q   <= 1'b0;
      credit2_covered_q <= 1'b0;
    end else begin
      credit1_valid_q   <= credit_valid_i;
      credit2_valid_q   <= credit1_valid_q;
      credit2_covered_q <= clear_hit[credit1_vector_q];
    end
  end

  always_ff @(posedge clk_i) begin
    credit1_vector_q     <= credit_index;
    credit1_configured_q <= configured_q[credit_index];
    credit1_now_q        <= now_q;
    credit2_vector_q     <= credit1_vector_q;
    credit2_configured_q <= credit1_configured_q;
    credit2_now_q        <= credit1_now_q;
  end

  hnv_ram_1r1w #(
      .Depth         (NumVec),
      .Width         (CountW),
      .AllowCollision(1'b1)
  ) u_credit_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (writeback.valid),
      .waddr_i(writeback.vector),
      .wdata_i(writeback.count),
      .re_i   (credit_valid_i),
      .raddr_i(credit_index),
      .rdata_o(credit_count_rdata)
  );

  // CREDIT UPDATE
  // A handshake clears the armed flag instead of the count. The two credits
  // still in the pipeline at the handshake arrived before it, so that request
  // covers them and they are dropped, while the credit of the handshake cycle
  // starts a new count. The count read two cycles ago misses the two
  // writebacks since, so those are forwarded, newest first.
  assign credit_counted = credit2_valid_q && !credit2_covered_q && !clear_hit[credit2_vector_q];
  assign credit_armed   = armed_q[credit2_vector_q];

  always_comb begin
    credit_base = credit_count_rdata;
    if (writeback1_q.valid && writeback1_q.vector == credit2_vector_q) begin
      credit_base = writeback1_q.count;
    end else if (writeback2_q.valid && writeback2_q.vector == credit2_vector_q) begin
      credit_base = writeback2_q.count;
    end
    if (!credit_armed) begin
      credit_base = '0;
    end
  end

  assign credit_count = credit_base[CountW-1] ? credit_base : credit_base + 1'b1;

  always_comb begin
    credit_setting = credit_setting_rdata;
    if (!credit2_configured_q) begin
      credit_setting = '{threshold: '0, immediate: 1'b1};
    end
  end

  assign credit_fire = credit2_vector_q == '0 || credit_setting.immediate ||
      credit_count > CountW'(credit_setting.threshold);

  assign writeback.valid = credit_counted;
  assign writeback.vector = credit2_vector_q;
  assign writeback.count = credit_count;
  assign writeback.first = !credit_armed;
  assign writeback.start = credit2_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback1_q <= '0;
      writeback2_q <= '0;
    end else if (ctrl_i.reinit) begin
      writeback1_q <= '0;
      writeback2_q <= '0;
    end else begin
      writeback1_q <= writeback;
      writeback2_q <= writeback1_q;
    end
  end

  // SCANNER
  // Four lanes read one row of their own banks per cycle, so every vector is
  // checked once in Rows cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_row_q <= '0;
    end else if (ctrl_i.reinit || scan_row_q == RowW'(Rows - 1)) begin
      scan_row_q <= '0;
    end else begin
      scan_row_q <= scan_row_q + 1'b1;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic                       count_write;
    logic                       start_write;
    logic                       setting_write;
    logic          [ TickW-1:0] start;
    logic          [CountW-1:0] count;
    logic          [ TickW-1:0] elapsed;
    scan_setting_t              setting;
    logic                       armed;

    assign scan_vector[lane] = VecIdxW'({scan2_row_q, LaneW'(lane)});
    assign scan_configured[lane] = configured_slots[{scan_row_q, LaneW'(lane)}];

    assign count_write = writeback.valid && writeback.vector[LaneW-1:0] == LaneW'(lane);
    assign start_write = count_write && writeback.first;
    assign setting_write = vec_write && vec_index[LaneW-1:0] == LaneW'(lane);

    hnv_ram_1r1w #(
        .Depth         (Rows),
        .Width         (CountW),
        .AllowCollision(1'b1)
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (count_write),
        .waddr_i(writeback.vector[VecIdxW-1:LaneW]),
        .wdata_i(writeback.count),
        .re_i   (1'b1),
        .raddr_i(scan_row_q),
        .rdata_o(scan_count_rdata[lane])
    );

    hnv_ram_1r1w #(
        .Depth         (Rows),
        .Width         (TickW),
        .AllowCollision(1'b1)
    ) u_start (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (start_write),
        .waddr_i(writeback.vector[VecIdxW-1:LaneW]),
        .wdata_i(writeback.start),
        .re_i   (1'b1),
        .raddr_i(scan_row_q),
        .rdata_o(scan_start_rdata[lane])
    );

    hnv_ram_1r1w #(
        .Depth         (Rows),
        .Width         ($bits(scan_setting_t)),
        .AllowCollision(1'b1)
    ) u_setting (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (setting_write),
        .waddr_i(vec_index[VecIdxW-1:LaneW]),
        .wdata_i(vec_scan_setting),
        .re_i   (1'b1),
        .raddr_i(scan_row_q),
        .rdata_o(scan_setting_rdata[lane])
    );

    // Forward the two writebacks the read missed. The start comes from the
    // newest one that began a count.
    always_comb begin
      count = scan_count_rdata[lane];
      start = scan_start_rdata[lane];
      if (writeback1_q.valid && writeback1_q.vector == scan_vector[lane]) begin
        count = writeback1_q.count;
      end else if (writeback2_q.valid && writeback2_q.vector == scan_vector[lane]) begin
        count = writeback2_q.count;
      end
      if (writeback1_q.valid && writeback1_q.first && writeback1_q.vector == scan_vector[lane]) begin
        start = writeback1_q.start;
      end else if (writeback2_q.valid && writeback2_q.first &&
                   writeback2_q.vector == scan_vector[lane]) begin
        start = writeback2_q.start;
      end
    end

    always_comb begin
      setting = scan_setting_rdata[lane];
      if (!scan2_configured_q[lane]) begin
        setting = '0;
      end
    end

    assign elapsed = now_q - start;
    assign armed = armed_slots[{scan2_row_q, LaneW'(lane)}];

    assign scan_fire[lane] = armed && (scan_vector[lane] == '0 || setting.disable_coalescing ||
        count > CountW'(setting.threshold) || elapsed >= TickW'(setting.time_100us));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan1_row_q        <= '0;
      scan2_row_q        <= '0;
      scan1_configured_q <= '0;
      scan2_configured_q <= '0;
    end else begin
      scan1_row_q        <= scan_row_q;
      scan2_row_q        <= scan1_row_q;
      scan1_configured_q <= scan_configured;
      scan2_configured_q <= scan1_configured_q;
    end
  end

  // The rows past the last vector read as never configured and never armed.
  assign configured_slots = Slots'(configured_q);
  assign armed_live = armed_q & ~clear_hit;
  assign armed_slots = Slots'(armed_live);

  always_comb begin
    for (int unsigned v = 0; v < NumVec; v++) begin
      scan_set[v] = scan2_row_q == RowW'(v / Lanes) && scan_fire[v%Lanes];
    end
  end

  // FLAG UPDATE
  // A set never meets the handshake clear on one vector, because a covered
  // credit is dropped and the scan skips a vector that is being cleared.
  assign handshake = msix_valid_q && msix_ready_i;

  always_comb begin
    clear_hit   = '0;
    armed_set   = '0;
    pending_set = '0;
    if (handshake) begin
      clear_hit[msix_vector_q] = 1'b1;
    end
    if (credit_counted) begin
      armed_set[credit2_vector_q]   = 1'b1;
      pending_set[credit2_vector_q] = credit_fire;
    end
    pending_set = pending_set | scan_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= '0;
      pending_q <= '0;
      cleared_q <= '0;
    end else if (ctrl_i.reinit) begin
      armed_q   <= '0;
      pending_q <= '0;
      cleared_q <= '0;
    end else begin
      armed_q   <= (armed_q & ~clear_hit) | armed_set;
      pending_q <= (pending_q & ~clear_hit) | pending_set;
      cleared_q <= clear_hit & ~pending_set;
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
      .req_i  (pending_q),
      .drop_i (cleared_q),
      .valid_o(pick_valid),
      .index_o(pick_vector)
  );

  // A new request may follow a handshake in the same cycle, but never for the
  // vector whose count that handshake clears.
  assign load = (!msix_valid_q || msix_ready_i) && pick_valid && pending_q[pick_vector] &&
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> armed_q[pick_vector]);

  a_no_request_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.stop |-> !load);

  a_set_apart_from_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((armed_set | pending_set) & clear_hit) == '0);

  a_pending_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q & ~armed_q) == '0);

  a_count_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_counted |-> !$isunknown(
      credit_count
  ));
`endif

endmodule
