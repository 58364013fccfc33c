// Formal check that the SQ fetcher drops its grant ready after every grant it takes.
module hnv_formal_sq_fetch_grant
  import hnv_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input hnv_ctrl_t    ctrl_i,
    input logic         grant_valid_i,
    input hnv_grant_t   grant_i,
    input logic         sq_info_valid_i,
    input hnv_sq_info_t sq_info_i,
    input logic         ar_ready_i,
    input logic         r_valid_i,
    input hnv_host_r_t  r_i,
    input logic         sqe_ready_i,
    input logic         evt_ready_i
);

  logic reset_n;
  logic started;
  logic after_grant_q;
  logic grant_ready;

  // FORMAL RESET
  // The solver starts from any state, so the first cycle is held in reset.
  initial started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  assign reset_n = rst_ni && started;

  // UNIT
  // Outputs other than the grant ready are left open.
  hnv_sq_fetch u_dut (
      .clk_i               (clk_i),
      .rst_ni              (reset_n),
      .ctrl_i              (ctrl_i),
      .grant_valid_i       (grant_valid_i),
      .grant_i             (grant_i),
      .grant_ready_o       (grant_ready),
      .read_slot_ok_o      (),
      .sq_lookup_valid_o   (),
      .sq_lookup_qid_o     (),
      .sq_info_valid_i     (sq_info_valid_i),
      .sq_info_i           (sq_info_i),
      .fetch_adv_valid_o   (),
      .fetch_adv_o         (),
      .head_adv_valid_o    (),
      .head_adv_o          (),
      .sq_halt_valid_o     (),
      .sq_halt_o           (),
      .sq_drop_busy_o      (),
      .sq_grant_busy_o     (),
      .ctx_ret_o           (),
      .stage_ret_o         (),
      .size_ret_valid_o    (),
      .size_ret_o          (),
      .sq_count_inc_valid_o(),
      .sq_count_inc_o      (),
      .sq_count_dec_valid_o(),
      .sq_count_dec_o      (),
      .ar_valid_o          (),
      .ar_o                (),
      .ar_ready_i          (ar_ready_i),
      .r_valid_i           (r_valid_i),
      .r_i                 (r_i),
      .r_ready_o           (),
      .sqe_valid_o         (),
      .sqe_o               (),
      .sqe_ready_i         (sqe_ready_i),
      .evt_valid_o         (),
      .evt_o               (),
      .evt_ready_i         (evt_ready_i),
      .idle_o              ()
  );

  // GRANT RULE
  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      after_grant_q <= 1'b0;
    end else begin
      after_grant_q <= grant_valid_i && grant_ready && !ctrl_i.reinit;
    end
  end

  always_comb begin
    assert (!(after_grant_q && grant_ready));
  end

endmodule
