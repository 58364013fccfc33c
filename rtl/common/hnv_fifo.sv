// First-word-fall-through FIFO in flops.
module hnv_fifo #(
    parameter type         T     = logic [7:0],
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  if (Depth < 1) begin : g_bad_depth
    $error("hnv_fifo: Depth must be 1 or more");
  end

  T                      mem        [Depth];
  logic [  PtrWidth-1:0] write_ptr;
  logic [  PtrWidth-1:0] read_ptr;
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] count_next;
  logic                  ready_q;
  logic                  push;
  logic                  pop;

  // HANDSHAKES
  assign push        = in_valid_i && ready_q;
  assign pop         = out_valid_o && out_ready_i;
  assign in_ready_o  = ready_q;
  assign out_valid_o = count != '0;
  assign out_data_o  = mem[read_ptr];
  assign count_o     = count;

  // POINTERS AND COUNT
  // A flush drops the whole content, including a push in the same cycle.
  always_comb begin
    count_next = count;
    if (flush_i) begin
      count_next = '0;
    end else if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  // The ready flop is low in reset and in the first cycle after it, so no
  // push is taken while the FIFO is held in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      ready_q   <= 1'b0;
    end else begin
      count   <= count_next;
      ready_q <= count_next != Full;
      if (flush_i) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (push) begin
          write_ptr <= write_ptr == LastPtr ? '0 : write_ptr + 1'b1;
        end
        if (pop) begin
          read_ptr <= read_ptr == LastPtr ? '0 : read_ptr + 1'b1;
        end
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem[write_ptr] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= Depth);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count != Full);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count != '0);

  logic room;
  logic out_stall;

  assign room = count != Full;
  assign out_stall = out_valid_o && !out_ready_i && !flush_i;

  a_ready_is_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> ready_q == room);

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> out_valid_o);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_data_o));
`endif

endmodule
