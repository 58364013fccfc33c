// Handshake, reset and disable checks on every port of the block.
module hnv_tb_checks
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input hnv_lite_req_t   reg_req_i,
    input hnv_lite_rsp_t   reg_rsp_i,
    input hnv_host_req_t   host_req_i,
    input hnv_host_rsp_t   host_rsp_i,
    input hnv_buf_req_t    buf_req_i,
    input hnv_buf_rsp_t    buf_rsp_i,
    input logic            msix_valid_i,
    input logic [VecW-1:0] msix_vector_i,
    input logic            msix_ready_i,
    input hnv_be_req_t     be_req_i,
    input hnv_be_rsp_t     be_rsp_i
);

  // OUTPUTS IN RESET

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (reg_rsp_i.aw_ready || reg_rsp_i.w_ready || reg_rsp_i.ar_ready || reg_rsp_i.b_valid ||
          reg_rsp_i.r_valid)
        tb_error("register port handshake output high in reset");
      if (host_req_i.aw_valid || host_req_i.w_valid || host_req_i.ar_valid ||
          host_req_i.b_ready || host_req_i.r_ready)
        tb_error("host port handshake output high in reset");
      if (buf_req_i.aw_valid || buf_req_i.w_valid || buf_req_i.ar_valid || buf_req_i.b_ready ||
          buf_req_i.r_ready)
        tb_error("buffer port handshake output high in reset");
      if (msix_valid_i) tb_error("MSI-X valid high in reset");
      if (be_req_i.cmd_valid || be_req_i.xrsp_valid || be_req_i.xreq_ready ||
          be_req_i.crsp_ready)
        tb_error("back-end handshake output high in reset");
    end
  end

  // NOTHING NEW AFTER A DISABLE
  // A request starts when its valid rises or stays up after a handshake.

  logic host_ar_busy, host_aw_busy, buf_ar_busy, buf_aw_busy, be_cmd_busy;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ar_busy <= 1'b0;
      host_aw_busy <= 1'b0;
      buf_ar_busy <= 1'b0;
      buf_aw_busy <= 1'b0;
      be_cmd_busy <= 1'b0;
    end else begin
      if (host_req_i.ar_valid && !host_ar_busy)
        note_request_rise($sformatf("host read at %h", host_req_i.ar.addr));
      if (host_req_i.aw_valid && !host_aw_busy)
        note_request_rise($sformatf("host write at %h", host_req_i.aw.addr));
      if (buf_req_i.ar_valid && !buf_ar_busy) note_request_rise("buffer read");
      if (buf_req_i.aw_valid && !buf_aw_busy) note_request_rise("buffer write");
      if (be_req_i.cmd_valid && !be_cmd_busy) note_request_rise("back-end command");
      host_ar_busy <= host_req_i.ar_valid && !host_rsp_i.ar_ready;
      host_aw_busy <= host_req_i.aw_valid && !host_rsp_i.aw_ready;
      buf_ar_busy <= buf_req_i.ar_valid && !buf_rsp_i.ar_ready;
      buf_aw_busy <= buf_req_i.aw_valid && !buf_rsp_i.aw_ready;
      be_cmd_busy <= be_req_i.cmd_valid && !be_rsp_i.cmd_ready;
    end
  end

  // REQUEST STARTS AFTER A DISABLE

  logic host_ar_took, host_aw_took, buf_ar_took, buf_aw_took, be_cmd_took;
  logic msix_busy, msix_took;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ar_took <= 1'b0;
      host_aw_took <= 1'b0;
      buf_ar_took <= 1'b0;
      buf_aw_took <= 1'b0;
      be_cmd_took <= 1'b0;
      msix_busy <= 1'b0;
      msix_took <= 1'b0;
    end else begin
      if (host_req_i.ar_valid && !host_ar_busy) note_disable_start("host AR", host_ar_took);
      if (host_req_i.aw_valid && !host_aw_busy) note_disable_start("host AW", host_aw_took);
      if (buf_req_i.ar_valid && !buf_ar_busy) note_disable_start("buffer AR", buf_ar_took);
      if (buf_req_i.aw_valid && !buf_aw_busy) note_disable_start("buffer AW", buf_aw_took);
      if (be_req_i.cmd_valid && !be_cmd_busy) note_disable_start("back-end command", be_cmd_took);
      if (msix_valid_i && !msix_busy) note_disable_start("MSI-X", msix_took);
      host_ar_took <= host_req_i.ar_valid && host_rsp_i.ar_ready;
      host_aw_took <= host_req_i.aw_valid && host_rsp_i.aw_ready;
      buf_ar_took <= buf_req_i.ar_valid && buf_rsp_i.ar_ready;
      buf_aw_took <= buf_req_i.aw_valid && buf_rsp_i.aw_ready;
      be_cmd_took <= be_req_i.cmd_valid && be_rsp_i.cmd_ready;
      msix_busy <= msix_valid_i && !msix_ready_i;
      msix_took <= msix_valid_i && msix_ready_i;
    end
  end

  // VALID HELD, PAYLOAD STABLE

`define HNV_TB_HOLD(name, valid, ready, payload) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
      (valid) && !(ready) |=> (valid) && $stable(payload)) \
  else tb_error(`"name: valid dropped or payload changed before ready`");

  `HNV_TB_HOLD(host_ar_hold, host_req_i.ar_valid, host_rsp_i.ar_ready, host_req_i.ar)
  `HNV_TB_HOLD(host_aw_hold, host_req_i.aw_valid, host_rsp_i.aw_ready, host_req_i.aw)
  `HNV_TB_HOLD(host_w_hold, host_req_i.w_valid, host_rsp_i.w_ready, host_req_i.w)
  `HNV_TB_HOLD(buf_ar_hold, buf_req_i.ar_valid, buf_rsp_i.ar_ready, buf_req_i.ar)
  `HNV_TB_HOLD(buf_aw_hold, buf_req_i.aw_valid, buf_rsp_i.aw_ready, buf_req_i.aw)
  `HNV_TB_HOLD(buf_w_hold, buf_req_i.w_valid, buf_rsp_i.w_ready, buf_req_i.w)
  `HNV_TB_HOLD(reg_b_hold, reg_rsp_i.b_valid, reg_req_i.b_ready, reg_rsp_i.b_resp)
  `HNV_TB_HOLD(reg_r_hold, reg_rsp_i.r_valid, reg_req_i.r_ready,
               {reg_rsp_i.r_data, reg_rsp_i.r_resp})
  `HNV_TB_HOLD(msix_hold, msix_valid_i, msix_ready_i, msix_vector_i)
  `HNV_TB_HOLD(be_cmd_hold, be_req_i.cmd_valid, be_rsp_i.cmd_ready, be_req_i.cmd)
  `HNV_TB_HOLD(be_xrsp_hold, be_req_i.xrsp_valid, be_rsp_i.xrsp_ready, be_req_i.xrsp)

`undef HNV_TB_HOLD

  // The models obey the same rule on their own side
  tb_r_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_rsp_i.r_valid && !host_req_i.r_ready |=> host_rsp_i.r_valid && $stable(host_rsp_i.r))
  else tb_error("host model dropped R");
  tb_xreq_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_rsp_i.xreq_valid && !be_req_i.xreq_ready |=> be_rsp_i.xreq_valid &&
      $stable(be_rsp_i.xreq))
  else tb_error("back-end model dropped a transfer request");

  // IDS

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (host_req_i.ar_valid && host_req_i.ar.id > HostIdDesc)
        tb_error($sformatf("host AR ID %0d out of range", host_req_i.ar.id));
      if (host_req_i.aw_valid && host_req_i.aw.id > HostIdCqe)
        tb_error($sformatf("host AW ID %0d out of range", host_req_i.aw.id));
    end
  end

  // HOST REQUESTS AND ANSWERS

  hnv_tb_host_ledger u_host_ledger (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .host_req_i(host_req_i),
      .host_rsp_i(host_rsp_i)
  );

  // SQE READS AFTER A DELETE OR HALT

  hnv_tb_sqe_stop u_sqe_stop (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .reg_req_i (reg_req_i),
      .reg_rsp_i (reg_rsp_i),
      .host_req_i(host_req_i),
      .host_rsp_i(host_rsp_i)
  );

  // STRICT SQE READS AND HALTED CQ WRITES

  hnv_tb_port_bounds u_port_bounds (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .reg_req_i (reg_req_i),
      .reg_rsp_i (reg_rsp_i),
      .host_req_i(host_req_i),
      .host_rsp_i(host_rsp_i)
  );

  // TRANSFER RESPONSES AND EVTXFERDONE AFTER HOST B

  hnv_tb_xrsp_check u_xrsp_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .reg_req_i (reg_req_i),
      .reg_rsp_i (reg_rsp_i),
      .host_req_i(host_req_i),
      .host_rsp_i(host_rsp_i),
      .be_req_i  (be_req_i),
      .be_rsp_i  (be_rsp_i)
  );

endmodule
