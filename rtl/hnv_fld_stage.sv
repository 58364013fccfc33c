// Context field request stage and the queue of requests whose fields are due.
module hnv_fld_stage
  import hnv_pkg::*;
#(
    parameter type T = logic [TagW-1:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    // intake
    output logic              free_o,
    input  logic              load_i,
    input  T                  data_i,
    input  logic [  TagW-1:0] tag_i,
    output logic              held_o,
    // context fields
    output logic              fld_req_valid_o,
    output logic [  TagW-1:0] fld_req_tag_o,
    input  logic              fld_req_ready_i,
    input  logic              fld_rsp_valid_i,
    // requests waiting for their fields, oldest first
    output T                  pend_head_o,
    output logic [CountW-1:0] pend_count_o
);

  // INTAKE

  // Inputs are refused while the unit is held in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  logic            held_q;
  T                data_q;
  logic [TagW-1:0] tag_q;
  logic            pend_ready;
  logic            pend_valid;

  assign free_o = running_q & (!held_q | fld_req_ready_i);
  assign held_o = held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      data_q <= '0;
      tag_q  <= '0;
    end else if (flush_i) begin
      held_q <= 1'b0;
    end else begin
      if (fld_req_ready_i) begin
        held_q <= 1'b0;
      end
      if (load_i) begin
        held_q <= 1'b1;
        data_q <= data_i;
        tag_q  <= tag_i;
      end
    end
  end

  assign fld_req_valid_o = held_q;
  assign fld_req_tag_o   = tag_q;

  // PENDING REQUESTS

  hnv_fifo #(
      .T    (T),
      .Depth(Depth)
  ) u_pend_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fld_req_valid_o & fld_req_ready_i),
      .in_ready_o (pend_ready),
      .in_data_i  (data_q),
      .out_valid_o(pend_valid),
      .out_ready_i(fld_rsp_valid_i),
      .out_data_o (pend_head_o),
      .count_o    (pend_count_o)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  load_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> free_o);
  fld_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fld_req_valid_o && !fld_req_ready_i |=> fld_req_valid_o && fld_req_tag_o == $past(
      fld_req_tag_o
  ));
  fld_rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fld_rsp_valid_i |-> pend_valid);
  pend_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fld_req_valid_o |-> pend_ready);
`endif

endmodule
