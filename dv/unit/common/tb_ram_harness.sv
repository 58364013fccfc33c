// Random reads and writes against a reference array for one RAM wrapper.
module tb_ram_harness #(
    parameter int unsigned Depth          = 64,
    parameter int unsigned Width          = 32,
    parameter bit          TwoPort        = 1'b0,
    parameter bit          AllowCollision = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output int   reads_checked
);

  typedef logic [Width-1:0] data_t;
  typedef logic [$clog2(Depth)-1:0] addr_t;

  localparam int unsigned Latency = 2;
  localparam int unsigned Words = (Width + 31) / 32;

  logic  req;
  logic  we;
  addr_t addr;
  logic  re;
  addr_t raddr;
  data_t wdata;
  data_t rdata;

  // DEVICE UNDER TEST
  if (TwoPort) begin : g_1r1w
    hnv_ram_1r1w #(
        .Depth         (Depth),
        .Width         (Width),
        .AllowCollision(AllowCollision)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .we_i   (we),
        .waddr_i(addr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end else begin : g_sp
    hnv_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  // REFERENCE
  data_t reference [Depth];
  bit    written   [Depth];
  bit    expect_valid [Latency+1];  // index 0 is the read issued on this edge
  bit    expect_known [Latency+1];
  data_t expect_data  [Latency+1];
  bit    holding;
  bit    holding_known;
  data_t holding_data;
  bit    started = 1'b0;
  logic [Words*32-1:0] random_bits;

  initial begin
    req   = 1'b0;
    we    = 1'b0;
    re    = 1'b0;
    addr  = '0;
    raddr = '0;
    wdata = '0;
    reads_checked = 0;
    holding = 1'b0;
    foreach (written[index]) written[index] = 1'b0;
    foreach (expect_valid[index]) expect_valid[index] = 1'b0;
  end

  always @(posedge clk) started = 1'b1;

  // Contents survive a reset, but a read in flight across it is dropped and
  // the output holds no defined word until the next read.
  always @(negedge clk iff started) begin
    if (!rst_n) begin
      foreach (expect_valid[index]) expect_valid[index] = 1'b0;
      holding = 1'b0;
      req     = 1'b0;
      we      = 1'b0;
      re      = 1'b0;
    end else begin

      // OUTPUT CHECK
      for (int stage = Latency; stage > 0; stage--) begin
        expect_valid[stage] = expect_valid[stage-1];
        expect_known[stage] = expect_known[stage-1];
        expect_data[stage]  = expect_data[stage-1];
      end
      if (expect_valid[Latency]) begin
        holding       = 1'b1;
        holding_known = expect_known[Latency];
        holding_data  = expect_data[Latency];
      end
      if (holding && holding_known) begin
        if (rdata !== holding_data) begin
          $error("%m: rdata %h, expected %h", rdata, holding_data);
        end
        if (expect_valid[Latency]) begin
          reads_checked++;
        end
      end

      // NEXT ACCESS
      for (int word = 0; word < Words; word++) begin
        random_bits[word*32+:32] = $urandom();
      end
      wdata = random_bits[Width-1:0];
      addr  = addr_t'($urandom_range(Depth - 1));
      raddr = addr_t'($urandom_range(Depth - 1));
      if (TwoPort) begin
        we = $urandom_range(99) < 60;
        re = $urandom_range(99) < 60;
        if (!AllowCollision && we && re && raddr == addr) begin
          raddr = addr_t'((32'(raddr) + 1) % Depth);
        end else if (AllowCollision && $urandom_range(9) == 0) begin
          raddr = addr;
        end
      end else begin
        req   = $urandom_range(99) < 80;
        we    = $urandom_range(99) < 50;
        re    = req && !we;
        raddr = addr;
      end

      // The model returns the old word when a read meets a write to the same row.
      expect_valid[0] = re;
      expect_known[0] = written[raddr];
      expect_data[0]  = reference[raddr];
      if (TwoPort ? we : req && we) begin
        reference[addr] = wdata;
        written[addr]   = 1'b1;
      end
    end
  end

endmodule
