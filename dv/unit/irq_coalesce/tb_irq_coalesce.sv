// Interrupt coalescer against a per-vector model of counts, thresholds and the shared timer.
module tb_irq_coalesce;
  import hnv_pkg::*;

  localparam hnv_cfg_t Cfg = '{
      num_queues: 8,
      queue_entries_max: 4096,
      num_ctx: 64,
      num_ns: 32,
      num_vectors: 129,
      page_bytes: 4096,
      mdts_bytes: 1048576,
      host_reads_out: 64,
      host_writes_out: 64,
      sqe_per_fetch: 8,
      sqe_reads_out: 8,
      sqe_stage_entries: 128,
      pool_chunks: 32,
      sgl_desc_max: 256,
      admin_ctx: 8,
      urgent_ctx: 16,
      admin_stage: 8,
      urgent_stage: 16,
      write_stage_slots: 8,
      routed_fifo_entries: 32,
      event_fifo_entries: 32,
      xfer_slots: 16
  };
  localparam int unsigned NumVec = Cfg.num_vectors;
  localparam longint TickCycles = 48000;
  localparam int unsigned ScanRound = NumVec - 1;  // vector 0 is never scanned
  localparam int unsigned Spacing = 4;  // between the vectors of the spread scan tests
  localparam int unsigned Spread = (NumVec + Spacing - 1) / Spacing;
  localparam longint CreditLatency = 8;  // T_due, credit to request with the port free
  localparam longint TimerLatency = longint'(ScanRound) + 3;  // T_timer, no credit in the window
  localparam longint ConfigLag = longint'(ScanRound) + 3;  // T_timer, for a new setting
  localparam longint Watchdog = 3000000;

  // DUT SIGNALS

  logic                    clk;
  logic                    rst_n;
  hnv_ctrl_t               ctrl;
  logic                    credit_valid;
  logic         [VecW-1:0] credit_vector;
  logic                    vec_valid;
  hnv_vec_cfg_t            vec;
  logic                    msix_valid;
  logic         [VecW-1:0] msix_vector;
  logic                    msix_ready;
  logic                    idle;

  hnv_irq_coalesce #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .credit_valid_i (credit_valid),
      .credit_vector_i(credit_vector),
      .vec_valid_i    (vec_valid),
      .vec_i          (vec),
      .msix_valid_o   (msix_valid),
      .msix_vector_o  (msix_vector),
      .msix_ready_i   (msix_ready),
      .idle_o         (idle)
  );

  // TEST KNOBS

  string                   test_name;
  int unsigned             credit_rate;  // per thousand cycles
  bit                      credit_mask                                 [NumVec];
  int unsigned             ready_rate;
  int unsigned             config_rate;  // per hundred thousand cycles
  int unsigned             thr_max;
  bit                      config_pending;
  int unsigned             credit_queue                                [     $];
  hnv_vec_cfg_t            config_next;
  int unsigned             time_max;

  // MODEL STATE

  int unsigned             count                                       [NumVec];
  longint                  start                                       [NumVec];
  longint                  first_credit                                [NumVec];
  longint                  due_at                                      [NumVec];
  longint                  allowed                                     [NumVec];
  bit                      due                                         [NumVec];
  bit                      due_timer                                   [NumVec];
  longint                  expiry_delay                                [NumVec];
  int unsigned             thr                                         [NumVec];
  int unsigned             time_units                                  [NumVec];
  bit                      cd                                          [NumVec];
  longint                  config_at                                   [NumVec];
  int unsigned             waited                                      [NumVec];
  int unsigned             passed_over                                 [NumVec];
  bit                      uncounted                                   [NumVec];
  bit                      setting_waits;
  longint                  prescaler;
  longint                  now;
  longint                  last_tick;
  longint                  cycle;
  longint                  stop_at;
  bit                      stopping;
  bit                      msix_valid_last;
  bit                      msix_taken_last;
  logic         [VecW-1:0] msix_vector_last;
  int unsigned             errors;
  int unsigned             count_credit;
  int unsigned             count_msix;
  int unsigned             count_msix_after_reinit;
  int unsigned             count_timer_fire;
  int unsigned             count_same_cycle;
  longint                  delay_min;
  longint                  delay_max;
  longint                  expiry_max;

  task automatic fail(input string why);
    $display("ERROR cycle %0d: %s", cycle, why);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  function automatic bit expired(input int unsigned v);
    return count[v] != 0 && now - start[v] >= longint'(time_units[v]);
  endfunction

  function automatic bit fires(input int unsigned v);
    if (count[v] == 0) return 0;
    return v == 0 || cd[v] || time_units[v] == 0 || count[v] > thr[v] || expired(v);
  endfunction

  // The shared prescaler may put a tick one cycle either way of the model's.
  function automatic bit fires_loosely(input int unsigned v);
    if (fires(v) || due[v]) return 1;
    return count[v] != 0 && now - start[v] + 1 >= longint'(time_units[v]) &&
        (cycle - last_tick <= 2 || prescaler + 3 >= TickCycles);
  endfunction

  function automatic void clear_model();
    for (int v = 0; v < NumVec; v++) begin
      count[v] = 0;
      start[v] = 0;
      due[v] = 0;
      waited[v] = 0;
      passed_over[v] = 0;
      uncounted[v] = 0;
      expiry_delay[v] = -1;
    end
    prescaler = 0;
    now = 0;
    stopping = 0;
  endfunction

  function automatic void clear_settings();
    for (int v = 0; v < NumVec; v++) begin
      thr[v] = 0;
      time_units[v] = 0;
      cd[v] = 0;
      config_at[v] = 0;
    end
    setting_waits = 0;
  endfunction

  // MONITOR

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
    if (!rst_n || ctrl.reinit) begin
      msix_valid_last = 0;
      msix_taken_last = 0;
      if (rst_n && msix_valid) fail("request during the reinit");
    end else begin
      automatic bit handshake = msix_valid && msix_ready;
      automatic int unsigned v = int'(msix_vector);

      // a new request needs a credit before it and a reason to fire
      if (msix_valid && (!msix_valid_last || msix_taken_last)) begin
        if (v >= NumVec) fail($sformatf("request on vector %0d", v));
        else begin
          if (count[v] == 0) fail($sformatf("vector %0d requested without a credit", v));
          else if (!fires_loosely(v) && !uncounted[v] && cycle > config_at[v] + ConfigLag)
            fail($sformatf(
                 "vector %0d requested early: count %0d thr %0d ticks %0d time %0d",
                 v,
                 count[v],
                 thr[v],
                 now - start[v],
                 time_units[v]
                 ));
          if (stopping && cycle > stop_at + 1) fail("request after the stop");
          if (count[v] <= thr[v] && v != 0 && !cd[v] && time_units[v] != 0 && !uncounted[v]) begin
            automatic longint delay = cycle - first_credit[v];
            count_timer_fire++;
            if (delay < delay_min) delay_min = delay;
            if (delay > delay_max) delay_max = delay;
            if (delay < longint'(time_units[v]) * TickCycles - TickCycles)
              fail($sformatf("vector %0d timer fired after %0d cycles", v, delay));
          end
          // The model sees the tick at the edge that starts the first expired
          // cycle, and the request at the edge that ends its first cycle.
          if (due[v] && due_timer[v]) begin
            expiry_delay[v] = cycle - due_at[v] - 1;
            if (expiry_delay[v] > expiry_max) expiry_max = expiry_delay[v];
          end
          for (int k = 0; k < NumVec; k++) if (k != v && due[k]) passed_over[k]++;
        end
      end
      if (msix_valid && !msix_taken_last && msix_valid_last && msix_vector_last != msix_vector)
        fail("request vector changed before the handshake");
      msix_valid_last  = msix_valid;
      msix_vector_last = msix_vector;
      msix_taken_last  = handshake;

      // a due vector gets the port within a bounded number of free cycles, and
      // each credit or setting that takes the table's read port delays the scan
      for (int k = 0; k < NumVec; k++) begin
        if (due[k] && due_timer[k] && ((credit_valid && credit_vector != 0) || vec_valid))
          allowed[k]++;
        if (due[k] && !stopping) begin
          if (!msix_valid) waited[k]++;
          if (longint'(waited[k]) > allowed[k])
            fail($sformatf("vector %0d waits %0d free cycles", k, waited[k]));
          if (passed_over[k] > 2 * NumVec)
            fail($sformatf("vector %0d passed over %0d times", k, passed_over[k]));
        end else begin
          waited[k] = 0;
          passed_over[k] = 0;
        end
      end

      // handshake clears, then this cycle's credit counts
      if (handshake && v < NumVec) begin
        count[v] = 0;
        due[v] = 0;
        waited[v] = 0;
        passed_over[v] = 0;
        uncounted[v] = 0;
        count_msix++;
        count_msix_after_reinit++;
        if (credit_valid && credit_vector == msix_vector) count_same_cycle++;
      end

      // a credit takes the tick count before this cycle's tick
      if (credit_valid) begin
        automatic int unsigned c = int'(credit_vector);
        if (count[c] == 0) begin
          first_credit[c] = cycle;
          start[c] = now;
        end
        count[c]++;
        count_credit++;
        // a credit that meets a FwVectorCtrl write may raise its request at once
        if (vec_valid && c != 0) uncounted[c] = 1;
      end
      if (prescaler == TickCycles - 1) begin
        prescaler = 0;
        last_tick = cycle;
        now++;
      end else begin
        prescaler++;
      end

      // a setting waits for the table while credits on vectors 1 to 128 fill its port
      if (vec_valid && vec.vector != 0 && int'(vec.vector) < NumVec) setting_waits = 1;
      else if (!credit_valid || credit_vector == 0) setting_waits = 0;

      if (vec_valid && int'(vec.vector) < NumVec) begin
        automatic int unsigned k = int'(vec.vector);
        thr[k] = int'(vec.threshold);
        time_units[k] = int'(vec.time_100us);
        cd[k] = vec.disable_coalescing;
        config_at[k] = cycle;
      end

      // a vector becomes due by a credit, by its timer or by a new setting
      for (int k = 0; k < NumVec; k++) begin
        if (!due[k] && fires(k)) begin
          due[k] = 1;
          due_at[k] = cycle;
          due_timer[k] = 0;
          if (cycle == config_at[k]) allowed[k] = ConfigLag + CreditLatency;
          else if (credit_valid && int'(credit_vector) == k) allowed[k] = CreditLatency;
          else begin
            allowed[k]   = TimerLatency + longint'(setting_waits);
            due_timer[k] = 1;
          end
        end
      end
    end
  end

  // DRIVERS

  always @(negedge clk) begin
    if (!rst_n || ctrl.reinit) begin
      credit_valid = 0;
      vec_valid = 0;
      msix_ready = 0;
    end else begin
      credit_valid = 0;
      if (credit_queue.size() > 0) begin
        credit_valid  = 1;
        credit_vector = VecW'(credit_queue.pop_front());
      end else if ($urandom_range(999) < credit_rate) begin
        automatic int unsigned c = $urandom_range(NumVec - 1);
        if (credit_mask[c]) begin
          credit_valid  = 1;
          credit_vector = VecW'(c);
        end
      end
      vec_valid = 0;
      if (config_pending) begin
        vec_valid = 1;
        vec = config_next;
        config_pending = 0;
      end else if ($urandom_range(99999) < config_rate) begin
        vec_valid = 1;
        vec.vector = VecW'($urandom_range(NumVec));
        vec.threshold = 8'($urandom_range(thr_max));
        vec.time_100us = 8'($urandom_range(time_max));
        vec.disable_coalescing = $urandom_range(3) == 0;
      end
      msix_ready = $urandom_range(99) < ready_rate;
    end
  end

  // SEQUENCES

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic reset_block();
    rst_n = 0;
    ctrl  = '0;
    clear_model();
    clear_settings();
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
  endtask

  task automatic set_vector(input int unsigned v, input int unsigned threshold,
                            input int unsigned time_100us, input bit disable_coalescing);
    while (config_pending) @(posedge clk);
    config_next.vector = VecW'(v);
    config_next.threshold = 8'(threshold);
    config_next.time_100us = 8'(time_100us);
    config_next.disable_coalescing = disable_coalescing;
    config_pending = 1;
    while (config_pending) @(posedge clk);
  endtask

  task automatic settle();
    longint guard = 0;
    bit busy = 1;
    credit_rate = 0;
    config_rate = 0;
    while (busy && guard < 3 * TickCycles) begin
      @(posedge clk);
      guard++;
      busy = msix_valid;
      for (int v = 0; v < NumVec; v++) if (count[v] != 0) busy = 1;
    end
    if (busy) begin
      for (int v = 0; v < NumVec; v++)
      if (count[v] != 0)
        fail($sformatf("vector %0d keeps %0d credits without a request", v, count[v]));
    end
  endtask

  task automatic settle_vectors(input int unsigned vectors[$]);
    bit busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = 0;
      foreach (vectors[i]) if (count[vectors[i]] != 0) busy = 1;
    end
  endtask

  // Every fourth vector from 1, spread over the scan round.
  function automatic int unsigned spread_vector(input int unsigned index);
    return index * Spacing + 1 < NumVec ? index * Spacing + 1 : index * Spacing;
  endfunction

  task automatic after_tick();
    while (prescaler > 100) @(posedge clk);
  endtask

  task automatic credit_burst(input int unsigned vectors[$]);
    @(negedge clk);
    foreach (vectors[i]) credit_queue.push_back(vectors[i]);
    while (credit_queue.size() > 0) @(posedge clk);
  endtask

  task automatic check_expiry(input int unsigned vectors[$], input longint bound);
    foreach (vectors[i]) begin
      automatic int unsigned v = vectors[i];
      if (expiry_delay[v] < 0) fail($sformatf("vector %0d raised no timer request", v));
      else if (expiry_delay[v] > bound)
        fail($sformatf(
             "vector %0d requested %0d cycles after its timer expired, bound %0d",
             v,
             expiry_delay[v],
             bound
             ));
      expiry_delay[v] = -1;
    end
  endtask

  task automatic disable_block(input int unsigned wait_cycles);
    repeat (wait_cycles) @(posedge clk);
    @(negedge clk);
    ctrl.stop = 1;
    stopping  = 1;
    stop_at   = cycle + 1;
    repeat (10) @(posedge clk);
    while (!idle) @(posedge clk);
    @(negedge clk);
    ctrl.reinit = 1;
    @(negedge clk);
    ctrl = '0;
    clear_model();
    count_msix_after_reinit = 0;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    ctrl = '0;
    rst_n = 0;
    credit_valid = 0;
    credit_vector = '0;
    vec_valid = 0;
    vec = '0;
    msix_ready = 0;
    config_pending = 0;
    credit_rate = 20;
    foreach (credit_mask[v]) credit_mask[v] = 1;
    credit_queue.delete();
    expiry_max = 0;
    ready_rate = 50;
    config_rate = 0;
    thr_max = 7;
    time_max = 0;
    last_tick = 0;
    delay_min = Watchdog;
    delay_max = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "coal_random";
    reset_block();

    case (test_name)
      // Random settings, credits and port stalls, with no timer.
      "coal_random": begin
        config_rate = 200;
        repeat (60000) @(posedge clk);
        credit_rate = 300;
        ready_rate  = 20;
        repeat (60000) @(posedge clk);
        disable_block(1000);
        credit_rate = 100;
        ready_rate  = 90;
        repeat (60000) @(posedge clk);
        settle();
        if (count_same_cycle == 0) fail("no credit met the handshake of its vector");
      end

      // Thresholds only: a vector fires when its count passes THR, vector 0 on every credit.
      "coal_threshold": begin
        for (int v = 0; v < NumVec; v++) set_vector(v, v == 1 ? 0 : v == 0 ? 200 : 2 * v, 255, 0);
        credit_rate = 50;
        repeat (100000) @(posedge clk);
        ready_rate = 5;
        repeat (50000) @(posedge clk);
        ready_rate = 100;
        for (int v = 1; v < NumVec; v++) set_vector(v, 0, 0, 0);
        settle();
      end

      // Timer only: thresholds are out of reach, so requests come from the aggregation time.
      "coal_timer": begin
        for (int v = 1; v < NumVec; v++) set_vector(v, 255, (v % 3) + 1, 0);
        credit_mask[0] = 0;
        credit_rate = 1;
        ready_rate = 100;
        repeat (1400000) @(posedge clk);
        settle();
        if (count_timer_fire < 20) fail($sformatf("only %0d timer requests", count_timer_fire));
        $display("timer requests %0d, delay from first credit %0d to %0d cycles", count_timer_fire,
                 delay_min, delay_max);
      end

      // Coalescing disabled per vector.
      "coal_disabled": begin
        foreach (credit_mask[v]) credit_mask[v] = v % 2 == 1;
        for (int v = 1; v < NumVec; v++) set_vector(v, 255, 255, v % 2 == 1);
        credit_rate = 200;
        repeat (50000) @(posedge clk);
        settle();
      end

      // Credits that arrive while a disable drains are cleared by the reinitialization.
      "cpl_disable_clears_coalescer": begin
        for (int round = 0; round < 8; round++) begin
          for (int v = 1; v < NumVec; v++) set_vector(v, 200, 255, 0);
          credit_rate = 300;
          repeat ($urandom_range(2000, 100)) @(posedge clk);
          disable_block(0);
          credit_rate = 0;
          repeat (2000) @(posedge clk);
          if (count_msix_after_reinit != 0)
            fail("request after the reinitialization without a credit");
          for (int v = 1; v < NumVec; v++) set_vector(v, 0, 0, 0);
          credit_rate = 100;
          repeat (1000) @(posedge clk);
          settle();
        end
      end

      // Disable and reset in mid-traffic, with credits in the first cycle after each.
      "coal_reset": begin
        config_rate = 200;
        credit_rate = 200;
        for (int round = 0; round < 6; round++) begin
          repeat ($urandom_range(5000, 100)) @(posedge clk);
          disable_block($urandom_range(100));
          repeat ($urandom_range(5000, 100)) @(posedge clk);
          #3 rst_n = 0;
          clear_model();
          clear_settings();
          repeat (2) @(posedge clk);
          #1 rst_n = 1;
        end
        settle();
      end

      // Every vector but 0 armed for the same tick, so the port serves one due
      // vector per cycle while the scanner finds four.
      "coal_scan_all": begin
        automatic int unsigned vectors[$];
        for (int v = 1; v < NumVec; v++) begin
          set_vector(v, 255, 1, 0);
          vectors.push_back(v);
        end
        credit_rate = 0;
        ready_rate  = 100;
        repeat (int'(ConfigLag)) @(posedge clk);
        for (int round = 0; round < 2; round++) begin
          after_tick();
          credit_burst(vectors);
          settle();
          check_expiry(vectors, TimerLatency + longint'(NumVec) - 1);
        end
        $display("expiry to request with all vectors armed: at most %0d cycles", expiry_max);
      end

      // Every fourth vector armed for the same tick, so some vector has just
      // been passed by the scanner when its timer expires.
      "coal_scan_passed": begin
        automatic int unsigned vectors[$];
        for (int index = 0; index < Spread; index++) begin
          set_vector(spread_vector(index), 255, 1, 0);
          vectors.push_back(spread_vector(index));
        end
        credit_rate = 0;
        ready_rate  = 100;
        repeat (int'(ConfigLag)) @(posedge clk);
        for (int round = 0; round < 3; round++) begin
          after_tick();
          credit_burst(vectors);
          settle();
          check_expiry(vectors, TimerLatency);
        end
        $display("expiry to request, every fourth vector: at most %0d cycles, bound %0d",
                 expiry_max, TimerLatency);
        if (expiry_max < longint'(ScanRound) - longint'(Spacing))
          fail("no vector expired just after the scanner passed it");
      end

      // First credits land in every phase of the scan of their vector, including
      // the scan cycle itself, over a start tick left from an earlier count. A
      // lost start forwarding fires the timer at once. Then bursts on one vector
      // meet its scan while the count passes THR.
      "coal_scan_same_cycle": begin
        automatic int unsigned vectors[$];
        automatic int unsigned reverse[$];
        for (int index = 0; index < Spread; index++) begin
          set_vector(spread_vector(index), 0, 1, 0);
          vectors.push_back(spread_vector(index));
          reverse.push_front(spread_vector(index));
        end
        credit_rate = 0;
        ready_rate  = 100;
        repeat (int'(ConfigLag)) @(posedge clk);
        credit_burst(vectors);
        settle();
        repeat (int'(3 * TickCycles)) @(posedge clk);
        foreach (vectors[i]) set_vector(vectors[i], 255, 2, 0);
        repeat (int'(ConfigLag)) @(posedge clk);
        after_tick();
        credit_burst(reverse);
        credit_burst(reverse);
        settle();
        check_expiry(vectors, TimerLatency);
        for (int round = 0; round < 8; round++) begin
          automatic int unsigned burst[$];
          automatic int unsigned v = spread_vector($urandom_range(Spread - 1));
          set_vector(v, Spread, 255, 0);
          repeat (int'(ConfigLag)) @(posedge clk);
          for (int i = 0; i <= Spread + 2; i++) burst.push_back(v);
          credit_burst(burst);
          settle();
        end
      end

      // Timers expire inside a run of credits on vector 2, whose THR and TIME
      // stay out of reach, so the scan gets no read until the run ends.
      "coal_scan_under_credits": begin
        automatic int unsigned vectors[$];
        for (int index = 0; index < Spread; index++) begin
          set_vector(spread_vector(index), 255, 1, 0);
          vectors.push_back(spread_vector(index));
        end
        set_vector(2, 255, 255, 0);
        credit_rate = 0;
        ready_rate  = 100;
        repeat (int'(ConfigLag)) @(posedge clk);
        for (int round = 0; round < 3; round++) begin
          after_tick();
          credit_burst(vectors);
          while (prescaler < TickCycles - 60) @(posedge clk);
          @(negedge clk);
          for (int i = 0; i < 200; i++) credit_queue.push_back(2);
          settle_vectors(vectors);
          check_expiry(vectors, TimerLatency + 200);
        end
        $display("expiry to request inside a run of 200 credits: at most %0d cycles", expiry_max);
        if (expiry_max <= TimerLatency) fail("no timer request was held by the credits");
        set_vector(2, 0, 0, 0);
        settle();
      end

      // Settings written while credits on two vectors other than 0 take the
      // read port in every cycle. A write then waits, is applied by a credit of
      // its own vector or takes the port from a credit when the next write comes.
      "coal_config_under_credits": begin
        credit_rate = 0;
        ready_rate  = 100;
        for (int round = 0; round < 24; round++) begin
          automatic int unsigned v = spread_vector($urandom_range(Spread - 1));
          automatic int unsigned w = spread_vector($urandom_range(Spread - 1));
          set_vector(v, 255, 255, 0);
          set_vector(w, 255, 255, 0);
          repeat (int'(ConfigLag)) @(posedge clk);
          @(negedge clk);
          for (int i = 0; i < 64; i++) credit_queue.push_back(i % 2 == 0 ? v : w);
          repeat ($urandom_range(8, 1)) @(posedge clk);
          set_vector(v, $urandom_range(40), 255, 0);
          set_vector(w, 255, $urandom_range(3), 1'($urandom_range(1)));
          repeat ($urandom_range(4)) @(posedge clk);
          set_vector(w, $urandom_range(40), 255, 0);
          while (credit_queue.size() > 0) @(posedge clk);
          set_vector(v, 0, 0, 0);
          set_vector(w, 0, 0, 0);
          settle();
        end
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("credits %0d, requests %0d, same-cycle credit and handshake %0d", count_credit,
             count_msix, count_same_cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
