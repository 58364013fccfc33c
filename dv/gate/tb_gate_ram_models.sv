// Comparison of two macro models with the array view of hnv_ram_tile.
`timescale 1ns / 1ps

module tb_gate_ram_models;

  localparam integer Cycles = 4000;
  localparam integer RfDepth = 32;
  localparam integer RfWidth = 46;
  localparam integer SpDepth = 64;
  localparam integer SpWidth = 28;

  // FAKEREGFILE SIDE
  reg                           rf_we;
  reg     [$clog2(RfDepth)-1:0] rf_waddr;
  reg     [        RfWidth-1:0] rf_wdata;
  reg                           rf_re;
  reg     [$clog2(RfDepth)-1:0] rf_raddr;
  wire    [        RfWidth-1:0] rf_tile_rdata;
  wire    [        RfWidth-1:0] rf_model_rdata;

  // FAKERAM7 SIDE
  reg                           sp_we;
  reg     [$clog2(SpDepth)-1:0] sp_waddr;
  reg     [        SpWidth-1:0] sp_wdata;
  reg                           sp_re;
  reg     [$clog2(SpDepth)-1:0] sp_raddr;
  wire    [        SpWidth-1:0] sp_tile_rdata;
  wire    [        SpWidth-1:0] sp_model_rdata;

  reg                           rf_re_q;
  integer                       known_reads;
  integer                       unknown_reads;
  integer                       collisions;
  integer                       index;
  `include "gate_common.svh"

  // UNITS UNDER TEST
  hnv_ram_tile #(
      .Depth     (RfDepth),
      .Width     (RfWidth),
      .MacroWidth(RfWidth),
      .Macro     (1'b0),
      .TwoPort   (1'b1)
  ) u_rf_tile (
      .clk_i  (clk),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rf_wdata),
      .re_i   (rf_re),
      .raddr_i(rf_raddr),
      .rdata_o(rf_tile_rdata)
  );

  fakeregfile_32x46 u_rf_model (
      .rclk     (clk),
      .ren_in   (rf_re),
      .raddr_in (rf_raddr),
      .rdata_out(rf_model_rdata),
      .wclk     (clk),
      .wen_in   (rf_we),
      .waddr_in (rf_waddr),
      .wdata_in (rf_wdata),
      .wmask_in ({RfWidth{1'b1}})
  );

  hnv_ram_tile #(
      .Depth     (SpDepth),
      .Width     (SpWidth),
      .MacroWidth(SpWidth),
      .Macro     (1'b0),
      .TwoPort   (1'b0)
  ) u_sp_tile (
      .clk_i  (clk),
      .we_i   (sp_we),
      .waddr_i(sp_waddr),
      .wdata_i(sp_wdata),
      .re_i   (sp_re),
      .raddr_i(sp_raddr),
      .rdata_o(sp_tile_rdata)
  );

  // Connected as the macro branch of hnv_ram_tile connects it.
  fakeram7_64x28 u_sp_model (
      .clk    (clk),
      .ce_in  (sp_we | sp_re),
      .we_in  (sp_we),
      .addr_in(sp_we ? sp_waddr : sp_raddr),
      .wd_in  (sp_wdata),
      .rd_out (sp_model_rdata)
  );

  // READ DATA
  // Compared bit for bit, so an unknown word must be unknown in both.
  always @(posedge clk) begin
    rf_re_q <= rf_re;
    #0.1;
    check(rf_model_rdata === rf_tile_rdata, "fakeregfile read differs from the tile");
    check(sp_model_rdata === sp_tile_rdata, "fakeram7 read differs from the tile");
    if (rf_re_q) begin
      if (^rf_model_rdata === 1'bx) unknown_reads = unknown_reads + 1;
      else known_reads = known_reads + 1;
    end
  end

  // SEQUENCE
  // Writes reach only the lower half of each array, so reads of the upper
  // half return words that were never written.
  initial begin
    known_reads   = 0;
    unknown_reads = 0;
    collisions    = 0;
    {rf_we, rf_re, sp_we, sp_re} = 4'b0000;
    {rf_waddr, rf_raddr, rf_wdata} = 0;
    {sp_waddr, sp_raddr, sp_wdata} = 0;
    repeat (2) step;

    for (index = 0; index < Cycles; index = index + 1) begin
      rf_we    = $random;
      rf_waddr = {$random} % (RfDepth / 2);
      rf_wdata = {$random, $random};
      rf_re    = $random;
      rf_raddr = $random;
      if (rf_we && rf_re && rf_waddr == rf_raddr) collisions = collisions + 1;

      sp_we    = $random;
      sp_re    = !sp_we && ($random & 1);
      sp_waddr = {$random} % (SpDepth / 2);
      sp_raddr = $random;
      sp_wdata = $random;
      step;
    end
    {rf_we, rf_re, sp_we, sp_re} = 4'b0000;
    repeat (2) step;

    check(known_reads > 0 && unknown_reads > 0, "reads did not meet both written and blank rows");
    check(collisions > 0, "no read met a write of its own row");
    $display("reads %0d of written rows, %0d of blank rows, %0d collisions", known_reads,
             unknown_reads, collisions);
    finish_test;
  end

endmodule
