#include <string.h>
#include "../../../include/hnv_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct header_entry {
  const char *name;
  unsigned value;
};

static const struct header_entry entries[] = {
    {"CAP", HNV_REG_CAP},
    {"VS", HNV_REG_VS},
    {"INTMS", HNV_REG_INTMS},
    {"INTMC", HNV_REG_INTMC},
    {"CC", HNV_REG_CC},
    {"CSTS", HNV_REG_CSTS},
    {"NSSR", HNV_REG_NSSR},
    {"AQA", HNV_REG_AQA},
    {"ASQ", HNV_REG_ASQ},
    {"ACQ", HNV_REG_ACQ},
    {"DOORBELL_BASE", HNV_REG_DOORBELL_BASE},
    {"BAR0_SIZE", HNV_BAR0_SIZE},
    {"SQ128_TAIL", HNV_SQ_TAIL_DOORBELL(128)},
    {"CQ128_HEAD", HNV_CQ_HEAD_DOORBELL(128)},
    {"FW_BASE", HNV_FW_BASE},
    {"FW_EVT_COUNT", HNV_FW_EVT_COUNT},
    {"FW_EVT_DATA", HNV_FW_EVT_DATA},
    {"FW_EVT_POP", HNV_FW_EVT_POP},
    {"FW_IRQ_STATUS", HNV_FW_IRQ_STATUS},
    {"FW_RCMD_COUNT", HNV_FW_RCMD_COUNT},
    {"FW_RCMD_HEADER", HNV_FW_RCMD_HEADER},
    {"FW_RCMD_POP", HNV_FW_RCMD_POP},
    {"FW_EVT_TAKE", HNV_FW_EVT_TAKE},
    {"FW_RCMD_SQE15", HNV_FW_RCMD_SQE(15)},
    {"FW_CPL_DW0", HNV_FW_CPL_DW0},
    {"FW_CPL_CTRL", HNV_FW_CPL_CTRL},
    {"FW_XFER_OFFSET", HNV_FW_XFER_OFFSET},
    {"FW_XFER_LENGTH", HNV_FW_XFER_LENGTH},
    {"FW_XFER_BUFFER", HNV_FW_XFER_BUFFER},
    {"FW_XFER_CTRL", HNV_FW_XFER_CTRL},
    {"FW_FETCH_LENGTH", HNV_FW_FETCH_LENGTH},
    {"FW_FETCH_CTRL", HNV_FW_FETCH_CTRL},
    {"FW_QUEUE_BASE_LO", HNV_FW_QUEUE_BASE_LO},
    {"FW_QUEUE_BASE_HI", HNV_FW_QUEUE_BASE_HI},
    {"FW_QUEUE_CFG", HNV_FW_QUEUE_CFG},
    {"FW_QUEUE_CMD", HNV_FW_QUEUE_CMD},
    {"FW_NS_SIZE_LO", HNV_FW_NS_SIZE_LO},
    {"FW_NS_SIZE_HI", HNV_FW_NS_SIZE_HI},
    {"FW_NS_CTRL", HNV_FW_NS_CTRL},
    {"FW_ARB_WEIGHTS", HNV_FW_ARB_WEIGHTS},
    {"FW_VECTOR_CTRL", HNV_FW_VECTOR_CTRL},
    {"FW_CTRL", HNV_FW_CTRL},
    {"FW_STATUS", HNV_FW_STATUS},
    {"QCFG_SIZE_SHIFT", HNV_FW_QCFG_SIZE_SHIFT},
    {"QCFG_PRIO_SHIFT", HNV_FW_QCFG_PRIO_SHIFT},
    {"QCFG_BURST_SHIFT", HNV_FW_QCFG_BURST_SHIFT},
    {"QCFG_IEN", HNV_FW_QCFG_IEN},
    {"QCFG_ID_SHIFT", HNV_FW_QCFG_ID_SHIFT},
    {"QCMD_QID_SHIFT", HNV_FW_QCMD_QID_SHIFT},
    {"QOP_CREATE_SQ", HNV_FW_QOP_CREATE_SQ},
    {"QOP_CREATE_CQ", HNV_FW_QOP_CREATE_CQ},
    {"QOP_DELETE_SQ", HNV_FW_QOP_DELETE_SQ},
    {"QOP_DELETE_CQ", HNV_FW_QOP_DELETE_CQ},
    {"QOP_RESUME_SQ", HNV_FW_QOP_RESUME_SQ},
    {"NS_ACTIVE", HNV_FW_NS_ACTIVE},
    {"NS_LBA_4K", HNV_FW_NS_LBA_4K},
    {"NS_ROUTE_FW", HNV_FW_NS_ROUTE_FW},
    {"ARB_LPW_SHIFT", HNV_FW_ARB_LPW_SHIFT},
    {"ARB_MPW_SHIFT", HNV_FW_ARB_MPW_SHIFT},
    {"ARB_HPW_SHIFT", HNV_FW_ARB_HPW_SHIFT},
    {"VEC_THR_SHIFT", HNV_FW_VEC_THR_SHIFT},
    {"VEC_TIME_SHIFT", HNV_FW_VEC_TIME_SHIFT},
    {"VEC_CD", HNV_FW_VEC_CD},
    {"CPL_STATUS_SHIFT", HNV_FW_CPL_STATUS_SHIFT},
    {"TO_DEVICE", HNV_FW_TO_DEVICE},
    {"RCMD_SQID_SHIFT", HNV_FW_RCMD_SQID_SHIFT},
    {"RCMD_VALID", HNV_FW_RCMD_VALID},
    {"CTRL_CFS", HNV_FW_CTRL_CFS},
    {"CTRL_SHST_SHIFT", HNV_FW_CTRL_SHST_SHIFT},
    {"CTRL_DRAIN_ACK", HNV_FW_CTRL_DRAIN_ACK},
    {"CTRL_TAGS_CLEAR", HNV_FW_CTRL_TAGS_CLEAR},
    {"STATUS_EVT_LOST", HNV_FW_STATUS_EVT_LOST},
    {"IRQ_EVENT", HNV_FW_IRQ_EVENT},
    {"IRQ_RCMD", HNV_FW_IRQ_RCMD},
    {"EVT_DOORBELL_VALUE", HNV_EVT_DOORBELL_VALUE},
    {"EVT_SQE_FETCH_ERROR", HNV_EVT_SQE_FETCH_ERROR},
    {"EVT_XFER_DONE", HNV_EVT_XFER_DONE},
    {"EVT_DRAIN_DONE", HNV_EVT_DRAIN_DONE},
};

int hnv_header_count(void) { return (int)(sizeof(entries) / sizeof(entries[0])); }

const char *hnv_header_name(int index) { return entries[index].name; }

unsigned hnv_header_value(const char *name) {
  for (unsigned i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    if (strcmp(entries[i].name, name) == 0) return entries[i].value;
  }
  return 0xffffffffu;
}

#ifdef __cplusplus
}
#endif
