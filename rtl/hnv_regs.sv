// Register target for BAR0, doorbells and the firmware window.
module hnv_regs
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg,
    parameter type lite_req_t = hnv_lite_req_t,
    parameter type lite_rsp_t = hnv_lite_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hnv_ctrl_t                       ctrl_i,
    // register target
    input  lite_req_t                       reg_req_i,
    output lite_rsp_t                       reg_rsp_o,
    // controller registers
    output hnv_cc_t                         cc_o,
    output hnv_aqa_t                        aqa_o,
    output logic           [ HostAddrW-1:0] asq_o,
    output logic           [ HostAddrW-1:0] acq_o,
    input  logic                            csts_rdy_i,
    input  logic           [           7:0] fw_status_i,
    input  logic                            evt_lost_i,
    // doorbells
    output logic                            db_valid_o,
    output hnv_doorbell_t                   db_o,
    // queue commands
    output logic                            qcmd_valid_o,
    output hnv_queue_cmd_t                  qcmd_o,
    input  logic                            qcmd_ready_i,
    // tables
    output logic                            ns_valid_o,
    output hnv_ns_entry_t                   ns_o,
    output hnv_arb_cfg_t                    arb_cfg_o,
    output logic                            vec_valid_o,
    output hnv_vec_cfg_t                    vec_o,
    // routed commands
    input  logic                            rcmd_valid_i,
    input  hnv_rcmd_t                       rcmd_i,
    input  logic           [RcmdCountW-1:0] rcmd_count_i,
    output logic                            rcmd_pop_o,
    // firmware requests
    output logic                            fw_cpl_valid_o,
    output hnv_fw_cpl_t                     fw_cpl_o,
    input  logic                            fw_cpl_ready_i,
    output logic                            fw_xfer_valid_o,
    output hnv_fw_xfer_t                    fw_xfer_o,
    input  logic                            fw_xfer_ready_i,
    output logic                            fw_fetch_valid_o,
    output hnv_fw_fetch_t                   fw_fetch_o,
    input  logic                            fw_fetch_ready_i,
    output logic                            drain_ack_o,
    output logic                            tags_clear_o,
    // firmware events
    input  logic           [ NumEvtSrc-1:0] evt_valid_i,
    input  hnv_event_t     [ NumEvtSrc-1:0] evt_i,
    output logic           [ NumEvtSrc-1:0] evt_ready_o,
    output logic                            fw_irq_o
);

  localparam int unsigned EvtCountW = $clog2(Cfg.event_fifo_entries + 1);
  localparam int unsigned EvtSrcIdxW = $clog2(NumEvtSrc);
  localparam logic [16:0] DoorbellEnd = RegDoorbellBase + 17'(8 * Cfg.num_queues);
  localparam logic [19:0] FwPage = 20'(RegFwBase >> 12);

  localparam logic [63:0] CapValue = {
    8'h00,  // CRMS, NSSS, CMBS, PMRS
    4'd0,  // MPSMAX
    4'd0,  // MPSMIN
    3'b000,  // CPS, BPS
    8'h01,  // CSS, NVM command set
    1'b0,  // NSSRS
    4'd0,  // DSTRD
    CapTimeout,  // TO
    5'd0,
    2'b01,  // AMS, weighted round robin with urgent
    1'b1,  // CQR
    16'(Cfg.queue_entries_max - 1)  // MQES
  };

  typedef enum logic [1:0] {
    WriteIdle,
    WriteHandoff,
    WriteResp
  } write_state_e;

  typedef enum logic [1:0] {
    HandoffQueue,
    HandoffCpl,
    HandoffXfer,
    HandoffFetch
  } handoff_e;

  // ADDRESS DECODE

  typedef struct packed {
    logic bar0;
    logic fw;
    logic mapped;
    logic doorbell;
    logic [16:0] offset;
  } decode_t;

  function automatic decode_t decode(input logic [LiteAddrW-1:2] addr);
    decode_t result;
    logic [11:0] fw_offset;
    result = '0;
    result.offset = {addr[16:2], 2'b00};
    fw_offset = result.offset[11:0];
    result.bar0 = addr[LiteAddrW-1:14] == '0;
    result.fw = addr[LiteAddrW-1:12] == (LiteAddrW - 12)'(FwPage);
    result.doorbell = result.bar0 && result.offset >= RegDoorbellBase && result.offset < DoorbellEnd;
    if (result.bar0) begin
      result.mapped = 1'b1;
    end else if (result.fw) begin
      unique case (fw_offset)
        FwEvtCount, FwEvtData, FwEvtPop, FwIrqStatus, FwRcmdCount, FwRcmdHeader, FwRcmdPop,
        FwEvtTake,
        FwCplDw0, FwCplCtrl, FwXferOffset, FwXferLength, FwXferBuffer, FwXferCtrl,
        FwFetchLength, FwFetchCtrl, FwQueueBaseLo, FwQueueBaseHi, FwQueueCfg, FwQueueCmd,
        FwNsSizeLo, FwNsSizeHi, FwNsCtrl, FwArbWeights, FwVectorCtrl, FwCtrl, FwStatus: begin
          result.mapped = 1'b1;
        end
        default: begin
          result.mapped = fw_offset[11:6] == FwRcmdSqe[11:6];
        end
      endcase
    end
    return result;
  endfunction

  // STATE

  write_state_e                           write_state_q;
  handoff_e                               handoff_q;
  logic                                   read_resp_q;  // R offered
  logic                                   active_q;  // low in reset and the cycle after
  logic                                   aw_held_q;
  logic                                   w_held_q;
  logic                                   ar_held_q;
  logic                  [ LiteAddrW-1:0] aw_addr_q;
  logic                  [ LiteDataW-1:0] w_data_q;
  logic                  [ LiteAddrW-1:0] ar_addr_q;
  logic                                   prefer_read_q;
  logic                  [           1:0] b_resp_q;
  logic                  [           1:0] r_resp_q;
  logic                  [ LiteDataW-1:0] rdata_q;
  logic                                   handoff_ready;
  logic                                   write_free;
  logic                                   read_free;
  logic                                   write_go;
  logic                                   read_go;
  decode_t                                write_decode;
  decode_t                                read_decode;
  logic                  [ LiteDataW-1:0] read_value;

  hnv_cc_t                                cc_q;
  hnv_cc_t                                cc_written;
  hnv_aqa_t                               aqa_written;
  logic                  [        QidW:0] doorbell_index;
  hnv_aqa_t                               aqa_q;
  logic                  [HostAddrW-1:12] asq_q;
  logic                  [HostAddrW-1:12] acq_q;
  logic                                   cfs_q;
  logic                                   tags_clear_q;
  logic                                   evt_lost_q;
  logic                  [           1:0] shst_q;
  logic                  [          31:0] cpl_dw0_q;
  hnv_fw_cpl_reg_t                        cpl_ctrl_q;
  logic                  [          31:0] xfer_offset_q;  // reserved bits kept
  logic                  [          31:0] xfer_length_q;
  logic                  [  BufAddrW-1:0] xfer_buffer_q;
  hnv_fw_tag_dir_reg_t                    xfer_ctrl_q;
  logic                  [          31:0] fetch_length_q;
  hnv_fw_tag_dir_reg_t                    fetch_ctrl_q;
  logic                  [         31:12] queue_base_lo_q;
  logic                  [          31:0] queue_base_hi_q;
  hnv_fw_queue_cfg_reg_t                  queue_cfg_q;
  hnv_fw_queue_cmd_reg_t                  queue_cmd_q;
  logic                  [          31:0] ns_size_lo_q;
  logic                  [          31:0] ns_size_hi_q;
  hnv_fw_ns_ctrl_reg_t                    ns_ctrl_q;
  hnv_fw_arb_reg_t                        arb_q;
  hnv_fw_vector_reg_t                     vector_q;

  logic                                   evt_pop_q;
  logic                                   evt_take;
  logic                                   evt_pop_write;
  logic                                   evt_push;
  logic                                   evt_fifo_ready;
  logic                                   evt_fifo_valid;
  hnv_event_t                             evt_fifo_head;
  logic                  [ EvtCountW-1:0] evt_count;
  logic                  [ NumEvtSrc-1:0] evt_grant;
  logic                  [EvtSrcIdxW-1:0] evt_grant_index;

  logic                                   unused_bits;

  // The firmware window is not reset by a controller disable, and every
  // access is taken as a whole dword.
  assign unused_bits = ^{
    ctrl_i,
    reg_req_i.w_strb,
    aw_addr_q[1:0],
    ar_addr_q[1:0],
    read_decode.doorbell,
    cc_written.reserved_high,
    cc_written.reserved_low,
    aqa_written.reserved_high,
    aqa_written.reserved_low
  };

  // AXI4-LITE CHANNELS
  // A write is taken only with both sides idle. Reads are also taken while a
  // handoff waits for its unit, because firmware may have to take events
  // before that unit can go on.
  assign write_free = write_state_q == WriteIdle && !read_resp_q;
  assign read_free = !read_resp_q && write_state_q != WriteResp;
  assign write_go = write_free && aw_held_q && w_held_q && (!ar_held_q || !prefer_read_q);
  assign read_go = read_free && ar_held_q && !write_go;
  assign write_decode = decode(aw_addr_q[LiteAddrW-1:2]);
  assign read_decode = decode(ar_addr_q[LiteAddrW-1:2]);

  always_comb begin
    reg_rsp_o          = '0;
    reg_rsp_o.aw_ready = active_q && !aw_held_q;
    reg_rsp_o.w_ready  = active_q && !w_held_q;
    reg_rsp_o.ar_ready = active_q && !ar_held_q;
    reg_rsp_o.b_valid  = write_state_q == WriteResp;
    reg_rsp_o.b_resp   = b_resp_q;
    reg_rsp_o.r_valid  = read_resp_q;
    reg_rsp_o.r_resp   = r_resp_q;
    reg_rsp_o.r_data   = rdata_q;
  end

  always_comb begin
    unique case (handoff_q)
      HandoffQueue: handoff_ready = qcmd_ready_i;
      HandoffCpl: handoff_ready = fw_cpl_ready_i;
      HandoffXfer: handoff_ready = fw_xfer_ready_i;
      default: handoff_ready = fw_fetch_ready_i;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state_q <= WriteIdle;
      handoff_q     <= HandoffQueue;
      read_resp_q   <= 1'b0;
      active_q      <= 1'b0;
      aw_held_q     <= 1'b0;
      w_held_q      <= 1'b0;
      ar_held_q     <= 1'b0;
      aw_addr_q     <= '0;
      w_data_q      <= '0;
      ar_addr_q     <= '0;
      prefer_read_q <= 1'b0;
      b_resp_q      <= AxiRespOkay;
      r_resp_q      <= AxiRespOkay;
    end else begin
      active_q <= 1'b1;

      if (reg_rsp_o.aw_ready && reg_req_i.aw_valid) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= reg_req_i.aw_addr;
      end
      if (reg_rsp_o.w_ready && reg_req_i.w_valid) begin
        w_held_q <= 1'b1;
        w_data_q <= reg_req_i.w_data;
      end
      if (reg_rsp_o.ar_ready && reg_req_i.ar_valid) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= reg_req_i.ar_addr;
      end

      unique case (write_state_q)
        WriteIdle: begin
          if (write_go) begin
            aw_held_q     <= 1'b0;
            w_held_q      <= 1'b0;
            prefer_read_q <= 1'b1;
            b_resp_q      <= write_decode.mapped ? AxiRespOkay : AxiRespSlverr;
            write_state_q <= WriteResp;
            if (write_decode.fw) begin
              unique case (write_decode.offset[11:0])
                FwQueueCmd: begin
                  handoff_q     <= HandoffQueue;
                  write_state_q <= WriteHandoff;
                end
                FwCplCtrl: begin
                  handoff_q     <= HandoffCpl;
                  write_state_q <= WriteHandoff;
                end
                FwXferCtrl: begin
                  handoff_q     <= HandoffXfer;
                  write_state_q <= WriteHandoff;
                end
                FwFetchCtrl: begin
                  handoff_q     <= HandoffFetch;
                  write_state_q <= WriteHandoff;
                end
                default: ;
              endcase
            end
          end
        end
        WriteHandoff: begin
          if (handoff_ready) begin
            write_state_q <= WriteResp;
          end
        end
        default: begin
          if (reg_req_i.b_ready) begin
            write_state_q <= WriteIdle;
          end
        end
      endcase

      if (read_go) begin
        ar_held_q     <= 1'b0;
        prefer_read_q <= 1'b0;
        r_resp_q      <= read_decode.mapped ? AxiRespOkay : AxiRespSlverr;
        read_resp_q   <= 1'b1;
      end else if (reg_req_i.r_ready) begin
        read_resp_q <= 1'b0;
      end
    end
  end

  // READ DATA

  always_comb begin
    hnv_fw_rcmd_header_reg_t       header;
    logic                    [3:0] sqe_dword;

    // Fields read 0 while the routed-command FIFO is empty, because its
    // storage is not reset.
    header       = '0;
    header.valid = rcmd_valid_i;
    if (rcmd_valid_i) begin
      header.sqid = rcmd_i.sqid;
      header.tag  = rcmd_i.tag;
    end
    sqe_dword  = read_decode.offset[5:2];
    read_value = '0;

    if (read_decode.bar0) begin
      unique case (read_decode.offset)
        RegCap: read_value = CapValue[31:0];
        RegCap + 17'h4: read_value = CapValue[63:32];
        RegVs: read_value = VsValue;
        RegCc: read_value = 32'(cc_o);
        RegCsts: read_value = {28'd0, shst_q, cfs_q, csts_rdy_i};
        RegAqa: read_value = 32'(aqa_q);
        RegAsq: read_value = {asq_q[31:12], 12'd0};
        RegAsq + 17'h4: read_value = asq_q[63:32];
        RegAcq: read_value = {acq_q[31:12], 12'd0};
        RegAcq + 17'h4: read_value = acq_q[63:32];
        default: read_value = '0;
      endcase
    end else if (read_decode.fw) begin
      unique case (read_decode.offset[11:0])
        FwEvtCount:           read_value = 32'(evt_count);
        FwEvtData, FwEvtTake: read_value = evt_fifo_valid ? 32'(evt_fifo_head) : '0;
        FwIrqStatus: begin
          read_value[FwIrqEventBit] = evt_fifo_valid;
          read_value[FwIrqRcmdBit]  = rcmd_valid_i;
        end
        FwRcmdCount:          read_value = 32'(rcmd_count_i);
        FwRcmdHeader:         read_value = 32'(header);
        FwCplDw0:             read_value = cpl_dw0_q;
        FwCplCtrl:            read_value = 32'(cpl_ctrl_q);
        FwXferOffset:         read_value = xfer_offset_q;
        FwXferLength:         read_value = xfer_length_q;
        FwXferBuffer:         read_value = 32'(xfer_buffer_q);
        FwXferCtrl:           read_value = 32'(xfer_ctrl_q);
        FwFetchLength:        read_value = fetch_length_q;
        FwFetchCtrl:          read_value = 32'(fetch_ctrl_q);
        FwQueueBaseLo:        read_value = {queue_base_lo_q, 12'd0};
        FwQueueBaseHi:        read_value = queue_base_hi_q;
        FwQueueCfg:           read_value = 32'(queue_cfg_q);
        FwQueueCmd:           read_value = 32'(queue_cmd_q);
        FwNsSizeLo:           read_value = ns_size_lo_q;
        FwNsSizeHi:           read_value = ns_size_hi_q;
        FwNsCtrl:             read_value = 32'(ns_ctrl_q);
        FwArbWeights:         read_value = 32'(arb_q);
        FwVectorCtrl:         read_value = 32'(vector_q);
        FwCtrl: begin
          read_value[FwCtrlCfsBit]       = cfs_q;
          read_value[FwCtrlTagsClearBit] = tags_clear_q;
          read_value[FwCtrlShstLsb+:2]   = shst_q;
        end
        FwStatus: begin
          read_value                     = 32'(fw_status_i);
          read_value[FwStatusEvtLostBit] = evt_lost_q;
        end
        default: begin
          if (rcmd_valid_i && read_decode.mapped && read_decode.offset[11:6] == FwRcmdSqe[11:6]) begin
            read_value = rcmd_i.sqe[32*sqe_dword+:32];
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (read_go) begin
      rdata_q <= read_value;
    end
  end

  // REGISTER WRITES

  assign cc_written = hnv_cc_t'(w_data_q);
  assign aqa_written = hnv_aqa_t'(w_data_q);
  assign doorbell_index = (QidW + 1)'((write_decode.offset - RegDoorbellBase) >> 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_q            <= '0;
      aqa_q           <= '0;
      asq_q           <= '0;
      acq_q           <= '0;
      cfs_q           <= 1'b0;
      tags_clear_q    <= 1'b0;
      shst_q          <= '0;
      cpl_dw0_q       <= '0;
      cpl_ctrl_q      <= '0;
      xfer_offset_q   <= '0;
      xfer_length_q   <= '0;
      xfer_buffer_q   <= '0;
      xfer_ctrl_q     <= '0;
      fetch_length_q  <= '0;
      fetch_ctrl_q    <= '0;
      queue_base_lo_q <= '0;
      queue_base_hi_q <= '0;
      queue_cfg_q     <= '0;
      queue_cmd_q     <= '0;
      ns_size_lo_q    <= '0;
      ns_size_hi_q    <= '0;
      ns_ctrl_q       <= '0;
      arb_q           <= '0;
      vector_q        <= '0;
    end else if (write_go) begin
      if (write_decode.bar0) begin
        unique case (write_decode.offset)
          RegCc: begin
            cc_q.en     <= cc_written.en;
            cc_q.shn    <= cc_written.shn;
            cc_q.iosqes <= cc_written.iosqes;
            cc_q.iocqes <= cc_written.iocqes;
            // CSS, MPS and AMS may only change while the controller is disabled.
            if (!cc_q.en) begin
              cc_q.css <= cc_written.css;
              cc_q.mps <= cc_written.mps;
              cc_q.ams <= cc_written.ams;
            end
          end
          RegAqa: begin
            aqa_q.asqs <= aqa_written.asqs;
            aqa_q.acqs <= aqa_written.acqs;
          end
          RegAsq: asq_q[31:12] <= w_data_q[31:12];
          RegAsq + 17'h4: asq_q[63:32] <= w_data_q;
          RegAcq: acq_q[31:12] <= w_data_q[31:12];
          RegAcq + 17'h4: acq_q[63:32] <= w_data_q;
          default: ;
        endcase
      end else if (write_decode.fw) begin
        unique case (write_decode.offset[11:0])
          FwCplDw0: cpl_dw0_q <= w_data_q;
          FwCplCtrl: cpl_ctrl_q <= hnv_fw_cpl_reg_t'(w_data_q);
          FwXferOffset: xfer_offset_q <= w_data_q;
          FwXferLength: xfer_length_q <= w_data_q;
          FwXferBuffer: xfer_buffer_q <= w_data_q[BufAddrW-1:0];
          FwXferCtrl: xfer_ctrl_q <= hnv_fw_tag_dir_reg_t'(w_data_q);
          FwFetchLength: fetch_length_q <= w_data_q;
          FwFetchCtrl: fetch_ctrl_q <= hnv_fw_tag_dir_reg_t'(w_data_q);
          FwQueueBaseLo: queue_base_lo_q <= w_data_q[31:12];
          FwQueueBaseHi: queue_base_hi_q <= w_data_q;
          FwQueueCfg: queue_cfg_q <= hnv_fw_queue_cfg_reg_t'(w_data_q);
          FwQueueCmd: queue_cmd_q <= hnv_fw_queue_cmd_reg_t'(w_data_q);
          FwNsSizeLo: ns_size_lo_q <= w_data_q;
          FwNsSizeHi: ns_size_hi_q <= w_data_q;
          FwNsCtrl: ns_ctrl_q <= hnv_fw_ns_ctrl_reg_t'(w_data_q);
          FwArbWeights: arb_q <= hnv_fw_arb_reg_t'(w_data_q);
          FwVectorCtrl: vector_q <= hnv_fw_vector_reg_t'(w_data_q);
          FwCtrl: begin
            cfs_q <= w_data_q[FwCtrlCfsBit];
            if (w_data_q[FwCtrlTagsClearBit]) tags_clear_q <= 1'b1;
            shst_q <= w_data_q[FwCtrlShstLsb+:2];
          end
          default: ;
        endcase
      end
    end
  end

  // Reserved fields of the stored layouts read back as 0.
  always_comb begin
    cc_o               = cc_q;
    cc_o.reserved_low  = '0;
    cc_o.reserved_high = '0;
    aqa_o              = aqa_q;
    asq_o              = {asq_q, 12'd0};
    acq_o              = {acq_q, 12'd0};
    arb_cfg_o.hpw      = arb_q.hpw;
    arb_cfg_o.mpw      = arb_q.mpw;
    arb_cfg_o.lpw      = arb_q.lpw;
  end

  // LOST DOORBELL EVENTS
  // A loss in the cycle of a clearing write keeps the bit set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_lost_q <= 1'b0;
    end else if (evt_lost_i) begin
      evt_lost_q <= 1'b1;
    end else if (write_go && write_decode.fw && write_decode.offset[11:0] == FwStatus &&
                 w_data_q[FwStatusEvtLostBit]) begin
      evt_lost_q <= 1'b0;
    end
  end

  // PULSES AND REQUESTS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_valid_o       <= 1'b0;
      db_o             <= '0;
      ns_valid_o       <= 1'b0;
      vec_valid_o      <= 1'b0;
      rcmd_pop_o       <= 1'b0;
      drain_ack_o      <= 1'b0;
      evt_pop_q        <= 1'b0;
      qcmd_valid_o     <= 1'b0;
      fw_cpl_valid_o   <= 1'b0;
      fw_xfer_valid_o  <= 1'b0;
      fw_fetch_valid_o <= 1'b0;
    end else begin
      db_valid_o  <= 1'b0;
      ns_valid_o  <= 1'b0;
      vec_valid_o <= 1'b0;
      rcmd_pop_o  <= 1'b0;
      drain_ack_o <= 1'b0;
      evt_pop_q   <= evt_fifo_valid && (evt_take || evt_pop_write);

      if (write_go && write_decode.doorbell) begin
        db_valid_o <= 1'b1;
        db_o.qid   <= doorbell_index[QidW:1];
        db_o.is_cq <= doorbell_index[0];
        db_o.value <= w_data_q[15:0];
      end

      if (write_go && write_decode.fw) begin
        unique case (write_decode.offset[11:0])
          FwRcmdPop: rcmd_pop_o <= 1'b1;
          FwNsCtrl: ns_valid_o <= 1'b1;
          FwVectorCtrl: vec_valid_o <= 1'b1;
          FwCtrl: drain_ack_o <= w_data_q[FwCtrlDrainAckBit];
          FwQueueCmd: qcmd_valid_o <= 1'b1;
          FwCplCtrl: fw_cpl_valid_o <= 1'b1;
          FwXferCtrl: fw_xfer_valid_o <= 1'b1;
          FwFetchCtrl: fw_fetch_valid_o <= 1'b1;
          default: ;
        endcase
      end

      if (qcmd_valid_o && qcmd_ready_i) begin
        qcmd_valid_o <= 1'b0;
      end
      if (fw_cpl_valid_o && fw_cpl_ready_i) begin
        fw_cpl_valid_o <= 1'b0;
      end
      if (fw_xfer_valid_o && fw_xfer_ready_i) begin
        fw_xfer_valid_o <= 1'b0;
      end
      if (fw_fetch_valid_o && fw_fetch_ready_i) begin
        fw_fetch_valid_o <= 1'b0;
      end
    end
  end

  // Request payloads come straight from the stored registers, which hold
  // still because no write is taken while a request waits.
  always_comb begin
    qcmd_o                   = '0;
    qcmd_o.op                = hnv_qop_e'(queue_cmd_q.op);
    qcmd_o.qid               = queue_cmd_q.qid;
    qcmd_o.base              = {queue_base_hi_q, queue_base_lo_q, 12'd0};
    qcmd_o.size              = queue_cfg_q.size;
    qcmd_o.prio              = hnv_qprio_e'(queue_cfg_q.prio);
    qcmd_o.burst             = queue_cfg_q.burst;
    qcmd_o.ien               = queue_cfg_q.ien;
    qcmd_o.cqid              = queue_cfg_q.id;
    qcmd_o.vector            = queue_cfg_q.id;

    fw_cpl_o.tag             = cpl_ctrl_q.tag;
    fw_cpl_o.status          = cpl_ctrl_q.status;
    fw_cpl_o.dw0             = cpl_dw0_q;

    fw_xfer_o.tag            = xfer_ctrl_q.tag;
    fw_xfer_o.offset         = xfer_offset_q[XferOffW-1:0];
    fw_xfer_o.length         = xfer_length_q[XferLenW-1:0];
    fw_xfer_o.buf_addr       = xfer_buffer_q;
    fw_xfer_o.to_device      = xfer_ctrl_q.to_device;

    fw_fetch_o.tag           = fetch_ctrl_q.tag;
    fw_fetch_o.length        = fetch_length_q[XferLenW-1:0];
    fw_fetch_o.to_device     = fetch_ctrl_q.to_device;

    ns_o.index               = ns_ctrl_q.index;
    ns_o.nsze                = {ns_size_hi_q, ns_size_lo_q};
    ns_o.active              = ns_ctrl_q.active;
    ns_o.lba_4k              = ns_ctrl_q.lba_4k;
    ns_o.route_fw            = ns_ctrl_q.route_fw;

    vec_o.vector             = vector_q.vector;
    vec_o.threshold          = vector_q.threshold;
    vec_o.time_100us         = vector_q.time_100us;
    vec_o.disable_coalescing = vector_q.disable_coalescing;
  end

  // EVENT QUEUE
  // FwEvtTake and FwEvtPop remove the head in the cycle after they are taken.
  // Such accesses are at least two cycles apart, so the head stays put in
  // between. A removal is dropped when the queue was empty at the take, so
  // that an event pushed in that cycle is not lost.
  assign evt_take = read_go && read_decode.fw && read_decode.offset[11:0] == FwEvtTake;
  assign evt_pop_write = write_go && write_decode.fw && write_decode.offset[11:0] == FwEvtPop;

  hnv_rr_arb #(
      .N(NumEvtSrc)
  ) u_evt_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (evt_valid_i),
      .gnt_o    (evt_grant),
      .gnt_idx_o(evt_grant_index),
      .advance_i(evt_push)
  );

  assign evt_push    = evt_valid_i != '0 && evt_fifo_ready;
  assign evt_ready_o = evt_grant & {NumEvtSrc{evt_fifo_ready}};

  hnv_fifo #(
      .T    (hnv_event_t),
      .Depth(Cfg.event_fifo_entries)
  ) u_evt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (evt_push),
      .in_ready_o (evt_fifo_ready),
      .in_data_i  (evt_i[evt_grant_index]),
      .out_valid_o(evt_fifo_valid),
      .out_ready_i(evt_pop_q),
      .out_data_o (evt_fifo_head),
      .count_o    (evt_count)
  );

  assign tags_clear_o = tags_clear_q;
  assign fw_irq_o = evt_fifo_valid || rcmd_valid_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_o.b_valid && !reg_req_i.b_ready |=> reg_rsp_o.b_valid && $stable(
      reg_rsp_o.b_resp
  ));

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_o.r_valid && !reg_req_i.r_ready |=> reg_rsp_o.r_valid && $stable(
      {reg_rsp_o.r_resp, reg_rsp_o.r_data}
  ));

  a_qcmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qcmd_valid_o && !qcmd_ready_i |=> qcmd_valid_o && $stable(
      qcmd_o
  ));

  a_cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fw_cpl_valid_o && !fw_cpl_ready_i |=> fw_cpl_valid_o && $stable(
      fw_cpl_o
  ));

  a_xfer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fw_xfer_valid_o && !fw_xfer_ready_i |=> fw_xfer_valid_o && $stable(
      fw_xfer_o
  ));

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fw_fetch_valid_o && !fw_fetch_ready_i |=> fw_fetch_valid_o && $stable(
      fw_fetch_o
  ));

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {qcmd_valid_o, fw_cpl_valid_o, fw_xfer_valid_o, fw_fetch_valid_o}
  ));

  a_request_in_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (qcmd_valid_o || fw_cpl_valid_o || fw_xfer_valid_o || fw_fetch_valid_o) |->
    write_state_q == WriteHandoff);

  a_handoff_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_state_q == WriteHandoff |->
    (qcmd_valid_o || fw_cpl_valid_o || fw_xfer_valid_o || fw_fetch_valid_o));

  a_b_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_o.b_valid |-> !(qcmd_valid_o || fw_cpl_valid_o || fw_xfer_valid_o || fw_fetch_valid_o));

  // Channel rules
  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_go && read_go));

  a_write_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_state_q != WriteIdle || read_resp_q |-> !write_go);

  a_read_in_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_state_q == WriteHandoff && ar_held_q && !read_resp_q |-> read_go);

  a_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_free && aw_held_q && w_held_q && ar_held_q |-> (prefer_read_q ? read_go : write_go));

  a_b_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_o.b_valid && reg_req_i.b_ready |=> !reg_rsp_o.b_valid);

  a_r_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_o.r_valid && reg_req_i.r_ready |=> !reg_rsp_o.r_valid);

  a_r_follows_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !reg_rsp_o.r_valid ##1 reg_rsp_o.r_valid |-> $past(
      read_go
  ));

  a_b_follows_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !reg_rsp_o.b_valid ##1 reg_rsp_o.b_valid |->
    $past(
      write_go || write_state_q == WriteHandoff && handoff_ready
  ));

  a_ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni
  ) |-> !(reg_rsp_o.aw_ready || reg_rsp_o.w_ready || reg_rsp_o.ar_ready));

  // Event removal
  a_take_returns_removed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_take && evt_fifo_valid |=> evt_pop_q && rdata_q == 32'(evt_fifo_head));

  a_take_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_take && !evt_fifo_valid |=> !evt_pop_q && rdata_q == '0);

  a_pop_has_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_pop_q |-> evt_fifo_valid);

  a_pop_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_pop_q |=> !evt_pop_q);

  a_evt_ready_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(evt_ready_o & evt_valid_i));

  a_doorbell_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) db_valid_o |=> !db_valid_o);

  a_doorbell_qid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    db_valid_o |-> 32'(db_o.qid) < Cfg.num_queues);
`endif

endmodule
