// Context tag allocator with a fresh-tag counter and a free-tag FIFO.
module hnv_tag_alloc
  import hnv_pkg::*;
#(
    parameter  int unsigned NumTags = HnvDefaultCfg.num_ctx,
    localparam int unsigned CountW  = $clog2(NumTags + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              reinit_i,
    output logic              tag_valid_o,
    output logic [  TagW-1:0] tag_o,
    input  logic              tag_ready_i,
    input  logic              free_valid_i,
    input  logic [  TagW-1:0] free_tag_i,
    output logic [CountW-1:0] fresh_count_o  // tags below this value were handed out
);

  logic [CountW-1:0] fresh_count;
  logic              fresh_left;

  logic              free_in_ready;
  logic              free_out_valid;
  logic              free_out_ready;
  logic [  TagW-1:0] free_out_tag;
  logic [CountW-1:0] free_count;

  // FRESH TAGS

  assign fresh_left = fresh_count < CountW'(NumTags);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_count <= '0;
    end else if (reinit_i) begin
      fresh_count <= '0;
    end else if (fresh_left && tag_ready_i) begin
      fresh_count <= fresh_count + 1'b1;
    end
  end

  // RETURNED TAGS

  hnv_fifo_ram #(
      .T    (logic [TagW-1:0]),
      .Depth(NumTags)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (reinit_i),
      .in_valid_i (free_valid_i),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_tag_i),
      .out_valid_o(free_out_valid),
      .out_ready_i(free_out_ready),
      .out_data_o (free_out_tag),
      .count_o    (free_count)
  );

  assign free_out_ready = !fresh_left && tag_ready_i;

  // HAND-OUT

  assign tag_valid_o = fresh_left || free_out_valid;
  assign tag_o = fresh_left ? TagW'(fresh_count) : free_out_tag;
  assign fresh_count_o = fresh_count;

  // ASSERTIONS

`ifndef SYNTHESIS
  // A returned tag always finds room because no more than NumTags are out.
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> free_in_ready);

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count <= fresh_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_valid_o && !tag_ready_i && !reinit_i |=> tag_valid_o && $stable(
      tag_o
  ));

  // Tags handed out and not yet returned
  localparam int unsigned TagIdxW = $clog2(NumTags);
  logic [NumTags-1:0] out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (reinit_i) begin
      out_q <= '0;
    end else begin
      if (free_valid_i) begin
        out_q[free_tag_i[TagIdxW-1:0]] <= 1'b0;
      end
      if (tag_valid_o && tag_ready_i) begin
        out_q[tag_o[TagIdxW-1:0]] <= 1'b1;
      end
    end
  end

  a_hand_out_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_valid_o && tag_ready_i |-> 32'(tag_o) < NumTags && !out_q[tag_o[TagIdxW-1:0]]);

  a_free_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> 32'(free_tag_i) < NumTags && out_q[free_tag_i[TagIdxW-1:0]]);
`endif

endmodule
