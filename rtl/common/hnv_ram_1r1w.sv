// One-read one-write RAM with a two-cycle registered read, tiled onto fakeregfile macros.
module hnv_ram_1r1w
  import hnv_ram_pkg::*;
#(
    parameter int unsigned Depth          = 64,
    parameter int unsigned Width          = 64,
    parameter bit          AllowCollision = 1'b0,
    parameter bit          UseMacro       = hnv_ram_use_macro(Depth, Width)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  // MACRO SELECTION
  localparam hnv_ram_shape_t Shape = hnv_ram_best_shape(RamOneReadOneWrite, Depth, Width);
  localparam int unsigned TileDepth = UseMacro ? Shape.depth : Depth;
  localparam int unsigned TileWidth = UseMacro ? Shape.width : Width;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;

  if (Depth < 2) begin : g_bad_depth
    $error("hnv_ram_1r1w: Depth must be 2 or more");
  end

  // ADDRESS SPLIT
  logic [TileAddrWidth-1:0] tile_waddr;
  logic [TileAddrWidth-1:0] tile_raddr;
  logic [     RowWidth-1:0] write_row;
  logic [     RowWidth-1:0] read_row;
  logic [     RowWidth-1:0] read_row_q;
  logic                     read_q;
  logic [        Width-1:0] row_rdata  [Rows];
  logic [        Width-1:0] rdata_q;

  if (Rows > 1) begin : g_rows
    assign tile_waddr = waddr_i[TileAddrWidth-1:0];
    assign tile_raddr = raddr_i[TileAddrWidth-1:0];
    assign write_row  = waddr_i[$clog2(Depth)-1:TileAddrWidth];
    assign read_row   = raddr_i[$clog2(Depth)-1:TileAddrWidth];
  end else begin : g_one_row
    assign tile_waddr = TileAddrWidth'(waddr_i);
    assign tile_raddr = TileAddrWidth'(raddr_i);
    assign write_row  = '0;
    assign read_row   = '0;
  end

  // TILES
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Columns; c++) begin : g_column
      localparam int unsigned Low = c * TileWidth;
      localparam int unsigned Used = (Width - Low < TileWidth) ? Width - Low : TileWidth;

      hnv_ram_tile #(
          .Depth     (TileDepth),
          .Width     (Used),
          .MacroWidth(TileWidth),
          .Macro     (UseMacro),
          .TwoPort   (1'b1)
      ) u_tile (
          .clk_i  (clk_i),
          .we_i   (we_i && write_row == RowWidth'(r)),
          .waddr_i(tile_waddr),
          .wdata_i(wdata_i[Low+:Used]),
          .re_i   (re_i && read_row == RowWidth'(r)),
          .raddr_i(tile_raddr),
          .rdata_o(row_rdata[r][Low+:Used])
      );
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      read_row_q <= '0;
    end else begin
      read_q <= re_i;
      if (re_i) begin
        read_row_q <= read_row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_q <= row_rdata[read_row_q];
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}));

  a_waddr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(waddr_i));

  a_raddr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i));

  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Depth);

  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Depth);

  // The model returns the old word on a collision but the macros do not
  // promise it, so a user that tolerates any value sets AllowCollision.
  if (!AllowCollision) begin : g_no_collision
    a_no_collision :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i && re_i |-> waddr_i != raddr_i);
  end
`endif

endmodule
