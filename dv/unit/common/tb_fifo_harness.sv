// Random push, pop, flush and reset against a queue model for one FIFO instance.
module tb_fifo_harness #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned Width  = 16,
    parameter bit          UseRam = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output int   pushes,
    output int   pops
);

  typedef logic [Width-1:0] data_t;

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RamLatencyMax = 4;  // cycles a word may sit unseen in the RAM path

  logic                   flush;
  logic                   in_valid;
  logic                   in_ready;
  data_t                  in_data;
  logic                   out_valid;
  logic                   out_ready;
  data_t                  out_data;
  logic  [CountWidth-1:0] count;

  // DEVICE UNDER TEST
  if (UseRam) begin : g_ram
    hnv_fifo_ram #(
        .T    (data_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : g_flop
    hnv_fifo #(
        .T    (data_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  // STIMULUS AND CHECKS
  // Inputs change and outputs are checked on the falling edge, and the model
  // takes the handshakes that the next rising edge will commit.
  data_t model[$];
  int    in_percent;
  int    out_percent;
  int    phase_left;
  int    hidden_cycles;
  bit    stream;
  bit    pushed_into_empty;
  bit    in_taken;

  initial begin
    flush             = 1'b0;
    in_valid          = 1'b0;
    in_data           = '0;
    out_ready         = 1'b0;
    pushes            = 0;
    pops              = 0;
    in_percent        = 50;
    out_percent       = 50;
    phase_left        = 0;
    hidden_cycles     = 0;
    stream            = 1'b0;
    pushed_into_empty = 1'b0;
    in_taken          = 1'b0;
  end

  // Checks start after the first rising edge, which resets the DUT even when
  // rst_n started low and so had no falling edge.
  bit started = 1'b0;

  always @(posedge clk) started = 1'b1;

  always @(negedge clk iff started) begin
    if (!rst_n) begin
      model.delete();
      pushed_into_empty = 1'b0;
      hidden_cycles     = 0;
      stream            = 1'b0;
      flush             = 1'b0;
      in_taken          = 1'b0;
      if (in_ready || out_valid || count != '0) begin
        $error("%m: in_ready %0b out_valid %0b count %0d in reset", in_ready, out_valid, count);
      end
      // A source may raise valid during reset and must hold it.
      if (!in_valid && $urandom_range(1) == 1) begin
        in_valid = 1'b1;
        in_data  = data_t'({$urandom(), $urandom(), $urandom()});
      end
      out_ready = 1'b1;
    end else begin

      // OUTPUT CHECKS
      if (32'(count) != model.size()) begin
        $error("%m: count %0d, model holds %0d", count, model.size());
      end
      if (in_ready != (model.size() < Depth)) begin
        $error("%m: in_ready %0b with %0d of %0d held", in_ready, model.size(), Depth);
      end
      if (out_valid && (model.size() == 0 || out_data !== model[0])) begin
        $error("%m: out_data %h, expected %h of %0d", out_data, model.size() != 0 ? model[0] : '0,
               model.size());
      end
      if (pushed_into_empty && !out_valid) begin
        $error("%m: no fall-through one cycle after a push into the empty FIFO");
      end
      if (model.size() != 0 && !out_valid) begin
        hidden_cycles++;
        if (!UseRam || hidden_cycles > RamLatencyMax) begin
          $error("%m: %0d words held but out_valid low", model.size());
        end
      end else begin
        hidden_cycles = 0;
      end
      // Words that went through the RAM take four cycles to show, so the RAM
      // FIFO streams without a bubble only while it holds four or more.
      if (stream && model.size() >= (UseRam ? 4 : 1) && model.size() < Depth &&
          (!out_valid || !in_ready)) begin
        $error("%m: bubble while streaming with %0d held", model.size());
      end

      // TRAFFIC PHASES
      if (phase_left == 0) begin
        phase_left = $urandom_range(200, 20);
        stream = 1'b0;
        case ($urandom_range(
            5
        ))
          0: begin
            in_percent  = 90;
            out_percent = 20;
          end
          1: begin
            in_percent  = 20;
            out_percent = 90;
          end
          2: begin
            in_percent  = 100;
            out_percent = 100;
            stream      = model.size() > 0;
          end
          default: begin
            in_percent  = $urandom_range(100);
            out_percent = $urandom_range(100);
          end
        endcase
      end
      phase_left--;

      // NEXT INPUTS
      if (!in_valid || in_taken) begin
        in_valid = run && $urandom_range(99) < in_percent;
        in_data  = data_t'({$urandom(), $urandom(), $urandom()});
      end
      out_ready = $urandom_range(99) < out_percent;
      flush     = run && $urandom_range(999) == 0;
      if (flush) begin
        stream = 1'b0;
      end

      // MODEL UPDATE
      pushed_into_empty = 1'b0;
      if (out_valid && out_ready) begin
        pops++;
        void'(model.pop_front());
      end
      if (flush) begin
        model.delete();
      end
      in_taken = in_valid && in_ready;
      if (in_taken && !flush) begin
        pushed_into_empty = model.size() == 0;
        pushes++;
        model.push_back(in_data);
      end
    end
  end

endmodule
