// Cover points of the test plan, as cover properties for --coverage-user.
module hnv_tb_cover
  import hnv_pkg::*;
  import hnv_tb_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input hnv_host_req_t host_req_i,
    input hnv_host_rsp_t host_rsp_i
);

  // CQ SLOTS
  // A CQE write fills its CQ when the slot after it is the last free one.
  // Commands count as open from their SQE read until the host takes their
  // CQE, so SQEs still waiting in an SQ do not count. A CQE is unreleased
  // from its write until a CQ head doorbell passes its slot.

  logic        fills_cq, fills_cq_1024, fills_cq_1024_cqes;
  int unsigned fills_1024_count = 0;

  function automatic int unsigned commands_fetched();
    int unsigned count;
    count = 0;
    foreach (cmd_live[k])
      if (cmd_live[k].state == CmdFetched || cmd_live[k].state == CmdCqeWritten) count++;
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    int q;
    int unsigned slot, unreleased;
    if (!rst_ni) begin
      fills_cq <= 1'b0;
      fills_cq_1024 <= 1'b0;
      fills_cq_1024_cqes <= 1'b0;
    end else begin
      fills_cq <= 1'b0;
      fills_cq_1024 <= 1'b0;
      fills_cq_1024_cqes <= 1'b0;
      if (host_req_i.aw_valid && host_rsp_i.aw_ready && host_req_i.aw.id == HostIdCqe &&
          cq_by_page.exists(host_req_i.aw.addr >> 12)) begin
        q = cq_by_page[host_req_i.aw.addr>>12];
        slot = int'((host_req_i.aw.addr - cqs[q].base) / CqeBytes);
        unreleased = ring_dist(cq_db_head(q), slot, cqs[q].entries) + 1;
        if (unreleased == cqs[q].entries - 1) begin
          fills_cq <= 1'b1;
          if (commands_fetched() >= 1024) begin
            fills_cq_1024 <= 1'b1;
            fills_1024_count++;
          end
          if (unreleased == 1024) begin
            fills_cq_1024_cqes <= 1'b1;
            cover_cq_1024_cqes++;
          end
        end
      end
    end
  end

  // HOST REORDERING
  // R beats of another ID inside a burst, and a write B ahead of an older write

  logic           r_in_burst;
  logic [7:0]     r_id;
  logic           r_interleave, b_reorder;
  int unsigned    aw_order[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_in_burst <= 1'b0;
      r_id <= '0;
      r_interleave <= 1'b0;
      b_reorder <= 1'b0;
      aw_order.delete();
    end else begin
      r_interleave <= 1'b0;
      b_reorder <= 1'b0;
      if (host_rsp_i.r_valid && host_req_i.r_ready) begin
        r_interleave <= r_in_burst && host_rsp_i.r.id != r_id;
        r_in_burst <= !host_rsp_i.r.last;
        r_id <= host_rsp_i.r.id;
      end
      if (host_req_i.aw_valid && host_rsp_i.aw_ready && host_req_i.aw.id < HostIdCqe)
        aw_order.push_back(host_req_i.aw.id);
      if (host_rsp_i.b_valid && host_req_i.b_ready && host_rsp_i.b.id < HostIdCqe) begin
        foreach (aw_order[i]) if (aw_order[i] == host_rsp_i.b.id) begin
          b_reorder <= i != 0;
          aw_order.delete(i);
          break;
        end
      end
    end
  end

  // FIRMWARE EVENTS

  logic [255:0] event_seen;
  int unsigned  events_done;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_seen <= '0;
      events_done = fw_events.size();
    end else begin
      event_seen <= '0;
      if (fw_events.size() < events_done) events_done = 0;
      while (events_done < fw_events.size()) begin
        event_seen[fw_events[events_done].event_word.code] <= 1'b1;
        events_done++;
      end
    end
  end

  // MODEL COUNTS
  // One pulse per cycle in which a point was counted. The last counts seen
  // start from the model's counts in reset, because their random initial
  // values would otherwise count as hits.

  int unsigned count_seen[CovPoints];
  logic        model_hit[CovPoints];

  always @(posedge clk_i or negedge rst_ni) begin
    for (int i = 0; i < CovPoints; i++) begin
      model_hit[i] <= rst_ni && cover_count[i] != count_seen[i];
      count_seen[i] <= cover_count[i];
    end
  end

  int unsigned twin_binds_seen;
  logic        twin_bound;

  always @(posedge clk_i or negedge rst_ni) begin
    twin_bound <= rst_ni && be_twin_binds != twin_binds_seen;
    twin_binds_seen <= be_twin_binds;
  end

  final begin
    $display("back-end tags bound among twins by host data: %0d", be_twin_binds);
    $display("%s", $sformatf({"CQs filled with 1,024 commands fetched: %0d, with 1,024 CQEs: %0d, ",
                              "CQEs in slot 0 on a phase 0 pass: %0d"}, fills_1024_count,
                             cover_cq_1024_cqes, cover_count[CovCqPhaseWrap]));
  end

  // COVER PROPERTIES

// The properties are off in reset, where the pulses may still hold their
// random initial values.
`define HNV_TB_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  `HNV_TB_COVER(prp_chain_page_end, model_hit[CovPrpChainPageEnd])
  `HNV_TB_COVER(prp1_offset_two_pages, model_hit[CovPrp1OffsetTwoPages])
  `HNV_TB_COVER(sgl_bucket_read, model_hit[CovSglBucketRead])
  `HNV_TB_COVER(sq_tail_doorbell_wrap, model_hit[CovSqTailWrap])
  `HNV_TB_COVER(cq_head_doorbell_wrap, model_hit[CovCqHeadWrap])
  `HNV_TB_COVER(cq_full, fills_cq)
  `HNV_TB_COVER(cq_full_1024_open, fills_cq_1024)
  `HNV_TB_COVER(cq_full_1024_cqes, fills_cq_1024_cqes)
  `HNV_TB_COVER(cq_phase_wrap, model_hit[CovCqPhaseWrap])
  `HNV_TB_COVER(host_r_interleave, r_interleave)
  `HNV_TB_COVER(host_b_reorder, b_reorder)
  `HNV_TB_COVER(backend_twin_bound, twin_bound)

  `HNV_TB_COVER(status_success, model_hit[CovStSuccess])
  `HNV_TB_COVER(status_invalid_opcode, model_hit[CovStInvalidOpcode])
  `HNV_TB_COVER(status_invalid_field, model_hit[CovStInvalidField])
  `HNV_TB_COVER(status_data_transfer_error, model_hit[CovStDataTransfer])
  `HNV_TB_COVER(status_internal_error, model_hit[CovStInternal])
  `HNV_TB_COVER(status_abort_sq_deletion, model_hit[CovStAbortSqDeletion])
  `HNV_TB_COVER(status_invalid_namespace, model_hit[CovStInvalidNamespace])
  `HNV_TB_COVER(status_sgl_segment, model_hit[CovStSglSegment])
  `HNV_TB_COVER(status_sgl_count, model_hit[CovStSglCount])
  `HNV_TB_COVER(status_sgl_length, model_hit[CovStSglLength])
  `HNV_TB_COVER(status_sgl_type, model_hit[CovStSglType])
  `HNV_TB_COVER(status_prp_offset, model_hit[CovStPrpOffset])
  `HNV_TB_COVER(status_sgl_granularity, model_hit[CovStSglGranularity])
  `HNV_TB_COVER(status_lba_out_of_range, model_hit[CovStLbaRange])
  `HNV_TB_COVER(status_media, model_hit[CovStMedia])

  `HNV_TB_COVER(event_doorbell_value, event_seen[EvtDoorbellValue])
  `HNV_TB_COVER(event_doorbell_reg, event_seen[EvtDoorbellReg])
  `HNV_TB_COVER(event_sqe_fetch_error, event_seen[EvtSqeFetchError])
  `HNV_TB_COVER(event_cqe_write_error, event_seen[EvtCqeWriteError])
  `HNV_TB_COVER(event_backend_breach, event_seen[EvtBackendBreach])
  `HNV_TB_COVER(event_desc_not_ready, event_seen[EvtDescNotReady])
  `HNV_TB_COVER(event_disable, event_seen[EvtDisable])
  `HNV_TB_COVER(event_shutdown, event_seen[EvtShutdown])
  `HNV_TB_COVER(event_sq_deleted, event_seen[EvtSqDeleted])
  `HNV_TB_COVER(event_fetch_done, event_seen[EvtFetchDone])
  `HNV_TB_COVER(event_fetch_error, event_seen[EvtFetchError])
  `HNV_TB_COVER(event_xfer_done, event_seen[EvtXferDone])
  `HNV_TB_COVER(event_sq_resumed, event_seen[EvtSqResumed])
  `HNV_TB_COVER(event_cq_deleted, event_seen[EvtCqDeleted])
  `HNV_TB_COVER(event_drain_done, event_seen[EvtDrainDone])

`undef HNV_TB_COVER

endmodule
