// First-word-fall-through FIFO stored in a 1R1W RAM with a prefetch buffer in flops.
module hnv_fifo_ram #(
    parameter type         T     = logic [7:0],
    parameter int unsigned Depth = 32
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

  localparam int unsigned Width = $bits(T);
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  // Four entries cover the two-cycle read plus the word being popped, so the
  // read is issued from flop state alone and out_ready_i never reaches the
  // RAM enable.
  localparam int unsigned BufferDepth = 4;
  localparam int unsigned BufferCountWidth = $clog2(BufferDepth + 1);
  localparam logic [BufferCountWidth:0] BufferLimit = (BufferCountWidth + 1)'(BufferDepth);

  if (Depth < 2) begin : g_bad_depth
    $error("hnv_fifo_ram: Depth must be 2 or more");
  end

  logic [       AddrWidth-1:0] write_addr;
  logic [       AddrWidth-1:0] read_addr;
  logic [      CountWidth-1:0] count;
  logic [      CountWidth-1:0] count_next;
  logic [      CountWidth-1:0] ram_count;
  logic                        ready_q;
  logic                        push;
  logic                        pop;
  logic                        bypass;
  logic                        ram_write;
  logic                        ram_read;
  logic [                 1:0] read_pipe_q;  // reads one and two cycles old
  logic [           Width-1:0] ram_rdata;
  logic                        buffer_push;
  T                            buffer_data;
  logic                        buffer_ready;
  logic [BufferCountWidth-1:0] buffer_count;
  logic [  BufferCountWidth:0] buffer_claimed;

  // HANDSHAKES
  assign push = in_valid_i && ready_q;
  assign pop = out_valid_o && out_ready_i;
  assign in_ready_o = ready_q;
  assign count_o = count;

  // RAM OR BYPASS
  // A push skips the RAM when nothing older is in the RAM or in flight, which
  // keeps the fall-through latency of the flop FIFO.
  assign buffer_claimed = {1'b0, buffer_count} + read_pipe_q[0] + read_pipe_q[1];
  assign bypass = push && ram_count == '0 && read_pipe_q == '0 && buffer_ready;
  assign ram_write = push && !bypass;
  assign ram_read = ram_count != '0 && buffer_claimed < BufferLimit && !flush_i;

  // COUNTS AND POINTERS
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count       <= '0;
      ram_count   <= '0;
      write_addr  <= '0;
      read_addr   <= '0;
      read_pipe_q <= '0;
      ready_q     <= 1'b0;
    end else begin
      count   <= count_next;
      ready_q <= count_next != Full;
      if (flush_i) begin
        ram_count   <= '0;
        write_addr  <= '0;
        read_addr   <= '0;
        read_pipe_q <= '0;
      end else begin
        ram_count   <= ram_count + ram_write - ram_read;
        read_pipe_q <= {read_pipe_q[0], ram_read};
        if (ram_write) begin
          write_addr <= write_addr == LastAddr ? '0 : write_addr + 1'b1;
        end
        if (ram_read) begin
          read_addr <= read_addr == LastAddr ? '0 : read_addr + 1'b1;
        end
      end
    end
  end

  // STORAGE
  hnv_ram_1r1w #(
      .Depth         (Depth),
      .Width         (Width),
      .AllowCollision(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(write_addr),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(read_addr),
      .rdata_o(ram_rdata)
  );

  // PREFETCH BUFFER
  assign buffer_push = read_pipe_q[1] || bypass;
  assign buffer_data = read_pipe_q[1] ? T'(ram_rdata) : in_data_i;

  hnv_fifo #(
      .T    (T),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (buffer_push),
      .in_ready_o (buffer_ready),
      .in_data_i  (buffer_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (buffer_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= Depth);

  a_count_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count) == 32'(ram_count) + 32'(buffer_claimed));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count != Full);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count != '0);

  a_buffer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_push |-> buffer_ready);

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
