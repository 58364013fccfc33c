// Single-port RAM core of the fakeram7 macro models.
module hnv_gate_ram_sp #(
    parameter integer Depth = 256,
    parameter integer Width = 32
) (
    input                          clk,
    input                          ce_in,
    input                          we_in,
    input      [$clog2(Depth)-1:0] addr_in,
    input      [        Width-1:0] wd_in,
    output reg [        Width-1:0] rd_out
);

  reg     [Width-1:0] mem                                          [0:Depth-1];
  integer             row;

  wire                address_known = ^addr_in !== 1'bx;
  wire                reads = ce_in === 1'b1 && we_in === 1'b0;
  wire                writes = ce_in === 1'b1 && we_in === 1'b1;
  wire                may_write = ce_in !== 1'b0 && we_in !== 1'b0;

  // The output is unknown after every cycle without a read. An unknown
  // enable or address may have written any row it could reach, so those rows
  // become unknown.
  always @(posedge clk) begin
    if (reads && address_known) rd_out <= mem[addr_in];
    else rd_out <= {Width{1'bx}};

    if (writes && address_known) begin
      mem[addr_in] <= wd_in;
    end else if (may_write && address_known) begin
      mem[addr_in] <= {Width{1'bx}};
    end else if (may_write) begin
      for (row = 0; row < Depth; row = row + 1) mem[row] <= {Width{1'bx}};
    end
  end

endmodule
