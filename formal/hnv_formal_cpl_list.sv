// Formal harness for hnv_cpl_list against one reference queue of tags per CQ.
module hnv_formal_cpl_list
  import hnv_pkg::*;
#(
    parameter  int unsigned NumQ    = 2,
    parameter  int unsigned NumTags = 4,
    localparam int unsigned CqIdxW  = NumQ > 1 ? $clog2(NumQ) : 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              reinit_i,
    input logic              add_valid_i,
    input logic [CqIdxW-1:0] add_cq_i,
    input logic [  TagW-1:0] add_tag_i,
    input logic              remove_i,
    input logic [CqIdxW-1:0] remove_cq_i
);

  localparam int unsigned TagAddrW = $clog2(NumTags);
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned HeadWaitMax = 2;  // cycles of the link RAM read

  logic [NumQ-1:0] ready;
  logic [TagW-1:0] head_tag;

  // UNIT
  hnv_cpl_list #(
      .NumQ   (NumQ),
      .NumTags(NumTags)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reinit_i   (reinit_i),
      .add_valid_i(add_valid_i),
      .add_cq_i   (add_cq_i),
      .add_tag_i  (add_tag_i),
      .ready_o    (ready),
      .remove_i   (remove_i),
      .remove_cq_i(remove_cq_i),
      .head_tag_o (head_tag)
  );

  // REFERENCE
  // Each CQ keeps its tags in add order, entry 0 at the head.
  logic [NumQ-1:0][NumTags-1:0][TagAddrW-1:0] ref_tags;
  logic [NumQ-1:0][CountW-1:0] ref_count;
  logic [NumTags-1:0] listed;
  logic [NumQ-1:0][1:0] waiting;  // cycles with a tag listed and no head ready

  logic [NumQ-1:0] take;
  logic [NumQ-1:0] put;
  logic [NumQ-1:0][CountW-1:0] left;
  logic [TagAddrW-1:0] ref_head;
  logic ref_empty;

  assign ref_head  = ref_tags[remove_cq_i][0];
  assign ref_empty = ref_count[remove_cq_i] == '0;

  always_comb begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      take[q] = remove_i && 32'(remove_cq_i) == q;
      put[q]  = add_valid_i && 32'(add_cq_i) == q;
      left[q] = ref_count[q] - CountW'(take[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed <= '0;
      for (int unsigned q = 0; q < NumQ; q++) begin
        ref_count[q] <= '0;
        waiting[q]   <= '0;
      end
    end else if (reinit_i) begin
      listed <= '0;
      for (int unsigned q = 0; q < NumQ; q++) begin
        ref_count[q] <= '0;
        waiting[q]   <= '0;
      end
    end else begin
      if (remove_i) begin
        listed[ref_head] <= 1'b0;
      end
      if (add_valid_i) begin
        listed[add_tag_i[TagAddrW-1:0]] <= 1'b1;
      end

      for (int unsigned q = 0; q < NumQ; q++) begin
        ref_count[q] <= left[q] + CountW'(put[q]);

        if (ref_count[q] != '0 && !ready[q]) begin
          waiting[q] <= waiting[q] + 1'b1;
        end else begin
          waiting[q] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      if (take[q]) begin
        for (int unsigned i = 0; i + 1 < NumTags; i++) begin
          ref_tags[q][i] <= ref_tags[q][i+1];
        end
      end
      if (put[q]) begin
        ref_tags[q][left[q]] <= add_tag_i[TagAddrW-1:0];
      end
    end
  end

  // PROPERTIES
  a_remove_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !remove_i || !ref_empty);

  a_remove_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !remove_i || head_tag == TagW'(ref_head));

  for (genvar q = 0; q < NumQ; q++) begin : g_cq
    a_ready_nonempty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ready[q] || ref_count[q] != '0);

    a_head_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waiting[q]) <= HeadWaitMax);
  end

  // INDUCTION INVARIANTS
  // These tie the list registers, the link RAM and its read pipeline to the
  // reference, so that k-induction closes at a small depth.
  localparam int unsigned Places = NumQ * NumTags;

  logic [NumTags-1:0][    TagW-1:0] link_word;
  logic [   TagW-1:0]               tile_rdata;
  logic [ Places-1:0][TagAddrW-1:0] place_tag;
  logic [ Places-1:0]               place_used;
  logic [ CountW-1:0]               listed_count;
  logic [ CountW-1:0]               total_count;

  for (genvar t = 0; t < NumTags; t++) begin : g_link
    assign link_word[t] = u_dut.u_link_ram.g_row[0].g_column[0].u_tile.g_array.mem[t];
  end
  assign tile_rdata = u_dut.u_link_ram.row_rdata[0];

  always_comb begin
    listed_count = '0;
    total_count  = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      listed_count = listed_count + CountW'(listed[t]);
    end
    for (int unsigned q = 0; q < NumQ; q++) begin
      total_count = total_count + ref_count[q];
      for (int unsigned i = 0; i < NumTags; i++) begin
        place_tag[q*NumTags+i]  = ref_tags[q][i];
        place_used[q*NumTags+i] = i < 32'(ref_count[q]);
      end
    end
  end

  a_listed_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) listed_count == total_count);

  for (genvar p = 0; p < Places; p++) begin : g_place
    a_place_listed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !place_used[p] || listed[place_tag[p]]);

    for (genvar r = p + 1; r < Places; r++) begin : g_other
      a_places_differ :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !place_used[p] || !place_used[r] || place_tag[p] != place_tag[r]);
    end
  end

  for (genvar q = 0; q < NumQ; q++) begin : g_invariant
    logic in_read0;
    logic in_read1;

    assign in_read0 = u_dut.link_valid_q[0] && 32'(u_dut.link_cq_q[0]) == q;
    assign in_read1 = u_dut.link_valid_q[1] && 32'(u_dut.link_cq_q[1]) == q;

    a_filled_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.filled_q[q] == (ref_count[q] != '0) && 32'(ref_count[q]) <= NumTags);

    a_multi_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.busy_q[q] || u_dut.multi_q[q] == (ref_count[q] > CountW'(1)));

    a_tail_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ref_count[q] == '0 || u_dut.tail_q[q] == TagW'(ref_tags[q][ref_count[q]-1'b1]));

    a_head_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ref_count[q] == '0 || u_dut.busy_q[q] || u_dut.head_q[q] == TagW'(ref_tags[q][0]));

    a_busy_is_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.busy_q[q] == (in_read0 || in_read1) && !(in_read0 && in_read1) &&
        (!u_dut.busy_q[q] || ref_count[q] != '0));

    a_read0_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_read0 || (u_dut.u_link_ram.read_q && tile_rdata == TagW'(ref_tags[q][0])));

    a_read1_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_read1 || u_dut.link_rdata == TagW'(ref_tags[q][0]));

    for (genvar i = 1; i < NumTags; i++) begin : g_entry
      a_link_matches :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(ref_count[q]) <= i || link_word[ref_tags[q][i-1]] == TagW'(ref_tags[q][i]));
    end
  end

  // INPUT PROTOCOL
  // A tag sits in at most one list, and a removal takes a CQ whose head is
  // ready, as the engine picks it.
  m_add_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !add_valid_i || (32'(add_tag_i) < NumTags && 32'(add_cq_i) < NumQ &&
      !listed[add_tag_i[TagAddrW-1:0]]));

  m_remove_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !remove_i || (32'(remove_cq_i) < NumQ && ready[remove_cq_i]));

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
