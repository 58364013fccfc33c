// Single-port RAM with a two-cycle registered read, tiled onto fakeram7 macros.
module hnv_ram_sp
  import hnv_ram_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // MACRO SELECTION
  localparam bit UseMacro = hnv_ram_use_macro(Depth, Width);
  localparam hnv_ram_shape_t Shape = hnv_ram_best_shape(RamSinglePort, Depth, Width);
  localparam int unsigned TileDepth = UseMacro ? Shape.depth : Depth;
  localparam int unsigned TileWidth = UseMacro ? Shape.width : Width;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;

  if (Depth < 2) begin : g_bad_depth
    $error("hnv_ram_sp: Depth must be 2 or more");
  end

  // ADDRESS SPLIT
  logic [TileAddrWidth-1:0] tile_addr;
  logic [     RowWidth-1:0] row;
  logic [     RowWidth-1:0] row_q;
  logic                     read;
  logic                     read_q;
  logic [        Width-1:0] row_rdata [Rows];
  logic [        Width-1:0] rdata_q;

  if (Rows > 1) begin : g_rows
    assign tile_addr = addr_i[TileAddrWidth-1:0];
    assign row       = addr_i[$clog2(Depth)-1:TileAddrWidth];
  end else begin : g_one_row
    assign tile_addr = TileAddrWidth'(addr_i);
    assign row       = '0;
  end

  assign read = req_i && !we_i;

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
          .TwoPort   (1'b0)
      ) u_tile (
          .clk_i  (clk_i),
          .we_i   (req_i && we_i && row == RowWidth'(r)),
          .waddr_i(tile_addr),
          .wdata_i(wdata_i[Low+:Used]),
          .re_i   (read && row == RowWidth'(r)),
          .raddr_i(tile_addr),
          .rdata_o(row_rdata[r][Low+:Used])
      );
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      row_q  <= '0;
    end else begin
      read_q <= read;
      if (read) begin
        row_q <= row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_q <= row_rdata[row_q];
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({req_i, we_i}));

  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(addr_i));

  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule
