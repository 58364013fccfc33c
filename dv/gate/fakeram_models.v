// Behavioral models of the ASAP7 fakeram7 and fakeregfile macros for gate-level simulation.

// The read word is X on every cycle without a read, because the macros do not
// hold their output and the RAM wrappers use it only in the cycle after a read.
module hnv_gate_ram_sp #(
    parameter integer Depth = 256,
    parameter integer Width = 32,
    parameter integer AddrWidth = 8
) (
    input                  clk,
    input                  ce_in,
    input                  we_in,
    input  [AddrWidth-1:0] addr_in,
    input  [    Width-1:0] wd_in,
    output [    Width-1:0] rd_out
);

  reg [Width-1:0] mem[0:Depth-1];
  reg [Width-1:0] rd_q;

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_q <= mem[addr_in];
    else rd_q <= {Width{1'bx}};
  end

  assign rd_out = rd_q;

endmodule

// A read of the row written at the same edge returns the old word.
module hnv_gate_ram_1r1w #(
    parameter integer Depth = 128,
    parameter integer Width = 64,
    parameter integer AddrWidth = 7
) (
    input                  rclk,
    input                  ren_in,
    input  [AddrWidth-1:0] raddr_in,
    output [    Width-1:0] rdata_out,
    input                  wclk,
    input                  wen_in,
    input  [AddrWidth-1:0] waddr_in,
    input  [    Width-1:0] wdata_in,
    input  [    Width-1:0] wmask_in
);

  reg [Width-1:0] mem[0:Depth-1];
  reg [Width-1:0] rdata_q;

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_q <= mem[raddr_in];
    else rdata_q <= {Width{1'bx}};
  end

  assign rdata_out = rdata_q;

endmodule

// FAKERAM7 SINGLE PORT

module fakeram7_256x256 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (256),
      .Width    (256),
      .AddrWidth(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (64),
      .Width    (256),
      .AddrWidth(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (2048),
      .Width    (39),
      .AddrWidth(11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (256),
      .Width    (32),
      .AddrWidth(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x34 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 7:0] addr_in,
    input  [33:0] wd_in,
    output [33:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (256),
      .Width    (34),
      .AddrWidth(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (128),
      .Width    (64),
      .AddrWidth(7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x21 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 5:0] addr_in,
    input  [20:0] wd_in,
    output [20:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (64),
      .Width    (21),
      .AddrWidth(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x25 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 5:0] addr_in,
    input  [24:0] wd_in,
    output [24:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (64),
      .Width    (25),
      .AddrWidth(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x28 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [ 5:0] addr_in,
    input  [27:0] wd_in,
    output [27:0] rd_out
);
  hnv_gate_ram_sp #(
      .Depth    (64),
      .Width    (28),
      .AddrWidth(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

// FAKEREGFILE 1R1W

module fakeregfile_128x64 (
    input            rclk,
    input            ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input            wclk,
    input            wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
  hnv_gate_ram_1r1w #(
      .Depth    (128),
      .Width    (64),
      .AddrWidth(7)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    input            rclk,
    input            ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input            wclk,
    input            wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
  hnv_gate_ram_1r1w #(
      .Depth    (64),
      .Width    (64),
      .AddrWidth(6)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_32x46 (
    input            rclk,
    input            ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out,
    input            wclk,
    input            wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);
  hnv_gate_ram_1r1w #(
      .Depth    (32),
      .Width    (46),
      .AddrWidth(5)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule
