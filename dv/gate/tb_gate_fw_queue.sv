// Gate-level test of the routed-command FIFO netlist and its RAM macros.
`timescale 1ns / 1ps

module tb_gate_fw_queue;

  localparam integer RcmdBits = 530;  // tag, SQID and SQE
  localparam integer CplBits = 57;  // tag, status, DW0
  localparam integer EvBits = 105;
  localparam integer Entries = 32;
  localparam integer ReadyWait = 8;
  localparam [3:0] CtxEvFwCpl = 4'd7;
  localparam [2:0] CtrlEnabled = 3'b100;  // enabled, stop, reinit

  reg     [         2:0] ctrl;
  reg                    rcmd_valid;
  reg     [RcmdBits-1:0] rcmd;
  wire                   rcmd_ready;
  wire                   head_valid;
  wire    [RcmdBits-1:0] head;
  wire    [         5:0] count;
  reg                    pop;
  reg                    cpl_valid;
  reg     [ CplBits-1:0] cpl;
  wire                   cpl_ready;
  wire                   ev_valid;
  wire    [  EvBits-1:0] ev;
  reg                    ev_ready;
  wire                   idle;

  integer                i;
  `include "gate_common.svh"

  // UNIT UNDER TEST
  hnv_fw_queue dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .rcmd_valid_i     (rcmd_valid),
      .rcmd_i           (rcmd),
      .rcmd_ready_o     (rcmd_ready),
      .rcmd_head_valid_o(head_valid),
      .rcmd_head_o      (head),
      .rcmd_count_o     (count),
      .rcmd_pop_i       (pop),
      .fw_cpl_valid_i   (cpl_valid),
      .fw_cpl_i         (cpl),
      .fw_cpl_ready_o   (cpl_ready),
      .ev_valid_o       (ev_valid),
      .ev_o             (ev),
      .ev_ready_i       (ev_ready),
      .idle_o           (idle)
  );

  // KNOWN OUTPUTS
  always @(posedge clk) check_known({rcmd_ready, head_valid, count, cpl_ready, ev_valid, idle});

  // Every word differs from its neighbours in every macro column.
  function automatic [RcmdBits-1:0] word(input integer index);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < RcmdBits; bit_index = bit_index + 1) begin
        word[bit_index] = ((index * 37 + bit_index * 11) % 7) < 3;
      end
    end
  endfunction

  // SEQUENCE
  initial begin
    ctrl       = 3'b000;
    rcmd_valid = 1'b0;
    rcmd       = {RcmdBits{1'b0}};
    pop        = 1'b0;
    cpl_valid  = 1'b0;
    cpl        = {CplBits{1'b0}};
    ev_ready   = 1'b0;
    apply_reset;
    ctrl = CtrlEnabled;
    repeat (4) step;
    check(head_valid === 1'b0 && count === 6'd0 && idle === 1'b1, "not empty after reset");

    // FILL
    for (i = 0; i < Entries; i = i + 1) begin
      check(rcmd_ready === 1'b1, "full before 32 entries");
      rcmd_valid = 1'b1;
      rcmd       = word(i);
      step;
    end
    rcmd_valid = 1'b1;
    rcmd       = word(Entries);
    repeat (ReadyWait) begin
      check(rcmd_ready === 1'b0, "ready with 32 entries");
      step;
    end
    rcmd_valid = 1'b0;
    check(count === 6'd32, "count is not 32");

    // DRAIN IN ORDER
    for (i = 0; i < Entries; i = i + 1) begin
      repeat (ReadyWait) if (head_valid !== 1'b1) step;
      check(head_valid === 1'b1, "head not valid");
      check(head === word(i), "head word differs");
      pop = 1'b1;
      step;
      pop = 1'b0;
      step;
    end
    repeat (ReadyWait) step;
    check(head_valid === 1'b0 && count === 6'd0, "not empty after the drain");

    // FIRMWARE COMPLETION
    cpl_valid = 1'b1;
    cpl       = {10'd517, 15'h1234, 32'hCAFE_F00D};
    step;
    cpl_valid = 1'b0;
    repeat (ReadyWait) if (ev_valid !== 1'b1) step;
    check(ev_valid === 1'b1, "no completion event");
    check(ev[104:95] === 10'd517 && ev[94:91] === CtxEvFwCpl, "event tag or op differs");
    check(ev[47:33] === 15'h1234 && ev[32:1] === 32'hCAFE_F00D, "event status or DW0 differs");
    check(ev[0] === 1'b0, "completion marked as a firmware transfer");
    repeat (3) begin
      step;
      check(ev_valid === 1'b1 && ev[104:95] === 10'd517, "event not held");
    end
    ev_ready = 1'b1;
    step;
    ev_ready = 1'b0;
    repeat (4) step;
    check(ev_valid === 1'b0 && idle === 1'b1, "not idle at the end");

    finish_test;
  end

endmodule
