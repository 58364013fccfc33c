// Per-CQ pending lists of completed tags, linked through a tag-indexed RAM.
module hnv_cpl_list
  import hnv_pkg::*;
#(
    parameter  int unsigned NumQ    = HnvDefaultCfg.num_queues,
    parameter  int unsigned NumTags = HnvDefaultCfg.num_ctx,
    localparam int unsigned CqIdxW  = NumQ > 1 ? $clog2(NumQ) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              reinit_i,
    // add at the tail
    input  logic              add_valid_i,
    input  logic [CqIdxW-1:0] add_cq_i,
    input  logic [  TagW-1:0] add_tag_i,
    // remove at the head
    output logic [  NumQ-1:0] ready_o,      // head known and removable
    input  logic              remove_i,
    input  logic [CqIdxW-1:0] remove_cq_i,
    output logic [  TagW-1:0] head_tag_o    // head of remove_cq_i
);

  localparam int unsigned TagAddrW = $clog2(NumTags);

  logic [NumQ-1:0] filled_q;  // at least one tag listed
  logic [TagW-1:0] head_q[NumQ];
  logic [TagW-1:0] tail_q[NumQ];
  logic [NumQ-1:0] busy_q;  // next head still in the link RAM read
  logic [NumQ-1:0] multi_q;  // two tags or more, valid while not busy

  logic remove_more;
  logic load_more;
  logic add_meets_remove;
  logic add_after;
  logic add_first;
  logic add_link;
  logic [1:0] link_valid_q;
  logic [CqIdxW-1:0] link_cq_q[2];
  logic [TagW-1:0] link_rdata;
  logic [NumQ-1:0] cq_remove;
  logic [NumQ-1:0] cq_add;
  logic [NumQ-1:0] cq_load;
  logic [NumQ-1:0] filled_left;

  assign ready_o = filled_q & ~busy_q;

  // A removal takes a ready CQ, so its multi flag is current. Tags are
  // unique, so a new head that differs from the tail means a second tag.
  assign head_tag_o = head_q[remove_cq_i];
  assign remove_more = multi_q[remove_cq_i];
  assign load_more = link_rdata != tail_q[link_cq_q[1]];

  // ADD
  // The add sees the list after this cycle's removal, so an add that meets
  // the removal of the last entry becomes the new head.
  assign add_meets_remove = remove_i && remove_cq_i == add_cq_i;
  assign add_after = filled_q[add_cq_i] && !(add_meets_remove && !remove_more);
  assign add_link = add_valid_i && add_after;
  assign add_first = add_valid_i && !add_after;

  // LINK RAM
  hnv_ram_1r1w #(
      .Depth(NumTags),
      .Width(TagW)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (add_link),
      .waddr_i(tail_q[add_cq_i][TagAddrW-1:0]),
      .wdata_i(add_tag_i),
      .re_i   (remove_i && remove_more),
      .raddr_i(head_tag_o[TagAddrW-1:0]),
      .rdata_o(link_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= '0;
      link_cq_q[0] <= '0;
      link_cq_q[1] <= '0;
    end else begin
      link_valid_q <= reinit_i ? '0 : {link_valid_q[0], remove_i && remove_more};
      link_cq_q[0] <= remove_cq_i;
      link_cq_q[1] <= link_cq_q[0];
    end
  end

  // HEAD, TAIL AND FILL
  always_comb begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      cq_remove[q]   = remove_i && 32'(remove_cq_i) == q;
      cq_add[q]      = add_valid_i && 32'(add_cq_i) == q;
      cq_load[q]     = link_valid_q[1] && 32'(link_cq_q[1]) == q;
      filled_left[q] = filled_q[q] && !(cq_remove[q] && !remove_more);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        head_q[q] <= '0;
        tail_q[q] <= '0;
      end
      filled_q <= '0;
      busy_q   <= '0;
      multi_q  <= '0;
    end else if (reinit_i) begin
      filled_q <= '0;
      busy_q   <= '0;
      multi_q  <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        filled_q[q] <= filled_left[q] || cq_add[q];
        if (cq_add[q] && !filled_left[q]) begin
          head_q[q] <= add_tag_i;
        end else if (cq_load[q]) begin
          head_q[q] <= link_rdata;
        end
        if (cq_add[q]) begin
          tail_q[q] <= add_tag_i;
        end
        if (cq_remove[q] && remove_more) begin
          busy_q[q] <= 1'b1;
        end else if (cq_load[q]) begin
          busy_q[q] <= 1'b0;
        end
        if (cq_add[q]) begin
          multi_q[q] <= filled_left[q];
        end else if (cq_load[q]) begin
          multi_q[q] <= load_more;
        end else if (cq_remove[q]) begin
          multi_q[q] <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each add takes the next sequence number of its CQ, and removals must
  // return them in the same order.
  logic [NumTags-1:0] listed_q;
  logic [31:0] tag_seq_q[NumTags];
  logic [CqIdxW-1:0] tag_cq_q[NumTags];
  logic [31:0] add_seq_q[NumQ];
  logic [31:0] remove_seq_q[NumQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      for (int unsigned q = 0; q < NumQ; q++) begin
        add_seq_q[q]    <= '0;
        remove_seq_q[q] <= '0;
      end
    end else if (reinit_i) begin
      listed_q <= '0;
      for (int unsigned q = 0; q < NumQ; q++) begin
        add_seq_q[q]    <= '0;
        remove_seq_q[q] <= '0;
      end
    end else begin
      if (remove_i) begin
        listed_q[head_tag_o[TagAddrW-1:0]] <= 1'b0;
        remove_seq_q[remove_cq_i] <= remove_seq_q[remove_cq_i] + 1;
      end
      if (add_valid_i) begin
        listed_q[add_tag_i[TagAddrW-1:0]] <= 1'b1;
        tag_seq_q[add_tag_i[TagAddrW-1:0]] <= add_seq_q[add_cq_i];
        tag_cq_q[add_tag_i[TagAddrW-1:0]] <= add_cq_i;
        add_seq_q[add_cq_i] <= add_seq_q[add_cq_i] + 1;
      end
    end
  end

  a_add_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      add_valid_i |-> 32'(add_tag_i) < NumTags && 32'(add_cq_i) < NumQ);

  a_add_unlisted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      add_valid_i |-> !listed_q[add_tag_i[TagAddrW-1:0]]);

  a_remove_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) remove_i |-> ready_o[remove_cq_i]);

  a_remove_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      remove_i |-> add_seq_q[remove_cq_i] != remove_seq_q[remove_cq_i]);

  a_remove_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      remove_i |-> listed_q[head_tag_o[TagAddrW-1:0]]);

  a_remove_own_cq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      remove_i |-> tag_cq_q[head_tag_o[TagAddrW-1:0]] == remove_cq_i);

  a_remove_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      remove_i |-> tag_seq_q[head_tag_o[TagAddrW-1:0]] == remove_seq_q[remove_cq_i]);

  a_head_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(add_first && link_valid_q[1] && link_cq_q[1] == add_cq_i));

  for (genvar q = 0; q < NumQ; q++) begin : g_list_checks
    a_filled_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        filled_q[q] == (add_seq_q[q] != remove_seq_q[q]));

    a_multi_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !busy_q[q] |-> multi_q[q] == (add_seq_q[q] - remove_seq_q[q] > 1));

    a_busy_filled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[q] |-> filled_q[q]);

    a_busy_ends :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q[q] && !reinit_i |-> ##[1:2] !busy_q[q]);
  end
`endif

endmodule
