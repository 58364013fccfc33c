// Byte lane realignment of a beat stream from one offset in the beat to another.
module hnv_lane_shift #(
    parameter  int unsigned DataW  = 256,
    parameter  int unsigned CountW = 5,
    localparam int unsigned ShiftW = $clog2(DataW / 8)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    // job at the head of the caller's queue
    input  logic              job_valid_i,
    input  logic [CountW-1:0] job_in_beats_i,
    input  logic [CountW-1:0] job_out_beats_i,
    input  logic [ShiftW-1:0] job_shift_i,      // input offset minus output offset, mod beat
    input  logic              job_lag_i,        // output offset above input offset
    output logic              job_done_o,
    // input beats
    input  logic              in_valid_i,
    input  logic [ DataW-1:0] in_data_i,
    output logic              in_ready_o,
    // output beats
    output logic              out_valid_o,
    output logic [ DataW-1:0] out_data_o,
    output logic [CountW-1:0] out_index_o,
    output logic              out_last_o,
    input  logic              out_ready_i
);

  // STATE
  logic [CountW-1:0] in_count_q;
  logic [CountW-1:0] out_count_q;
  logic [ DataW-1:0] low_q;

  // STEP SELECTION
  // Output beat k takes its upper bytes from input beat high_index. A job
  // whose input starts further into the beat needs one input beat ahead of
  // the first output, and a job whose output runs one beat longer than its
  // input ends with a beat built from the held word alone.
  logic [CountW-1:0] high_index;
  logic              load_only;
  logic              pass;
  logic              flush_out;
  logic              consume;
  logic              emit;

  assign high_index = (job_shift_i == '0 || job_lag_i) ? out_count_q : out_count_q + 1'b1;

  always_comb begin
    load_only = 1'b0;
    pass      = 1'b0;
    flush_out = 1'b0;
    if (job_valid_i) begin
      if (in_count_q < job_in_beats_i && in_count_q < high_index) begin
        load_only = 1'b1;
      end else if (high_index < job_in_beats_i) begin
        pass = 1'b1;
      end else begin
        flush_out = 1'b1;
      end
    end
  end

  assign in_ready_o  = load_only || (pass && out_ready_i);
  assign out_valid_o = (pass && in_valid_i) || flush_out;
  assign consume     = in_valid_i && in_ready_o;
  assign emit        = out_valid_o && out_ready_i;
  assign job_done_o  = emit && out_last_o;

  // DATA
  logic [2*DataW-1:0] pair;
  logic [  DataW-1:0] shifted;

  assign pair        = {in_data_i, low_q};
  assign shifted     = DataW'(pair >> {job_shift_i, 3'b000});
  assign out_data_o  = (job_shift_i == '0) ? in_data_i : shifted;
  assign out_index_o = out_count_q;
  assign out_last_o  = (out_count_q == job_out_beats_i - 1'b1);

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else if (flush_i || job_done_o) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (consume) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (emit) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  // Held word, data only
  always_ff @(posedge clk_i) begin
    if (consume) begin
      low_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i && flush_out |=> out_valid_o && $stable(
      out_index_o
  ));

  a_all_input_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      job_done_o |-> (in_count_q + (consume ? 1 : 0)) == job_in_beats_i);

  a_job_sane :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      job_valid_i |-> job_in_beats_i != 0 && job_out_beats_i != 0
      && (job_lag_i -> job_shift_i != 0));

  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      job_valid_i && !job_done_o |=> job_valid_i && $stable(
      job_in_beats_i
  ) && $stable(
      job_out_beats_i
  ) && $stable(
      job_shift_i
  ) && $stable(
      job_lag_i
  ));
`endif

endmodule
