// Two-port RAM core of the fakeregfile macro models.
module hnv_gate_ram_1r1w #(
    parameter integer Depth = 32,
    parameter integer Width = 46
) (
    input                          rclk,
    input                          ren_in,
    input      [$clog2(Depth)-1:0] raddr_in,
    output reg [        Width-1:0] rdata_out,
    input                          wclk,
    input                          wen_in,
    input      [$clog2(Depth)-1:0] waddr_in,
    input      [        Width-1:0] wdata_in,
    input      [        Width-1:0] wmask_in
);

  reg     [Width-1:0] mem                                                [0:Depth-1];
  integer             row;

  wire                read_known = ren_in === 1'b1 && ^raddr_in !== 1'bx;
  wire                write_address_known = ^waddr_in !== 1'bx;

  // READ PORT
  // The read samples the array before a write at the same edge lands, so a
  // collision returns the old word.
  always @(posedge rclk) begin
    if (read_known) rdata_out <= mem[raddr_in];
    else rdata_out <= {Width{1'bx}};
  end

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && write_address_known) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && write_address_known) begin
      mem[waddr_in] <= {Width{1'bx}};
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < Depth; row = row + 1) mem[row] <= {Width{1'bx}};
    end
  end

endmodule
