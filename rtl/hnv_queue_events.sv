// Firmware events of the queue state, doorbell errors first.
module hnv_queue_events
  import hnv_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // doorbell check result
    input  logic                  db_bad_queue_i,
    input  logic                  db_bad_value_i,
    input  logic       [QidW-1:0] db_qid_i,
    input  logic                  db_is_cq_i,
    // CQ deletion
    input  logic                  cq_delete_wait_i,
    output logic                  cq_delete_room_o,
    input  logic                  cq_delete_push_i,
    input  logic       [QidW-1:0] cq_delete_qid_i,
    // finished SQ deletion or resume
    output logic                  finish_room_o,
    input  logic                  finish_delete_push_i,
    input  logic                  finish_resume_push_i,
    input  logic       [QidW-1:0] finish_qid_i,
    // firmware event
    output logic                  evt_valid_o,
    output hnv_event_t            evt_o,
    input  logic                  evt_ready_i,
    output logic                  evt_lost_o
);

  logic                               push;
  hnv_event_t                         push_data;
  logic                               room;
  logic                               db_bad;
  logic       [$clog2(Depth + 1)-1:0] count;

  // One event enters the FIFO per cycle. A doorbell error cannot wait, so it
  // goes first and is lost if the FIFO is full, which firmware sees in
  // FwStatus. Queue commands and finished deletions wait for room.
  assign db_bad           = db_bad_queue_i || db_bad_value_i;
  assign cq_delete_room_o = room && !db_bad;
  assign finish_room_o    = room && !db_bad && !cq_delete_wait_i;

  always_comb begin
    push      = 1'b0;
    push_data = '0;
    if (db_bad_queue_i) begin
      push           = 1'b1;
      push_data.code = EvtDoorbellReg;
      push_data.arg  = 24'({db_qid_i, db_is_cq_i});
    end else if (db_bad_value_i) begin
      push              = 1'b1;
      push_data.code    = EvtDoorbellValue;
      push_data.arg     = 24'(db_qid_i);
      push_data.arg[16] = db_is_cq_i;
    end else if (cq_delete_push_i) begin
      push           = 1'b1;
      push_data.code = EvtCqDeleted;
      push_data.arg  = 24'(cq_delete_qid_i);
    end else if (finish_delete_push_i) begin
      push           = 1'b1;
      push_data.code = EvtSqDeleted;
      push_data.arg  = 24'(finish_qid_i);
    end else if (finish_resume_push_i) begin
      push           = 1'b1;
      push_data.code = EvtSqResumed;
      push_data.arg  = 24'(finish_qid_i);
    end
  end

  hnv_fifo #(
      .T    (hnv_event_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (room),
      .in_data_i  (push_data),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o),
      .count_o    (count)
  );

  assign evt_lost_o = push && !room;

  logic unused_count;
  assign unused_count = ^count;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_loss_only_doorbell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_lost_o |-> db_bad);

  a_evt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));
`endif

endmodule
