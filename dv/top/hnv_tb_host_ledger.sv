// Requests and answers counted at the host port pins.
module hnv_tb_host_ledger
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input hnv_host_req_t host_req_i,
    input hnv_host_rsp_t host_rsp_i
);

  typedef struct {
    longint unsigned stamp;  // AR or AW handshake
    longint unsigned addr;
    int unsigned     id;
    int unsigned     beats;  // R or W beats still owed
  } open_t;

  open_t       reads[$];   // AR order, R beats go to the oldest read of their ID
  open_t       writes[$];  // AW order, W beats fill the oldest write
  open_t       bresps[$];  // every W beat in, B owed
  int unsigned w_early;    // W beats taken ahead of their AW

  // LEDGER UPDATES

  function automatic void take_ar(hnv_host_ax_t ax);
    reads.push_back('{stamp: cycle, addr: ax.addr, id: ax.id, beats: ax.len + 1});
  endfunction

  function automatic void take_aw(hnv_host_ax_t ax);
    open_t write;
    int unsigned early;
    write = '{stamp: cycle, addr: ax.addr, id: ax.id, beats: ax.len + 1};
    early = (w_early < write.beats) ? w_early : write.beats;
    w_early -= early;
    write.beats -= early;
    if (write.beats == 0) bresps.push_back(write);
    else writes.push_back(write);
  endfunction

  function automatic void take_w();
    if (writes.size() == 0) begin
      w_early++;
      return;
    end
    writes[0].beats--;
    if (writes[0].beats == 0) bresps.push_back(writes.pop_front());
  endfunction

  function automatic void take_r(hnv_host_r_t r);
    foreach (reads[i])
      if (reads[i].id == r.id) begin
        reads[i].beats--;
        if (r.last != (reads[i].beats == 0))
          tb_error($sformatf("host R ID %0d for the read at %h has RLAST %0d with %0d beats owed",
                             r.id, reads[i].addr, r.last, reads[i].beats));
        if (reads[i].beats == 0) reads.delete(i);
        return;
      end
    host_port_stray++;
    tb_error($sformatf("host R beat with ID %0d and no read of that ID open", r.id));
  endfunction

  function automatic void take_b(hnv_host_b_t b);
    foreach (bresps[i])
      if (bresps[i].id == b.id) begin
        bresps.delete(i);
        return;
      end
    host_port_stray++;
    tb_error($sformatf("host B with ID %0d and no write of that ID with all its W beats", b.id));
  endfunction

  function automatic int unsigned owed();
    int unsigned total;
    total = w_early + bresps.size();
    foreach (reads[i]) total += reads[i].beats;
    foreach (writes[i]) total += writes[i].beats;
    return total;
  endfunction

  // END-OF-TEST REPORT

  function automatic void report();
    foreach (reads[i])
      tb_error($sformatf("host read ID %0d at %h taken at %0d still owes %0d R beats", reads[i].id,
                         reads[i].addr, reads[i].stamp, reads[i].beats));
    foreach (writes[i])
      tb_error($sformatf("host write ID %0d at %h taken at %0d still owes %0d W beats",
                         writes[i].id, writes[i].addr, writes[i].stamp, writes[i].beats));
    foreach (bresps[i])
      tb_error($sformatf("host write ID %0d at %h taken at %0d has no B", bresps[i].id,
                         bresps[i].addr, bresps[i].stamp));
    if (w_early != 0) tb_error($sformatf("%0d host W beats taken with no AW", w_early));
    if (host_req_i.ar_valid)
      tb_error($sformatf("host AR at %h waits at the port", host_req_i.ar.addr));
    if (host_req_i.aw_valid)
      tb_error($sformatf("host AW at %h waits at the port", host_req_i.aw.addr));
    if (host_req_i.w_valid) tb_error("host W beat waits at the port");
  endfunction

  // MONITOR
  // AW before W and W before B within a cycle, as the channels order them.

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_port_reset_dropped += reads.size() + writes.size() + bresps.size() + w_early;
      reads.delete();
      writes.delete();
      bresps.delete();
      w_early = 0;
      host_port_owed = 0;
      if (host_port_report) begin
        report();
        host_port_report = 0;
      end
    end else begin
      if (host_req_i.ar_valid && host_rsp_i.ar_ready ||
          host_req_i.aw_valid && host_rsp_i.aw_ready || host_req_i.w_valid && host_rsp_i.w_ready)
        host_port_last_take = cycle;
      if (host_req_i.ar_valid && host_rsp_i.ar_ready) take_ar(host_req_i.ar);
      if (host_req_i.aw_valid && host_rsp_i.aw_ready) take_aw(host_req_i.aw);
      if (host_req_i.w_valid && host_rsp_i.w_ready) take_w();
      if (host_rsp_i.r_valid && host_req_i.r_ready) take_r(host_rsp_i.r);
      if (host_rsp_i.b_valid && host_req_i.b_ready) take_b(host_rsp_i.b);
      host_port_owed = owed();
      if (host_port_report) begin
        report();
        host_port_report = 0;
      end
    end
  end

endmodule
