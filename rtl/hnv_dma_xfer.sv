// Per-transfer request counts, error status and responses of one DMA direction.
module hnv_dma_xfer
  import hnv_pkg::*;
#(
    parameter  int unsigned Slots  = 16,
    parameter  int unsigned NumDec = 3,
    parameter  int unsigned CountW = 8,
    localparam int unsigned TrackW = $clog2(Slots)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    // new transfer
    input  logic                          open_valid_i,
    input  logic             [  TagW-1:0] open_tag_i,
    input  logic                          open_firmware_i,
    output logic                          open_ready_o,
    output logic             [TrackW-1:0] open_slot_o,
    // requests issued, last segment seen, stop
    input  logic                          inc_valid_i,
    input  logic             [TrackW-1:0] inc_slot_i,
    input  logic                          close_valid_i,
    input  logic             [TrackW-1:0] close_slot_i,
    input  logic                          abort_valid_i,
    input  logic             [TrackW-1:0] abort_slot_i,
    // requests retired, by B or by a drop
    input  logic             [NumDec-1:0] dec_valid_i,
    input  logic             [TrackW-1:0] dec_slot_i     [NumDec],
    input  hnv_xfer_status_e              dec_status_i   [NumDec],
    // transfer responses
    output logic                          rsp_valid_o,
    output hnv_xfer_rsp_t                 rsp_o,
    input  logic                          rsp_ready_i,
    output logic                          idle_o
);

  localparam int unsigned DecCountW = $clog2(NumDec + 1);

  // SLOT STATE
  logic             [ Slots-1:0] busy_q;
  logic             [ Slots-1:0] closed_q;
  logic             [ Slots-1:0] sending_q;
  logic             [CountW-1:0] count_q    [Slots];
  hnv_xfer_status_e              status_q   [Slots];
  logic             [  TagW-1:0] tag_q      [Slots];
  logic             [ Slots-1:0] firmware_q;
  logic             [ Slots-1:0] older_q    [Slots];  // open slots of the same tag, opened earlier

  // FREE SLOT
  always_comb begin
    open_ready_o = 1'b0;
    open_slot_o  = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        open_ready_o = 1'b1;
        open_slot_o  = TrackW'(slot);
      end
    end
  end

  // COUNT AND STATUS UPDATES
  logic             [DecCountW-1:0] dec_count[Slots];
  hnv_xfer_status_e                 error_in [Slots];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      dec_count[slot] = '0;
      error_in[slot]  = XferOk;
      for (int port = 0; port < NumDec; port++) begin
        if (dec_valid_i[port] && dec_slot_i[port] == TrackW'(slot)) begin
          dec_count[slot] = dec_count[slot] + 1'b1;
          if (dec_status_i[port] != XferOk) begin
            error_in[slot] = dec_status_i[port];
          end
        end
      end
      if (abort_valid_i && abort_slot_i == TrackW'(slot) && error_in[slot] == XferOk) begin
        error_in[slot] = XferAborted;
      end
    end
  end

  // TAG ORDER
  // A response names only its tag, and the back end frees the buffer of the
  // oldest open transfer of that tag. A slot therefore answers only after every
  // older slot of its tag has gone to the response register.
  logic [Slots-1:0] same_tag;
  logic [Slots-1:0] waiting;
  logic [Slots-1:0] older_open;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      same_tag[slot] = busy_q[slot] && tag_q[slot] == open_tag_i;
      waiting[slot]  = busy_q[slot] && !sending_q[slot];
    end
    for (int slot = 0; slot < Slots; slot++) begin
      older_open[slot] = |(older_q[slot] & waiting);
    end
  end

  // RESPONSE PICK
  // Round robin over finished slots. The slot in the response register is
  // masked until its handshake frees it.
  logic [ Slots-1:0] done;
  logic [ Slots-1:0] upper_mask;
  logic [ Slots-1:0] done_upper;
  logic              pick_valid;
  logic [TrackW-1:0] pick;
  logic [TrackW-1:0] last_pick_q;
  logic              rsp_load;
  logic [TrackW-1:0] rsp_slot_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      done[slot] = busy_q[slot] && closed_q[slot] && !sending_q[slot] && count_q[slot] == '0
          && !older_open[slot];
      upper_mask[slot] = (TrackW'(slot) > last_pick_q);
    end
  end

  assign done_upper = done & upper_mask;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (done[slot]) begin
        pick_valid = 1'b1;
        pick = TrackW'(slot);
      end
    end
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (done_upper[slot]) begin
        pick = TrackW'(slot);
      end
    end
  end

  assign rsp_load = pick_valid && (!rsp_valid_o || rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o       <= '0;
      rsp_slot_q  <= '0;
      last_pick_q <= '0;
    end else if (flush_i) begin
      rsp_valid_o <= 1'b0;
      last_pick_q <= '0;
    end else if (rsp_load) begin
      rsp_valid_o    <= 1'b1;
      rsp_o.tag      <= tag_q[pick];
      rsp_o.status   <= status_q[pick];
      rsp_o.firmware <= firmware_q[pick];
      rsp_slot_q     <= pick;
      last_pick_q    <= pick;
    end else if (rsp_ready_i) begin
      rsp_valid_o <= 1'b0;
    end
  end

  // SLOT REGISTERS
  logic rsp_done;

  assign rsp_done = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      closed_q   <= '0;
      sending_q  <= '0;
      firmware_q <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        count_q[slot]  <= '0;
        status_q[slot] <= XferOk;
        tag_q[slot]    <= '0;
        older_q[slot]  <= '0;
      end
    end else if (flush_i) begin
      busy_q    <= '0;
      closed_q  <= '0;
      sending_q <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        count_q[slot]  <= '0;
        status_q[slot] <= XferOk;
        older_q[slot]  <= '0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        // A reopened slot is younger than every open one
        if (open_valid_i) begin
          older_q[slot][open_slot_o] <= 1'b0;
        end
        if (open_valid_i && open_slot_o == TrackW'(slot)) begin
          older_q[slot]    <= same_tag;
          busy_q[slot]     <= 1'b1;
          closed_q[slot]   <= 1'b0;
          sending_q[slot]  <= 1'b0;
          count_q[slot]    <= '0;
          status_q[slot]   <= XferOk;
          tag_q[slot]      <= open_tag_i;
          firmware_q[slot] <= open_firmware_i;
        end else begin
          count_q[slot] <= count_q[slot]
              + CountW'(inc_valid_i && inc_slot_i == TrackW'(slot))
              - CountW'(dec_count[slot]);
          if (status_q[slot] == XferOk) begin
            status_q[slot] <= error_in[slot];
          end
          if (close_valid_i && close_slot_i == TrackW'(slot)) begin
            closed_q[slot] <= 1'b1;
          end
          if (rsp_load && pick == TrackW'(slot)) begin
            sending_q[slot] <= 1'b1;
          end
          if (rsp_done && rsp_slot_q == TrackW'(slot)) begin
            busy_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  assign idle_o = !(|busy_q);

`ifndef SYNTHESIS
  // ASSERTIONS
  a_rsp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));

  a_open_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) open_valid_i |-> open_ready_o);

  a_inc_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      inc_valid_i |-> busy_q[inc_slot_i] && !closed_q[inc_slot_i]
      && count_q[inc_slot_i] != '1);

  a_close_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      close_valid_i |-> busy_q[close_slot_i] && !closed_q[close_slot_i]);

  for (genvar port = 0; port < NumDec; port++) begin : g_dec_assert
    a_dec_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        dec_valid_i[port] |-> busy_q[dec_slot_i[port]] && count_q[dec_slot_i[port]] != '0);
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_assert
    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        busy_q[slot] |-> {1'b0, count_q[slot]} + (CountW + 1)'(inc_valid_i && inc_slot_i == slot)
        >= (CountW + 1)'(dec_count[slot]));

    a_done_stays :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        busy_q[slot] && closed_q[slot] && count_q[slot] == '0 |-> !inc_valid_i
        || inc_slot_i != slot);
  end
`endif

endmodule
