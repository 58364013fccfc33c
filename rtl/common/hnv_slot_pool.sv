// Busy flags of a small set of slots, handing out the lowest free one.
module hnv_slot_pool #(
    parameter  int unsigned Slots      = 8,
    parameter  int unsigned NumRelease = 1,
    localparam int unsigned SlotW      = Slots > 1 ? $clog2(Slots) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    output logic                  free_o,
    output logic [     SlotW-1:0] pick_o,
    input  logic                  take_i,
    input  logic [NumRelease-1:0] release_valid_i,
    input  logic [     SlotW-1:0] release_slot_i [NumRelease],
    output logic [     Slots-1:0] busy_o
);

  logic [Slots-1:0] busy_q;

  // LOWEST FREE SLOT
  always_comb begin
    free_o = 1'b0;
    pick_o = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_o = 1'b1;
        pick_o = SlotW'(slot);
      end
    end
  end

  // BUSY FLAGS
  // A take wins over a release of the same slot in the same cycle.
  logic [Slots-1:0] released;

  always_comb begin
    released = '0;
    for (int port = 0; port < NumRelease; port++) begin
      if (release_valid_i[port]) begin
        released[release_slot_i[port]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (flush_i) begin
      busy_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (take_i && pick_o == SlotW'(slot)) begin
          busy_q[slot] <= 1'b1;
        end else if (released[slot]) begin
          busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) take_i |-> free_o);
`endif

endmodule
