// Host AXI4 master: channel arbitration and ID routing.
module hnv_host_port
  import hnv_pkg::*;
#(
    parameter type host_req_t = hnv_host_req_t,
    parameter type host_rsp_t = hnv_host_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output host_req_t                       host_req_o,
    input  host_rsp_t                       host_rsp_i,
    // reads
    input  logic         [NumHostRdSrc-1:0] ar_valid_i,
    input  hnv_host_ax_t [NumHostRdSrc-1:0] ar_i,
    output logic         [NumHostRdSrc-1:0] ar_ready_o,
    output logic         [NumHostRdSrc-1:0] r_valid_o,
    output hnv_host_r_t                     r_o,
    input  logic         [NumHostRdSrc-1:0] r_ready_i,
    // writes
    input  logic         [NumHostWrSrc-1:0] aw_valid_i,
    input  hnv_host_ax_t [NumHostWrSrc-1:0] aw_i,
    output logic         [NumHostWrSrc-1:0] aw_ready_o,
    input  logic         [NumHostWrSrc-1:0] w_valid_i,
    input  hnv_host_w_t  [NumHostWrSrc-1:0] w_i,
    output logic         [NumHostWrSrc-1:0] w_ready_o,
    output logic         [NumHostWrSrc-1:0] b_valid_o,
    output hnv_host_b_t                     b_o,
    input  logic         [NumHostWrSrc-1:0] b_ready_i,
    output logic                            idle_o
);

  localparam int unsigned RdSrcW = $clog2(NumHostRdSrc);
  localparam int unsigned WrSrcW = $clog2(NumHostWrSrc);
  localparam int unsigned WrOrderDepth = 8;  // AWs granted whose WLAST has not passed

  typedef logic [WrSrcW-1:0] wr_src_t;

  // AR ARBITRATION

  logic         [NumHostRdSrc-1:0] ar_gnt;
  logic         [      RdSrcW-1:0] ar_gnt_idx;
  logic                            ar_in_ready;
  logic                            ar_push;
  hnv_host_ax_t                    ar_out;
  logic                            ar_out_valid;

  hnv_rr_arb #(
      .N(NumHostRdSrc)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_valid_i),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_gnt_idx),
      .advance_i(ar_push)
  );

  assign ar_push    = |ar_valid_i & ar_in_ready;
  assign ar_ready_o = ar_gnt & {NumHostRdSrc{ar_in_ready}};

  hnv_reg_slice #(
      .T(hnv_host_ax_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_i[ar_gnt_idx]),
      .out_valid_o(ar_out_valid),
      .out_ready_i(host_rsp_i.ar_ready),
      .out_data_o (ar_out)
  );

  // R ROUTING

  logic              r_in_ready;
  logic              r_out_valid;
  logic              r_out_ready;
  logic [RdSrcW-1:0] r_dest;

  hnv_reg_slice #(
      .T(hnv_host_r_t)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (host_rsp_i.r_valid),
      .in_ready_o (r_in_ready),
      .in_data_i  (host_rsp_i.r),
      .out_valid_o(r_out_valid),
      .out_ready_i(r_out_ready),
      .out_data_o (r_o)
  );

  always_comb begin
    if (r_o.id == HostIdSqe) begin
      r_dest = RdSrcW'(HostRdFetch);
    end else if (r_o.id == HostIdDesc) begin
      r_dest = RdSrcW'(HostRdDesc);
    end else begin
      r_dest = RdSrcW'(HostRdDma);
    end
  end

  always_comb begin
    r_valid_o         = '0;
    r_valid_o[r_dest] = r_out_valid;
  end

  assign r_out_ready = r_ready_i[r_dest];

  // AW ARBITRATION

  logic         [NumHostWrSrc-1:0] aw_gnt;
  logic         [      WrSrcW-1:0] aw_gnt_idx;
  logic                            aw_in_ready;
  logic                            aw_push;
  logic                            aw_open;
  hnv_host_ax_t                    aw_out;
  logic                            aw_out_valid;
  logic                            order_in_ready;

  hnv_rr_arb #(
      .N(NumHostWrSrc)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_valid_i),
      .gnt_o    (aw_gnt),
      .gnt_idx_o(aw_gnt_idx),
      .advance_i(aw_push)
  );

  assign aw_open    = aw_in_ready & order_in_ready;
  assign aw_push    = |aw_valid_i & aw_open;
  assign aw_ready_o = aw_gnt & {NumHostWrSrc{aw_open}};

  hnv_reg_slice #(
      .T(hnv_host_ax_t)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_i[aw_gnt_idx]),
      .out_valid_o(aw_out_valid),
      .out_ready_i(host_rsp_i.aw_ready),
      .out_data_o (aw_out)
  );

  // W ORDER
  // The source of every granted AW is queued here, and only the source at
  // the head may pass W beats, so W follows AW order.

  wr_src_t                                  order_head;
  logic                                     order_valid;
  logic                                     order_pop;
  logic        [$clog2(WrOrderDepth+1)-1:0] order_count;
  logic                                     w_in_valid;
  logic                                     w_in_ready;
  hnv_host_w_t                              w_out;
  logic                                     w_out_valid;

  hnv_fifo #(
      .T    (wr_src_t),
      .Depth(WrOrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (order_in_ready),
      .in_data_i  (aw_gnt_idx),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  assign w_in_valid = order_valid & w_valid_i[order_head];
  assign order_pop  = w_in_valid & w_in_ready & w_i[order_head].last;

  always_comb begin
    w_ready_o             = '0;
    w_ready_o[order_head] = order_valid & w_in_ready;
  end

  hnv_reg_slice #(
      .T(hnv_host_w_t)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_i[order_head]),
      .out_valid_o(w_out_valid),
      .out_ready_i(host_rsp_i.w_ready),
      .out_data_o (w_out)
  );

  // B ROUTING

  logic              b_in_ready;
  logic              b_out_valid;
  logic              b_out_ready;
  logic [WrSrcW-1:0] b_dest;

  hnv_reg_slice #(
      .T(hnv_host_b_t)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (host_rsp_i.b_valid),
      .in_ready_o (b_in_ready),
      .in_data_i  (host_rsp_i.b),
      .out_valid_o(b_out_valid),
      .out_ready_i(b_out_ready),
      .out_data_o (b_o)
  );

  assign b_dest = (b_o.id == HostIdCqe) ? WrSrcW'(HostWrCpl) : WrSrcW'(HostWrDma);

  always_comb begin
    b_valid_o         = '0;
    b_valid_o[b_dest] = b_out_valid;
  end

  assign b_out_ready = b_ready_i[b_dest];

  // HOST CHANNELS

  always_comb begin
    host_req_o          = '0;
    host_req_o.ar       = ar_out;
    host_req_o.ar_valid = ar_out_valid;
    host_req_o.r_ready  = r_in_ready;
    host_req_o.aw       = aw_out;
    host_req_o.aw_valid = aw_out_valid;
    host_req_o.w        = w_out;
    host_req_o.w_valid  = w_out_valid;
    host_req_o.b_ready  = b_in_ready;
  end

  assign idle_o = !ar_out_valid & !r_out_valid & !aw_out_valid & !w_out_valid & !b_out_valid &
      (order_count == '0);

  // ASSERTIONS

`ifndef SYNTHESIS
  for (genvar s = 0; s < NumHostRdSrc; s++) begin : g_rd_src_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        r_valid_o[s] && !r_ready_i[s] |=> r_valid_o[s] && $stable(
        r_o
    ));
  end

  for (genvar s = 0; s < NumHostWrSrc; s++) begin : g_wr_src_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        b_valid_o[s] && !b_ready_i[s] |=> b_valid_o[s] && $stable(
        b_o
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        w_ready_o[s] |-> order_valid && order_head == wr_src_t'(s));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_req_o.ar_valid && !host_rsp_i.ar_ready |=>
      host_req_o.ar_valid && $stable(
      host_req_o.ar
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_req_o.aw_valid && !host_rsp_i.aw_ready |=>
      host_req_o.aw_valid && $stable(
      host_req_o.aw
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_req_o.w_valid && !host_rsp_i.w_ready |=>
      host_req_o.w_valid && $stable(
      host_req_o.w
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      ar_ready_o
  ) && $onehot0(
      aw_ready_o
  ) && $onehot0(
      w_ready_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_out_valid |-> r_o.id <= HostIdDesc);
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_out_valid |-> b_o.id <= HostIdCqe);
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_push |-> order_in_ready);
`endif

endmodule
