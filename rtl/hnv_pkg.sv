// Shared types, NVMe layouts and configuration of the Hualalai-NVMe I/O path.
package hnv_pkg;

  // CONFIGURATION

  typedef struct packed {
    int unsigned num_queues;           // I/O queue pairs plus the admin pair
    int unsigned queue_entries_max;    // CAP.MQES + 1
    int unsigned num_ctx;              // commands in flight
    int unsigned num_ns;               // namespaces
    int unsigned num_vectors;          // MSI-X vectors
    int unsigned page_bytes;           // CAP.MPSMIN = CAP.MPSMAX
    int unsigned mdts_bytes;           // largest transfer
    int unsigned host_reads_out;       // host data reads outstanding
    int unsigned host_writes_out;      // host data writes outstanding
    int unsigned sqe_per_fetch;        // SQEs per host read, largest
    int unsigned sqe_reads_out;        // SQE reads outstanding
    int unsigned sqe_stage_entries;    // SQE staging slots
    int unsigned pool_chunks;          // descriptor pool, 512-byte chunks
    int unsigned sgl_desc_max;         // SGL descriptors per command
    int unsigned admin_ctx;            // contexts kept for the admin queue
    int unsigned urgent_ctx;           // contexts kept for the urgent class
    int unsigned admin_stage;          // staging slots kept for the admin queue
    int unsigned urgent_stage;         // staging slots kept for the urgent class
    int unsigned write_stage_slots;    // host write staging, 512-byte slots
    int unsigned routed_fifo_entries;  // routed-command FIFO
    int unsigned event_fifo_entries;   // firmware event queue
    int unsigned xfer_slots;           // transfers tracked per DMA direction
  } hnv_cfg_t;

  localparam hnv_cfg_t HnvDefaultCfg = '{
      num_queues: 129,
      queue_entries_max: 4096,
      num_ctx: 1024,
      num_ns: 32,
      num_vectors: 129,
      page_bytes: 4096,
      mdts_bytes: 1048576,
      host_reads_out: 64,
      host_writes_out: 64,
      sqe_per_fetch: 8,
      sqe_reads_out: 8,
      sqe_stage_entries: 128,
      pool_chunks: 32,
      sgl_desc_max: 256,
      admin_ctx: 8,
      urgent_ctx: 16,
      admin_stage: 8,
      urgent_stage: 16,
      write_stage_slots: 8,
      routed_fifo_entries: 32,
      event_fifo_entries: 32,
      xfer_slots: 16
  };

  // WIDTHS
  // Struct widths follow the default configuration. A smaller configuration
  // shrinks tables and counts but keeps these widths.

  localparam int unsigned QidW = 8;
  localparam int unsigned NumQueuesMax = HnvDefaultCfg.num_queues;
  localparam int unsigned QPtrW = $clog2(HnvDefaultCfg.queue_entries_max);
  localparam int unsigned TagW = $clog2(HnvDefaultCfg.num_ctx);
  localparam int unsigned NsIdxW = $clog2(HnvDefaultCfg.num_ns);
  localparam int unsigned VecW = 8;
  localparam int unsigned XferLenW = $clog2(HnvDefaultCfg.mdts_bytes) + 1;
  localparam int unsigned XferOffW = $clog2(HnvDefaultCfg.mdts_bytes);
  localparam int unsigned SqeBurstW = $clog2(HnvDefaultCfg.sqe_per_fetch) + 1;
  localparam int unsigned PageOffW = $clog2(HnvDefaultCfg.page_bytes);
  localparam int unsigned SegLenW = PageOffW + 1;
  localparam int unsigned PoolIdxW = $clog2(HnvDefaultCfg.pool_chunks);
  localparam int unsigned DescIdxW = $clog2(HnvDefaultCfg.sgl_desc_max);
  localparam int unsigned SqCountW = TagW + 1;
  localparam int unsigned RamReadLatency = 2;
  localparam int unsigned CreditW = 5;
  localparam int unsigned RcmdCountW = $clog2(HnvDefaultCfg.routed_fifo_entries + 1);

  localparam int unsigned HostAddrW = 64;
  localparam int unsigned HostDataW = 256;
  localparam int unsigned HostStrbW = HostDataW / 8;
  localparam int unsigned HostIdW = 8;
  localparam int unsigned BufAddrW = 32;
  localparam int unsigned BufDataW = 256;
  localparam int unsigned BufStrbW = BufDataW / 8;
  localparam int unsigned BufIdW = 2;
  localparam int unsigned LiteAddrW = 32;
  localparam int unsigned LiteDataW = 32;

  localparam int unsigned SqeBytes = 64;
  localparam int unsigned CqeBytes = 16;
  localparam int unsigned BeatBytes = HostDataW / 8;
  localparam int unsigned DataBlockBytes = 512;

  // HOST AXI IDS

  localparam logic [HostIdW-1:0] HostIdSqe = 8'd64;
  localparam logic [HostIdW-1:0] HostIdDesc = 8'd65;
  localparam logic [HostIdW-1:0] HostIdCqe = 8'd64;

  // AXI4 AND AXI4-LITE

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExokay = 2'b01,
    AxiRespSlverr = 2'b10,
    AxiRespDecerr = 2'b11
  } hnv_axi_resp_e;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd5;  // 32-byte beats

  typedef struct packed {
    logic [HostIdW-1:0]   id;
    logic [HostAddrW-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } hnv_host_ax_t;

  typedef struct packed {
    logic [HostDataW-1:0] data;
    logic [HostStrbW-1:0] strb;
    logic                 last;
  } hnv_host_w_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [1:0]         resp;
  } hnv_host_b_t;

  typedef struct packed {
    logic [HostIdW-1:0]   id;
    logic [HostDataW-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } hnv_host_r_t;

  typedef struct packed {
    hnv_host_ax_t aw;
    logic         aw_valid;
    hnv_host_w_t  w;
    logic         w_valid;
    logic         b_ready;
    hnv_host_ax_t ar;
    logic         ar_valid;
    logic         r_ready;
  } hnv_host_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    hnv_host_b_t b;
    logic        b_valid;
    logic        ar_ready;
    hnv_host_r_t r;
    logic        r_valid;
  } hnv_host_rsp_t;

  typedef struct packed {
    logic [BufIdW-1:0]   id;
    logic [BufAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } hnv_buf_ax_t;

  typedef struct packed {
    logic [BufDataW-1:0] data;
    logic [BufStrbW-1:0] strb;
    logic                last;
  } hnv_buf_w_t;

  typedef struct packed {
    logic [BufIdW-1:0] id;
    logic [1:0]        resp;
  } hnv_buf_b_t;

  typedef struct packed {
    logic [BufIdW-1:0]   id;
    logic [BufDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } hnv_buf_r_t;

  typedef struct packed {
    hnv_buf_ax_t aw;
    logic        aw_valid;
    hnv_buf_w_t  w;
    logic        w_valid;
    logic        b_ready;
    hnv_buf_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } hnv_buf_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    hnv_buf_b_t b;
    logic       b_valid;
    logic       ar_ready;
    hnv_buf_r_t r;
    logic       r_valid;
  } hnv_buf_rsp_t;

  typedef struct packed {
    logic [LiteAddrW-1:0] aw_addr;
    logic                 aw_valid;
    logic [LiteDataW-1:0] w_data;
    logic [3:0]           w_strb;
    logic                 w_valid;
    logic                 b_ready;
    logic [LiteAddrW-1:0] ar_addr;
    logic                 ar_valid;
    logic                 r_ready;
  } hnv_lite_req_t;

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic [1:0]           b_resp;
    logic                 b_valid;
    logic                 ar_ready;
    logic [LiteDataW-1:0] r_data;
    logic [1:0]           r_resp;
    logic                 r_valid;
  } hnv_lite_rsp_t;

  // NVME COMMAND LAYOUTS
  // NVM Express Base Specification, Revision 2.0, section 4.2 (SQE),
  // section 4.6 (CQE), section 4.1.1 (PRP) and section 4.1.2 (SGL).

  typedef enum logic [1:0] {
    PsdtPrp      = 2'b00,
    PsdtSglBuf   = 2'b01,
    PsdtSglSeg   = 2'b10,
    PsdtReserved = 2'b11
  } hnv_psdt_e;

  typedef struct packed {
    logic [15:0] cid;
    logic [1:0]  psdt;
    logic [3:0]  reserved;
    logic [1:0]  fuse;
    logic [7:0]  opcode;
  } hnv_cdw0_t;

  typedef struct packed {
    logic [63:0] prp2;
    logic [63:0] prp1;
  } hnv_dptr_t;

  typedef struct packed {
    logic [31:0] cdw15;
    logic [31:0] cdw14;
    logic [31:0] cdw13;
    logic [31:0] cdw12;
    logic [31:0] cdw11;
    logic [31:0] cdw10;
    hnv_dptr_t   dptr;
    logic [63:0] mptr;
    logic [31:0] cdw3;
    logic [31:0] cdw2;
    logic [31:0] nsid;
    hnv_cdw0_t   cdw0;
  } hnv_sqe_t;

  // Read and Write command dword 12 (NVM Command Set Specification, section 3.2)
  typedef struct packed {
    logic        lr;
    logic        fua;
    logic [3:0]  prinfo;
    logic        reserved;
    logic        stc;
    logic [3:0]  dtype;
    logic [3:0]  reserved_low;
    logic [15:0] nlb;
  } hnv_rw_cdw12_t;

  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } hnv_status_t;

  typedef struct packed {
    hnv_status_t status;
    logic        phase;
    logic [15:0] cid;
    logic [15:0] sqid;
    logic [15:0] sqhd;
    logic [31:0] dw1;
    logic [31:0] dw0;
  } hnv_cqe_t;

  typedef struct packed {
    logic [3:0]  sgl_type;
    logic [3:0]  subtype;
    logic [23:0] reserved;
    logic [31:0] length;
    logic [63:0] address;
  } hnv_sgl_desc_t;

  typedef enum logic [3:0] {
    SglDataBlock   = 4'h0,
    SglBitBucket   = 4'h1,
    SglSegment     = 4'h2,
    SglLastSegment = 4'h3
  } hnv_sgl_type_e;

  localparam logic [3:0] SglSubAddress = 4'h0;

  // OPCODES

  localparam logic [7:0] OpcFlush = 8'h00;
  localparam logic [7:0] OpcWrite = 8'h01;
  localparam logic [7:0] OpcRead = 8'h02;

  localparam logic [31:0] NsidBroadcast = 32'hffff_ffff;

  // STATUS CODES
  // NVM Express Base Specification, Revision 2.0, section 4.6.1.2

  localparam logic [2:0] SctGeneric = 3'h0;
  localparam logic [2:0] SctCmdSpecific = 3'h1;
  localparam logic [2:0] SctMedia = 3'h2;

  localparam logic [7:0] ScSuccess = 8'h00;
  localparam logic [7:0] ScInvalidOpcode = 8'h01;
  localparam logic [7:0] ScInvalidField = 8'h02;
  localparam logic [7:0] ScDataTransferError = 8'h04;
  localparam logic [7:0] ScInternalError = 8'h06;
  localparam logic [7:0] ScAbortSqDeletion = 8'h08;
  localparam logic [7:0] ScInvalidNamespace = 8'h0b;
  localparam logic [7:0] ScInvalidSglSegment = 8'h0d;
  localparam logic [7:0] ScInvalidSglCount = 8'h0e;
  localparam logic [7:0] ScDataSglLength = 8'h0f;
  localparam logic [7:0] ScSglTypeInvalid = 8'h11;
  localparam logic [7:0] ScPrpOffsetInvalid = 8'h13;
  localparam logic [7:0] ScSglGranularity = 8'h1e;
  localparam logic [7:0] ScLbaOutOfRange = 8'h80;

  // CONTROLLER REGISTERS
  // NVM Express Base Specification, Revision 2.0, section 3.1

  localparam logic [16:0] RegCap = 17'h0_0000;
  localparam logic [16:0] RegVs = 17'h0_0008;
  localparam logic [16:0] RegIntms = 17'h0_000c;
  localparam logic [16:0] RegIntmc = 17'h0_0010;
  localparam logic [16:0] RegCc = 17'h0_0014;
  localparam logic [16:0] RegCsts = 17'h0_001c;
  localparam logic [16:0] RegNssr = 17'h0_0020;
  localparam logic [16:0] RegAqa = 17'h0_0024;
  localparam logic [16:0] RegAsq = 17'h0_0028;
  localparam logic [16:0] RegAcq = 17'h0_0030;
  localparam logic [16:0] RegDoorbellBase = 17'h0_1000;
  localparam logic [16:0] Bar0Size = 17'h0_4000;

  localparam logic [31:0] VsValue = 32'h0001_0400;  // 1.4.0
  localparam logic [7:0] CapTimeout = 8'd20;  // 10 s in 500 ms units

  typedef struct packed {
    logic [7:0] reserved_high;
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic [2:0] reserved_low;
    logic       en;
  } hnv_cc_t;

  localparam logic [2:0] AmsRoundRobin = 3'b000;
  localparam logic [2:0] AmsWrrUrgent = 3'b001;

  typedef struct packed {
    logic [3:0]  reserved_high;
    logic [11:0] acqs;
    logic [3:0]  reserved_low;
    logic [11:0] asqs;
  } hnv_aqa_t;

  // FIRMWARE WINDOW
  // Offsets from RegFwBase. The host cannot reach this window because only
  // the lower 16 KiB are mapped into BAR0.

  localparam logic [16:0] RegFwBase = 17'h1_0000;
  localparam logic [11:0] FwEvtCount = 12'h000;
  localparam logic [11:0] FwEvtData = 12'h004;
  localparam logic [11:0] FwEvtPop = 12'h008;
  localparam logic [11:0] FwIrqStatus = 12'h00c;
  localparam logic [11:0] FwRcmdCount = 12'h010;
  localparam logic [11:0] FwRcmdHeader = 12'h014;
  localparam logic [11:0] FwRcmdPop = 12'h018;
  localparam logic [11:0] FwEvtTake = 12'h01c;
  localparam logic [11:0] FwRcmdSqe = 12'h040;  // 16 dwords
  localparam logic [11:0] FwCplDw0 = 12'h080;
  localparam logic [11:0] FwCplCtrl = 12'h084;
  localparam logic [11:0] FwXferOffset = 12'h090;
  localparam logic [11:0] FwXferLength = 12'h094;
  localparam logic [11:0] FwXferBuffer = 12'h098;
  localparam logic [11:0] FwXferCtrl = 12'h09c;
  localparam logic [11:0] FwFetchLength = 12'h0a0;
  localparam logic [11:0] FwFetchCtrl = 12'h0a4;
  localparam logic [11:0] FwQueueBaseLo = 12'h0b0;
  localparam logic [11:0] FwQueueBaseHi = 12'h0b4;
  localparam logic [11:0] FwQueueCfg = 12'h0b8;
  localparam logic [11:0] FwQueueCmd = 12'h0bc;
  localparam logic [11:0] FwNsSizeLo = 12'h0c0;
  localparam logic [11:0] FwNsSizeHi = 12'h0c4;
  localparam logic [11:0] FwNsCtrl = 12'h0c8;
  localparam logic [11:0] FwArbWeights = 12'h0d0;
  localparam logic [11:0] FwVectorCtrl = 12'h0e0;
  localparam logic [11:0] FwCtrl = 12'h0f0;
  localparam logic [11:0] FwStatus = 12'h0f4;
  localparam logic [11:0] FwWindowSize = 12'h100;

  typedef enum logic [3:0] {
    QopNone     = 4'h0,
    QopCreateSq = 4'h1,
    QopCreateCq = 4'h2,
    QopDeleteSq = 4'h3,
    QopDeleteCq = 4'h4,
    QopResumeSq = 4'h5
  } hnv_qop_e;

  // Firmware window register layouts
  typedef struct packed {
    logic [7:0]  id;            // cqid for an SQ, vector for a CQ
    logic [3:0]  reserved;
    logic        ien;           // CQ only
    logic [2:0]  burst;         // SQ only, log2 of SQEs per grant
    logic [1:0]  reserved_mid;
    logic [1:0]  prio;          // SQ only, NVMe QPRIO
    logic [11:0] size;          // entries minus one
  } hnv_fw_queue_cfg_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  qid;
    logic [3:0]  reserved_low;
    logic [3:0]  op;            // hnv_qop_e
  } hnv_fw_queue_cmd_reg_t;

  typedef struct packed {
    logic [20:0] reserved;
    logic        route_fw;
    logic        lba_4k;
    logic        active;
    logic [2:0]  reserved_low;
    logic [4:0]  index;         // NSID minus one
  } hnv_fw_ns_ctrl_reg_t;

  // Same layout as the Arbitration feature, with AB unused
  typedef struct packed {
    logic [7:0] hpw;
    logic [7:0] mpw;
    logic [7:0] lpw;
    logic [7:0] reserved;
  } hnv_fw_arb_reg_t;

  typedef struct packed {
    logic [6:0] reserved;
    logic       disable_coalescing;
    logic [7:0] time_100us;
    logic [7:0] threshold;
    logic [7:0] vector;
  } hnv_fw_vector_reg_t;

  // Status in the same place as in CQE dword 3
  typedef struct packed {
    hnv_status_t status;
    logic [6:0]  reserved;
    logic [9:0]  tag;
  } hnv_fw_cpl_reg_t;

  typedef struct packed {
    logic [14:0] reserved;
    logic        to_device;
    logic [5:0]  reserved_low;
    logic [9:0]  tag;
  } hnv_fw_tag_dir_reg_t;  // FwXferCtrl and FwFetchCtrl

  typedef struct packed {
    logic       valid;
    logic [6:0] reserved;
    logic [7:0] sqid;
    logic [5:0] reserved_low;
    logic [9:0] tag;
  } hnv_fw_rcmd_header_reg_t;

  // FwCtrl bits
  localparam int unsigned FwCtrlCfsBit = 0;
  localparam int unsigned FwCtrlShstLsb = 2;
  localparam int unsigned FwCtrlDrainAckBit = 8;
  localparam int unsigned FwCtrlTagsClearBit = 9;  // set once, cleared only by rst_ni

  // FwStatus bits above the recovery status
  localparam int unsigned FwStatusEvtLostBit = 5;  // write 1 to clear

  // FwIrqStatus bits
  localparam int unsigned FwIrqEventBit = 0;
  localparam int unsigned FwIrqRcmdBit = 1;

  // FIRMWARE EVENTS

  // Event arguments: EvtDoorbellValue {is_cq at bit 16, qid}, EvtDoorbellReg
  // {doorbell dword index}, EvtSqeFetchError {sqid at 23:16, slot at 11:0},
  // EvtFetchError {status code at 23:16, tag}, EvtXferDone {transfer status
  // at 17:16, tag}, EvtShutdown {CC.SHN}, the rest {qid} or {tag}.
  typedef enum logic [7:0] {
    EvtNone          = 8'h00,
    EvtDoorbellValue = 8'h01,  // arg: is_cq, qid
    EvtDoorbellReg   = 8'h02,  // arg: doorbell index
    EvtSqeFetchError = 8'h03,  // arg: sqid, slot
    EvtCqeWriteError = 8'h04,  // arg: cqid
    EvtBackendBreach = 8'h05,  // arg: tag
    EvtDescNotReady  = 8'h06,  // arg: tag
    EvtDisable       = 8'h07,
    EvtShutdown      = 8'h08,  // arg: CC.SHN
    EvtSqDeleted     = 8'h09,  // arg: sqid
    EvtFetchDone     = 8'h0a,  // arg: tag
    EvtFetchError    = 8'h0b,  // arg: status code, tag
    EvtXferDone      = 8'h0c,  // arg: transfer status, tag
    EvtSqResumed     = 8'h0d,  // arg: sqid
    EvtCqDeleted     = 8'h0e,  // arg: cqid
    EvtDrainDone     = 8'h0f
  } hnv_evt_code_e;

  typedef struct packed {
    hnv_evt_code_e code;
    logic [23:0]   arg;
  } hnv_event_t;

  typedef enum int unsigned {
    EvtSrcQueue    = 0,
    EvtSrcFetch    = 1,
    EvtSrcDesc     = 2,
    EvtSrcDispatch = 3,
    EvtSrcCpl      = 4,
    EvtSrcRecovery = 5
  } hnv_evt_src_e;

  localparam int unsigned NumEvtSrc = 6;

  // CONTROL FROM RECOVERY

  typedef struct packed {
    logic enabled;  // CSTS.RDY is set, queues run
    logic stop;     // disable in progress, issue nothing new
    logic reinit;   // one-cycle pulse, return to the reset state
  } hnv_ctrl_t;

  // QUEUES AND ARBITRATION

  typedef enum logic [1:0] {
    PoolAdmin  = 2'd0,
    PoolUrgent = 2'd1,
    PoolNormal = 2'd2
  } hnv_pool_e;

  localparam int unsigned NumPools = 3;

  typedef enum logic [1:0] {
    QprioUrgent = 2'b00,
    QprioHigh   = 2'b01,
    QprioMedium = 2'b10,
    QprioLow    = 2'b11
  } hnv_qprio_e;

  typedef struct packed {
    hnv_qop_e             op;
    logic [QidW-1:0]      qid;
    logic [HostAddrW-1:0] base;
    logic [QPtrW-1:0]     size;    // entries minus one
    hnv_qprio_e           prio;    // SQ only
    logic [2:0]           burst;   // SQ only, log2 of SQEs per grant
    logic                 ien;     // CQ only
    logic [QidW-1:0]      cqid;    // SQ only
    logic [VecW-1:0]      vector;  // CQ only
  } hnv_queue_cmd_t;

  typedef struct packed {
    logic [QidW-1:0] qid;
    logic            is_cq;
    logic [15:0]     value;
  } hnv_doorbell_t;

  typedef struct packed {
    logic [7:0] hpw;
    logic [7:0] mpw;
    logic [7:0] lpw;
  } hnv_arb_cfg_t;

  typedef struct packed {
    logic [QidW-1:0]      qid;
    hnv_pool_e            pool;
    logic [SqeBurstW-1:0] count;  // SQEs reserved
  } hnv_grant_t;

  typedef struct packed {
    hnv_pool_e            pool;
    logic [SqeBurstW-1:0] count;
  } hnv_credit_t;

  typedef struct packed {
    logic [QidW-1:0]      qid;
    logic [HostAddrW-1:0] base;
    logic [QPtrW-1:0]     size;
    logic [QPtrW-1:0]     tail;
    logic [QPtrW-1:0]     fetch_ptr;
  } hnv_sq_info_t;

  typedef struct packed {
    logic [QidW-1:0]      qid;
    logic [SqeBurstW-1:0] count;
  } hnv_sq_adv_t;

  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [QPtrW-1:0] slot;
  } hnv_sq_halt_t;

  typedef struct packed {
    logic [HostAddrW-1:0] base;
    logic [VecW-1:0]      vector;
    logic                 ien;
  } hnv_cq_info_t;

  // CQ create or delete, sent to each unit that keeps a copy of the CQ
  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic             create;  // low for a delete
    logic [QPtrW-1:0] size;    // entries minus one
  } hnv_cq_cfg_t;

  // QUEUE FLAG DELAYS
  // Cycles from a fetch advance request to the fetch pointer write, from a
  // pointer write to the SQ non-empty flag, and from that flag to the ready
  // vector of the arbiter. The arbiter's settle time after a grant is their
  // sum.
  localparam int unsigned SqFetchWriteDelay = 1;
  localparam int unsigned SqFlagDelay = 0;
  localparam int unsigned SqReadyDelay = 0;
  localparam int unsigned SqFetchToReady = SqFetchWriteDelay + SqFlagDelay + SqReadyDelay;

  // Accepted CQ head doorbell
  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [QPtrW-1:0] head;
    logic [QPtrW-1:0] freed;  // slots released, modulo the CQ size
  } hnv_cq_head_t;

  typedef struct packed {
    logic [NsIdxW-1:0] index;
    logic [63:0]       nsze;
    logic              active;
    logic              lba_4k;
    logic              route_fw;
  } hnv_ns_entry_t;

  typedef struct packed {
    logic [VecW-1:0] vector;
    logic [7:0]      threshold;           // 0's based count
    logic [7:0]      time_100us;
    logic            disable_coalescing;
  } hnv_vec_cfg_t;

  // STAGED SQE AND CONTEXT

  typedef struct packed {
    hnv_sqe_t        sqe;
    logic [QidW-1:0] sqid;
    hnv_pool_e       pool;
  } hnv_staged_sqe_t;

  typedef enum logic [1:0] {
    RouteHw    = 2'd0,
    RouteFw    = 2'd1,
    RouteError = 2'd2
  } hnv_route_e;

  typedef struct packed {
    logic [QidW-1:0]     sqid;
    logic [15:0]         cid;
    logic [7:0]          opcode;
    logic [NsIdxW-1:0]   ns_index;
    logic [63:0]         slba;
    logic [15:0]         nlb;
    logic                fua;
    logic                lba_4k;
    hnv_psdt_e           psdt;
    hnv_dptr_t           dptr;
    logic [XferLenW-1:0] data_len;   // bytes
    logic                to_device;  // host to device data
    hnv_pool_e           pool;
    logic                routed;     // firmware owns the command
  } hnv_ctx_fields_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    hnv_ctx_fields_t fields;
    hnv_route_e      route;
    hnv_status_t     status;  // RouteError only
  } hnv_ctx_new_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    hnv_sqe_t        sqe;
  } hnv_rcmd_t;

  typedef enum logic [2:0] {
    CtxFree     = 3'd0,
    CtxParsed   = 3'd1,  // waiting for descriptors
    CtxReady    = 3'd2,  // descriptors in the pool
    CtxBackend  = 3'd3,  // command request sent
    CtxDataDone = 3'd4,  // waiting for its CQE
    CtxFirmware = 3'd5,  // routed to firmware
    CtxFwFetch  = 3'd6   // routed, firmware descriptor fetch in flight
  } hnv_ctx_phase_e;

  typedef struct packed {
    hnv_ctx_phase_e      phase;
    logic                desc_ready;
    logic                cmd_rsp_seen;
    logic [7:0]          open_xfers;
    logic [XferLenW-1:0] next_offset;
    hnv_status_t         status;
    logic [31:0]         dw0;
  } hnv_ctx_state_t;

  typedef enum logic [3:0] {
    CtxEvInit,       // internal, from a new context
    CtxEvDescReady,
    CtxEvDescError,  // status in arg
    CtxEvCmdIssued,
    CtxEvXferStart,  // offset and length in arg, answered
    CtxEvXferDone,   // transfer status in arg
    CtxEvCmdRsp,     // back-end status in arg
    CtxEvFwCpl,      // firmware status and DW0 in arg
    CtxEvAbort,      // status in arg
    CtxEvFetchStart  // firmware descriptor fetch taken
  } hnv_ctx_ev_e;

  typedef enum logic [1:0] {
    XferOk      = 2'd0,
    XferHostErr = 2'd1,
    XferBufErr  = 2'd2,
    XferAborted = 2'd3
  } hnv_xfer_status_e;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    hnv_ctx_ev_e         op;
    logic [XferOffW-1:0] offset;
    logic [XferLenW-1:0] length;
    hnv_xfer_status_e    xfer_status;
    hnv_status_t         status;
    logic [31:0]         dw0;
    logic                firmware;     // transfer start from the firmware window
  } hnv_ctx_ev_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            ok;          // CtxEvXferStart accepted
    logic            desc_ready;  // descriptors were in the pool
  } hnv_ctx_ev_rsp_t;

  typedef enum int unsigned {
    CtxSrcDesc     = 0,
    CtxSrcDispatch = 1,
    CtxSrcFirmware = 2
  } hnv_ctx_src_e;

  localparam int unsigned NumCtxSrc = 3;

  typedef enum int unsigned {
    FieldClientDesc     = 0,
    FieldClientWalk     = 1,
    FieldClientDispatch = 2
  } hnv_field_client_e;

  localparam int unsigned NumFieldClients = 3;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    logic [15:0]     cid;
    hnv_status_t     status;
    logic [31:0]     dw0;
    hnv_pool_e       pool;
  } hnv_cpl_req_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    hnv_pool_e       pool;
  } hnv_cqe_done_t;

  // FIRMWARE REQUESTS

  typedef struct packed {
    logic [TagW-1:0] tag;
    hnv_status_t     status;
    logic [31:0]     dw0;
  } hnv_fw_cpl_t;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [XferOffW-1:0] offset;
    logic [XferLenW-1:0] length;
    logic [BufAddrW-1:0] buf_addr;
    logic                to_device;
  } hnv_fw_xfer_t;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [XferLenW-1:0] length;
    logic                to_device;
  } hnv_fw_fetch_t;

  // BACK END

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [7:0]      opcode;
    logic [31:0]     nsid;
    logic [63:0]     slba;
    logic [15:0]     nlb;
    logic            fua;
    logic            lba_4k;
  } hnv_be_cmd_t;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [XferOffW-1:0] offset;
    logic [XferLenW-1:0] length;
    logic [BufAddrW-1:0] buf_addr;
  } hnv_be_xfer_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    hnv_xfer_status_e status;
  } hnv_be_xfer_rsp_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [2:0]      sct;
    logic [7:0]      sc;
  } hnv_be_cmd_rsp_t;

  typedef struct packed {
    logic             cmd_valid;
    hnv_be_cmd_t      cmd;
    logic             xrsp_valid;
    hnv_be_xfer_rsp_t xrsp;
    logic             xreq_ready;
    logic             crsp_ready;
    logic             abort_all;
  } hnv_be_req_t;

  typedef struct packed {
    logic            cmd_ready;
    logic            xrsp_ready;
    logic            xreq_valid;
    hnv_be_xfer_t    xreq;
    logic            crsp_valid;
    hnv_be_cmd_rsp_t crsp;
  } hnv_be_rsp_t;

  // TRANSFERS AND SEGMENTS

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [XferOffW-1:0] offset;
    logic [XferLenW-1:0] length;
    logic [BufAddrW-1:0] buf_addr;
    logic                to_device;
    logic                firmware;
  } hnv_xfer_t;

  typedef struct packed {
    logic [TagW-1:0]      tag;
    logic [HostAddrW-1:0] host_addr;
    logic [BufAddrW-1:0]  buf_addr;
    logic [SegLenW-1:0]   length;      // bytes, inside one host page
    logic                 bit_bucket;
    logic                 first;       // first segment of the transfer
    logic                 last;        // last segment of the transfer
    logic                 firmware;
  } hnv_seg_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    hnv_xfer_status_e status;
    logic             firmware;
  } hnv_xfer_rsp_t;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [DescIdxW-1:0] index;
  } hnv_desc_rd_t;

  localparam int unsigned PoolRowW = HostDataW;
  localparam int unsigned DescW = 128;  // one SGL descriptor, or a PRP entry in the low half

  // HOST PORT SOURCES

  typedef enum int unsigned {
    HostRdFetch = 0,
    HostRdDesc  = 1,
    HostRdDma   = 2
  } hnv_host_rd_src_e;

  localparam int unsigned NumHostRdSrc = 3;

  typedef enum int unsigned {
    HostWrDma = 0,
    HostWrCpl = 1
  } hnv_host_wr_src_e;

  localparam int unsigned NumHostWrSrc = 2;

  // IDLE REPORTS FOR THE DRAIN

  typedef enum int unsigned {
    IdleFetch    = 0,
    IdleParser   = 1,
    IdleCtx      = 2,
    IdleFwQueue  = 3,
    IdleDesc     = 4,
    IdleWalk     = 5,
    IdleDispatch = 6,
    IdleC2h      = 7,
    IdleH2c      = 8,
    IdleHostPort = 9,
    IdleCpl      = 10,
    IdleCoalesce = 11
  } hnv_idle_src_e;

  localparam int unsigned NumIdleSrc = 12;

  // HELPERS

  function automatic hnv_status_t hnv_status(input logic [2:0] sct, input logic [7:0] sc);
    hnv_status_t status;
    status = '0;
    status.sct = sct;
    status.sc = sc;
    return status;
  endfunction

  // Status of an error the block detects itself. DNR is set where a retry of
  // the same command would fail again.
  function automatic hnv_status_t hnv_error_status(input logic [7:0] sc);
    hnv_status_t status;
    status = hnv_status(SctGeneric, sc);
    status.dnr = sc inside {ScInvalidOpcode, ScInvalidField, ScInvalidNamespace, ScLbaOutOfRange,
                            ScPrpOffsetInvalid, ScInvalidSglSegment, ScInvalidSglCount,
                            ScDataSglLength, ScSglTypeInvalid, ScSglGranularity};
    return status;
  endfunction

  // QUEUE TABLE LOOKUP
  // Indexed reads of per-queue tables are AND-OR over a decoded select,
  // because a variable index into a packed array synthesizes as a wide shifter.

  function automatic logic [NumQueuesMax-1:0] hnv_qid_select(input logic [QidW-1:0] qid);
    logic [NumQueuesMax-1:0] select;
    for (int q = 0; q < NumQueuesMax; q++) select[q] = qid == QidW'(q);
    return select;
  endfunction

  function automatic logic [QidW-1:0] hnv_qid_lookup(
      input logic [NumQueuesMax-1:0][QidW-1:0] table_i, input logic [QidW-1:0] qid);
    logic [NumQueuesMax-1:0] select;
    logic [QidW-1:0] result;
    select = hnv_qid_select(qid);
    result = '0;
    for (int q = 0; q < NumQueuesMax; q++) result = result | (table_i[q] & {QidW{select[q]}});
    return result;
  endfunction

  // QUEUE NUMBERS
  // A queue number at or above the configured count names no queue. Its
  // index is 0, and the caller masks what it reads there.

  function automatic logic hnv_queue_in_range(input logic [QidW-1:0] qid,
                                              input int unsigned num_queues);
    return 32'(qid) < num_queues;
  endfunction

  function automatic logic [QidW-1:0] hnv_queue_index(input logic [QidW-1:0] qid,
                                                      input int unsigned num_queues);
    return hnv_queue_in_range(qid, num_queues) ? qid : '0;
  endfunction

  function automatic logic hnv_queue_exists(input logic [NumQueuesMax-1:0] valid,
                                            input logic [QidW-1:0] qid,
                                            input int unsigned num_queues);
    return hnv_queue_in_range(qid, num_queues) && valid[hnv_queue_index(qid, num_queues)];
  endfunction

endpackage
