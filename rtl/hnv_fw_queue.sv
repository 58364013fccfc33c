// Routed-command FIFO and firmware completions.
module hnv_fw_queue
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  hnv_ctrl_t                    ctrl_i,
    // routed commands from the parser
    input  logic                         rcmd_valid_i,
    input  hnv_rcmd_t                    rcmd_i,
    output logic                         rcmd_ready_o,
    // FIFO head seen through the firmware window
    output logic                         rcmd_head_valid_o,
    output hnv_rcmd_t                    rcmd_head_o,
    output logic        [RcmdCountW-1:0] rcmd_count_o,
    input  logic                         rcmd_pop_i,
    // firmware completions
    input  logic                         fw_cpl_valid_i,
    input  hnv_fw_cpl_t                  fw_cpl_i,
    output logic                         fw_cpl_ready_o,
    output logic                         ev_valid_o,
    output hnv_ctx_ev_t                  ev_o,
    input  logic                         ev_ready_i,
    output logic                         idle_o
);

  localparam int unsigned FifoCountW = $clog2(Cfg.routed_fifo_entries + 1);

  logic [FifoCountW-1:0] fifo_count;
  logic                  active_q;  // low in reset and the cycle after
  logic                  unused_ctrl;

  assign unused_ctrl = ctrl_i.enabled ^ ctrl_i.stop;

  // ROUTED COMMANDS
  // The FIFO is flushed by reinit, so no tag from before a disable is left
  // for firmware to complete.
  hnv_fifo_ram #(
      .T    (hnv_rcmd_t),
      .Depth(Cfg.routed_fifo_entries)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (rcmd_valid_i),
      .in_ready_o (rcmd_ready_o),
      .in_data_i  (rcmd_i),
      .out_valid_o(rcmd_head_valid_o),
      .out_ready_i(rcmd_pop_i),
      .out_data_o (rcmd_head_o),
      .count_o    (fifo_count)
  );

  assign rcmd_count_o   = RcmdCountW'(fifo_count);

  // FIRMWARE COMPLETIONS

  assign fw_cpl_ready_o = active_q && (!ev_valid_o || ev_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_o <= 1'b0;
      ev_o       <= '0;
    end else if (ctrl_i.reinit) begin
      ev_valid_o <= 1'b0;
    end else if (fw_cpl_ready_o) begin
      ev_valid_o <= fw_cpl_valid_i;
      if (fw_cpl_valid_i) begin
        ev_o        <= '0;
        ev_o.tag    <= fw_cpl_i.tag;
        ev_o.op     <= CtxEvFwCpl;
        ev_o.status <= fw_cpl_i.status;
        ev_o.dw0    <= fw_cpl_i.dw0;
      end
    end
  end

  assign idle_o = !ev_valid_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
    ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o
  ));

  a_ev_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_valid_o |-> ev_o.op == CtxEvFwCpl);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rcmd_count_o) <= Cfg.routed_fifo_entries);

  a_head_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rcmd_head_valid_o |-> rcmd_count_o != '0);
`endif

endmodule
