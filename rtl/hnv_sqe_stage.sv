// SQE staging ring between the SQE read data and the parser.
module hnv_sqe_stage
  import hnv_pkg::*;
#(
    parameter hnv_cfg_t Cfg = HnvDefaultCfg
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  hnv_ctrl_t                                           ctrl_i,
    // beats from the SQE reads
    input  logic                                                write_i,
    input  logic            [$clog2(2*Cfg.sqe_stage_entries):0] write_row_i,
    input  logic            [                    HostDataW-1:0] write_data_i,
    input  logic            [                         QidW-1:0] write_sqid_i,
    input  hnv_pool_e                                           write_pool_i,
    input  logic            [$clog2(2*Cfg.sqe_stage_entries):0] commit_row_i,
    // staged SQEs to the parser
    output logic                                                sqe_valid_o,
    output hnv_staged_sqe_t                                     sqe_o,
    input  logic                                                sqe_ready_i,
    output logic                                                idle_o
);

  localparam int unsigned StageRows = 2 * Cfg.sqe_stage_entries;
  localparam int unsigned RowW = $clog2(StageRows);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutResvW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [QidW-1:0] sqid;
    hnv_pool_e       pool;
  } stage_meta_t;

  typedef struct packed {
    logic        valid;
    logic        high;
    stage_meta_t meta;
  } row_read_t;

  stage_meta_t [Cfg.sqe_stage_entries-1:0] meta_q;
  logic [RowW:0] rd_row_q;
  logic ram_read;
  logic ram_req;
  logic [RowW-1:0] ram_addr;
  logic [HostDataW-1:0] ram_rdata;
  row_read_t [1:0] row_pipe_q;
  logic [HostDataW-1:0] low_row_q;
  logic [OutResvW-1:0] out_resv_q;
  logic out_push;
  hnv_staged_sqe_t out_in;
  logic out_in_ready;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic sqe_take;
  logic unused_enabled;

  assign unused_enabled = ctrl_i.enabled;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      meta_q[write_row_i[RowW-1:1]] <= '{sqid: write_sqid_i, pool: write_pool_i};
    end
  end

  // STAGING RAM
  // R beats own the port whenever they arrive. The parser side reads a row in
  // any other cycle and keeps one output entry reserved per SQE it started.

  assign ram_read = !write_i && (rd_row_q != commit_row_i) &&
      (rd_row_q[0] || (!ctrl_i.stop && out_resv_q < OutResvW'(OutDepth)));
  assign ram_req = write_i || ram_read;
  assign ram_addr = write_i ? write_row_i[RowW-1:0] : rd_row_q[RowW-1:0];

  hnv_ram_sp #(
      .Depth(StageRows),
      .Width(HostDataW)
  ) u_stage_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(write_data_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q   <= '0;
      row_pipe_q <= '0;
      out_resv_q <= '0;
    end else if (ctrl_i.reinit) begin
      rd_row_q   <= '0;
      row_pipe_q <= '0;
      out_resv_q <= '0;
    end else begin
      if (ram_read) rd_row_q <= rd_row_q + 1'b1;
      row_pipe_q[0] <= '{valid: ram_read, high: rd_row_q[0], meta: meta_q[rd_row_q[RowW-1:1]]};
      row_pipe_q[1] <= row_pipe_q[0];
      out_resv_q <= out_resv_q + OutResvW'(ram_read && !rd_row_q[0]) - OutResvW'(sqe_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_pipe_q[1].valid && !row_pipe_q[1].high) begin
      low_row_q <= ram_rdata;
    end
  end

  // OUTPUT

  assign out_push = row_pipe_q[1].valid && row_pipe_q[1].high;
  assign out_in = '{
          sqe: hnv_sqe_t'({ram_rdata, low_row_q}),
          sqid: row_pipe_q[1].meta.sqid,
          pool: row_pipe_q[1].meta.pool
      };

  hnv_fifo #(
      .T    (hnv_staged_sqe_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctrl_i.reinit),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(sqe_valid_o),
      .out_ready_i(sqe_ready_i),
      .out_data_o (sqe_o),
      .count_o    (out_count)
  );

  assign sqe_take = sqe_valid_o && sqe_ready_i;

  assign idle_o = !sqe_valid_o && !row_pipe_q[0].valid && !row_pipe_q[1].valid &&
      (ctrl_i.stop || rd_row_q == commit_row_i);

  // ASSERTIONS

`ifndef SYNTHESIS
  a_sqe_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_i.reinit)
      sqe_valid_o && !sqe_ready_i |=> sqe_valid_o && $stable(
      sqe_o
  ));

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready);

  a_out_resv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_resv_q <= OutResvW'(OutDepth) && OutResvW'(out_count) <= out_resv_q);

  a_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (RowW + 1)'(commit_row_i - rd_row_q) <= (RowW + 1)'(write_row_i - rd_row_q) &&
      (RowW + 1)'(write_row_i - rd_row_q) <= (RowW + 1)'(StageRows));

  a_config :
  assert property (@(posedge clk_i) StageRows <= 256 && OutDepth >= 1);
`endif

endmodule
