// Drive data buffer on the 256-bit buffer port.
module hnv_buf_mem
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  hnv_buf_req_t req_i,
    output hnv_buf_rsp_t rsp_o
);

  tb_burst    reads[$];
  tb_burst    writes[$];
  tb_burst    bresps[$];
  hnv_buf_w_t wbeats[$];
  tb_burst    r_current;
  tb_random   stream = new("data buffer");

  function automatic tb_burst accept(hnv_buf_ax_t ax, bit is_write);
    tb_burst burst;
    longint unsigned hi;
    int region;
    if (ax.size != AxiSizeBeat || ax.burst != AxiBurstIncr)
      tb_error($sformatf("buffer %s: size %0d burst %0d", is_write ? "write" : "read", ax.size,
                         ax.burst));
    hi = (ax.addr & ~64'd31) + 32 * ax.len + 32;
    if (ax.len > 16 || ((hi - 1) >> 12) != (ax.addr >> 12))
      tb_error($sformatf("buffer burst at %h len %0d too long or across 4 KiB", ax.addr, ax.len));
    burst = new();
    // reads fetch whole beats, writes are checked beat by beat on their strobes
    if (!is_write) begin
      region = buf_region_touch(ax.addr & ~64'd31, hi);
      if (region < 0)
        tb_error($sformatf("buffer read at %h len %0d outside every transfer", ax.addr, ax.len));
      burst.slot = region;
    end
    burst.id = ax.id;
    burst.addr = ax.addr;
    burst.len = ax.len;
    burst.beat = 0;
    burst.due = cycle + stream.urange(buf_rd_lat_min, buf_rd_lat_max);
    burst.resp = err_lookup(1, is_write, ax.addr, hi);
    return burst;
  endfunction

  function automatic void drain_w();
    tb_burst burst;
    hnv_buf_w_t w;
    longint unsigned line, lo, hi;
    while (writes.size() > 0 && wbeats.size() > 0) begin
      burst = writes[0];
      w = wbeats.pop_front();
      if (w.last != (burst.beat == burst.len))
        tb_error($sformatf("buffer W beat %0d of %0d with WLAST %0d", burst.beat, burst.len + 1,
                           w.last));
      line = beat_addr(burst, burst.beat) & ~64'd31;
      if (burst.beat == 0 && (w.strb & ((32'd1 << burst.addr[4:0]) - 1)) != 0)
        tb_error($sformatf("buffer write at %h has strobes %h below its address", burst.addr,
                           w.strb));
      if (w.strb != 0) begin
        lo = line;
        hi = line + 32;
        for (int b = 0; b < 32; b++) if (w.strb[b]) begin
          lo = line + b;
          break;
        end
        for (int b = 31; b >= 0; b--) if (w.strb[b]) begin
          hi = line + b + 1;
          break;
        end
        if (!buf_region_ok(lo, hi, 1))
          tb_error($sformatf("buffer write to %h..%h outside every transfer", lo, hi));
      end
      line_wr(SpBuffer, line, w.data, w.strb);
      burst.beat++;
      if (burst.beat > burst.len) begin
        void'(writes.pop_front());
        burst.due = cycle + stream.urange(buf_b_lat_min, buf_b_lat_max);
        bresps.push_back(burst);
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    tb_burst burst;
    hnv_host_r_t beat;
    bit send;
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      bresps.delete();
      wbeats.delete();
      r_current = null;
      rsp_o <= '0;
    end else begin
      if (dump_request)
        $display("  data buffer: %0d reads, %0d writes without data, %0d B pending", reads.size(),
                 writes.size(), bresps.size());
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        reads.push_back(accept(req_i.ar, 0));
        if (reads.size() > 8) tb_error($sformatf("%0d buffer reads outstanding", reads.size()));
      end
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        writes.push_back(accept(req_i.aw, 1));
        if (writes.size() + bresps.size() > 16)
          tb_error($sformatf("%0d buffer writes outstanding", writes.size() + bresps.size()));
      end
      if (req_i.w_valid && rsp_o.w_ready) wbeats.push_back(req_i.w);
      drain_w();
      if (rsp_o.r_valid && req_i.r_ready || rsp_o.b_valid && req_i.b_ready) last_buf_rsp = cycle;
      if (rsp_o.r_valid && req_i.r_ready) begin
        // the back end frees a buffer at the transfer response, so data read
        // after it was answered is not the transfer's
        if (r_current.beat == r_current.len && !buf_regions.exists(r_current.slot))
          tb_error($sformatf("buffer read at %h finished after its transfer was answered",
                             r_current.addr));
        r_current.beat++;
        if (r_current.beat > r_current.len) begin
          drop_burst(reads, r_current);
          r_current = null;
        end
      end
      if (rsp_o.b_valid && req_i.b_ready) void'(bresps.pop_front());

      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        send = next_r(reads, r_current, SpBuffer, buf_reorder, 1'b0, buf_resp_gap_pct, stream,
                      beat);
        rsp_o.r_valid <= send;
        if (send) rsp_o.r <= '{beat.id[BufIdW-1:0], beat.data, beat.resp, beat.last};
      end

      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        burst = next_b(bresps, buf_reorder, buf_resp_gap_pct, stream);
        rsp_o.b_valid <= burst != null;
        if (burst != null) rsp_o.b <= '{burst.id[BufIdW-1:0], burst.resp};
      end

      rsp_o.ar_ready <= stream.chance(buf_ready_pct);
      rsp_o.aw_ready <= stream.chance(buf_ready_pct);
      rsp_o.w_ready <= wbeats.size() < 32 && stream.chance(buf_ready_pct);
    end
  end

endmodule
