// Single-port RAM with a two-cycle registered read, tiled onto fakeram7 macros.
module hnv_ram_sp #(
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
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroOverhead = 5000;
  localparam int unsigned NumShapes = 9;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;   // Liberty area in 0.01 um2
  } shape_t;

  function automatic shape_t shape(int unsigned index);
    case (index)
      0: return '{depth: 256, width: 256, area: 275188};
      1: return '{depth: 64, width: 256, area: 151741};
      2: return '{depth: 2048, width: 39, area: 335386};
      3: return '{depth: 256, width: 32, area: 34398};
      4: return '{depth: 256, width: 34, area: 36548};
      5: return '{depth: 128, width: 64, area: 34398};
      6: return '{depth: 64, width: 21, area: 5644};
      7: return '{depth: 64, width: 25, area: 6718};
      default: return '{depth: 64, width: 28, area: 7525};
    endcase
  endfunction

  // Smallest total area, then fewest macros. Each macro is charged 50 um2 on
  // top of its own area for the halo and pin access around it.
  function automatic int unsigned best_shape(int unsigned depth, int unsigned width);
    int unsigned best_area = '1;
    int unsigned best_count = '1;
    int unsigned best = 0;
    for (int unsigned index = 0; index < NumShapes; index++) begin
      shape_t candidate = shape(index);
      int unsigned count = ((depth + candidate.depth - 1) / candidate.depth) *
          ((width + candidate.width - 1) / candidate.width);
      int unsigned area = count * (candidate.area + MacroOverhead);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best_area = area;
        best_count = count;
        best = index;
      end
    end
    return best;
  endfunction

  localparam bit UseMacro = Depth * Width > FlopBitsMax;
  localparam shape_t Shape = shape(best_shape(Depth, Width));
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
