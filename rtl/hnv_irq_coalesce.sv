// Per-vector interrupt coalescing and MSI-X requests, with each vector's state in one RAM word.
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
  localparam int unsigned Words = NumVec - 1;  // vector 0 fires on every credit and has no word
  localparam int unsigned AddrW = Words > 1 ? $clog2(Words) : 1;
  localparam int unsigned TickCycles = 48000;  // 100 us at 480 MHz
  localparam int unsigned PrescaleW = $clog2(TickCycles);
  localparam int unsigned CountW = 9;  // saturates at 256, above any THR
  localparam int unsigned TickW = 9;  // twice the longest TIME, so the elapsed time never wraps

  if (NumVec > (1 << VecW)) begin : g_bad_cfg
    $error("hnv_irq_coalesce: more vectors than the vector field holds");
  end

  if (NumVec < 3) begin : g_bad_words
    $error("hnv_irq_coalesce: the vector table needs two vectors besides vector 0");
  end

  typedef struct packed {
    logic [7:0] threshold;
    logic [7:0] time_100us;
    logic       immediate;   // CD set or TIME = 0
  } setting_t;

  typedef struct packed {
    logic [CountW-1:0] count;
    logic [TickW-1:0]  start;
    setting_t          setting;
  } vector_word_t;

  typedef enum logic [1:0] {
    PortScan,
    PortCredit,
    PortConfig
  } port_op_e;

  typedef struct packed {
    port_op_e         op;
    logic [AddrW-1:0] address;
    setting_t         setting;  // of a configuration write
  } port_stage_t;

  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] address;
    vector_word_t     word;
  } writeback_t;

  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] address;
    setting_t         setting;
  } config_t;

  localparam setting_t DefaultSetting = '{threshold: '0, time_100us: '0, immediate: 1'b1};

  logic unused_enabled;

  assign unused_enabled = ctrl_i.enabled;

  // VECTOR FLAGS
  logic [NumVec-1:0] armed_q;  // count above 0
  logic [NumVec-1:0] pending_q;  // request due
  logic [NumVec-1:0] cleared_q;  // count cleared by the last handshake
  logic [NumVec-1:0] clear_hit;
  logic [NumVec-1:0] armed_live;
  logic [Words-1:0] word_armed;  // armed_live of the vectors with a word
  logic [NumVec-1:0] armed_set;
  logic [NumVec-1:0] pending_set;
  logic [Words-1:0] configured_q;  // word holds a written setting

  // CONFIGURATION
  logic vec_write;
  logic [VecIdxW-1:0] vec_index;
  setting_t vec_setting;
  config_t config_q;  // newest write, until its word is written
  logic config_issued_q;
  logic config_force;
  logic config_hit;
  logic config_retire;

  // TIME BASE
  logic [PrescaleW-1:0] prescale_q;
  logic [TickW-1:0] now_q;

  // PORT ISSUE
  logic [VecIdxW-1:0] credit_index;
  logic credit_read;
  logic config_read;
  logic scan_read;
  logic [AddrW-1:0] scan_address_q;
  port_stage_t port_issue;
  port_stage_t port1_q;
  port_stage_t port2_q;
  vector_word_t word_rdata;

  // CREDIT PIPELINE
  logic credit1_valid_q;
  logic credit1_displaced_q;
  logic [VecIdxW-1:0] credit1_vector_q;
  logic [TickW-1:0] credit1_now_q;
  logic credit2_valid_q;
  logic credit2_displaced_q;  // lost the port to a configuration write
  logic credit2_covered_q;  // covered by a handshake since it arrived
  logic [VecIdxW-1:0] credit2_vector_q;
  logic [TickW-1:0] credit2_now_q;

  // STAGE 2
  logic [VecIdxW-1:0] port_vector;
  vector_word_t word;
  setting_t setting;
  logic [TickW-1:0] elapsed;
  logic port_fire;
  logic credit_counted;
  logic credit_armed;
  logic [CountW-1:0] credit_base;
  logic [CountW-1:0] credit_count;
  logic credit_fire;
  writeback_t writeback;
  writeback_t writeback1_q;
  writeback_t writeback2_q;

  // REQUEST
  logic pick_valid;
  logic [VecIdxW-1:0] pick_vector;
  logic load;
  logic handshake;
  logic msix_valid_q;
  logic [VecIdxW-1:0] msix_vector_q;

  // CONFIGURATION
  // A write waits in config_q until its word is written, and stage 2 takes
  // the setting from there meanwhile. Settings are kept across a controller
  // disable, so only rst_ni clears them.
  assign vec_write = vec_valid_i && 32'(vec_i.vector) < NumVec && vec_i.vector != '0;
  assign vec_index = vec_i.vector[VecIdxW-1:0];

  assign vec_setting.threshold = vec_i.threshold;
  assign vec_setting.time_100us = vec_i.time_100us;
  assign vec_setting.immediate = vec_i.disable_coalescing || vec_i.time_100us == '0;

  // An older write to the same word still in stage 1 would overwrite this
  // setting with its own, so config_q is kept for it to pick up.
  assign config_hit = config_q.valid && config_q.address == port2_q.address;
  assign config_retire = config_hit && writeback.valid &&
      !(port1_q.op == PortConfig && port1_q.address == config_q.address);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q        <= '0;
      config_issued_q <= 1'b0;
    end else if (vec_write) begin
      config_q.valid   <= 1'b1;
      config_q.address <= AddrW'(vec_index - 1'b1);
      config_q.setting <= vec_setting;
      config_issued_q  <= 1'b0;
    end else begin
      if (config_retire) begin
        config_q.valid <= 1'b0;
      end
      if (config_read) begin
        config_issued_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      configured_q <= '0;
    end else if (writeback.valid) begin
      configured_q[writeback.address] <= configured_q[writeback.address] ||
          port2_q.op == PortConfig || config_hit;
    end
  end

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

  // PORT ISSUE
  // Credits read first, then a waiting write, then the scan. A write that
  // would be replaced by the next one before it was read takes the port
  // from the credit of that cycle, which then raises a request uncounted.
  assign credit_index = credit_vector_i[VecIdxW-1:0];
  assign config_force = vec_write && config_q.valid && !config_issued_q;
  assign credit_read = credit_valid_i && credit_index != '0 && !config_force;
  assign config_read = config_q.valid && !config_issued_q && !credit_read;
  assign scan_read = !credit_read && !config_read;

  always_comb begin
    port_issue.op      = PortScan;
    port_issue.address = scan_address_q;
    port_issue.setting = config_q.setting;
    if (credit_read) begin
      port_issue.op      = PortCredit;
      port_issue.address = AddrW'(credit_index - 1'b1);
    end else if (config_read) begin
      port_issue.op      = PortConfig;
      port_issue.address = config_q.address;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_address_q <= '0;
    end else if (scan_read) begin
      scan_address_q <= scan_address_q == AddrW'(Words - 1) ? '0 : scan_address_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port1_q <= '0;
      port2_q <= '0;
    end else begin
      port1_q <= port_issue;
      port2_q <= port1_q;
    end
  end

  hnv_ram_1r1w #(
      .Depth         (Words),
      .Width         ($bits(vector_word_t)),
      .AllowCollision(1'b1)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (writeback.valid),
      .waddr_i(writeback.address),
      .wdata_i(writeback.word),
      .re_i   (1'b1),
      .raddr_i(port_issue.address),
      .rdata_o(word_rdata)
  );

  // CREDIT PIPELINE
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
    credit1_vector_q    <= credit_index;
    credit1_displaced_q <= credit_index != '0 && config_force;
    credit1_now_q       <= now_q;
    credit2_vector_q    <= credit1_vector_q;
    credit2_displaced_q <= credit1_displaced_q;
    credit2_now_q       <= credit1_now_q;
  end

  // STAGE 2
  // The word was read two cycles ago with writes allowed to collide, so it
  // misses the two writebacks since. Those are forwarded, newest first.
  assign port_vector = VecIdxW'(port2_q.address) + 1'b1;

  always_comb begin
    word = word_rdata;
    if (writeback1_q.valid && writeback1_q.address == port2_q.address) begin
      word = writeback1_q.word;
    end else if (writeback2_q.valid && writeback2_q.address == port2_q.address) begin
      word = writeback2_q.word;
    end
  end

  always_comb begin
    setting = configured_q[port2_q.address] ? word.setting : DefaultSetting;
    if (port2_q.op == PortConfig) begin
      setting = port2_q.setting;
    end
    if (config_hit) begin
      setting = config_q.setting;
    end
  end

  // Any read also checks its vector, as the scan does.
  assign elapsed = now_q - word.start;
  assign port_fire = word_armed[port2_q.address] && (setting.immediate ||
      word.count > CountW'(setting.threshold) || elapsed >= TickW'(setting.time_100us));

  // A handshake clears the armed flag instead of the count. The two credits
  // still in the pipeline at the handshake arrived before it, so that request
  // covers them and they are dropped, while the credit of the handshake cycle
  // starts a new count.
  assign credit_counted = credit2_valid_q && !credit2_covered_q && !clear_hit[credit2_vector_q];
  assign credit_armed = armed_q[credit2_vector_q];
  assign credit_base = credit_armed ? word.count : '0;
  assign credit_count = credit_base[CountW-1] ? credit_base : credit_base + 1'b1;
  assign credit_fire    = credit2_vector_q == '0 || credit2_displaced_q || setting.immediate ||
      credit_count > CountW'(setting.threshold);

  always_comb begin
    writeback.valid = 1'b0;
    writeback.address = port2_q.address;
    writeback.word = word;
    writeback.word.setting = setting;
    if (port2_q.op == PortCredit && credit_counted) begin
      writeback.valid = 1'b1;
      writeback.word.count = credit_count;
      writeback.word.start = credit_armed ? word.start : credit2_now_q;
    end else if (port2_q.op == PortConfig) begin
      writeback.valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback1_q <= '0;
      writeback2_q <= '0;
    end else begin
      writeback1_q <= writeback;
      writeback2_q <= writeback1_q;
    end
  end

  // FLAG UPDATE
  // A set never meets the handshake clear on one vector, because a covered
  // credit is dropped and a check skips a vector that is being cleared.
  assign handshake = msix_valid_q && msix_ready_i;

  always_comb begin
    clear_hit = '0;
    if (handshake) begin
      clear_hit[msix_vector_q] = 1'b1;
    end
  end

  assign armed_live = armed_q & ~clear_hit;
  assign word_armed = armed_live[NumVec-1:1];

  always_comb begin
    armed_set   = '0;
    pending_set = '0;
    if (credit_counted) begin
      armed_set[credit2_vector_q]   = 1'b1;
      pending_set[credit2_vector_q] = credit_fire;
    end
    if (port_fire) begin
      pending_set[port_vector] = 1'b1;
    end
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
      armed_q   <= armed_live | armed_set;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_counted && !credit2_displaced_q &&
      credit2_vector_q != '0 |-> !$isunknown(
      credit_count
  ));

  a_credit_has_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit2_valid_q && credit2_vector_q != '0 &&
      !credit2_displaced_q |-> port2_q.op == PortCredit && port_vector == credit2_vector_q);

  a_config_read_before_replaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_write && config_q.valid |->
      config_issued_q || config_read);
`endif

endmodule
