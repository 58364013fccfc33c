// Valid/ready register slice with a skid entry, registered in both directions.
module hnv_reg_slice #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  T     out_data_q;
  logic skid_valid_q;
  T     skid_data_q;
  logic ready_q;
  logic in_fire;
  logic out_free;
  logic skid_load;

  // HANDSHAKES
  assign in_fire     = in_valid_i && ready_q;
  assign out_free    = !out_valid_q || out_ready_i;
  assign skid_load   = in_fire && !out_free;
  assign in_ready_o  = ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // CONTROL
  // The ready flop is low in reset and in the first cycle after it, so no
  // transfer is taken while the slice is held in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q  <= skid_valid_q || in_fire;
        skid_valid_q <= 1'b0;
        ready_q      <= 1'b1;
      end else if (skid_load) begin
        skid_valid_q <= 1'b1;
        ready_q      <= 1'b0;
      end else begin
        ready_q <= !skid_valid_q;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (out_free && (skid_valid_q || in_fire)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic room;
  logic in_stall;
  logic out_stall;

  assign room = !skid_valid_q;
  assign in_stall = in_valid_i && !in_ready_o;
  assign out_stall = out_valid_o && !out_ready_i;

  a_in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stall |=> in_valid_i);

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stall |=> $stable(in_data_i));

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> out_valid_o);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_data_o));

  a_skid_only_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q);

  a_ready_is_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> ready_q == room);
`endif

endmodule
