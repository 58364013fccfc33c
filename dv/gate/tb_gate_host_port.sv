// Gate-level test of the host AXI4 port netlist.
`timescale 1ns / 1ps

module tb_gate_host_port;

  localparam integer AxBits = 92;  // id, addr, len, size, burst, cache, prot
  localparam integer WBits = 289;  // data, strb, last
  localparam integer RBits = 267;  // id, data, resp, last
  localparam integer BBits = 10;  // id, resp
  localparam integer ReadSources = 3;  // SQ fetch, descriptor fetch, DMA
  localparam integer WriteSources = 2;  // DMA, completion
  localparam integer Wait = 8;
  localparam [7:0] IdSqe = 8'd64;
  localparam [7:0] IdDesc = 8'd65;
  localparam [7:0] IdCqe = 8'd64;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] RespSlverr = 2'b10;

  wire    [                  477:0] host_req;
  reg     [                  281:0] host_rsp;
  reg     [        ReadSources-1:0] ar_valid;
  reg     [ ReadSources*AxBits-1:0] ar;
  wire    [        ReadSources-1:0] ar_ready;
  wire    [        ReadSources-1:0] r_valid;
  wire    [              RBits-1:0] r;
  reg     [        ReadSources-1:0] r_ready;
  reg     [       WriteSources-1:0] aw_valid;
  reg     [WriteSources*AxBits-1:0] aw;
  wire    [       WriteSources-1:0] aw_ready;
  reg     [       WriteSources-1:0] w_valid;
  reg     [ WriteSources*WBits-1:0] w;
  wire    [       WriteSources-1:0] w_ready;
  wire    [       WriteSources-1:0] b_valid;
  wire    [              BBits-1:0] b;
  reg     [       WriteSources-1:0] b_ready;
  wire                              idle;

  // Host request fields
  wire    [             AxBits-1:0] host_aw = host_req[477:386];
  wire                              host_aw_valid = host_req[385];
  wire    [              WBits-1:0] host_w = host_req[384:96];
  wire                              host_w_valid = host_req[95];
  wire                              host_b_ready = host_req[94];
  wire    [             AxBits-1:0] host_ar = host_req[93:2];
  wire                              host_ar_valid = host_req[1];
  wire                              host_r_ready = host_req[0];

  // Host response fields
  reg                               host_aw_ready;
  reg                               host_w_ready;
  reg     [              BBits-1:0] host_b;
  reg                               host_b_valid;
  reg                               host_ar_ready;
  reg     [              RBits-1:0] host_r;
  reg                               host_r_valid;

  // Handshakes seen at the host side
  reg     [             AxBits-1:0] ar_seen                       [             0:7];
  reg     [             AxBits-1:0] aw_seen                       [             0:7];
  reg     [              WBits-1:0] w_seen                        [             0:7];
  integer                           ar_count;
  integer                           aw_count;
  integer                           w_count;
  integer                           ar_taken                      [ 0:ReadSources-1];
  integer                           aw_taken                      [0:WriteSources-1];
  integer                           w_sent                        [0:WriteSources-1];
  integer                           index;
  integer                           source;
  integer                           match;
  `include "gate_common.svh"

  always @* begin
    host_rsp = {
      host_aw_ready, host_w_ready, host_b, host_b_valid, host_ar_ready, host_r, host_r_valid
    };
  end

  // UNIT UNDER TEST
  hnv_host_port dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .host_req_o(host_req),
      .host_rsp_i(host_rsp),
      .ar_valid_i(ar_valid),
      .ar_i      (ar),
      .ar_ready_o(ar_ready),
      .r_valid_o (r_valid),
      .r_o       (r),
      .r_ready_i (r_ready),
      .aw_valid_i(aw_valid),
      .aw_i      (aw),
      .aw_ready_o(aw_ready),
      .w_valid_i (w_valid),
      .w_i       (w),
      .w_ready_o (w_ready),
      .b_valid_o (b_valid),
      .b_o       (b),
      .b_ready_i (b_ready),
      .idle_o    (idle)
  );

  // OUTPUTS IN AND AFTER RESET
  always @(posedge clk) begin
    check_known({
                ar_ready,
                r_valid,
                aw_ready,
                w_ready,
                b_valid,
                idle,
                host_aw_valid,
                host_w_valid,
                host_b_ready,
                host_ar_valid,
                host_r_ready
                });
    check_low_in_reset({host_aw_valid, host_w_valid, host_b_ready, host_ar_valid, host_r_ready});
  end

  // PAYLOADS
  function automatic [AxBits-1:0] request(input [7:0] id, input integer index);
    request = {
      id, 64'h0000_0040_0000_0000 + index * 64'h1_0200, 8'(index), 3'd5, 2'b01, 4'd0, 3'd0
    };
  endfunction

  function automatic [255:0] beat(input integer index);
    reg [31:0] word;
    begin
      word = 32'h9e37_79b9 * (index + 1);
      beat = {8{word}};
    end
  endfunction

  // W beats per write source: DMA sends two, the completion engine one.
  function automatic [WBits-1:0] write_beat(input integer source, input integer number);
    write_beat = {beat(16 * source + number), {32{1'b1}}, source == 1 || number == 1};
  endfunction

  function automatic integer write_beats(input integer source);
    write_beats = source == 1 ? 1 : 2;
  endfunction

  // SOURCE AND HOST HANDSHAKES
  // A source drops its valid after the handshake, and the host side logs
  // what it takes.
  always @(posedge clk) begin
    for (source = 0; source < ReadSources; source = source + 1) begin
      if (ar_valid[source] && ar_ready[source]) begin
        ar_taken[source] = ar_taken[source] + 1;
        ar_valid[source] <= 1'b0;
      end
    end
    for (source = 0; source < WriteSources; source = source + 1) begin
      if (aw_valid[source] && aw_ready[source]) begin
        aw_taken[source] = aw_taken[source] + 1;
        aw_valid[source] <= 1'b0;
      end
      if (w_valid[source] && w_ready[source]) begin
        w_sent[source] = w_sent[source] + 1;
        if (w_sent[source] == write_beats(source)) w_valid[source] <= 1'b0;
        else w[source*WBits+:WBits] <= write_beat(source, w_sent[source]);
      end
    end
    if (host_ar_valid && host_ar_ready) begin
      ar_seen[ar_count] = host_ar;
      ar_count = ar_count + 1;
    end
    if (host_aw_valid && host_aw_ready) begin
      aw_seen[aw_count] = host_aw;
      aw_count = aw_count + 1;
    end
    if (host_w_valid && host_w_ready) begin
      w_seen[w_count] = host_w;
      w_count = w_count + 1;
    end
  end

  // STIMULUS TASKS
  task automatic hold_then_take_read(input integer source);
    reg [RBits-1:0] offered;
    begin
      repeat (Wait) if (r_valid === 3'b000) step;
      check(r_valid === 3'b001 << source, "R beat offered to the wrong source");
      offered = r;
      repeat (2) begin
        step;
        check(r_valid === 3'b001 << source && r === offered, "R beat not held");
      end
      r_ready[source] = 1'b1;
      step;
      r_ready[source] = 1'b0;
    end
  endtask

  // Offers one R beat at the host side and checks where it is routed.
  task automatic read_beat(input [7:0] id, input integer number, input last, input integer source);
    begin
      host_r_valid = 1'b1;
      host_r       = {id, beat(number), RespOkay, last};
      repeat (Wait) if (host_r_ready !== 1'b1) step;
      step;
      host_r_valid = 1'b0;
      hold_then_take_read(source);
      check(r === {id, beat(number), RespOkay, last}, "R beat differs");
    end
  endtask

  task automatic write_response(input [7:0] id, input [1:0] resp, input integer source);
    begin
      host_b_valid = 1'b1;
      host_b       = {id, resp};
      repeat (Wait) if (host_b_ready !== 1'b1) step;
      step;
      host_b_valid = 1'b0;
      repeat (Wait) if (b_valid === 2'b00) step;
      check(b_valid === 2'b01 << source, "B offered to the wrong source");
      repeat (2) begin
        step;
        check(b_valid === 2'b01 << source && b === {id, resp}, "B not held or differs");
      end
      b_ready[source] = 1'b1;
      step;
      b_ready[source] = 1'b0;
    end
  endtask

  // SEQUENCE
  initial begin
    ar_valid      = 0;
    ar            = 0;
    r_ready       = 0;
    aw_valid      = 0;
    aw            = 0;
    w_valid       = 0;
    w             = 0;
    b_ready       = 0;
    host_aw_ready = 1'b0;
    host_w_ready  = 1'b0;
    host_b        = 0;
    host_b_valid  = 1'b0;
    host_ar_ready = 1'b0;
    host_r        = 0;
    host_r_valid  = 1'b0;
    ar_count      = 0;
    aw_count      = 0;
    w_count       = 0;
    for (index = 0; index < ReadSources; index = index + 1) ar_taken[index] = 0;
    for (index = 0; index < WriteSources; index = index + 1) begin
      aw_taken[index] = 0;
      w_sent[index]   = 0;
    end
    apply_reset;
    check(idle === 1'b1 && host_ar_valid === 1'b0 && host_aw_valid === 1'b0,
          "not idle after reset");

    // THREE READ SOURCES AT ONCE
    ar = {request(8'd17, 2), request(IdDesc, 1), request(IdSqe, 0)};
    ar_valid = 3'b111;
    repeat (Wait) step;
    check(host_ar_valid === 1'b1 && idle === 1'b0, "no AR at the host");
    check(host_ar === request(IdSqe, 0) || host_ar === request(IdDesc, 1) || host_ar === request(
          8'd17, 2), "AR at the host differs");
    host_ar_ready = 1'b1;
    repeat (Wait) step;
    host_ar_ready = 1'b0;
    check(ar_count == 3 && ar_valid === 3'b000, "not every AR passed");
    for (index = 0; index < ReadSources; index = index + 1) begin
      check(ar_taken[index] == 1, "AR of a source taken other than once");
    end
    match = (ar_seen[0] === request(IdSqe, 0)) + (ar_seen[1] === request(IdSqe, 0)) +
        (ar_seen[2] === request(IdSqe, 0));
    check(match == 1, "SQE read not seen once");
    match = (ar_seen[0] === request(IdDesc, 1)) + (ar_seen[1] === request(IdDesc, 1)) +
        (ar_seen[2] === request(IdDesc, 1));
    check(match == 1, "descriptor read not seen once");
    match = (ar_seen[0] === request(8'd17, 2)) + (ar_seen[1] === request(8'd17, 2)) +
        (ar_seen[2] === request(8'd17, 2));
    check(match == 1, "data read not seen once");

    // R ROUTED BY ID
    read_beat(IdSqe, 1, 1'b0, 0);
    read_beat(IdSqe, 2, 1'b1, 0);
    read_beat(IdDesc, 3, 1'b1, 1);
    read_beat(8'd17, 4, 1'b0, 2);
    read_beat(8'd0, 5, 1'b1, 2);

    // WRITES FROM BOTH SOURCES AT ONCE
    // The W beats are offered with the AW, and W must still follow AW order.
    aw       = {request(IdCqe, 7), request(8'd3, 6)};
    w        = {write_beat(1, 0), write_beat(0, 0)};
    aw_valid = 2'b11;
    w_valid  = 2'b11;
    repeat (Wait) step;
    check(host_aw_valid === 1'b1, "no AW at the host");
    host_aw_ready = 1'b1;
    repeat (Wait) step;
    host_w_ready = 1'b1;
    repeat (2 * Wait) step;
    host_aw_ready = 1'b0;
    host_w_ready  = 1'b0;
    check(aw_count == 2 && w_count == 3, "not every AW and W passed");
    check(aw_taken[0] == 1 && aw_taken[1] == 1 && w_valid === 2'b00, "source not drained");
    if (aw_seen[0] === request(8'd3, 6)) begin
      check(aw_seen[1] === request(IdCqe, 7), "second AW differs");
      check(w_seen[0] === write_beat(0, 0) && w_seen[1] === write_beat(0, 1),
            "DMA W beats not first");
      check(w_seen[2] === write_beat(1, 0), "completion W beat not last");
    end else begin
      check(aw_seen[0] === request(IdCqe, 7) && aw_seen[1] === request(8'd3, 6), "AW differs");
      check(w_seen[0] === write_beat(1, 0), "completion W beat not first");
      check(w_seen[1] === write_beat(0, 0) && w_seen[2] === write_beat(0, 1),
            "DMA W beats not last");
    end

    // B ROUTED BY ID
    write_response(IdCqe, RespOkay, 1);
    write_response(8'd3, RespSlverr, 0);

    repeat (4) step;
    check(idle === 1'b1 && r_valid === 3'b000 && b_valid === 2'b00, "not idle at the end");
    finish_test;
  end

endmodule
