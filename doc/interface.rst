Interface
=========

Hualalai-NVMe has six ports, all on ``clk_i``: an AXI4-Lite register target,
an AXI4 master to host memory, an AXI4 master to the drive's data buffer, an
MSI-X request port, the back-end channels and a firmware interrupt. The design
behind them is in ``doc/architecture.rst``. Field layouts, opcodes and status
values follow the NVM Express Base Specification, Revision 2.0, and the NVM
Command Set Specification, and all of them live in ``rtl/hnv_pkg.sv``.

Ports
-----

.. table::

   =================  ===  ===============  ========================================================
   Port               Dir  Type             Meaning
   =================  ===  ===============  ========================================================
   ``clk_i``          in   ``logic``        480 MHz clock of all ports.
   ``rst_ni``         in   ``logic``        Asynchronous reset, active low. Asserted and released
                                            synchronously to ``clk_i``, unless the back end and
                                            the PCIe controller are reset with the block.
   ``reg_req_i``      in   ``lite_req_t``   AXI4-Lite requests to BAR0 and the firmware window.
   ``reg_rsp_o``      out  ``lite_rsp_t``   AXI4-Lite responses.
   ``host_req_o``     out  ``host_req_t``   AXI4 requests to host memory (AW, W, AR, B and R ready).
   ``host_rsp_i``     in   ``host_rsp_t``   AXI4 responses from host memory.
   ``buf_req_o``      out  ``buf_req_t``    AXI4 requests to the data buffer.
   ``buf_rsp_i``      in   ``buf_rsp_t``    AXI4 responses from the data buffer.
   ``msix_valid_o``   out  ``logic``        MSI-X request valid.
   ``msix_vector_o``  out  ``logic [7:0]``  MSI-X vector, 0 to 128.
   ``msix_ready_i``   in   ``logic``        MSI-X request taken by the PCIe controller.
   ``be_req_o``       out  ``be_req_t``     Command requests, transfer responses, ready of the two
                                            back-end channels and ``abort_all``.
   ``be_rsp_i``       in   ``be_rsp_t``     Transfer requests, command responses and ready of the
                                            two block channels.
   ``fw_irq_o``       out  ``logic``        Level. High while the firmware event queue or the
                                            routed-command FIFO holds an entry.
   =================  ===  ===============  ========================================================

The parameter ``Cfg`` (type ``hnv_cfg_t``) defaults to ``HnvDefaultCfg``, and
the eight type parameters default to the ``hnv_*_req_t`` and ``hnv_*_rsp_t``
structs of the package. A replacement type must keep the field names, because
the block reads fields by name. The structs carry the AXI signals below. AXI
signals that are not listed (lock, QoS, region, user) are not driven or read.

.. table::

   ===================  ==================================================================
   Struct               Fields
   ===================  ==================================================================
   ``hnv_lite_req_t``,  The five AXI4-Lite channels, flattened (``aw_addr``, ``w_data``,
   ``hnv_lite_rsp_t``   ``w_strb``, ``b_resp``, ``r_data`` and so on), 32-bit address and
                        data
   ``hnv_host_req_t``   ``aw`` and ``ar`` (``id`` [7:0], ``addr`` [63:0], ``len`` [7:0],
                        ``size`` [2:0], ``burst`` [1:0], ``cache`` [3:0], ``prot`` [2:0]),
                        ``aw_valid``, ``ar_valid``, ``w`` (``data`` [255:0], ``strb``
                        [31:0], ``last``), ``w_valid``, ``b_ready``, ``r_ready``
   ``hnv_host_rsp_t``   ``aw_ready``, ``w_ready``, ``ar_ready``, ``b`` (``id``, ``resp``),
                        ``b_valid``, ``r`` (``id``, ``data``, ``resp``, ``last``),
                        ``r_valid``
   ``hnv_buf_req_t``    As the host request, with ``id`` [1:0], ``addr`` [31:0] and no
                        ``cache`` or ``prot``
   ``hnv_buf_rsp_t``    As the host response, with ``id`` [1:0]
   ===================  ==================================================================

Reset
-----

``rst_ni`` is the only reset. While it is low, all ready and valid outputs are
low and no port accepts or offers a transfer. The register target keeps its
ready outputs low for one more cycle after ``rst_ni`` rises, and an access
presented in that first cycle is taken one cycle later. The other ports may
take a transfer from the first cycle. Reset returns the registers to the
values in the tables below, empties all FIFOs, deletes all queues and leaves
the controller disabled (CC.EN = 0, CSTS.RDY = 0). RAM contents are not reset.

The interconnects on the host, buffer and register ports must be reset with
the block, because a response to a request from before the reset must not
arrive after it. The back end and firmware are not reset by ``rst_ni``. After
a reset the block acts on CC.EN = 1 only once firmware has written 1 to the
tags-clear bit of FwCtrl, which it does after the back end and firmware have
discarded all tags, requests and messages from before the reset. The bit reads
back as 1 until the next reset. A CC.EN = 1 written earlier takes effect when
the bit is set.

Register target
---------------

The target serves one read and one write at a time and takes at most one
access per cycle. While it serves an access it holds one more read address and
one more write (AW and W) at its port. A write is taken only when no read or
write is in service. A read is taken when no other read is in service and no
write is in service, unless that write is a handoff write waiting for its
unit. When a read and a write wait together, reads and writes alternate. Each
access is a whole dword. Address bits 1:0 and the write strobes are ignored.

An access is taken in the cycle before its RVALID or BVALID rises, except a
handoff write, whose B follows later. A read returns the values of the cycle
in which it is taken, and a write takes effect in that cycle.

* BAR0 is offsets 0x0000 to 0x3FFF. Reserved BAR0 offsets read 0, ignore
  writes and answer OKAY. The integrator maps only these 16 KiB into the
  host's BAR0.
* The firmware window is offsets 0x1_0000 to 0x1_0FFF. An unmapped offset in
  it answers SLVERR, and a write there has no effect.
* Any other address answers SLVERR.
* A write to FwQueueCmd, FwCplCtrl, FwXferCtrl or FwFetchCtrl is a handoff
  write. It hands a request, built from the stored registers, to a unit, and
  its B response waits until that unit has taken the request.
* While a handoff write waits, reads from the host and firmware are taken and
  answered as usual, and no other write is taken. Host writes (doorbells, CC)
  therefore wait behind it too, and each is taken only after the handoff's B
  handshake.
* A handoff write can wait for room in the event queue (Firmware events). The
  firmware CPU must be able to take interrupts and issue reads while one of
  its stores waits for its B.
* Accesses taken before ``rst_ni`` falls get no response, and a handoff
  request that no unit has taken by then is lost. The interconnect on this
  port is reset with the block (Reset).
* Firmware window registers are not changed by a controller disable.

BAR0 registers
~~~~~~~~~~~~~~

Layouts are those of the NVM Express Base Specification, Revision 2.0, section
3.1. Unless stated, fields are read-write and reset to 0. Reserved bits read
0 and ignore writes.

.. table::

   ===========  ========  ================================================================
   Offset       Name      Fields and behaviour
   ===========  ========  ================================================================
   0x0000       CAP low   Read only, 0x1403_0FFF: MQES = 4095, CQR = 1, AMS = 01b
                          (weighted round robin with urgent), TO = 20 (10 s).
   0x0004       CAP high  Read only, 0x0000_0020: DSTRD = 0, NSSRS = 0, CSS = 01h (NVM
                          command set), MPSMIN = MPSMAX = 0 (4 KiB).
   0x0008       VS        Read only, 0x0001_0400.
   0x000C       INTMS     Reserved, because the block uses MSI-X only.
   0x0010       INTMC     Reserved.
   0x0014       CC        EN (0), CSS (6:4), MPS (10:7), AMS (13:11), SHN (15:14), IOSQES
                          (19:16), IOCQES (23:20). CSS, MPS and AMS are written only while
                          CC.EN is 0 before the write. The block always uses 4 KiB pages,
                          64-byte SQEs and 16-byte CQEs whatever MPS, IOSQES and IOCQES
                          hold. AMS = 001b selects weighted round robin with urgent, and
                          any other value round robin.
   0x001C       CSTS      Read only. RDY (0) from the enable and disable sequence, CFS (1)
                          and SHST (3:2) as firmware writes them in FwCtrl.
   0x0020       NSSR      Reserved (NSSRS = 0).
   0x0024       AQA       ASQS (11:0), ACQS (27:16).
   0x0028       ASQ low   ASQB bits 31:12. Bits 11:0 read 0.
   0x002C       ASQ high  ASQB bits 63:32.
   0x0030       ACQ low   ACQB bits 31:12. Bits 11:0 read 0.
   0x0034       ACQ high  ACQB bits 63:32.
   0x1000 + 8y  SQyTDBL   SQ y tail doorbell, y = 0 to 128. Write only, reads 0. Value in
                          bits 15:0.
   0x1004 + 8y  CQyHDBL   CQ y head doorbell, y = 0 to 128. Write only, reads 0. Value in
                          bits 15:0.
   ===========  ========  ================================================================

Doorbells
~~~~~~~~~

A doorbell write is checked and applied in the order the target takes it, so
each one is checked against the pointers left by the one before. The value is
bits 15:0 of the write. Queue sizes are 0's based (entries minus one).

* While CSTS.RDY = 0 doorbells are ignored without an event.
* A doorbell of a queue that has not been created, or has been deleted, is
  ignored and raises EvtDoorbellReg. Offsets above the doorbells of queue 128
  are reserved and raise nothing.
* An SQ tail value above the size is ignored and raises EvtDoorbellValue. So
  is a tail whose advance, (new - old tail) modulo the entries, is larger than
  the free room, (head - old tail - 1) modulo the entries. The head moves when
  an SQE read's data has arrived, and slots whose read is still in flight
  count as occupied.
* A CQ head value above the size is ignored and raises EvtDoorbellValue. So is
  a head outside the range from the old head up to the tail of CQEs issued so
  far, that is when (new - old head) modulo the entries is larger than (issued
  tail - old head) modulo the entries.
* A legal value equal to the old one changes nothing.

Firmware window
~~~~~~~~~~~~~~~

Offsets are from 0x1_0000. All registers reset to 0. Reserved bits of the
read-write registers are stored and read back, and firmware writes them as 0.

.. table::

   ==========  =============  ======  ============================================================
   Offset      Name           Access  Fields
   ==========  =============  ======  ============================================================
   0x000       FwEvtCount     RO      Events queued, 0 to 32.
   0x004       FwEvtData      RO      Head event: code (31:24), argument (23:0). Reads 0 when
                                      empty.
   0x008       FwEvtPop       WO      Any write removes the head event. Ignored when empty.
                                      Reads 0.
   0x00C       FwIrqStatus    RO      Event queue not empty (0), routed-command FIFO not empty
                                      (1).
   0x010       FwRcmdCount    RO      Routed commands queued, 0 to 32.
   0x014       FwRcmdHeader   RO      Head routed command: tag (9:0), SQID (23:16), valid (31).
                                      Reads 0 when empty.
   0x018       FwRcmdPop      WO      Any write removes the head routed command. Ignored when
                                      empty. Reads 0.
   0x01C       FwEvtTake      RO      Head event as in FwEvtData, removed from the queue by the
                                      read. Reads 0 and removes nothing when empty.
   0x040 + 4n  FwRcmdSqe      RO      Dword n (0 to 15) of the head routed SQE. Reads 0 when
                                      empty.
   0x080       FwCplDw0       RW      Dword 0 of the next firmware completion.
   0x084       FwCplCtrl      RW      Tag (9:0), status (31:17) laid out as CQE dword 3 bits
                                      31:17: SC (24:17), SCT (27:25), CRD (29:28), M (30), DNR
                                      (31). A write sends the completion.
   0x090       FwXferOffset   RW      Byte offset of the next firmware transfer (19:0).
   0x094       FwXferLength   RW      Byte length of the next firmware transfer (20:0).
   0x098       FwXferBuffer   RW      Data buffer byte address of the next firmware transfer
                                      (31:0).
   0x09C       FwXferCtrl     RW      Tag (9:0), to device (16). A write sends the transfer.
   0x0A0       FwFetchLength  RW      Data length in bytes for the next descriptor fetch (20:0).
   0x0A4       FwFetchCtrl    RW      Tag (9:0), to device (16). A write sends the fetch request.
   0x0B0       FwQueueBaseLo  RW      Queue base address bits 31:12. Bits 11:0 read 0.
   0x0B4       FwQueueBaseHi  RW      Queue base address bits 63:32.
   0x0B8       FwQueueCfg     RW      Size, entries minus one (11:0). SQ priority as QPRIO
                                      (13:12). SQ burst, log2 of SQEs per grant (18:16). CQ
                                      interrupt enable (19). CQID for an SQ, vector for a CQ
                                      (31:24).
   0x0BC       FwQueueCmd     RW      Operation (3:0), QID (15:8). A write sends the queue
                                      command. Operations: 1 create SQ, 2 create CQ, 3 delete SQ,
                                      4 delete CQ, 5 resume SQ.
   0x0C0       FwNsSizeLo     RW      Namespace size in LBAs, bits 31:0.
   0x0C4       FwNsSizeHi     RW      Namespace size in LBAs, bits 63:32.
   0x0C8       FwNsCtrl       RW      Index, NSID minus one (4:0). Active (8). 4 KiB LBAs (9).
                                      Route to firmware (10). A write loads the namespace table
                                      entry, which a controller disable keeps.
   0x0D0       FwArbWeights   RW      LPW (15:8), MPW (23:16), HPW (31:24), each 0's based. Bits
                                      7:0 are unused. Used from the next grant.
   0x0E0       FwVectorCtrl   RW      Vector (7:0, at most 128), THR (15:8, 0's based), TIME
                                      (23:16, 100 us units), CD (24). A write loads that vector's
                                      setting, used from its next request decision.
   0x0F0       FwCtrl         RW      CFS (0) and SHST (3:2), shown in CSTS. Drain acknowledge
                                      (8), reads 0. Tags clear (9), set by writing 1 and cleared
                                      only by rst_ni. A write always loads CFS and SHST, and
                                      firmware writes their current values with bit 8 or 9.
   0x0F4       FwStatus       RO,     Recovery state (2:0): 0 disabled, 1 creating the admin CQ, 2
                              W1C     creating the admin SQ, 3 enabled, 4 draining, 5
                                      reinitializing. Drain acknowledge seen (3). All units idle
                                      (4). Doorbell event lost (5), write 1 to clear. Other bits
                                      are read-only.
   ==========  =============  ======  ============================================================

Firmware events
~~~~~~~~~~~~~~~

The event queue holds 32 events. Sources wait for room, except the doorbell
checks, whose queue holds four events and drops later ones while it is full.
Firmware must read events without waiting on I/O progress, because a full
queue stalls the units that raise them.

Firmware reads the head event with FwEvtData and removes it with a FwEvtPop
write, or does both with one FwEvtTake read. FwEvtTake and FwEvtPop remove the
event that was at the head in the cycle in which the target takes them, or
nothing if the queue was empty in that cycle. FwEvtCount, FwIrqStatus and
``fw_irq_o`` show a removal from the cycle after the access's RVALID or BVALID
rises.

A handoff write can wait until a unit has room for its event, and a FwEvtPop
write then waits behind it. While a handoff write waits for its B, firmware
takes events with FwEvtTake reads from a context that does not wait for that
B, for example its interrupt handler.

A dropped EvtDoorbellValue or EvtDoorbellReg sets FwStatus bit 5, which
stays set until firmware writes 1 to it. A drop in the cycle of that write
leaves the bit set. A controller disable does not clear it. A set bit tells
firmware that at least one doorbell error was not reported.

.. table::

   ====  ================  ========================  ========================================
   Code  Event             Argument (23:0)           Raised when
   ====  ================  ========================  ========================================
   0x01  EvtDoorbellValue  QID (7:0), is CQ (16)     A doorbell value was refused.
   0x02  EvtDoorbellReg    Doorbell dword index, 2   A doorbell of a queue that does not
                           x QID + is CQ             exist was written.
   0x03  EvtSqeFetchError  SQID (23:16), slot        An SQE read answered SLVERR or DECERR.
                           (11:0)                    The SQ is halted at that slot.
   0x04  EvtCqeWriteError  CQID (7:0)                A CQE write answered SLVERR or DECERR.
                                                     The CQ is halted.
   0x05  EvtBackendBreach  Tag (9:0)                 A back-end transfer request broke a rule
                                                     and was answered as aborted.
   0x06  EvtDescNotReady   Tag (9:0)                 A back-end transfer request named a tag
                                                     whose descriptors are not ready.
   0x07  EvtDisable        0                         A controller disable has started.
   0x08  EvtShutdown       CC.SHN (1:0)              CC.SHN changed to a value other than 0.
   0x09  EvtSqDeleted      SQID (7:0)                An SQ deletion has completed.
   0x0A  EvtFetchDone      Tag (9:0)                 A firmware descriptor fetch succeeded.
   0x0B  EvtFetchError     SC (23:16), tag (9:0)     A firmware descriptor fetch failed, SCT
                                                     0.
   0x0C  EvtXferDone       Transfer status (17:16),  A firmware transfer finished or was
                           tag (9:0)                 refused.
   0x0D  EvtSqResumed      SQID (7:0)                A resumed SQ runs again.
   0x0E  EvtCqDeleted      CQID (7:0)                A CQ was deleted.
   0x0F  EvtDrainDone      0                         The disable drain has finished and
                                                     CSTS.RDY is falling.
   ====  ================  ========================  ========================================

Transfer status values, used in EvtXferDone and in back-end transfer
responses, are 0 OK, 1 host error (SLVERR or DECERR at the host), 2 data
buffer error and 3 aborted.

Commands and status
-------------------

The parser routes each SQE. These commands go to the routed-command FIFO,
and the hardware checks none of their fields:

* commands of the admin SQ (SQID 0),
* fused commands (FUSE not 0),
* opcodes other than Flush (00h), Write (01h) and Read (02h),
* Flush with NSID FFFFFFFFh,
* any command whose NSID names an active namespace with the route bit
  (FwNsCtrl bit 10) set.

The route bit lets firmware take over one namespace, for example while it is
formatted or after a media fault. It has no effect on an inactive namespace,
whose commands still end with Invalid Namespace or Format.

All other commands run in hardware and are checked in this order, the first
failing check giving the status:

#. The SQ is being deleted.
#. NSID is 0, above 32, or names an inactive namespace.
#. PSDT is 11b.
#. Read or Write moves more than 1 MiB, that is (NLB + 1) x LBA size.
#. Read or Write ends beyond the namespace, SLBA + NLB + 1 > NSZE.
#. With PRP, PRP1 bits 1:0 are not 0. With data spanning exactly two pages,
   PRP2 bits 11:0 are not 0. With more than two pages, PRP2 bits 2:0 are not
   0.

Checks 4 to 6 and the descriptor checks below apply to Read and Write only. A
Flush moves no data, and its PRP and SGL fields are not checked.

The descriptor prefetch then checks the PRP list or SGL. A PRP list page holds
entries from the list pointer to the end of its 4 KiB page. When more entries
remain, the last one points to the next list page and must have bits 2:0
clear. Data entries must have bits 11:0 clear. SGL data descriptors are Data
Block or Bit Bucket with subtype 0. A Segment ends with a Segment or Last
Segment descriptor, a Last Segment holds data descriptors only, and segment
addresses and lengths are multiples of 16 bytes. The SGL must describe at
least the command's data, and may describe more. Among descriptor errors, a
failed host read during the fetch (Data Transfer Error) comes first, then the
first failing entry in list order, then a segment error, then a short SGL.

All statuses the block sets itself have SCT 0 (generic), M 0 and CRD 0. DNR
is 1 in the statuses of errors that a retry of the same command would meet
again, as the DNR column shows, and 0 in the others.

.. table::

   ===  ==================================  ===  ==========================================
   SC   Status                              DNR  Returned when
   ===  ==================================  ===  ==========================================
   00h  Successful Completion               0    No error is recorded and the back end or
                                                 firmware reports success.
   02h  Invalid Field in Command            1    PSDT is 11b. A transfer is above 1 MiB. A
                                                 firmware fetch needs more than 256 PRP
                                                 list entries.
   04h  Data Transfer Error                 0    A host data read or write answered SLVERR
                                                 or DECERR. A transfer was aborted. A
                                                 descriptor read failed.
   06h  Internal Error                      0    The data buffer answered SLVERR or DECERR.
   08h  Command Aborted due to SQ Deletion  0    The SQE of a hardware command reached the
                                                 parser after its SQ began deletion.
   0Bh  Invalid Namespace or Format         1    NSID is 0, above 32 or inactive.
   0Dh  Invalid SGL Segment Descriptor      1    A segment descriptor has a bad address or
                                                 length, is missing at the end of a
                                                 Segment, or appears among data
                                                 descriptors.
   0Eh  Invalid Number of SGL Descriptors   1    More than 256 data descriptors or 256
                                                 segments.
   0Fh  Data SGL Length Invalid             1    The data descriptors describe less than
                                                 the command's data.
   11h  SGL Descriptor Type Invalid         1    Unknown type or subtype, or a Bit Bucket
                                                 on a Write.
   13h  PRP Offset Invalid                  1    A PRP check above fails.
   1Eh  SGL Data Block Granularity Invalid  1    A Data Block address, or a Data Block or
                                                 Bit Bucket length, is not a dword
                                                 multiple.
   80h  LBA Out of Range                    1    SLBA + NLB + 1 > NSZE.
   ===  ==================================  ===  ==========================================

A back-end command response carries no DNR, so its status reaches the CQE
with DNR 0. EvtFetchError carries the SC alone, and firmware chooses DNR when
it completes the command.

The first error recorded for a command is the one its CQE carries. A back-end
command response or a firmware completion is copied into the CQE, with its SCT
and SC, only when no error is recorded. A firmware completion with an error
status also carries DNR, M and CRD as written. When one transfer sees several
kinds of error, which one its transfer response reports is free.

A CQE carries DW0 (as firmware wrote it for a routed command, 0 otherwise),
DW1 = 0, SQHD (the SQ head when the CQE is built), SQID, CID, the phase tag
and the status.

Host memory port
----------------

.. table::

   =======  =======  ===================================  ============================================
   Channel  ID       Use                                  Order
   =======  =======  ===================================  ============================================
   AR/R     0 to 63  Data reads, one per reassembly slot  Any, R beats of different IDs may interleave
   AR/R     64       SQE reads                            In order
   AR/R     65       PRP list and SGL segment reads       In order
   AW/W/B   0 to 63  Data writes                          Any
   AW/W/B   64       CQE writes                           In order
   =======  =======  ===================================  ============================================

* All requests have AxSIZE 5 (32-byte beats), AxBURST INCR, AxCACHE 0 and
  AxPROT 0.
* A read is at most 512 bytes (16 beats) and stays inside one 4 KiB page.
* An SQE read covers n SQEs (1 to 8) from the queue base plus 64 times the
  fetch pointer, ARLEN = 2n - 1, and does not pass the queue end or a 4 KiB
  boundary.
* A descriptor read starts at the list or segment address (a qword multiple,
  not aligned down) and ends at or before the next 512-byte boundary.
* A data request stays inside one 512-byte-aligned block of host addresses.
  Its address is aligned down to 32 bytes and it covers whole beats up to the
  beat holding its last byte. Reads discard the bytes outside the request.
  Write strobes mark the bytes of the request and no others.
* A data read ID is reused only after all beats of its previous read have
  arrived, and a data write ID only after its B.
* A CQE write has AWADDR = CQ base + 16 x tail and AWLEN 0, and its strobes
  cover the 16 bytes of the entry.
* AR is round robin among SQE, descriptor and data reads. AW is round robin
  between data and CQE writes, and W follows AW order one burst at a time. A
  data write's AW is issued only when its whole payload is in the block.
* A response of SLVERR or DECERR (RESP bit 1 set) on any beat is an error.

The walker cuts a transfer into segments that stay inside one 4 KiB host page
and one PRP page or SGL descriptor. The DMA cuts a segment into requests that
end at the segment end, at a 512-byte host block boundary or at a 4 KiB data
buffer boundary, whichever comes first. For example, a 4 KiB Read whose PRP1
has offset 0x004 and whose buffer address is 4 KiB aligned is written as
requests of 508 bytes, seven of 512 bytes and one of 4 bytes. A Bit Bucket
range produces no request on either port.

Two rules hold at this port however the host reorders:

* A CQE is written only after the B of each data write of its command has
  arrived, and after the command response or firmware completion.
* An MSI-X request is made only after the B, with OKAY, of each CQE it covers.

Data buffer port
----------------

* Reads and writes use ID 0, and the buffer returns R data and B responses in
  issue order.
* Bursts have AxSIZE 5 and INCR, start at the request's buffer address aligned
  down to 32 bytes and do not cross a 4 KiB buffer boundary. A burst is at
  most 17 beats, when 512 bytes start inside a beat.
* Reads fetch whole beats and discard bytes outside the request. At most eight
  reads are outstanding.
* Write strobes mark the request's bytes and no others. At most 16 writes are
  outstanding.
* SLVERR or DECERR on a read beat or a B makes the transfer status a buffer
  error. Data of a failed read does not reach the host, and data of a failed
  host read does not reach the buffer.

MSI-X port
----------

``msix_valid_o`` with ``msix_vector_o`` is a request for one interrupt on that
vector. It stays valid with a stable vector until ``msix_ready_i``. The PCIe
controller owns the MSI-X table, masking and pending bits, and the block does
not see a mask. Only CQs created with interrupts enabled raise requests, on
the vector given at creation.

Each vector counts the CQEs whose B has arrived with OKAY. CQEs of a halted CQ
are not counted. A request is made when the count is above THR, or when the
count is above 0 and the vector's timer has run TIME units of 100 us (48,000
cycles, from a prescaler shared by all vectors, so the first unit may be
short), or when the count is above 0 and CD is set or the vector is 0.
TIME = 0 lets each credited CQE raise a request. The count and the timer are
cleared at the handshake, and all CQEs credited before the handshake are
covered by that request. The timer runs only while the count is above 0, so
it starts at the first CQE credited after the handshake (or in the handshake
cycle), not at the handshake itself. A vector that has not been written since
``rst_ni`` has THR 0, TIME 0 and CD clear.

We check THR, CD, TIME = 0 and vector 0 when a credit is counted. The count,
timer start and settings of vectors 1 to 128 are kept in one table with a
single read port. Vector 0 has no entry, because each of its credits raises a
request. The port is given, in this order, to the entry of an arriving credit,
to the entry of a FwVectorCtrl write that waits, and to a timer scan that
visits one vector per read, so that vectors 1 to 128 are each checked once in
a round of 128 reads. A read made for a credit or a setting checks the timer
of its own vector as well. Vectors that are due are served in round robin, one
request at a time.

A FwVectorCtrl write is used by every credit that arrives in the cycle of the
write or later, and by every timer check from the next cycle on. The credit
port has no ready and takes a credit in every cycle, so a write waits for a
cycle without a credit on vectors 1 to 128 to be entered in the table. When a
second write arrives while the first still waits, the first takes the port
from the credit of that cycle. A credit on vectors 1 to 128 that arrives in
the same cycle as a FwVectorCtrl write may therefore raise a request at once,
whatever its vector's count and timer.

.. table::

   =======  =====  ==========================================================
   Bound    Value  Rule
   =======  =====  ==========================================================
   T_timer  131    A vector's request is valid at most T_timer + N cycles
                   after the first cycle in which its timer has run TIME
                   units, where N is the number of credits on vectors 1 to
                   128 and of FwVectorCtrl writes that arrive in that time,
                   plus one if an earlier write still waits for the table,
                   if no other vector is due or requesting in that time.
                   Otherwise the vectors ahead of it in the round robin go
                   first.
   T_due    8      A vector made due by a credit (count above THR, CD set,
                   TIME = 0 or vector 0) has its request valid within T_due
                   cycles in which no other request is valid on the port.
                   One made due by a FwVectorCtrl write takes at most
                   T_timer + T_due such cycles.
   =======  =====  ==========================================================

The prescaler starts at the release of ``rst_ni`` and again at the
reinitialization that ends a drain, and ticks every 48,000 cycles from there.
A tick may fall one cycle either side of that count.

T_timer is one scan round of 128 cycles, because the scan may have checked the
vector in the cycle before expiry, and 3 cycles through the due flag, the
round-robin picker and the request register. Each credit on vectors 1 to 128
and each FwVectorCtrl write can take one read from the scan, which gives N.
The coalescer does not bound N, because credits may arrive in every cycle.

Back-end port
-------------

.. table::

   =================  =============  ========================  ======================================
   Channel            Direction      Valid, ready              Fields
   =================  =============  ========================  ======================================
   Command request    to back end    ``be_req_o.cmd_valid``,   ``cmd``: tag (10), opcode (8), NSID
                                     ``be_rsp_i.cmd_ready``    (32), SLBA (64), NLB (16, 0's based),
                                                               FUA, 4 KiB LBAs
   Transfer request   from back end  ``be_rsp_i.xreq_valid``,  ``xreq``: tag, byte offset in the
                                     ``be_req_o.xreq_ready``   command's data (20), byte length (21),
                                                               data buffer byte address (32)
   Transfer response  to back end    ``be_req_o.xrsp_valid``,  ``xrsp``: tag, transfer status (2)
                                     ``be_rsp_i.xrsp_ready``
   Command response   from back end  ``be_rsp_i.crsp_valid``,  ``crsp``: tag, SCT (3), SC (8)
                                     ``be_req_o.crsp_ready``
   Abort all          to back end    ``be_req_o.abort_all``    Level, high while a controller disable
                                                               drains
   =================  =============  ========================  ======================================

The tag is the context index. Opcode 02h (Read) moves data to the host, 01h
(Write) from the host, and 00h (Flush) moves none. A Flush carries SQE dwords
10 to 12 in SLBA, NLB and FUA, and they mean nothing. A command's data length
is (NLB + 1) x 512 bytes, or x 4096 bytes with 4 KiB LBAs. A transfer's
direction is its command's. A transfer response with status OK means that all
writes of that transfer have been acknowledged at their destination, by the
host for a Read and by the buffer for a Write. The back end may then free its
buffer. A transfer response of any other status, aborted included, also comes
only after the B of every host write issued for that transfer. The transfer responses of one tag come back in the order of its
transfer requests, because a response names only the tag. Responses of
different tags come back in any order.

Routed commands and command requests keep no order between them, even within
one SQ, because a routed command goes to the routed-command FIFO without
waiting for the hardware commands parsed before it to reach the back end.

Rules the back end must follow:

* Transfer requests of a tag come only between its command request and its
  command response.
* Transfers of one tag start at offset 0 and follow each other without gap or
  overlap, each starting where the previous one ended, and end within the
  command's data length. Tags interleave freely and commands complete in any
  order.
* Offsets, lengths and buffer addresses are dword multiples, and lengths are
  not 0.
* At most 255 transfers of one tag are open, counted from the request to its
  response.
* The command response comes only after the transfer responses of all
  transfers of that tag.
* While ``abort_all`` is high the back end starts no new work, and it still
  sends the command response of each command it accepted. A command request
  that was offered when ``abort_all`` rose stays offered and must be taken.
* The back end moves the data of the commands it holds without waiting for
  later command requests. A command with a PRP list or SGL can wait for
  descriptor pool space, which earlier commands free only once their command
  response has arrived and no transfer of theirs is open.

What the block does when a rule is broken:

* A transfer request with a zero length or an offset, length or address that
  is not a dword multiple is answered as aborted and raises EvtBackendBreach.
* A transfer request for a tag whose descriptors are not ready is answered as
  aborted and raises EvtDescNotReady.
* A transfer request that is out of order or past the data length, arrives
  after the command response or before the command request, or would be the
  256th open one, is answered as aborted and raises EvtBackendBreach.
* A refused transfer does not change the command, which completes with the
  status of its command response.
* A command response for a tag without a command at the back end, or a second
  one, is ignored.
* A command response that arrives while transfers are open is kept, and the
  CQE waits until the last of them has been answered.

The descriptor check comes after the zero-length and dword checks and ahead of
the order, length, command-response and open-count checks. A request that
names a tag not yet sent to the back end therefore raises EvtDescNotReady
while the tag's descriptors are not ready, and EvtBackendBreach once they are.
A hardware command is sent to the back end only with its descriptors ready, so
only a request that comes before its command request can raise
EvtDescNotReady. A firmware transfer refused for the same reason raises
EvtXferDone with status 3 instead.

Transfer requests that arrive while ``abort_all`` is high are answered as
aborted without an event. A transfer refused by any rule above, or answered
as aborted during a disable, is answered only after the answers of every
transfer the block took before it have been queued. The back end therefore
receives the transfer responses of one tag in the order of its requests,
and firmware receives the EvtXferDone of a refused transfer after those of
the transfers taken before it. The order between a transfer response and an
EvtXferDone is free.

A transfer of the back end is open from the handshake of its request to the
handshake of its response. A request taken before the command response of its
tag is checked before that response, and the block does not take a command
response while a transfer request of the same tag is offered. A command
response sent ahead of the transfer responses of its tag is therefore kept,
and the CQE write of the command starts only after the handshake of its last
transfer response.

Transfer service
~~~~~~~~~~~~~~~~

The block serves transfers in the order it takes them. Back-end and firmware
transfer requests meet at the dispatcher's intake, which takes them round
robin. From there every transfer follows one path: a hold register, the
dispatcher's pending queue, the walker's queue, the walk, the walker's segment
register and the segment register of the DMA of its direction. The walker
handles one transfer at a time for both directions. Nothing on this path picks
among tags, so a transfer waits for every transfer taken before it, and a
short command gets no share of the path ahead of a long one. How long a
4 KiB Read waits behind a 1 MiB Read is therefore decided first by the order
in which the back end offers their transfers.

Once a transfer is offered, its wait is bounded. At most 16 older transfers
can be in the block ahead of it:

.. table::

   ==========================================  =========
   Stage                                       Transfers
   ==========================================  =========
   Dispatcher hold register                    1
   Dispatcher pending queue                    8
   Walker queue (intake register and FIFOs)    4
   Walk                                        1
   Walker segment register                     1
   DMA segment register                        1
   ==========================================  =========

Behind the device-to-host segment register, at most 148 beats of older data
are still to be written to the host: eight staging slots and the request
register of 16 beats each, and four beats read ahead of W.

The path serves one transfer every ``C`` cycles, where ``C`` is the larger of
S / 32 beats on host W at one beat per cycle and 12 cycles of walk (four
states and an 8-cycle descriptor pool read), for transfers of S bytes that
each stay in one PRP page. The context update pipeline takes a dispatcher
event at least every third cycle and each transfer needs two, so it does not
set ``C``.

``W_hol`` is the time from the first cycle a Read transfer X is offered to the
first cycle its transfer response is valid, less the same time for X with the
block otherwise idle. For a 4 KiB Read's transfer X behind one 1 MiB Read,

   ``W_hol`` <= 16 x ``C`` + 148 + 16 cycles,

where the last 16 cycles let X's response pass the older responses in the
dispatcher's two answer queues of four entries each. The bound holds under
these conditions:

* Host memory and the data buffer answer in the next cycle at full rate, and
  the back end takes transfer responses at once.
* Both commands use PRP, and every transfer of the 1 MiB Read has S bytes, a
  multiple of 32, with 32-byte-aligned host and buffer addresses.
* No firmware transfer, Write transfer or descriptor fetch runs meanwhile.

.. table::

   =========================================  ========  =======  ============
   Back-end order                             S         ``C``    ``W_hol``
   =========================================  ========  =======  ============
   Open tags in turn, one transfer each       64 B      12       356 cycles
   Open tags in turn, one transfer each       512 B     16       420 cycles
   Open tags in turn, one transfer each       4 KiB     128      2,212 cycles
   All 1 MiB transfers before the 4 KiB one   512 B     16       not bounded
                                                                 by the block
   =========================================  ========  =======  ============

When the back end takes open tags in turn, X is offered as soon as the 1 MiB
transfer being offered at that moment is taken, which is at most ``C`` cycles
later. When it sends every 1 MiB transfer first, X is offered only after the
block has taken 2,048 transfers of 512 bytes, so it waits at least
2,032 x 16 = 32,512 cycles, and the wait is the back end's to bound.

Transfer intake rate
~~~~~~~~~~~~~~~~~~~~

For transfers of a few bytes the walk, not the data, sets how often the block
takes a transfer request. The walker handles one transfer at a time, and the
time a transfer spends in the walk depends on where its data pointer lies. A
transfer that stays in one host page and one descriptor takes these cycles:

.. table::

   ============================  ==========================================  ======
   Data of the transfer          Walk states                                 Cycles
   ============================  ==========================================  ======
   PRP1, or PRP2 of two pages    start, page, size, emit                     4
   PRP list entry                start, page, pool read (8), size, emit      12
   SGL data block in the SQE     start, address (2), size, emit              5
   SGL segment, offset 0         start, cursor, descriptor request, pool     15
                                 read (8), address (2), size, emit
   SGL segment, later transfer   start, cursor, cursor read (2), descriptor  17
                                 request, pool read (8), address (2), size,
                                 emit
   ============================  ==========================================  ======

The pool read is the pipeline of the descriptor pool: request register, chunk
map read (2), translation queue, pool RAM read (2) and response register. It
takes longer while list data from the host is written into the pool, because
fill writes win the pool port. A transfer that goes on into a further host
page or descriptor adds the states from page (PRP) or descriptor request (SGL)
onwards: 3 cycles for PRP2 of a two-page command, 11 for a PRP list entry,
13 for an SGL descriptor and 2 for a host page inside one SGL descriptor.

The dispatcher's hold register, its context events and the walker's field read
keep up with a walk of 4 cycles while no other unit uses the context table,
so the intake interval equals the walk time when the back end offers
transfers of enough tags. For data in PRP1 the block then takes a transfer
every 4 cycles, with host memory, data buffer and back end answering in the
next cycle. Under other context traffic the update pipeline takes a dispatcher
event at least every third cycle, and every transfer needs two events, so the
interval for these transfers can grow to 6 cycles.

The block answers a transfer only after its data has moved and every write is
acknowledged. A back end that keeps at most K transfers of one tag open and
offers a single tag therefore gets K transfers per round trip (request
handshake to response handshake), whatever the walk takes.

Firmware procedures
-------------------

Bring-up
   After ``rst_ni`` firmware loads the namespace table, the arbitration
   weights and the vector settings, has the back end discard everything from
   before the reset, and writes FwCtrl with the tags-clear bit set. The host
   then writes AQA, ASQ and ACQ and sets CC.EN. The block creates the admin CQ
   (vector 0, interrupts on) and the admin SQ with a burst of eight, and sets
   CSTS.RDY.

Queue create
   Firmware writes FwQueueBaseLo, FwQueueBaseHi and FwQueueCfg and then
   FwQueueCmd with the operation and QID. The base is page aligned and the
   queue is physically contiguous. A CQ is created before any SQ that names
   it. The B of the FwQueueCmd write returns once the queue state has taken
   the command. Creating a queue that exists is not checked and must not be
   done.

Queue delete
   Delete SQ stops its fetching at once and completes with EvtSqDeleted once
   all commands of the SQ have their CQEs acknowledged. Delete CQ takes effect
   at once and raises EvtCqDeleted, and firmware issues it only after all SQs
   on that CQ are deleted. After a Delete SQ the next queue command waits 32
   cycles. A lookup of an SQ being deleted answers empty, so only reads sized
   before the delete still go to the host, within the bounds ``N_delete`` and
   ``K_delete`` (SQE reads after a delete or halt). Every SQE read counts
   among the SQ's commands from its sizing, so no SQE read of the SQ starts
   at the host port once EvtSqDeleted is raised, until the SQ is created
   again.

SQ resume
   After EvtSqeFetchError firmware either sets CSTS.CFS or writes Resume SQ.
   The resume takes effect once all reads of that SQ issued before the halt
   have returned, and then the SQ refetches from its head and EvtSqResumed is
   raised. A resume of an SQ that is being deleted is ignored.

   The halt writes the failed read's first slot, which is the head, into the
   fetch pointer and marks the SQ halted. Two rules of the queue state keep
   the pointer there until the resume:

   * A lookup of a halted SQ answers empty, so a grant sized after the halt
     reads nothing.
   * A fetch advance that reaches the queue state after the halt of its SQ
     is dropped. It belongs to a read sized before the halt whose AR the
     host port took only after the fetcher took the failed read's last
     beat, which a held AR can delay without limit.

   Reads of the SQ sized before the halt can still start at the host port,
   even after the Resume SQ write, within the bounds ``N_halt`` and
   ``K_halt`` (SQE reads after a delete or halt). They continue past the
   failed read and their data is dropped. No SQE read of the SQ starts at
   the failed read's first slot from the first error beat of that read until
   Resume SQ is written, so the refetch is the first read there.

Routed commands
   On ``fw_irq_o`` or FwIrqStatus bit 1, firmware reads FwRcmdHeader and the
   16 FwRcmdSqe dwords and then writes FwRcmdPop. The tag names the command's
   context until firmware completes it. Firmware must empty the FIFO without
   waiting on I/O progress, because a full FIFO stalls the parser.

Descriptor fetch
   Before any transfer of a routed command, firmware writes FwFetchLength with
   the command's data length and FwFetchCtrl with the tag and direction, once
   per command. The answer is EvtFetchDone, or EvtFetchError with the status
   code, in which case firmware completes the command with that status. A
   fetch is in flight from its FwFetchCtrl write until the block has answered
   it. A FwFetchCtrl written after the command's FwCplCtrl names no command,
   and its outcome is not specified.

Firmware transfer
   Firmware writes FwXferOffset, FwXferLength and FwXferBuffer and then
   FwXferCtrl with the tag and direction. The same rules as for back-end
   transfers hold, except that the block does not bound a routed command's
   transfers by a data length, because its SQE gives none. Firmware must keep
   them inside the length it asked the descriptor fetch to cover. The answer is
   EvtXferDone with the transfer status. A refused transfer answers status 3
   and does not change the command. The EvtXferDone of a transfer, whatever
   its status, is pushed only after the B of every host write issued for
   that transfer, so a FwEvtData or FwEvtTake read that returns it is taken
   after those B handshakes.

Firmware completion
   Firmware writes FwCplDw0 and then FwCplCtrl with the tag and status. The
   CQE is written once all firmware transfers of the tag have been answered
   and no descriptor fetch of the tag is in flight. Firmware need not wait for
   EvtFetchDone or EvtFetchError before FwCplCtrl. When it does not, the CQE
   is held until the fetch has answered, and the order of the CQE and that
   event is free. The tag is freed for a new command only after that CQE. A
   completion for a tag that is not a routed command, or a second one, is
   ignored.

Disable and drain acknowledge
   On EvtDisable firmware stops the back end (``abort_all`` is already high),
   waits for the command responses of all commands the back end accepted
   and for the EvtXferDone of every firmware transfer it sent, drops its
   routed commands without completing them, and then writes FwCtrl with bit
   8 set. An acknowledge written before EvtDisable is lost.
   EvtDrainDone follows, and CSTS.RDY falls.

Controller status
   Firmware sets CSTS.CFS after a fatal error it cannot recover and reports
   shutdown progress in CSTS.SHST after EvtShutdown, both through FwCtrl. The
   block does nothing else on a shutdown request.

SQ arbitration
--------------

The arbiter grants one SQ at a time, and each grant becomes one SQE read on
host ID 64, so the order of those reads is the grant order. An SQ is eligible
when it holds posted SQEs that have not been fetched, is neither halted nor
being deleted, its CQ has a slot that no grant has reserved, and its pool has
a free context, a free staging slot and a free SQE read slot. The admin SQ has
a pool of its own, and so does the urgent class in weighted round robin. All
other SQs share the normal pool. In round robin the urgent pool serves the I/O
SQs whenever the normal pool has no room, so all contexts except the admin
reserve can hold I/O commands.

CC.AMS selects one of two modes:

* Round robin. The admin SQ and all I/O SQs form one class.
* Weighted round robin. The admin SQ is served first, then urgent SQs, and
  both are strict. The high, medium and low classes take turns after them in
  that order, with HPW + 1, MPW + 1 and LPW + 1 grants per turn (FwArbWeights,
  used from the next grant).

The turns follow these rules:

* Inside a class SQs take turns by ascending QID, starting after the SQ that
  had the class's last grant.
* After reset and after a drain each class starts at its lowest QID and the
  turn at the high class.
* A class is empty when none of its SQs is eligible. The turn of an empty
  class is skipped and its remaining grants are lost. The next class in the
  order high, medium, low that is not empty starts a full turn. A turn is
  skipped only when a grant is picked from another weighted class, so while
  every weighted class is empty the turn stays.
* A granted SQ is not picked again until its fetch pointer has moved. While
  every eligible SQ of the class to be served waits for this, the arbiter
  waits too, so the class keeps its turn however few SQs it has.
* Admin and urgent grants neither count toward a turn nor move it. Grants
  picked before an admin or urgent SQ became eligible still go first. There
  are at most three, namely the read being sized, one grant waiting for the
  fetcher and one in the pick pipeline. At the host port, at most four SQE
  reads of other SQs start between the SQ's tail doorbell handshake and its
  own SQE read (see below).
* The high, medium and low classes share the normal pool. When it has no
  free context, staging slot or read slot, all three are empty at once and
  the turn stays where it was until the pool has room again.

The four reads are counted from cycle 0, the cycle of the doorbell's write
handshake, while the register target has no other access to serve, the SQ is
eligible from its doorbell on and no other admin or urgent SQ is eligible.

* The doorbell reaches the queue state in cycle 2 and the ready vector in
  cycle 5. The five pick stages hand the SQ to the grant check in cycle 10,
  so only grants loaded up to cycle 9 go ahead of it.
* A load restarts the pick pipeline, so loads are at least 6 cycles apart
  and at most two fall in cycles 0 to 9.
* At cycle 0 one more grant can wait in the grant register, and two reads
  that have not started can wait, one in the fetcher and one in the skid
  entry of the AR register slice.
* These five cannot all be reads. With both reads waiting, the fetcher hands
  its read to the slice in cycle 1 at the earliest and takes the waiting
  grant in cycle 2. It offers that grant's read in cycle 8 and takes the next
  grant in cycle 9, so the second load comes in cycle 10 or later.

A read fetches 2^burst SQEs (FwQueueCfg bits 18:16, capped at eight), or
fewer when one of these is smaller: the SQEs posted and not yet fetched, the
slots left before the queue end or the 4 KiB page end, the free contexts or
staging slots of the SQ's pool, and the CQ slots not yet reserved. A CQ of E
entries has E - 1 slots to reserve. A slot is reserved for each SQE at its
grant and freed when the host releases the CQE's slot with a CQ head doorbell.
The unused part of a cut read is freed when the read is sized.

Shares
~~~~~~

The shares below follow from the rules above. They hold over a window of
consecutive SQE reads in which every SQ that has SQEs posted keeps at least
one SQE posted and not yet fetched, and every CQ keeps at least eight slots
that are neither reserved nor holding an unreleased CQE. K is the number of SQs
with SQEs posted in the class (or in round robin, in the whole block), N is the
number of reads in the window counted in that class (or block), and W is the
0's based weight.

.. table::

   ========================  ==================================================================
   Quantity                  Rule
   ========================  ==================================================================
   Order, weighted classes   Exactly the turn order. Each class that is not empty gets W + 1
                             consecutive reads, then the next one in the order. Only the
                             turns at the ends of the window can be shorter.
   Reads of a class          Over N consecutive reads of the weighted classes, class c gets
                             N x (W_c + 1) / P reads, where P is the sum of W + 1 over the
                             classes that are not empty, with an error of less than W_c + 1
                             reads.
   Reads of one SQ           Over N consecutive reads of its class, or of the block in round
                             robin, each of the K SQs gets the floor or the ceiling of N / K.
   SQEs                      A read that nothing cuts fetches 2^burst SQEs. If no read in the
                             window is cut and all SQs of a class share one burst, the class's
                             SQEs are its reads times 2^burst, so its SQE share carries the
                             same error scaled by 2^burst.
   ========================  ==================================================================

Queue status flags
------------------

The SQ non-empty flags and the CQ credit flags are written by the events that
change the pointers and credits they stand for. The rules below hold at the
internal ports of the queue state and the arbiter and are what the unit
testbenches check. Cycle n is the cycle in which an input is valid at the
unit. A change is visible from the first cycle in which the output shows it.

The queue state takes a doorbell, a fetch advance, a head advance and a halt
at most every other cycle each, as the register target and the fetcher send
them.

.. table::

   =========================  ====================  ==============================================
   Rule                       Value                 Derivation
   =========================  ====================  ==============================================
   Pointer write to its       0 cycles              The stage that writes a tail or fetch pointer
   non-empty flag                                   writes the flag at the same clock edge, with
                                                    the other pointer's write of that cycle
                                                    forwarded.
   Non-empty flag to the      0 cycles              The ready vector is an AND of flops (valid,
   ready vector                                     not halted, not being deleted, enabled, not
                                                    stopping, non-empty).
   Tail doorbell to ready     visible in n + 3      Queue select in n, ring distances in n + 1,
                                                    compare and write in n + 2.
   Fetch advance to ready     visible in n + 2      The fetch stage reads in n and writes in
                                                    n + 1.
   Halt to ready              visible in n + 2,     A halt that meets a fetch advance waits one
                              or n + 3              cycle behind it.
   SQ create, delete,         visible 1 cycle       A command is applied in the cycle after its
   resume                     after it takes        handshake unless a lookup or the event queue
                              effect                holds it. A resume takes effect when every
                                                    read issued before the halt has returned.
   Arbiter settle after a     1 cycle               The fetcher sends the fetch advance in the
   grant                                            cycle in which it takes grants again. The
                                                    arbiter masks the SQ from the next cycle, for
                                                    the fetch stage (1) plus the flag (0) and the
                                                    ready vector (0).
   CQ head event              valid in n + 3 for a  Written by the doorbell's compare-and-write
                              doorbell in n         stage and registered once.
   CQ create and delete, SQ   valid 1 cycle after   Registered once.
   create events              the command is
                              applied
   CQ credit and credit flag  written in the cycle  A size or drop return finds its CQ in one
                              of a grant or a head  cycle, so it is written in n + 1, or n + 2
                              event, n + 1 for a    when a size return arrives in the same cycle.
                              return
   SQ credit flag             at most 130 cycles    One changed CQ is broadcast per cycle in
                              after its CQ flag     round-robin order, so at most 128 others go
                                                    first, and the broadcast is registered once.
                                                    A CQ head doorbell therefore reaches the SQ
                                                    flags at most 134 cycles after it enters the
                                                    queue state. An SQ create loads its flag at
                                                    once.
   SQ head read (SQHD)        answer in n + 1       Registered, counting every head advance
                                                    written up to and including cycle n. A head
                                                    advance is written in the cycle after it
                                                    arrives, or a cycle later when it meets a
                                                    fetch advance, whose stage shares the SQ
                                                    size read.
   Issued CQ tail read        asked in n, used in   The doorbell check asks in its queue select
                              n + 1                 cycle.
   =========================  ====================  ==============================================

At the ports, a CQ head doorbell that returns the only credit an SQ lacks is
followed by that SQ's SQE read within 387 cycles, from the write handshake to
the AR handshake, when no other SQ is eligible. We derive the figure from the
urgent SQE target of 256 cycles, which runs from a tail doorbell handshake to
the AR handshake and so covers the register target, the 3 cycles from the
tail doorbell to the ready vector, and the arbiter and fetcher path to the AR
with up to three grants ahead. The head doorbell takes the same register
target path and then at most 134 cycles to the SQ flag, which the arbiter
reads like the ready vector, so the bound is 256 - 3 + 134 = 387. When other
SQs are eligible, every grant picked ahead of the SQ adds a fetcher turn.

When many CQs regain credit together, each SQ's SQE read follows the head
doorbell of its own CQ within 1,038 cycles, from the write handshake to the
AR handshake. This bound holds under these conditions:

* Round robin, or every I/O SQ in one weighted class.
* 128 I/O SQs, each with a CQ of its own and at most one SQE to fetch, and
  no other SQE posted in the meantime, admin SQEs included.
* Each register access starts after the previous one is answered.
* SQE reads are the only host reads, and the host takes every AR at once.
* The normal pool keeps a free context and a free staging slot.
* The host answers an SQE read with its last R beat within R = 27 cycles of
  its AR handshake.

.. table::

   ===================  ===========  ============================================================
   Term                 Cycles       Derivation
   ===================  ===========  ============================================================
   Register target      2            The target, idle by the access rule above, starts the
                                     write in the cycle after the handshake and hands the
                                     doorbell to the queue state in the next.
   Queue state to the   134          Head event in n + 3 with the credit written in the same
   SQ flag                           cycle, then at most 130 cycles while up to 128 other CQs
                                     are broadcast first.
   SQ flag to the       6            Five pick stages (eligible set, class, group, combine,
   fetcher                           candidate lookups) and the grant register. If the fetcher
                                     is busy when the flag rises, the grant it holds is one of
                                     those ahead and the wait is at most 7.
   Grants ahead         127 x 7      Every other SQ is granted at most once. The fetcher takes
                                     a grant every 7 cycles (handshake, SQ lookup, two cycles to
                                     the queue state's answer, sizing, decision, AR). The pick
                                     pipeline refills within 6 cycles of a load, so the next
                                     grant is waiting when the fetcher is free.
   Own SQE read         7            Six cycles in the fetcher and one in the AR register slice
                                     of the host port.
   Total                1,038        2 + 134 + 6 + 127 x 7 + 7
   ===================  ===========  ============================================================

The host latency is not a term as long as R is at most 27 cycles. It enters
only through the SQE read slots, of which the normal pool may hold six,
counting the grant in the fetcher. Because the fetcher issues reads at least
7 cycles apart and a read leaves its slot 2 cycles after its last R beat at
the port (the R register slice and the fetcher), no more than four reads are
open while the fetcher holds a grant, so no grant waits for a slot. With a
longer R a grant can wait for a read to return, and no figure is given.

The admin SQ takes no CQ credit and the admin CQ keeps none. Reinit clears
every flag, credit and copy in the cycle of the pulse, and an event
registered in the cycle before the pulse is not sent.

Completion engine
-----------------

The completion engine takes CQ creates, CQ deletes and CQ head doorbell
events from the queue state as one-cycle events without a ready, and it
answers the doorbell check's read of the issued CQ tail. It asks the queue
state for a CQ's base, vector and IEN and for an SQ head. The rules below hold
at these internal ports and are what the unit testbench checks. Cycle t is the
cycle in which an event or a request is valid at the engine, or the cycle in
which the engine issues a CQE, that is, gives it its slot and moves the tail.

Each CQ has a room flag, set while the slot after the issued tail is free by
the last head doorbell event, or while the CQ is halted or deleted. A CQE is
issued in cycle t only while the flag of its CQ is set in cycle t, so the slot
after its own is free by the head as it stood at the start of cycle t. A head
event of cycle t counts from cycle t + 1. When the flag is clear the CQE is
held at the head of its CQ's list and other CQs go on. Two CQEs of one CQ are
issued at least two cycles apart. A halted or deleted CQ
drains its list without a slot and without a CQE write.

.. table::

   ======================  =====================  ===============================================
   Rule                    Value                  Derivation
   ======================  =====================  ===============================================
   Room flag after a CQE   1 cycle                Each of these writes its table and the flag of
   issue, head doorbell                           its CQ at the end of cycle t, so the flag shows
   event, create, delete                          it from cycle t + 1. Writes that meet on one CQ
   or CQE write error                             are combined in the same cycle.
   Issued CQ tail read     answer in cycle t + 1  The CQ number is registered in cycle t and the
                                                  tail table is read in cycle t + 1, so the answer
                                                  counts every CQE issued up to and including
                                                  cycle t.
   SQ head read (SQHD)     asked in cycle t + 1   The SQID comes from the entry RAM read started
                           for a CQE issued in t  one cycle before the issue. The queue state
                                                  answers in cycle t + 2 with the head after every
                                                  advance up to and including cycle t + 1.
   CQ lookup               answer in the second   Asked in cycle t and used in cycle t + 2. An
                           cycle after the        assertion checks that the answer is there.
                           request
   CQE done and credit     1 cycle after the B    The B handshake is registered once before it
                           handshake              reaches the context table and the coalescer.
                                                  At the block's host port this is 2 cycles
                                                  after the B handshake, because the host port
                                                  passes B through its register slice.
   Last CQE AW after a     starts no later than   The AW and W register loads only in a cycle
   stop                    the first cycle with   without stop, so a CQE loaded in the cycle
                           stop                   before raises the last new AW.
   Last CQE AW of a        starts no later than   The halted bit is set at the end of the B cycle
   halted CQ               1 cycle after the B    and drops the CQ's CQEs from the issue FIFO
                           that halts it, and 4   from then on. A CQE loaded in the B cycle raises
                           cycles after its       its AW in the next one. At the block's host
                           handshake at the       port the B handshake is cycle 0. The B
                           host port              register slice offers the B in cycle 1 and the
                                                  engine raises the AW in cycle 2. The AW round
                                                  robin may grant one data write first, so the
                                                  AW enters the AW register slice in cycle 3 and
                                                  is valid at the port in cycle 4. This holds
                                                  when the engine takes the B as the slice
                                                  offers it, the host takes every AW in the cycle
                                                  it is offered and the W order queue has room.
   ======================  =====================  ===============================================

Reinit deletes every CQ, sets every room flag and empties every list without
an event. The controller enable that follows creates the admin CQ with an
event like any other create.

Requests that meet
------------------

.. table::

   ==========================  ==============================================================
   Requests                    Outcome
   ==========================  ==============================================================
   Two doorbells to one queue  The target takes one write at a time, and each doorbell is
                               checked against the pointers left by the previous one.
   A read and a waiting        The read is taken and answered while the handoff waits. It
   handoff write               returns the handoff's register as written, and unit state as
                               it is in the cycle the read is taken, which may be before or
                               after the unit takes the request.
   A write and a waiting       The write is held at the port and taken after the handoff's B
   handoff write               handshake, so its B comes second. A CC.EN = 0 write starts the
                               drain only after the unit has taken the handoff.
   FwEvtTake and FwEvtPop      They are taken at least two cycles apart, so they remove two
                               events, in the order taken. When both wait, reads and writes
                               alternate.
   FwEvtTake and an event      An event pushed in the cycle in which the read is taken, or
   push                        later, is neither returned nor removed by it.
   FwEvtTake and FwEvtData     FwEvtData returns the head without removing it. A FwEvtData
                               read taken after a FwEvtTake read returns the next event.
   SQ tail doorbell and an     The fetcher sizes its read from the tail it reads two cycles
   SQE fetch of that SQ        after its lookup. A later doorbell leaves the SQ ready and a
                               later grant fetches it. When the doorbell's write and the fetch
                               advance's write meet on the SQ, in one cycle or in consecutive
                               cycles, the non-empty flag ends as a compare of the two new
                               pointers. The overrun check uses the head, which passes a slot
                               only when its SQE data has arrived.
   CQ head doorbell and a CQE  The head is checked against the tail of CQEs issued up to and
   write to that CQ            including the cycle in which the doorbell enters the queue
                               state. A CQE is written only into a slot that is free by the
                               head after all earlier doorbells.
   CQ head doorbell and a      A doorbell checked before the delete is applied is taken, and
   delete of that CQ           its head event reaches the completion engine and the CQ credit
                               after the delete event, so both ignore it. A create of the same
                               CQ comes at least one cycle after that head event.
   SQE read error and a grant  A grant sized after the cycle in which the fetcher takes the
   of the same SQ              first error beat reads nothing. A grant sized in that cycle or
                               earlier keeps its read, whose data is dropped like that of every
                               later read of the SQ. When the host port takes the grant's AR no
                               later than the fetcher takes the failed read's last beat, the
                               fetch advance is written before the halt. When it takes the AR
                               later, which a held AR delays without limit, the halt is written
                               first and the advance is dropped (SQ resume). Either way the
                               fetch pointer ends at the failed read's first slot.
   Two completions to one CQ   The completion pipeline serializes them. Their order in the CQ
                               is free, each takes a slot of its own, and the phase tag flips at
                               each wrap.
   Firmware and back end on    On a command at the back end, transfers from both are checked
   one tag                     against the same offset in the order the dispatcher takes them
                               (round robin between the two), so each must start where the
                               accepted one before it ended. A routed command never has a
                               command request, so a back-end transfer request for it is
                               refused as the Back-end port section gives. A back-end command
                               response for a routed command and a firmware completion for a
                               hardware command are ignored.
   Doorbell and queue command  Order free. A doorbell checked before a create sees no queue
   on one queue                and raises EvtDoorbellReg. A create resets the queue's
                               pointers to 0.
   Doorbell to an SQ being     Checked and applied as usual, but nothing is fetched. A
   deleted                     doorbell that meets the end of the deletion is applied or
                               raises EvtDoorbellReg, order free. One that the target serves
                               after its answer to the FwEvtData read that returned
                               EvtSqDeleted raises EvtDoorbellReg.
   Namespace or vector write   Order free. Each command or request decision uses the setting
   and commands in flight      it meets. A change of the route bit does not move a command
                               that was already routed.
   Disable and a doorbell      Doorbells are still checked and applied while the drain runs,
                               since CSTS.RDY is still 1, and nothing is fetched. The queue
                               state is cleared when RDY falls.
   Disable and a host or       No new request starts later than N_stop cycles after BVALID
   buffer request              of the CC write (see Controller disable). A request already
                               valid stays valid until taken. W beats of a taken AW are sent.
                               Later R data is dropped.
   Disable and a CQE write     A CQE write whose AW was taken completes. Pending completions
                               are dropped without CQE.
   Disable and a transfer      Queued and running transfers end as aborted, answered to the
                               back end or firmware. New transfer requests are answered as
                               aborted without an event.
   Disable and a firmware      A completion is taken and dropped. A transfer is answered
   request                     EvtXferDone with status 3. A fetch that needs list reads is
                               answered EvtFetchError with Data Transfer Error, and one that
                               needs none EvtFetchDone. A queue command is applied and
                               cleared when RDY falls.
   Disable and CC.EN = 1       A CC.EN = 1 written before RDY falls takes effect after RDY
                               falls.
   ==========================  ==============================================================

Controller disable
------------------

When the host writes CC.EN = 0 the block starts the drain and raises
EvtDisable. Cycle 0 below is the cycle in which BVALID of that write rises.
CC.EN reads 0 from cycle 0, and every unit sees the stop from cycle 1.
No routed command enters the routed-command FIFO after cycle 0. A routed
command that has not entered it by then is dropped and never reaches
firmware.

.. table::

   =========  =====  ==========================================================
   Bound      Value  Rule
   =========  =====  ==========================================================
   N_stop     2      No request starts at the host AR or AW channel, the data
                     buffer AR or AW channel, the back-end command channel or
                     the MSI-X port after cycle N_stop, except the requests
                     listed below that were already waiting inside the block.
   T_drain    82     Every CSTS read whose AR handshake comes T_drain cycles or
                     more after the last response owed returns RDY = 0.
   =========  =====  ==========================================================

A request starts when its valid rises, or when its valid stays high after
the handshake of the request before it. The requests that may still start
after cycle N_stop are those a unit offered by then and that the port had
not yet taken. They start only when the port takes the request ahead of
them, or, on host AW, when the W order queue has room:

* host AR, at most 4 (the AR skid register, and one each from the SQ
  fetcher, the descriptor prefetch and the host-to-device DMA),
* host AW, at most 3 (the AW skid register, and one each from the
  device-to-host DMA and the completion engine),
* none on the data buffer port, the back-end command channel and the MSI-X
  port, whose valids come straight from the unit that decided them.

The responses owed are the R beats and B responses of every request taken
at the host and buffer ports, the back end's command response for every
command it accepted, the MSI-X handshake of a request already raised, and
the firmware drain acknowledge, counted at BVALID of its FwCtrl write. We
count T_drain from the last of them, so back-end latency and firmware
reaction time are outside the bound. The bound assumes that the firmware
event queue has room for the results still owed to firmware. Every R beat
and B response is taken in the cycle it is offered from cycle 2 until
CSTS.RDY falls, so no response waits on another unit.

N_stop comes from the pipeline ahead of the ports. The recovery unit
registers the stop, so a request decided in cycle 0 is offered by its unit
in cycle 1. The host port passes AR and AW through a register slice, which
adds cycle 2. The data buffer port, the back-end command channel and the
MSI-X port have no slice, so their last new request starts in cycle 1.

T_drain is set by the longest path from a late response to the idle state
of every unit, which is a descriptor list read whose last beat is the last
response. Shorter paths (an SQE read, a CQE write B, a data read or write of
a firmware transfer, a buffer response, the drain acknowledge) end inside
it. A buffer R beat taken during the drain may wait in the device-to-host
skid, but the lane shift finishes its last job at most 8 cycles
(write_stage_slots) after the last beat, because skid entries and pending
jobs never add up to more than 8. The finished FIFO takes a new command only while it holds at most three,
so at most six results wait ahead of the last one. A result leaves the
result register after its context event (up to 2 cycles of round-robin wait
among three sources) and then either its field read at the dispatcher (up to
2 cycles among three clients) or its firmware event (up to 5 cycles among six
sources), so it stays there at most 9 cycles. A FwFetchCtrl write is taken
only after the prefetch has sent the fetch's own context event, so no such
event competes with the results once the drain acknowledge is written.

   ==============================================================  ======
   Step                                                            Cycles
   ==============================================================  ======
   R register slice of the host port                               1
   Stop count of the last beat                                     1
   Beat, row and finish stages, finished FIFO and result register  5
   of the descriptor prefetch
   Chain entry at a list page or segment end, turned into an end   4
   marker and passed to the fill stage again
   Up to six results ahead of it in the finished FIFO, the fill    54
   stages and the result register, up to 9 cycles each
   The result itself, up to 9 cycles                               9
   Its context event: three update stages, completion FIFO and     5
   completion engine intake
   Idle summary register of the recovery unit                      1
   Reinitialization cycle, then RDY = 0                            2
   Total                                                           82
   ==============================================================  ======

A CSTS read samples the register one cycle after its AR handshake, so the
bound holds with one cycle to spare.

The eight-cycle settling wait of the recovery unit after the stop ends long
before the drain acknowledge can arrive, because firmware must first read
EvtDisable through the register target. A CSTS read returns its data two
cycles after its AR handshake when the target is idle, so a host that polls
CSTS back to back sees RDY = 0 at most T_drain plus one poll period plus two
cycles after the last response.

After the drain the block is in its reset state, except that the register
target, the firmware window, the namespace table, the arbitration weights and
the vector settings keep their values, and the tags-clear rule of a reset does
not apply.

SQE reads after a delete or halt
--------------------------------

A Delete SQ and a failed SQE read both stop the fetching of an SQ, but a read
that the fetcher sized before the stop still goes to the host, and it can wait
at the host port behind other requests. We therefore bound these reads by
their number and by a start cycle that moves on with each cycle in which the
host holds an AR. A read starts as defined under Controller disable, and an
SQE read belongs to the SQ whose queue memory holds its address. ``H`` is the
number of cycles after cycle 0 and before the read starts in which ARVALID is
high and ARREADY is low, whatever the read.

.. table::

   ==========  =====  ==========================================================
   Bound       Value  Rule
   ==========  =====  ==========================================================
   N_delete    7      Cycle 0 is the cycle in which BVALID of the FwQueueCmd
                      write of a Delete SQ rises. Every SQE read of that SQ
                      that starts after cycle 0, until the SQ is created
                      again, starts no later than cycle N_delete + H.
   K_delete    2      At most K_delete SQE reads of that SQ start after cycle
                      0 until the SQ is created again.
   N_halt      5      Cycle 0 is the cycle of the R handshake of the last beat
                      of the failed read, the read that EvtSqeFetchError names.
                      When RREADY is low in the cycle after that handshake,
                      cycle 0 is instead the last cycle of that run of low
                      RREADY. Every SQE read of the SQ that starts after cycle
                      0 and before the refetch starts no later than cycle
                      N_halt + H. The refetch is the first SQE read of the SQ
                      at the failed read's first slot after cycle 0. When the
                      SQ is deleted instead of resumed, both halt rules run
                      until the SQ is created again.
   K_halt      2      At most K_halt SQE reads of the SQ start after cycle 0
                      and before the refetch.
   ==========  =====  ==========================================================

The reads that can start after cycle 0 are those sized before the stop
reached the fetcher and not yet offered to the host by cycle 0: at most one
in the skid entry of the AR register slice of the host port, and one in the
fetcher, which handles one grant at a time. A read that the fetcher hands to
the slice in cycle 0 is the fetcher's read, and it finds the skid entry
empty. None of these reads is at the failed read's first slot, because they
follow the failed read in the ring and the head does not pass that slot while
the SQ is halted.

A held AR delays a waiting read by at most one cycle per cycle counted in
``H``. The AR register slice refuses a request only in a cycle after one in
which the host held its output, and a read in the skid entry moves to the
port in the cycle after the host takes the read ahead of it. Without held
cycles the round robin among SQE, descriptor and data reads lets at most two
other reads go ahead of the fetcher's.

A delete stops the sizing through the lookup. The queue state takes the
command in the cycle before BVALID rises and applies it in cycle 0, so the SQ
shows as being deleted from cycle 1. A lookup reads that flag one cycle after
it is asked, so the last lookup that can find posted SQEs is asked in cycle
-1.

.. table::

   ======================  ======  ===============================================
   Term                    Cycles  Derivation
   ======================  ======  ===============================================
   Lookup answer           1       The lookup asked in cycle -1 is answered in
                                   cycle 1.
   Sizing and decision     2       Cycles 2 and 3.
   Fetcher AR              1       The fetcher's AR is valid from cycle 4.
   AR round robin          2       A descriptor read and a data read go first, in
                                   cycles 4 and 5, and the SQE read enters the AR
                                   register slice in cycle 6.
   AR register slice       1       The read is valid at the port in cycle 7.
   Total                   7       1 + 2 + 1 + 2 + 1
   ======================  ======  ===============================================

A halt stops the sizing through the fetcher's drop flag, which the fetcher
sets for the SQ at the end of the cycle in which it takes the first error beat
of the failed read. A grant sized from the next cycle on reads nothing. The
flag stays set for at least five cycles, and until every read of the SQ has
returned and no grant of it is in the fetcher or offered to it. By then the
halt has reached the queue state, so a grant taken after the flag clears
finds the SQ halted at its lookup.

The failed read's last beat reaches the fetcher through the R register slice
of the host port. When a beat of another read ahead of it is not taken, the
last beat waits in the skid entry and RREADY is low from the next cycle until
the slice moves on, which is why cycle 0 moves with that run. The fetcher
takes the last beat in cycle 1, and the first error beat no later.

.. table::

   ======================  ======  ===============================================
   Term                    Cycles  Derivation
   ======================  ======  ===============================================
   R register slice        1       The fetcher takes the last beat in cycle 1.
   Drop flag               1       A grant sized in cycle 1 does not yet see the
                                   flag, and its AR is valid from cycle 2.
   AR round robin          2       Two other reads go first, in cycles 2 and 3,
                                   and the SQE read enters the slice in cycle 4.
   AR register slice       1       The read is valid at the port in cycle 5.
   Total                   5       1 + 1 + 2 + 1
   ======================  ======  ===============================================

The halt bounds assume that the fetcher has room for the failed read's event
when the read's beats reach it. Its event queue holds four EvtSqeFetchError
events, and while it is full the fetcher takes no SQE read beat, which the
ports do not show. It has room while fewer than four other failed SQE reads
have an event that firmware has not yet removed with FwEvtPop.
