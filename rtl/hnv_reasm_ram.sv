// Reassembly RAM for host read data, banked by row with a landing buffer.
module hnv_reasm_ram
  import hnv_pkg::*;
#(
    parameter  int unsigned Slots      = 64,
    parameter  int unsigned Landing    = 4,
    localparam int unsigned SlotW      = $clog2(Slots),
    localparam int unsigned RowW       = $clog2(DataBlockBytes / BeatBytes),
    localparam int unsigned BeatCountW = RowW + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    // slot opened by a host read
    input  logic                         init_valid_i,
    input  logic        [     SlotW-1:0] init_slot_i,
    input  logic        [BeatCountW-1:0] init_beats_i,
    // host read data, ID is the slot
    input  logic                         r_valid_i,
    input  hnv_host_r_t                  r_i,
    output logic                         r_ready_o,
    output logic                         land_high_o,      // at most one landing entry free
    // every beat of a slot written
    output logic                         done_valid_o,
    output logic        [     SlotW-1:0] done_slot_o,
    output logic                         done_error_o,
    input  logic                         done_ready_i,
    // drain reads, data two cycles later
    input  logic                         rd_valid_i,
    input  logic        [     SlotW-1:0] rd_slot_i,
    input  logic        [      RowW-1:0] rd_row_i,
    output logic                         rd_data_valid_o,
    output logic        [ HostDataW-1:0] rd_data_o
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BankDepth = Slots * (1 << RowW) / Banks;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned LandW = $clog2(Landing);

  typedef struct packed {
    logic             error;
    logic [SlotW-1:0] slot;
  } done_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // PER-SLOT COUNTS
  logic [      RowW-1:0] arrived_q       [  Slots];
  logic [BeatCountW-1:0] written_q       [  Slots];
  logic [BeatCountW-1:0] expected_q      [  Slots];
  logic [     Slots-1:0] error_q;

  // LANDING BUFFER
  logic [   Landing-1:0] land_valid_q;
  logic [     SlotW-1:0] land_slot_q     [Landing];
  logic [      RowW-1:0] land_row_q      [Landing];
  logic [ HostDataW-1:0] land_data_q     [Landing];
  logic                  land_free;
  logic [     LandW-1:0] land_free_index;
  logic                  r_fire;
  logic [       LandW:0] land_used;
  logic [     SlotW-1:0] r_slot;

  assign r_ready_o = active_q && !(&land_valid_q);

  always_comb begin
    land_used = '0;
    for (int entry = 0; entry < Landing; entry++) begin
      land_used = land_used + (LandW + 1)'(land_valid_q[entry]);
    end
  end

  assign land_high_o = land_used >= (LandW + 1)'(Landing - 1);
  assign r_fire    = r_valid_i && r_ready_o;
  assign r_slot    = SlotW'(r_i.id);

  always_comb begin
    land_free       = 1'b0;
    land_free_index = '0;
    for (int entry = Landing - 1; entry >= 0; entry--) begin
      if (!land_valid_q[entry]) begin
        land_free       = 1'b1;
        land_free_index = LandW'(entry);
      end
    end
  end

  // BANK WRITE PICK
  // The drain read owns its bank this cycle. The oldest-indexed landing
  // entry for any other bank is written.
  logic [     BankW-1:0] rd_bank;
  logic                  write_valid;
  logic [     LandW-1:0] write_index;
  logic [     SlotW-1:0] write_slot;
  logic [      RowW-1:0] write_row;
  logic [     BankW-1:0] write_bank;
  logic [BeatCountW-1:0] write_count;
  logic                  write_done;

  assign rd_bank = rd_row_i[BankW-1:0];

  always_comb begin
    write_valid = 1'b0;
    write_index = '0;
    for (int entry = Landing - 1; entry >= 0; entry--) begin
      if (land_valid_q[entry] && (!rd_valid_i || land_row_q[entry][BankW-1:0] != rd_bank)) begin
        write_valid = 1'b1;
        write_index = LandW'(entry);
      end
    end
  end

  assign write_slot  = land_slot_q[write_index];
  assign write_row   = land_row_q[write_index];
  assign write_bank  = write_row[BankW-1:0];
  assign write_count = written_q[write_slot] + 1'b1;
  assign write_done  = write_valid && (write_count == expected_q[write_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= '0;
    end else if (flush_i) begin
      land_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < Landing; entry++) begin
        if (r_fire && land_free_index == LandW'(entry)) begin
          land_valid_q[entry] <= 1'b1;
        end else if (write_valid && write_index == LandW'(entry)) begin
          land_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      land_slot_q[land_free_index] <= r_slot;
      land_row_q[land_free_index]  <= arrived_q[r_slot];
      land_data_q[land_free_index] <= r_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        arrived_q[slot]  <= '0;
        written_q[slot]  <= '0;
        expected_q[slot] <= '0;
      end
    end else if (flush_i) begin
      error_q <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        arrived_q[slot] <= '0;
        written_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (init_valid_i && init_slot_i == SlotW'(slot)) begin
          arrived_q[slot]  <= '0;
          written_q[slot]  <= '0;
          expected_q[slot] <= init_beats_i;
          error_q[slot]    <= 1'b0;
        end else begin
          if (r_fire && r_slot == SlotW'(slot)) begin
            arrived_q[slot] <= arrived_q[slot] + 1'b1;
            if (r_i.resp[1]) begin
              error_q[slot] <= 1'b1;
            end
          end
          if (write_valid && write_slot == SlotW'(slot)) begin
            written_q[slot] <= write_count;
          end
        end
      end
    end
  end

  // BANKS
  logic [HostDataW-1:0] bank_rdata [Banks];
  logic [BankAddrW-1:0] rd_addr;
  logic [BankAddrW-1:0] write_addr;

  assign rd_addr    = {rd_slot_i, rd_row_i[RowW-1:BankW]};
  assign write_addr = {write_slot, write_row[RowW-1:BankW]};

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = rd_valid_i && rd_bank == BankW'(bank);
    assign bank_write = write_valid && write_bank == BankW'(bank);

    hnv_ram_sp #(
        .Depth(BankDepth),
        .Width(HostDataW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (bank_write ? write_addr : rd_addr),
        .wdata_i(land_data_q[write_index]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // READ DATA
  logic [1:0] rd_valid_q;
  logic [BankW-1:0] rd_bank_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= '0;
      rd_bank_q[0] <= '0;
      rd_bank_q[1] <= '0;
    end else if (flush_i) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q   <= {rd_valid_q[0], rd_valid_i};
      rd_bank_q[0] <= rd_bank;
      rd_bank_q[1] <= rd_bank_q[0];
    end
  end

  assign rd_data_valid_o = rd_valid_q[1];
  assign rd_data_o       = bank_rdata[rd_bank_q[1]];

  // COMPLETE SLOTS
  // Each slot is in this queue at most once, so it never fills.
  done_t done_in;
  done_t done_out;
  logic done_in_ready;
  logic [$clog2(Slots + 1)-1:0] done_count;

  assign done_in.slot  = write_slot;
  assign done_in.error = error_q[write_slot];

  hnv_fifo #(
      .T    (done_t),
      .Depth(Slots)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (write_done),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_out),
      .count_o    (done_count)
  );

  assign done_slot_o  = done_out.slot;
  assign done_error_o = done_out.error;

  logic unused_inputs;
  assign unused_inputs = ^{r_i.id, r_i.resp[0], r_i.last, done_count};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_done_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) write_done |-> done_in_ready);

  a_r_slot_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      r_fire |-> r_i.id < HostIdW'(Slots)
      && BeatCountW'(arrived_q[r_slot]) < expected_q[r_slot]);

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      r_fire |-> r_i.last == (BeatCountW'(arrived_q[r_slot]) + 1'b1 == expected_q[r_slot]));

  a_land_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) r_fire |-> land_free);

  a_init_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      init_valid_i |-> !(r_fire && r_slot == init_slot_i) && init_beats_i != '0);
`endif

endmodule
