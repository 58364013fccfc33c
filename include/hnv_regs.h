/* Hualalai-NVMe register map for host and firmware software. */
#ifndef HNV_REGS_H
#define HNV_REGS_H

#include <stdint.h>

/* BAR0 controller registers */
#define HNV_REG_CAP               0x00000u
#define HNV_REG_VS                0x00008u
#define HNV_REG_INTMS             0x0000cu
#define HNV_REG_INTMC             0x00010u
#define HNV_REG_CC                0x00014u
#define HNV_REG_CSTS              0x0001cu
#define HNV_REG_NSSR              0x00020u
#define HNV_REG_AQA               0x00024u
#define HNV_REG_ASQ               0x00028u
#define HNV_REG_ACQ               0x00030u
#define HNV_REG_DOORBELL_BASE     0x01000u
#define HNV_BAR0_SIZE             0x04000u

/* Doorbells with CAP.DSTRD = 0 */
#define HNV_SQ_TAIL_DOORBELL(qid) (HNV_REG_DOORBELL_BASE + 8u * (uint32_t)(qid))
#define HNV_CQ_HEAD_DOORBELL(qid) (HNV_REG_DOORBELL_BASE + 8u * (uint32_t)(qid) + 4u)

/* CC fields */
#define HNV_CC_EN                 (1u << 0)
#define HNV_CC_CSS_SHIFT          4
#define HNV_CC_MPS_SHIFT          7
#define HNV_CC_AMS_SHIFT          11
#define HNV_CC_AMS_RR             0u
#define HNV_CC_AMS_WRR_URGENT     1u
#define HNV_CC_SHN_SHIFT          14
#define HNV_CC_IOSQES_SHIFT       16
#define HNV_CC_IOCQES_SHIFT       20

/* CSTS fields */
#define HNV_CSTS_RDY              (1u << 0)
#define HNV_CSTS_CFS              (1u << 1)
#define HNV_CSTS_SHST_SHIFT       2

/* AQA fields */
#define HNV_AQA_ASQS_SHIFT        0
#define HNV_AQA_ACQS_SHIFT        16

/* Firmware window, not reachable from the host */
#define HNV_FW_BASE               0x10000u
#define HNV_FW_EVT_COUNT          (HNV_FW_BASE + 0x000u)
#define HNV_FW_EVT_DATA           (HNV_FW_BASE + 0x004u)
#define HNV_FW_EVT_POP            (HNV_FW_BASE + 0x008u)
#define HNV_FW_IRQ_STATUS         (HNV_FW_BASE + 0x00cu)
#define HNV_FW_RCMD_COUNT         (HNV_FW_BASE + 0x010u)
#define HNV_FW_RCMD_HEADER        (HNV_FW_BASE + 0x014u)
#define HNV_FW_RCMD_POP           (HNV_FW_BASE + 0x018u)
#define HNV_FW_EVT_TAKE           (HNV_FW_BASE + 0x01cu)
#define HNV_FW_RCMD_SQE(dword)    (HNV_FW_BASE + 0x040u + 4u * (uint32_t)(dword))
#define HNV_FW_CPL_DW0            (HNV_FW_BASE + 0x080u)
#define HNV_FW_CPL_CTRL           (HNV_FW_BASE + 0x084u)
#define HNV_FW_XFER_OFFSET        (HNV_FW_BASE + 0x090u)
#define HNV_FW_XFER_LENGTH        (HNV_FW_BASE + 0x094u)
#define HNV_FW_XFER_BUFFER        (HNV_FW_BASE + 0x098u)
#define HNV_FW_XFER_CTRL          (HNV_FW_BASE + 0x09cu)
#define HNV_FW_FETCH_LENGTH       (HNV_FW_BASE + 0x0a0u)
#define HNV_FW_FETCH_CTRL         (HNV_FW_BASE + 0x0a4u)
#define HNV_FW_QUEUE_BASE_LO      (HNV_FW_BASE + 0x0b0u)
#define HNV_FW_QUEUE_BASE_HI      (HNV_FW_BASE + 0x0b4u)
#define HNV_FW_QUEUE_CFG          (HNV_FW_BASE + 0x0b8u)
#define HNV_FW_QUEUE_CMD          (HNV_FW_BASE + 0x0bcu)
#define HNV_FW_NS_SIZE_LO         (HNV_FW_BASE + 0x0c0u)
#define HNV_FW_NS_SIZE_HI         (HNV_FW_BASE + 0x0c4u)
#define HNV_FW_NS_CTRL            (HNV_FW_BASE + 0x0c8u)
#define HNV_FW_ARB_WEIGHTS        (HNV_FW_BASE + 0x0d0u)
#define HNV_FW_VECTOR_CTRL        (HNV_FW_BASE + 0x0e0u)
#define HNV_FW_CTRL               (HNV_FW_BASE + 0x0f0u)
#define HNV_FW_STATUS             (HNV_FW_BASE + 0x0f4u)

/* FwQueueCfg */
#define HNV_FW_QCFG_SIZE_SHIFT    0
#define HNV_FW_QCFG_PRIO_SHIFT    12
#define HNV_FW_QCFG_BURST_SHIFT   16
#define HNV_FW_QCFG_IEN           (1u << 19)
#define HNV_FW_QCFG_ID_SHIFT      24

/* FwQueueCmd */
#define HNV_FW_QCMD_OP_SHIFT      0
#define HNV_FW_QCMD_QID_SHIFT     8
#define HNV_FW_QOP_CREATE_SQ      1u
#define HNV_FW_QOP_CREATE_CQ      2u
#define HNV_FW_QOP_DELETE_SQ      3u
#define HNV_FW_QOP_DELETE_CQ      4u
#define HNV_FW_QOP_RESUME_SQ      5u

/* FwNsCtrl */
#define HNV_FW_NS_INDEX_SHIFT     0
#define HNV_FW_NS_ACTIVE          (1u << 8)
#define HNV_FW_NS_LBA_4K          (1u << 9)
#define HNV_FW_NS_ROUTE_FW        (1u << 10)

/* FwArbWeights, laid out as the Arbitration feature */
#define HNV_FW_ARB_LPW_SHIFT      8
#define HNV_FW_ARB_MPW_SHIFT      16
#define HNV_FW_ARB_HPW_SHIFT      24

/* FwVectorCtrl */
#define HNV_FW_VEC_VECTOR_SHIFT   0
#define HNV_FW_VEC_THR_SHIFT      8
#define HNV_FW_VEC_TIME_SHIFT     16
#define HNV_FW_VEC_CD             (1u << 24)

/* FwCplCtrl, status in the place of CQE dword 3 */
#define HNV_FW_CPL_TAG_SHIFT      0
#define HNV_FW_CPL_STATUS_SHIFT   17

/* FwXferCtrl and FwFetchCtrl */
#define HNV_FW_TAG_SHIFT          0
#define HNV_FW_TO_DEVICE          (1u << 16)

/* FwRcmdHeader */
#define HNV_FW_RCMD_TAG_SHIFT     0
#define HNV_FW_RCMD_SQID_SHIFT    16
#define HNV_FW_RCMD_VALID         (1u << 31)

/* FwCtrl */
#define HNV_FW_CTRL_CFS           (1u << 0)
#define HNV_FW_CTRL_SHST_SHIFT    2
#define HNV_FW_CTRL_DRAIN_ACK     (1u << 8)
#define HNV_FW_CTRL_TAGS_CLEAR    (1u << 9)

/* FwStatus, write 1 to clear */
#define HNV_FW_STATUS_EVT_LOST    (1u << 5)

/* FwIrqStatus */
#define HNV_FW_IRQ_EVENT          (1u << 0)
#define HNV_FW_IRQ_RCMD           (1u << 1)

/* Firmware events: code in bits 31:24, argument in bits 23:0 */
#define HNV_EVT_CODE_SHIFT        24
#define HNV_EVT_DOORBELL_VALUE    0x01u
#define HNV_EVT_DOORBELL_REG      0x02u
#define HNV_EVT_SQE_FETCH_ERROR   0x03u
#define HNV_EVT_CQE_WRITE_ERROR   0x04u
#define HNV_EVT_BACKEND_BREACH    0x05u
#define HNV_EVT_DESC_NOT_READY    0x06u
#define HNV_EVT_DISABLE           0x07u
#define HNV_EVT_SHUTDOWN          0x08u
#define HNV_EVT_SQ_DELETED        0x09u
#define HNV_EVT_FETCH_DONE        0x0au
#define HNV_EVT_FETCH_ERROR       0x0bu
#define HNV_EVT_XFER_DONE         0x0cu
#define HNV_EVT_SQ_RESUMED        0x0du
#define HNV_EVT_CQ_DELETED        0x0eu
#define HNV_EVT_DRAIN_DONE        0x0fu

#endif
