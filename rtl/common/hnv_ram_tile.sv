// One RAM macro or flop array with a registered read, behind the RAM wrappers.
module hnv_ram_tile #(
    parameter int unsigned Depth      = 256,   // rows of the macro or array
    parameter int unsigned Width      = 32,    // columns in use
    parameter int unsigned MacroWidth = 32,    // columns of the macro
    parameter bit          Macro      = 1'b0,  // 0 keeps the array in flops
    parameter bit          TwoPort    = 1'b0   // fakeregfile 1R1W, else fakeram7
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  // Outside synthesis a macro tile is an array with the macro's rows.
`ifdef SYNTHESIS
  localparam bit UseMacro = Macro;
`else
  localparam bit UseMacro = Macro && 1'b0;
`endif

  if (!UseMacro) begin : g_array

    // BEHAVIORAL ARRAY
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    // A read of the row written in the same cycle returns the old word. The
    // output is scrambled on cycles without a read, as the macros do not hold
    // it, so nothing may use it outside the cycle after a read.
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end else begin
        rdata_q <= 'x;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // MACRO PORTS
    logic [MacroWidth-1:0] wdata_full;
    logic [MacroWidth-1:0] rdata_full;
    logic [ AddrWidth-1:0] addr;

    assign wdata_full = MacroWidth'(wdata_i);
    assign addr       = we_i ? waddr_i : raddr_i;
    assign rdata_o    = rdata_full[Width-1:0];

    // FAKERAM7 SINGLE PORT
    if (!TwoPort && Depth == 256 && MacroWidth == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 64 && MacroWidth == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 2048 && MacroWidth == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 256 && MacroWidth == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 256 && MacroWidth == 34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 128 && MacroWidth == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 64 && MacroWidth == 21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 64 && MacroWidth == 25) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );
    end else if (!TwoPort && Depth == 64 && MacroWidth == 28) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (we_i | re_i),
          .we_in  (we_i),
          .addr_in(addr),
          .wd_in  (wdata_full),
          .rd_out (rdata_full)
      );

      // FAKEREGFILE 1R1W
    end else if (TwoPort && Depth == 128 && MacroWidth == 64) begin : g_rf128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_full),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_full)
      );
    end else if (TwoPort && Depth == 64 && MacroWidth == 64) begin : g_rf64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_full),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_full)
      );
    end else if (TwoPort && Depth == 32 && MacroWidth == 46) begin : g_rf32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_full),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_full)
      );
    end else begin : g_no_macro
      $error("hnv_ram_tile: no ASAP7 macro of this shape");
    end

  end

endmodule
