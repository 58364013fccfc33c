// Segment split and transfer tracking in front of one DMA direction.
module hnv_dma_front
  import hnv_pkg::*;
#(
    parameter  hnv_cfg_t    Cfg     = HnvDefaultCfg,
    parameter  int unsigned NumDec  = 3,
    localparam int unsigned TrackW  = $clog2(Cfg.xfer_slots),
    localparam int unsigned ReqLenW = $clog2(DataBlockBytes) + 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  hnv_ctrl_t                        ctrl_i,
    // segments
    input  logic                             seg_valid_i,
    input  hnv_seg_t                         seg_i,
    output logic                             seg_ready_o,
    // data requests
    output logic                             req_valid_o,
    output logic             [HostAddrW-1:0] req_host_addr_o,
    output logic             [ BufAddrW-1:0] req_buf_addr_o,
    output logic             [  ReqLenW-1:0] req_length_o,
    output logic             [   TrackW-1:0] req_slot_o,
    input  logic                             req_ready_i,
    // requests retired, by B or by a drop
    input  logic             [   NumDec-1:0] dec_valid_i,
    input  logic             [   TrackW-1:0] dec_slot_i     [NumDec],
    input  hnv_xfer_status_e                 dec_status_i   [NumDec],
    // transfer responses
    output logic                             rsp_valid_o,
    output hnv_xfer_rsp_t                    rsp_o,
    input  logic                             rsp_ready_i,
    output logic                             idle_o
);

  logic              open_ready;
  logic [TrackW-1:0] open_slot;
  logic              open_valid;
  logic              inc_valid;
  logic [TrackW-1:0] inc_slot;
  logic              close_valid;
  logic [TrackW-1:0] close_slot;
  logic              abort_valid;
  logic [TrackW-1:0] abort_slot;
  logic              split_idle;
  logic              xfer_idle;

  hnv_dma_split #(
      .TrackW(TrackW)
  ) u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .seg_valid_i    (seg_valid_i),
      .seg_i          (seg_i),
      .seg_ready_o    (seg_ready_o),
      .open_ready_i   (open_ready),
      .open_slot_i    (open_slot),
      .open_valid_o   (open_valid),
      .inc_valid_o    (inc_valid),
      .inc_slot_o     (inc_slot),
      .close_valid_o  (close_valid),
      .close_slot_o   (close_slot),
      .abort_valid_o  (abort_valid),
      .abort_slot_o   (abort_slot),
      .req_valid_o    (req_valid_o),
      .req_host_addr_o(req_host_addr_o),
      .req_buf_addr_o (req_buf_addr_o),
      .req_length_o   (req_length_o),
      .req_slot_o     (req_slot_o),
      .req_ready_i    (req_ready_i),
      .idle_o         (split_idle)
  );

  hnv_dma_xfer #(
      .Slots (Cfg.xfer_slots),
      .NumDec(NumDec)
  ) u_xfer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_i.reinit),
      .open_valid_i   (open_valid),
      .open_tag_i     (seg_i.tag),
      .open_firmware_i(seg_i.firmware),
      .open_ready_o   (open_ready),
      .open_slot_o    (open_slot),
      .inc_valid_i    (inc_valid),
      .inc_slot_i     (inc_slot),
      .close_valid_i  (close_valid),
      .close_slot_i   (close_slot),
      .abort_valid_i  (abort_valid),
      .abort_slot_i   (abort_slot),
      .dec_valid_i    (dec_valid_i),
      .dec_slot_i     (dec_slot_i),
      .dec_status_i   (dec_status_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .rsp_ready_i    (rsp_ready_i),
      .idle_o         (xfer_idle)
  );

  assign idle_o = split_idle && xfer_idle;

endmodule
