// Host port routing, W ordering and throughput against random sources and a host model.
module tb_host_port;
  import hnv_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned DmaIds = 64;

  // CLOCK AND RESET

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  int stall_pct = 30;

  function automatic logic chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // DUT

  hnv_host_req_t                     host_req;
  hnv_host_rsp_t                     host_rsp;
  hnv_host_rsp_t                     host_rd;  // read channels of the host model
  hnv_host_rsp_t                     host_wr;  // write channels of the host model

  always_comb begin
    host_rsp          = host_wr;
    host_rsp.ar_ready = host_rd.ar_ready;
    host_rsp.r        = host_rd.r;
    host_rsp.r_valid  = host_rd.r_valid;
  end
  logic          [NumHostRdSrc-1:0] ar_valid;
  hnv_host_ax_t  [NumHostRdSrc-1:0] ar;
  logic          [NumHostRdSrc-1:0] ar_ready;
  logic          [NumHostRdSrc-1:0] r_valid;
  hnv_host_r_t                      r;
  logic          [NumHostRdSrc-1:0] r_ready;
  logic          [NumHostWrSrc-1:0] aw_valid;
  hnv_host_ax_t  [NumHostWrSrc-1:0] aw;
  logic          [NumHostWrSrc-1:0] aw_ready;
  logic          [NumHostWrSrc-1:0] w_valid;
  hnv_host_w_t   [NumHostWrSrc-1:0] w;
  logic          [NumHostWrSrc-1:0] w_ready;
  logic          [NumHostWrSrc-1:0] b_valid;
  hnv_host_b_t                      b;
  logic          [NumHostWrSrc-1:0] b_ready;
  logic                             idle;

  hnv_host_port u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .host_req_o(host_req),
      .host_rsp_i(host_rsp),
      .ar_valid_i(ar_valid),
      .ar_i      (ar),
      .ar_ready_o(ar_ready),
      .r_valid_o (r_valid),
      .r_o       (r),
      .r_ready_i (r_ready),
      .aw_valid_i(aw_valid),
      .aw_i      (aw),
      .aw_ready_o(aw_ready),
      .w_valid_i (w_valid),
      .w_i       (w),
      .w_ready_o (w_ready),
      .b_valid_o (b_valid),
      .b_o       (b),
      .b_ready_i (b_ready),
      .idle_o    (idle)
  );

  // READ SOURCES
  // Each AR carries a serial number in its address, so the host model can
  // tell which request it got and the data of every beat is predictable.

  bit      issue_on = 0;
  int      ar_serial = 0;
  int      ar_sent[NumHostRdSrc][$];  // serials handed to the port, per source
  int      r_expect[int][$];          // serials per ID awaiting data
  int      r_beat[int];               // next beat per serial
  int      r_len[int];
  int      beats_read = 0;
  int      reads_open = 0;

  function automatic logic [HostIdW-1:0] read_id(input int src);
    if (src == HostRdFetch) return HostIdSqe;
    if (src == HostRdDesc) return HostIdDesc;
    return HostIdW'($urandom_range(DmaIds - 1));
  endfunction

  function automatic logic [255:0] beat_data(input int serial, input int beat);
    return {8{32'(serial * 64 + beat) ^ 32'h5a5a_0000}};
  endfunction

  for (genvar s = 0; s < NumHostRdSrc; s++) begin : g_rd_src
    always @(posedge clk) begin
      if (!rst_n) begin
        ar_valid[s] <= 1'b0;
        r_ready[s]  <= 1'b0;
      end else begin
        if (ar_valid[s] && ar_ready[s]) begin
          ar_sent[s].push_back(int'(ar[s].addr[31:0]));
          r_expect[int'(ar[s].id)].push_back(int'(ar[s].addr[31:0]));
          r_beat[int'(ar[s].addr[31:0])] = 0;
          r_len[int'(ar[s].addr[31:0])]  = int'(ar[s].len) + 1;
          reads_open++;
        end
        if (!ar_valid[s] || ar_ready[s]) begin
          ar_valid[s] <= 1'b0;
          if (issue_on && reads_open < 48 && !chance(stall_pct)) begin
            ar_valid[s]      <= 1'b1;
            ar[s]            <= '0;
            ar[s].id         <= read_id(s);
            ar[s].addr       <= 64'(ar_serial) | (64'(s) << 40);
            ar[s].len        <= 8'($urandom_range(15));
            ar[s].size       <= AxiSizeBeat;
            ar[s].burst      <= AxiBurstIncr;
            ar_serial = ar_serial + 1;
          end
        end
        if (r_valid[s] && r_ready[s]) begin
          int serial;
          int id;
          id = int'(r.id);
          if (s == HostRdFetch && id != int'(HostIdSqe)) fail("R for another ID at the fetcher");
          if (s == HostRdDesc && id != int'(HostIdDesc)) fail("R for another ID at the prefetch");
          if (s == HostRdDma && id >= DmaIds) fail("R for another ID at the DMA");
          if (!r_expect.exists(id) || r_expect[id].size() == 0) begin
            fail($sformatf("R with ID %0d and nothing outstanding", id));
          end else begin
            serial = r_expect[id][0];
            if (r.data != beat_data(serial, r_beat[serial])) begin
              fail($sformatf("R data of read %0d beat %0d", serial, r_beat[serial]));
            end
            r_beat[serial]++;
            if (r.last != (r_beat[serial] == r_len[serial])) fail("R last flag");
            if (r_beat[serial] == r_len[serial]) begin
              void'(r_expect[id].pop_front());
              reads_open--;
            end
            beats_read++;
          end
        end
        r_ready[s] <= !chance(stall_pct);
      end
    end
  end

  // HOST READ MODEL
  // ARs are checked against what the sources sent. Data returns per ID in
  // order, IDs interleaved at random.

  typedef struct {
    int serial;
    int id;
    int beats;
    int beat;
  } host_read_t;

  host_read_t host_reads[$];
  int         host_read_index = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_rd.ar_ready <= 1'b0;
      host_rd.r_valid  <= 1'b0;
    end else begin
      if (host_req.ar_valid && host_rd.ar_ready) begin
        host_read_t read;
        int src;
        src = int'(host_req.ar.addr[41:40]);
        if (ar_sent[src].size() == 0 || ar_sent[src][0] != int'(host_req.ar.addr[31:0])) begin
          fail($sformatf("AR from source %0d out of order", src));
        end else begin
          void'(ar_sent[src].pop_front());
        end
        read.serial = int'(host_req.ar.addr[31:0]);
        read.id     = int'(host_req.ar.id);
        read.beats  = int'(host_req.ar.len) + 1;
        read.beat   = 0;
        host_reads.push_back(read);
      end
      host_rd.ar_ready <= !chance(stall_pct);

      if (host_rd.r_valid && host_req.r_ready) begin
        host_reads[host_read_index].beat++;
        if (host_reads[host_read_index].beat == host_reads[host_read_index].beats) begin
          host_reads.delete(host_read_index);
          host_read_index = -1;
        end
      end
      if (!host_rd.r_valid || host_req.r_ready) begin
        host_rd.r_valid <= 1'b0;
        if (host_read_index < 0 && host_reads.size() > 0) begin
          // oldest read of a random ID, so each ID stays in order
          int pick;
          pick = $urandom_range(host_reads.size() - 1);
          for (int k = 0; k < pick; k++) begin
            if (host_reads[k].id == host_reads[pick].id) begin
              pick = k;
              break;
            end
          end
          host_read_index = pick;
        end
        if (host_read_index >= 0 && !chance(stall_pct)) begin
          host_rd.r_valid <= 1'b1;
          host_rd.r.id    <= HostIdW'(host_reads[host_read_index].id);
          host_rd.r.data  <= beat_data(host_reads[host_read_index].serial,
                                        host_reads[host_read_index].beat);
          host_rd.r.resp  <= AxiRespOkay;
          host_rd.r.last  <= host_reads[host_read_index].beat ==
              host_reads[host_read_index].beats - 1;
        end
      end
    end
  end

  // WRITE SOURCES
  // A source may present W beats before its AW is taken. Every beat names
  // its source, write serial and beat index.

  int aw_serial = 0;
  int w_plan[NumHostWrSrc][$];   // serials whose W beats are still to send
  int w_len[int];
  int w_beat[NumHostWrSrc];
  int aw_pending[NumHostWrSrc][$];  // serials handed to the port
  int b_expect[int][$];
  int writes_open = 0;
  int beats_written = 0;

  // Each source drives its own W beat here
  hnv_host_w_t w_source[NumHostWrSrc];

  for (genvar s = 0; s < NumHostWrSrc; s++) begin : g_w_pack
    assign w[s] = w_source[s];
  end

  function automatic logic [HostIdW-1:0] write_id(input int src);
    if (src == HostWrCpl) return HostIdCqe;
    return HostIdW'($urandom_range(DmaIds - 1));
  endfunction

  for (genvar s = 0; s < NumHostWrSrc; s++) begin : g_wr_src
    always @(posedge clk) begin
      if (!rst_n) begin
        aw_valid[s] <= 1'b0;
        w_valid[s]  <= 1'b0;
        b_ready[s]  <= 1'b0;
        w_beat[s] = 0;
      end else begin
        if (aw_valid[s] && aw_ready[s]) begin
          aw_pending[s].push_back(int'(aw[s].addr[31:0]));
          b_expect[int'(aw[s].id)].push_back(int'(aw[s].addr[31:0]));
          writes_open++;
        end
        if (!aw_valid[s] || aw_ready[s]) begin
          aw_valid[s] <= 1'b0;
          if (issue_on && w_plan[s].size() < 6 && !chance(stall_pct)) begin
            int length;
            length = (s == HostWrCpl) ? 1 : 1 + $urandom_range(15);
            aw_valid[s]    <= 1'b1;
            aw[s]          <= '0;
            aw[s].id       <= write_id(s);
            aw[s].addr     <= 64'(aw_serial) | (64'(s) << 40);
            aw[s].len      <= 8'(length - 1);
            aw[s].size     <= AxiSizeBeat;
            aw[s].burst    <= AxiBurstIncr;
            w_plan[s].push_back(aw_serial);
            w_len[aw_serial] = length;
            aw_serial = aw_serial + 1;
          end
        end
        if (w_valid[s] && w_ready[s]) begin
          if (aw_pending[s].size() == 0 || aw_pending[s][0] != w_plan[s][0]) begin
            fail($sformatf("W of source %0d passed before its AW", s));
          end
          w_beat[s]++;
          if (w_beat[s] == w_len[w_plan[s][0]]) begin
            void'(w_plan[s].pop_front());
            void'(aw_pending[s].pop_front());
            w_beat[s] = 0;
          end
        end
        if (!w_valid[s] || w_ready[s]) begin
          w_valid[s] <= 1'b0;
          if (w_plan[s].size() > 0 && !chance(stall_pct)) begin
            w_valid[s]     <= 1'b1;
            w_source[s].data     <= {8{32'(w_plan[s][0] * 64 + w_beat[s])}};
            w_source[s].strb     <= '1;
            w_source[s].last     <= w_beat[s] == w_len[w_plan[s][0]] - 1;
          end
        end
        if (b_valid[s] && b_ready[s]) begin
          int id;
          id = int'(b.id);
          if (s == HostWrCpl && id != int'(HostIdCqe)) fail("B for another ID at the completion engine");
          if (s == HostWrDma && id >= DmaIds) fail("B for another ID at the DMA");
          if (!b_expect.exists(id) || b_expect[id].size() == 0) begin
            fail($sformatf("B with ID %0d and nothing outstanding", id));
          end else begin
            void'(b_expect[id].pop_front());
            writes_open--;
          end
        end
        b_ready[s] <= !chance(stall_pct);
      end
    end
  end

  // HOST WRITE MODEL
  // AWs and W beats must each follow the order in which the port granted the
  // AWs. W may reach the host before its AW. B returns per ID in order, IDs
  // interleaved, once both have arrived.

  typedef struct {
    int serial;
    int id;
    int beats;
  } host_write_t;

  int          granted[$];      // AW grant order at the port
  int          aw_order[$];     // the same, consumed by host AWs
  int          host_w_beat = 0;
  bit          aw_seen[int];
  bit          w_seen[int];
  int          write_id_of[int];
  host_write_t host_bs[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumHostWrSrc; s++) begin
        if (aw_valid[s] && aw_ready[s]) begin
          granted.push_back(int'(aw[s].addr[31:0]));
          aw_order.push_back(int'(aw[s].addr[31:0]));
        end
      end
    end
  end

  function automatic void write_arrived(input int serial);
    host_write_t write;
    if (aw_seen.exists(serial) && w_seen.exists(serial)) begin
      write.serial = serial;
      write.id     = write_id_of[serial];
      write.beats  = 0;
      host_bs.push_back(write);
      aw_seen.delete(serial);
      w_seen.delete(serial);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      host_wr.aw_ready <= 1'b0;
      host_wr.w_ready  <= 1'b0;
      host_wr.b_valid  <= 1'b0;
    end else begin
      if (host_req.aw_valid && host_wr.aw_ready) begin
        int serial;
        serial = int'(host_req.aw.addr[31:0]);
        if (aw_order.size() == 0 || aw_order[0] != serial) begin
          fail($sformatf("AW %0d at the host out of grant order", serial));
        end else begin
          void'(aw_order.pop_front());
        end
        write_id_of[serial] = int'(host_req.aw.id);
        aw_seen[serial] = 1;
        write_arrived(serial);
      end
      host_wr.aw_ready <= !chance(stall_pct);

      if (host_req.w_valid && host_wr.w_ready) begin
        if (granted.size() == 0) begin
          fail("W beat with no AW granted");
        end else begin
          int serial;
          serial = granted[0];
          if (host_req.w.data != {8{32'(serial * 64 + host_w_beat)}}) begin
            fail($sformatf("W beat %0d of write %0d out of order", host_w_beat, serial));
          end
          host_w_beat++;
          beats_written++;
          if (host_req.w.last != (host_w_beat == w_len[serial])) fail("W last flag");
          if (host_req.w.last) begin
            void'(granted.pop_front());
            host_w_beat = 0;
            w_seen[serial] = 1;
            write_arrived(serial);
          end
        end
      end
      host_wr.w_ready <= !chance(stall_pct);

      if (host_wr.b_valid && host_req.b_ready) begin
        host_wr.b_valid <= 1'b0;
      end
      if ((!host_wr.b_valid || host_req.b_ready) && host_bs.size() > 0 && !chance(stall_pct))
          begin
        int pick;
        pick = $urandom_range(host_bs.size() - 1);
        for (int k = 0; k < pick; k++) begin
          if (host_bs[k].id == host_bs[pick].id) begin
            pick = k;
            break;
          end
        end
        host_wr.b_valid <= 1'b1;
        host_wr.b.id    <= HostIdW'(host_bs[pick].id);
        host_wr.b.resp  <= AxiRespOkay;
        host_bs.delete(pick);
      end
    end
  end

  // SEQUENCE

  task automatic drain(input string phase);
    longint unsigned start = cycle;
    issue_on = 0;
    while (reads_open != 0 || writes_open != 0 || w_plan[0].size() != 0 ||
           w_plan[1].size() != 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        $display("TEST FAILED: %s did not drain (%0d reads, %0d writes open)", phase,
                 reads_open, writes_open);
        $finish;
      end
    end
    repeat (10) @(posedge clk);
    if (!idle) fail($sformatf("%s: port not idle", phase));
  endtask

  initial begin
    int read_mark;
    int write_mark;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    issue_on = 1;

    // random traffic from every source with backpressure everywhere
    repeat (Cycles) @(posedge clk);
    drain("random traffic");
    $display("random traffic: %0d read beats, %0d write beats", beats_read, beats_written);

    // throughput with no backpressure
    stall_pct = 0;
    issue_on  = 1;
    repeat (200) @(posedge clk);
    read_mark  = beats_read;
    write_mark = beats_written;
    repeat (2000) @(posedge clk);
    $display("full rate: %0d read beats and %0d write beats in 2000 cycles",
             beats_read - read_mark, beats_written - write_mark);
    if (beats_read - read_mark < 1960) fail("R below one beat per cycle");
    if (beats_written - write_mark < 1900) fail("W below one beat per cycle");
    drain("full rate");

    // reset in mid-traffic, then a request in the first cycle after it
    stall_pct = 30;
    issue_on  = 1;
    repeat (500) @(posedge clk);
    rst_n = 1'b0;
    issue_on = 0;
    @(posedge clk);
    ar_sent[0].delete();
    ar_sent[1].delete();
    ar_sent[2].delete();
    r_expect.delete();
    b_expect.delete();
    w_plan[0].delete();
    w_plan[1].delete();
    aw_pending[0].delete();
    aw_pending[1].delete();
    host_reads.delete();
    host_read_index = -1;
    granted.delete();
    aw_order.delete();
    aw_seen.delete();
    w_seen.delete();
    host_bs.delete();
    host_w_beat = 0;
    reads_open  = 0;
    writes_open = 0;
    @(posedge clk);
    if (host_req.ar_valid || host_req.aw_valid || host_req.w_valid || |r_valid || |b_valid ||
        |ar_ready || |aw_ready || |w_ready) begin
      fail("valid or ready high in reset");
    end
    rst_n = 1'b1;
    issue_on = 1;
    repeat (5000) @(posedge clk);
    drain("after reset");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
