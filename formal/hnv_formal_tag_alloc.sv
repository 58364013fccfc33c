// Formal harness for hnv_tag_alloc against the set of tags held outside it.
module hnv_formal_tag_alloc
  import hnv_pkg::*;
#(
    parameter int unsigned NumTags = 4
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            reinit_i,
    input logic            tag_ready_i,
    input logic            free_valid_i,
    input logic [TagW-1:0] free_tag_i
);

  localparam int unsigned TagAddrW = $clog2(NumTags);
  localparam int unsigned CountW = $clog2(NumTags + 1);

  logic              tag_valid;
  logic [  TagW-1:0] tag;
  logic [CountW-1:0] fresh_count;
  logic              hand_out;

  // UNIT
  hnv_tag_alloc #(
      .NumTags(NumTags)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reinit_i     (reinit_i),
      .tag_valid_o  (tag_valid),
      .tag_o        (tag),
      .tag_ready_i  (tag_ready_i),
      .free_valid_i (free_valid_i),
      .free_tag_i   (free_tag_i),
      .fresh_count_o(fresh_count)
  );

  assign hand_out = tag_valid && tag_ready_i;

  // REFERENCE
  logic [NumTags-1:0] held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held <= '0;
    end else if (reinit_i) begin
      held <= '0;
    end else begin
      if (free_valid_i) begin
        held[free_tag_i[TagAddrW-1:0]] <= 1'b0;
      end
      if (hand_out) begin
        held[tag[TagAddrW-1:0]] <= 1'b1;
      end
    end
  end

  // PROPERTIES
  a_tag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_valid || 32'(tag) < NumTags);

  a_hand_out_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hand_out || !held[tag[TagAddrW-1:0]]);

  a_fresh_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fresh_count) <= NumTags);

  a_fresh_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held >> fresh_count) == '0);

  a_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_valid_i || u_dut.free_in_ready);

  a_tag_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held == '1 || tag_valid);

  // INPUT PROTOCOL
  // Only a held tag is returned, once.
  m_free_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !free_valid_i || (32'(free_tag_i) < NumTags && held[free_tag_i[TagAddrW-1:0]]));

  // FORMAL RESET
  // The solver starts from any state, so the first cycle is held in reset.
`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end
`endif

endmodule
