// SQE decode, field checks and routing.
module hnv_cmd_parser
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  hnv_ctrl_t                          ctrl_i,
    // staged SQEs
    input  logic                               sqe_valid_i,
    input  hnv_staged_sqe_t                    sqe_i,
    output logic                               sqe_ready_o,
    // namespace table
    input  logic                               ns_valid_i,
    input  hnv_ns_entry_t                      ns_i,
    input  logic            [NumQueuesMax-1:0] sq_deleting_i,
    // tag allocation
    input  logic                               tag_valid_i,
    input  logic            [        TagW-1:0] tag_i,
    output logic                               tag_ready_o,
    // new contexts
    output logic                               ctx_new_valid_o,
    output hnv_ctx_new_t                       ctx_new_o,
    input  logic                               ctx_new_ready_i,
    // routed commands
    output logic                               rcmd_valid_o,
    output hnv_rcmd_t                          rcmd_o,
    input  logic                               rcmd_ready_i,
    output logic                               idle_o
);

  localparam int unsigned NumNs = Cfg.num_ns;
  localparam int unsigned MdtsBlocks512 = Cfg.mdts_bytes / 512;
  localparam int unsigned MdtsBlocks4k = Cfg.mdts_bytes / 4096;
  localparam int unsigned PageBytes = Cfg.page_bytes;
  localparam int unsigned SpanW = XferLenW + 1;

  typedef enum logic [1:0] {
    OutEmpty,
    OutTag,
    OutCtx,
    OutRcmd
  } out_state_e;

  typedef struct packed {
    logic [63:0] nsze;
    logic        active;
    logic        lba_4k;
    logic        route_fw;
  } ns_row_t;

  // Decoded command carried down the pipeline
  typedef struct packed {
    hnv_sqe_t            sqe;
    logic [QidW-1:0]     sqid;
    hnv_pool_e           pool;
    logic                deleting;
    logic                route_fw;
    logic                is_rw;
    logic                ns_ok;
    logic                psdt_bad;
    logic                mdts_bad;
    logic [63:0]         nsze;
    logic                lba_4k;
    logic [XferLenW-1:0] data_len;
  } decode_t;

  ns_row_t         [NumNs-1:0] ns_table_q;

  logic                        advance;
  logic                        s1_valid_q;
  hnv_staged_sqe_t             s1_sqe_q;
  logic                        s1_deleting_q;
  decode_t                     s1_decode;
  logic            [     32:0] s1_end_low;  // SLBA + NLB + 1, low word with carry
  logic                        s2_valid_q;
  decode_t                     s2_q;
  logic            [     32:0] s2_end_low_q;
  logic                        s2_lo_gt;
  logic            [     32:0] s2_end_high;
  logic                        s2_prp_bad;
  logic                        s3_valid_q;
  decode_t                     s3_q;
  logic                        s3_lo_gt_q;
  logic            [     32:0] s3_end_high_q;
  logic                        s3_prp_bad_q;
  hnv_ctx_new_t                s3_ctx;

  logic                        halt_new;
  out_state_e                  out_state_q;
  hnv_ctx_new_t                out_ctx_q;
  hnv_sqe_t                    out_sqe_q;

  // NAMESPACE TABLE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ns_table_q <= '0;
    end else if (ns_valid_i && 32'(ns_i.index) < NumNs) begin
      ns_table_q[ns_i.index] <= '{
          nsze: ns_i.nsze,
          active: ns_i.active,
          lba_4k: ns_i.lba_4k,
          route_fw: ns_i.route_fw
      };
    end
  end

  // PIPELINE CONTROL
  // Every stage moves together whenever the output stage is empty.

  assign advance     = out_state_q == OutEmpty;
  assign sqe_ready_o = !s1_valid_q || advance;

  // STAGE 1: CAPTURE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      s1_valid_q <= 1'b0;
    end else if (sqe_ready_o) begin
      s1_valid_q <= sqe_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sqe_ready_o && sqe_valid_i) begin
      s1_sqe_q      <= sqe_i;
      s1_deleting_q <= sq_deleting_i[sqe_i.sqid];
    end
  end

  // STAGE 2: DECODE AND NAMESPACE LOOKUP

  always_comb begin
    logic [      15:0] nlb;
    logic [NsIdxW-1:0] ns_index;
    logic [      16:0] blocks;
    logic [       7:0] opcode;

    nlb = s1_sqe_q.sqe.cdw12[15:0];
    opcode = s1_sqe_q.sqe.cdw0.opcode;
    ns_index = NsIdxW'(s1_sqe_q.sqe.nsid - 1'b1);
    blocks = 17'(nlb) + 1'b1;

    s1_decode = '0;
    s1_decode.sqe = s1_sqe_q.sqe;
    s1_decode.sqid = s1_sqe_q.sqid;
    s1_decode.pool = s1_sqe_q.pool;
    s1_decode.deleting = s1_deleting_q;
    s1_decode.is_rw = opcode inside {OpcRead, OpcWrite};
    s1_decode.ns_ok    = s1_sqe_q.sqe.nsid != '0 && s1_sqe_q.sqe.nsid <= NumNs &&
        ns_table_q[ns_index].active;
    s1_decode.route_fw = s1_sqe_q.sqid == '0 || s1_sqe_q.sqe.cdw0.fuse != '0 ||
        !(opcode inside {OpcRead, OpcWrite, OpcFlush}) ||
        (opcode == OpcFlush && s1_sqe_q.sqe.nsid == NsidBroadcast) ||
        (s1_decode.ns_ok && ns_table_q[ns_index].route_fw);
    s1_decode.psdt_bad = s1_sqe_q.sqe.cdw0.psdt == PsdtReserved;
    s1_decode.nsze = ns_table_q[ns_index].nsze;
    s1_decode.lba_4k = ns_table_q[ns_index].lba_4k;
    s1_decode.mdts_bad = ns_table_q[ns_index].lba_4k ? 32'(nlb) >= MdtsBlocks4k :
        32'(nlb) >= MdtsBlocks512;
    if (s1_decode.is_rw && !s1_decode.mdts_bad) begin
      s1_decode.data_len = ns_table_q[ns_index].lba_4k ? XferLenW'({blocks, 12'b0}) :
          XferLenW'({blocks, 9'b0});
    end
    s1_end_low = 33'(s1_sqe_q.sqe.cdw10) + 33'(blocks);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s2_q         <= s1_decode;
      s2_end_low_q <= s1_end_low;
    end
  end

  // STAGE 3: LBA RANGE HIGH WORD AND PRP OFFSETS

  always_comb begin
    logic [   SpanW-1:0] span;
    logic [PageOffW-1:0] prp1;
    logic [PageOffW-1:0] prp2;

    prp1        = s2_q.sqe.dptr.prp1[PageOffW-1:0];
    prp2        = s2_q.sqe.dptr.prp2[PageOffW-1:0];
    s2_end_high = 33'(s2_q.sqe.cdw11) + 33'(s2_end_low_q[32]);
    s2_lo_gt    = s2_end_low_q[31:0] > s2_q.nsze[31:0];

    span        = SpanW'(prp1) + SpanW'(s2_q.data_len);
    s2_prp_bad  = prp1[1:0] != 2'b00;
    if (span > SpanW'(2 * PageBytes)) begin
      s2_prp_bad = s2_prp_bad || prp2[2:0] != 3'b000;
    end else if (span > SpanW'(PageBytes)) begin
      s2_prp_bad = s2_prp_bad || prp2 != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (ctrl_i.reinit) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s3_q          <= s2_q;
      s3_lo_gt_q    <= s2_lo_gt;
      s3_end_high_q <= s2_end_high;
      s3_prp_bad_q  <= s2_prp_bad;
    end
  end

  // STAGE 4: STATUS AND ROUTE

  always_comb begin
    logic lba_out_of_range;

    lba_out_of_range = s3_end_high_q > {1'b0, s3_q.nsze[63:32]} ||
        (s3_end_high_q == {1'b0, s3_q.nsze[63:32]} && s3_lo_gt_q);

    s3_ctx = '0;
    s3_ctx.fields.sqid = s3_q.sqid;
    s3_ctx.fields.cid = s3_q.sqe.cdw0.cid;
    s3_ctx.fields.opcode = s3_q.sqe.cdw0.opcode;
    s3_ctx.fields.ns_index = NsIdxW'(s3_q.sqe.nsid - 1'b1);
    s3_ctx.fields.slba = {s3_q.sqe.cdw11, s3_q.sqe.cdw10};
    s3_ctx.fields.nlb = s3_q.sqe.cdw12[15:0];
    s3_ctx.fields.fua = s3_q.sqe.cdw12[30];
    s3_ctx.fields.lba_4k = s3_q.lba_4k;
    s3_ctx.fields.psdt = hnv_psdt_e'(s3_q.sqe.cdw0.psdt);
    s3_ctx.fields.dptr = s3_q.sqe.dptr;
    s3_ctx.fields.pool = s3_q.pool;
    s3_ctx.fields.routed = s3_q.route_fw;

    if (s3_q.route_fw) begin
      s3_ctx.route = RouteFw;
      s3_ctx.fields.to_device = s3_q.sqe.cdw0.opcode[1:0] == 2'b01;
    end else begin
      s3_ctx.fields.to_device = s3_q.sqe.cdw0.opcode == OpcWrite;
      s3_ctx.fields.data_len = s3_q.data_len;
      s3_ctx.route = RouteError;
      if (s3_q.deleting) begin
        s3_ctx.status = hnv_error_status(ScAbortSqDeletion);
      end else if (!s3_q.ns_ok) begin
        s3_ctx.status = hnv_error_status(ScInvalidNamespace);
      end else if (s3_q.psdt_bad) begin
        s3_ctx.status = hnv_error_status(ScInvalidField);
      end else if (s3_q.is_rw && s3_q.mdts_bad) begin
        s3_ctx.status = hnv_error_status(ScInvalidField);
      end else if (s3_q.is_rw && lba_out_of_range) begin
        s3_ctx.status = hnv_error_status(ScLbaOutOfRange);
      end else if (s3_q.is_rw && s3_q.sqe.cdw0.psdt == PsdtPrp && s3_prp_bad_q) begin
        s3_ctx.status = hnv_error_status(ScPrpOffsetInvalid);
      end else begin
        s3_ctx.route = RouteHw;
      end
    end
  end

  // OUTPUT: TAG, CONTEXT, ROUTED COMMAND
  // A command reaching this stage during a disable is dropped before it takes
  // a tag, because the drain reinitializes the context table anyway. A routed
  // command still waiting for FIFO room at the stop is dropped too. Only the
  // reinitialization empties that FIFO, and it waits for this unit to go idle.

  assign halt_new        = ctrl_i.stop || !ctrl_i.enabled;
  assign tag_ready_o     = out_state_q == OutTag && !halt_new;
  assign ctx_new_valid_o = out_state_q == OutCtx;
  assign ctx_new_o       = out_ctx_q;
  assign rcmd_valid_o    = out_state_q == OutRcmd && !halt_new;

  always_comb begin
    rcmd_o      = '0;
    rcmd_o.tag  = out_ctx_q.tag;
    rcmd_o.sqid = out_ctx_q.fields.sqid;
    rcmd_o.sqe  = out_sqe_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OutEmpty;
    end else if (ctrl_i.reinit) begin
      out_state_q <= OutEmpty;
    end else begin
      unique case (out_state_q)
        OutEmpty: begin
          if (s3_valid_q && !halt_new) out_state_q <= OutTag;
        end
        OutTag: begin
          if (halt_new) begin
            out_state_q <= OutEmpty;
          end else if (tag_valid_i) begin
            out_state_q <= OutCtx;
          end
        end
        OutCtx: begin
          if (ctx_new_ready_i) begin
            out_state_q <= (out_ctx_q.route == RouteFw) ? OutRcmd : OutEmpty;
          end
        end
        OutRcmd: begin
          if (rcmd_ready_i || halt_new) out_state_q <= OutEmpty;
        end
        default: out_state_q <= OutEmpty;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_state_q == OutEmpty && s3_valid_q) begin
      out_ctx_q <= s3_ctx;
      out_sqe_q <= s3_q.sqe;
    end
    if (tag_ready_o && tag_valid_i) begin
      out_ctx_q.tag <= tag_i;
    end
  end

  assign idle_o = !s1_valid_q && !s2_valid_q && !s3_valid_q && out_state_q == OutEmpty;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_ctx_new_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      ctx_new_valid_o && !ctx_new_ready_i |=> ctx_new_valid_o && $stable(
      ctx_new_o
  ));

  // Held until taken, unless the stop drops it
  a_rcmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      rcmd_valid_o && !rcmd_ready_i |=> ctrl_i.stop || (rcmd_valid_o && $stable(
      rcmd_o
  )));

  a_rcmd_none_under_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.stop |-> !rcmd_valid_o);

  a_rcmd_dropped_at_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      ctrl_i.stop && out_state_q == OutRcmd |=> out_state_q == OutEmpty);

  a_rcmd_only_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rcmd_valid_o |-> out_ctx_q.route == RouteFw);

  a_error_has_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_new_valid_o && ctx_new_o.route == RouteError |-> ctx_new_o.status.sc != ScSuccess);

  a_hw_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_new_valid_o && ctx_new_o.route == RouteHw |->
      ctx_new_o.fields.data_len <= XferLenW'(Cfg.mdts_bytes));

  a_ns_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ns_valid_i |-> 32'(ns_i.index) < NumNs);
`endif

endmodule
