// Formal harness for hnv_fifo and hnv_fifo_ram that follows one marked word through the queue.
module hnv_formal_fifo #(
    parameter bit          Ram     = 1'b0,
    parameter int unsigned Depth   = 4,
    parameter int unsigned MaxWait = 0      // cycles a stored word may take to reach the output
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic in_valid_i,
    input logic out_ready_i,
    input logic mark_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned WaitW = $clog2(MaxWait + 2);

  logic              in_ready;
  logic              out_valid;
  logic              in_data;
  logic              out_data;
  logic [CountW-1:0] count;
  logic              push;
  logic              pop;

  // UNIT
  // One word at a time carries a mark and every other word is zero. The FIFO
  // never looks at the data, so checking where the marked word comes out
  // covers loss, duplication and order for every word.
  logic              tracking;  // the marked word is inside
  logic [CountW-1:0] ahead;  // words to pop before the marked one

  assign in_data = mark_i && !tracking;

  if (Ram) begin : g_ram
    hnv_fifo_ram #(
        .T    (logic),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : g_flops
    hnv_fifo #(
        .T    (logic),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // REFERENCE
  // A flush drops the word pushed in the same cycle as well.
  logic [CountW-1:0] ref_count;
  logic              settled;  // one cycle or more out of reset
  logic              stalled;  // output offered and held last cycle
  logic [ WaitW-1:0] wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count   <= '0;
      tracking    <= 1'b0;
      ahead       <= '0;
      settled     <= 1'b0;
      stalled     <= 1'b0;
      wait_cycles <= '0;
    end else begin
      settled <= 1'b1;
      stalled <= out_valid && !out_ready_i && !flush_i;

      if (flush_i) begin
        ref_count <= '0;
      end else begin
        ref_count <= ref_count + CountW'(push) - CountW'(pop);
      end

      if (flush_i) begin
        tracking <= 1'b0;
      end else if (tracking && pop && ahead == '0) begin
        tracking <= 1'b0;
      end else if (tracking && pop) begin
        ahead <= ahead - 1'b1;
      end else if (!tracking && push && in_data) begin
        tracking <= 1'b1;
        ahead    <= ref_count - CountW'(pop);
      end

      if (count != '0 && !out_valid && !flush_i) begin
        wait_cycles <= wait_cycles + 1'b1;
      end else begin
        wait_cycles <= '0;
      end
    end
  end

  // PROPERTIES
  a_marked_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_valid || out_data == (tracking && ahead == '0));

  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == ref_count);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= Depth);

  a_valid_has_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || count != '0);

  a_ready_is_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !settled || in_ready == (32'(count) != Depth));

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) rst_ni || !in_ready);

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stalled || out_valid);

  a_word_arrives :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_cycles) <= MaxWait);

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
