// Compares the software register header with the package.
module tb_regs_header;
  import hnv_pkg::*;

  import "DPI-C" function int hnv_header_count();
  import "DPI-C" function string hnv_header_name(input int index);
  import "DPI-C" function int unsigned hnv_header_value(input string name);

  int unsigned expected[string];
  int errors;

  function automatic int unsigned field_lsb_queue_cfg(input string field);
    hnv_fw_queue_cfg_reg_t reg_value;
    reg_value = '0;
    case (field)
      "size":  reg_value.size = 12'd1;
      "prio":  reg_value.prio = 2'd1;
      "burst": reg_value.burst = 3'd1;
      "ien":   reg_value.ien = 1'b1;
      default: reg_value.id = 8'd1;
    endcase
    return $clog2(32'(reg_value));
  endfunction

  initial begin
    hnv_fw_ns_ctrl_reg_t ns_ctrl;
    hnv_fw_arb_reg_t arb;
    hnv_fw_vector_reg_t vec;
    hnv_fw_cpl_reg_t cpl;
    hnv_fw_tag_dir_reg_t tag_dir;
    hnv_fw_rcmd_header_reg_t header;
    hnv_fw_queue_cmd_reg_t qcmd;

    // BAR0
    expected["CAP"] = 32'(RegCap);
    expected["VS"] = 32'(RegVs);
    expected["INTMS"] = 32'(RegIntms);
    expected["INTMC"] = 32'(RegIntmc);
    expected["CC"] = 32'(RegCc);
    expected["CSTS"] = 32'(RegCsts);
    expected["NSSR"] = 32'(RegNssr);
    expected["AQA"] = 32'(RegAqa);
    expected["ASQ"] = 32'(RegAsq);
    expected["ACQ"] = 32'(RegAcq);
    expected["DOORBELL_BASE"] = 32'(RegDoorbellBase);
    expected["BAR0_SIZE"] = 32'(Bar0Size);
    expected["SQ128_TAIL"] = 32'(RegDoorbellBase) + 32'd8 * 32'd128;
    expected["CQ128_HEAD"] = 32'(RegDoorbellBase) + 32'd8 * 32'd128 + 32'd4;

    // Firmware window
    expected["FW_BASE"] = 32'(RegFwBase);
    expected["FW_EVT_COUNT"] = 32'(RegFwBase) + 32'(FwEvtCount);
    expected["FW_EVT_DATA"] = 32'(RegFwBase) + 32'(FwEvtData);
    expected["FW_EVT_POP"] = 32'(RegFwBase) + 32'(FwEvtPop);
    expected["FW_IRQ_STATUS"] = 32'(RegFwBase) + 32'(FwIrqStatus);
    expected["FW_RCMD_COUNT"] = 32'(RegFwBase) + 32'(FwRcmdCount);
    expected["FW_RCMD_HEADER"] = 32'(RegFwBase) + 32'(FwRcmdHeader);
    expected["FW_RCMD_POP"] = 32'(RegFwBase) + 32'(FwRcmdPop);
    expected["FW_EVT_TAKE"] = 32'(RegFwBase) + 32'(FwEvtTake);
    expected["FW_RCMD_SQE15"] = 32'(RegFwBase) + 32'(FwRcmdSqe) + 32'd60;
    expected["FW_CPL_DW0"] = 32'(RegFwBase) + 32'(FwCplDw0);
    expected["FW_CPL_CTRL"] = 32'(RegFwBase) + 32'(FwCplCtrl);
    expected["FW_XFER_OFFSET"] = 32'(RegFwBase) + 32'(FwXferOffset);
    expected["FW_XFER_LENGTH"] = 32'(RegFwBase) + 32'(FwXferLength);
    expected["FW_XFER_BUFFER"] = 32'(RegFwBase) + 32'(FwXferBuffer);
    expected["FW_XFER_CTRL"] = 32'(RegFwBase) + 32'(FwXferCtrl);
    expected["FW_FETCH_LENGTH"] = 32'(RegFwBase) + 32'(FwFetchLength);
    expected["FW_FETCH_CTRL"] = 32'(RegFwBase) + 32'(FwFetchCtrl);
    expected["FW_QUEUE_BASE_LO"] = 32'(RegFwBase) + 32'(FwQueueBaseLo);
    expected["FW_QUEUE_BASE_HI"] = 32'(RegFwBase) + 32'(FwQueueBaseHi);
    expected["FW_QUEUE_CFG"] = 32'(RegFwBase) + 32'(FwQueueCfg);
    expected["FW_QUEUE_CMD"] = 32'(RegFwBase) + 32'(FwQueueCmd);
    expected["FW_NS_SIZE_LO"] = 32'(RegFwBase) + 32'(FwNsSizeLo);
    expected["FW_NS_SIZE_HI"] = 32'(RegFwBase) + 32'(FwNsSizeHi);
    expected["FW_NS_CTRL"] = 32'(RegFwBase) + 32'(FwNsCtrl);
    expected["FW_ARB_WEIGHTS"] = 32'(RegFwBase) + 32'(FwArbWeights);
    expected["FW_VECTOR_CTRL"] = 32'(RegFwBase) + 32'(FwVectorCtrl);
    expected["FW_CTRL"] = 32'(RegFwBase) + 32'(FwCtrl);
    expected["FW_STATUS"] = 32'(RegFwBase) + 32'(FwStatus);

    // Field positions, taken from the register layout structs
    expected["QCFG_SIZE_SHIFT"] = field_lsb_queue_cfg("size");
    expected["QCFG_PRIO_SHIFT"] = field_lsb_queue_cfg("prio");
    expected["QCFG_BURST_SHIFT"] = field_lsb_queue_cfg("burst");
    expected["QCFG_IEN"] = 32'd1 << field_lsb_queue_cfg("ien");
    expected["QCFG_ID_SHIFT"] = field_lsb_queue_cfg("id");
    qcmd = '0;
    qcmd.qid = 8'd1;
    expected["QCMD_QID_SHIFT"] = $clog2(32'(qcmd));
    expected["QOP_CREATE_SQ"] = 32'(QopCreateSq);
    expected["QOP_CREATE_CQ"] = 32'(QopCreateCq);
    expected["QOP_DELETE_SQ"] = 32'(QopDeleteSq);
    expected["QOP_DELETE_CQ"] = 32'(QopDeleteCq);
    expected["QOP_RESUME_SQ"] = 32'(QopResumeSq);
    ns_ctrl = '0;
    ns_ctrl.active = 1'b1;
    expected["NS_ACTIVE"] = 32'(ns_ctrl);
    ns_ctrl = '0;
    ns_ctrl.lba_4k = 1'b1;
    expected["NS_LBA_4K"] = 32'(ns_ctrl);
    ns_ctrl = '0;
    ns_ctrl.route_fw = 1'b1;
    expected["NS_ROUTE_FW"] = 32'(ns_ctrl);
    arb = '0;
    arb.lpw = 8'd1;
    expected["ARB_LPW_SHIFT"] = $clog2(32'(arb));
    arb = '0;
    arb.mpw = 8'd1;
    expected["ARB_MPW_SHIFT"] = $clog2(32'(arb));
    arb = '0;
    arb.hpw = 8'd1;
    expected["ARB_HPW_SHIFT"] = $clog2(32'(arb));
    vec = '0;
    vec.threshold = 8'd1;
    expected["VEC_THR_SHIFT"] = $clog2(32'(vec));
    vec = '0;
    vec.time_100us = 8'd1;
    expected["VEC_TIME_SHIFT"] = $clog2(32'(vec));
    vec = '0;
    vec.disable_coalescing = 1'b1;
    expected["VEC_CD"] = 32'(vec);
    cpl = '0;
    cpl.status = 15'd1;
    expected["CPL_STATUS_SHIFT"] = $clog2(32'(cpl));
    tag_dir = '0;
    tag_dir.to_device = 1'b1;
    expected["TO_DEVICE"] = 32'(tag_dir);
    header = '0;
    header.sqid = 8'd1;
    expected["RCMD_SQID_SHIFT"] = $clog2(32'(header));
    header = '0;
    header.valid = 1'b1;
    expected["RCMD_VALID"] = 32'(header);
    expected["CTRL_CFS"] = 32'd1 << FwCtrlCfsBit;
    expected["CTRL_SHST_SHIFT"] = FwCtrlShstLsb;
    expected["CTRL_DRAIN_ACK"] = 32'd1 << FwCtrlDrainAckBit;
    expected["CTRL_TAGS_CLEAR"] = 32'd1 << FwCtrlTagsClearBit;
    expected["STATUS_EVT_LOST"] = 32'd1 << FwStatusEvtLostBit;
    expected["IRQ_EVENT"] = 32'd1 << FwIrqEventBit;
    expected["IRQ_RCMD"] = 32'd1 << FwIrqRcmdBit;
    expected["EVT_DOORBELL_VALUE"] = 32'(EvtDoorbellValue);
    expected["EVT_SQE_FETCH_ERROR"] = 32'(EvtSqeFetchError);
    expected["EVT_XFER_DONE"] = 32'(EvtXferDone);
    expected["EVT_DRAIN_DONE"] = 32'(EvtDrainDone);

    // Every header entry must match, and every expected name must exist
    errors = 0;
    for (int i = 0; i < hnv_header_count(); i++) begin
      string name;
      name = hnv_header_name(i);
      if (!expected.exists(name)) begin
        $display("FAIL header entry %s has no package counterpart", name);
        errors++;
      end else if (hnv_header_value(name) != expected[name]) begin
        $display("FAIL %s header 0x%0h package 0x%0h", name, hnv_header_value(name),
                 expected[name]);
        errors++;
      end
    end
    foreach (expected[name]) begin
      if (hnv_header_value(name) == 32'hffff_ffff) begin
        $display("FAIL %s missing from the header", name);
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d mismatches)", errors);
    $finish;
  end

endmodule
