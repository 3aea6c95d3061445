/* Register header values for the unit testbench, looked up by macro name */
#include <stdint.h>
#include <string.h>

#include "../../../sw/nk_ntb_regs.h"

struct entry {
  const char *name;
  uint64_t value;
};

#define E(n) {#n, (uint64_t)(n)}

static const struct entry entries[] = {
    E(NK_ID), E(NK_ID_VALUE), E(NK_ID_MAJOR_MASK), E(NK_ID_MAJOR_SHIFT), E(NK_ID_MINOR_MASK),
    E(NK_ID_MINOR_SHIFT), E(NK_BUILD), E(NK_BUILD_TRACKER_MASK), E(NK_BUILD_SEGMENT_MASK),
    E(NK_BUILD_X16_MASK),
    E(NK_STATUS), E(NK_STATUS_H_LINK_UP_MASK), E(NK_STATUS_C_LINK_UP_MASK),
    E(NK_STATUS_MPS_MISMATCH_MASK), E(NK_STATUS_MRRS_MISMATCH_MASK),
    E(NK_STATUS_H_CONTAINED_MASK), E(NK_STATUS_C_CONTAINED_MASK), E(NK_STATUS_H_CONTAINED_SHIFT),
    E(NK_CNT_H), E(NK_CNT_C), E(NK_NUM_CNT), E(NK_CNT_FWD_P), E(NK_CNT_LOCAL_CPL),
    E(NK_CDROP_H), E(NK_CDROP_C), E(NK_CDROP_LOG), E(NK_CDROP_MSIX),
    E(NK_XLAT_H), E(NK_XLAT_C), E(NK_WIN_CTRL), E(NK_WIN_WSTATUS), E(NK_XLAT_H), E(NK_NPT_H),
    E(NK_NPT_C), E(NK_NPT_TMO_CNT), E(NK_ERR_STATUS), E(NK_ERR_MASK), E(NK_ERR_TYPES_MASK),
    E(NK_ERR_FIRST_INFO), E(NK_ERR_FIRST_INFO_TYPE_MASK), E(NK_ERR_FIRST_INFO_TYPE_SHIFT),
    E(NK_ERR_FIRST_INFO_SIDE_MASK), E(NK_ERR_FIRST_INFO_SIDE_SHIFT),
    E(NK_ERR_FIRST_INFO_VALID_MASK), E(NK_ERR_CONTAIN), E(NK_ERR_CONTAIN_H_MASK),
    E(NK_ERR_CONTAIN_C_MASK), E(NK_ERR_CONTAIN_FATAL_H_MASK), E(NK_ERR_CONTAIN_FATAL_C_MASK),
    E(NK_NUM_ERR_TYPES), E(NK_ERRT_UR_WIN_MISS), E(NK_ERRT_UR_RID), E(NK_ERRT_MALFORMED),
    E(NK_ERRT_POISONED_P), E(NK_ERRT_POISONED_CPL), E(NK_ERRT_UNSUP_TYPE), E(NK_ERRT_REG_ACCESS),
    E(NK_ERRT_CPL_STATUS), E(NK_ERRT_CPL_UNEXPECTED), E(NK_ERRT_CPL_LATE),
    E(NK_ERRT_CPL_TIMEOUT), E(NK_ERRT_OVERSIZE), E(NK_ERRT_CONTAINED_DROP), E(NK_ERRT_BME_DROP),
    E(NK_ERRT_CFG_MISMATCH), E(NK_ERRT_LINK_DOWN), E(NK_ERRT_CPL_MISMATCH), E(NK_TRK_CTRL),
    E(NK_TRK_DISCARD_CNT), E(NK_NUM_DOORBELL), E(NK_NUM_SPAD), E(NK_DB_STATUS), E(NK_DB_MASK),
    E(NK_DB_RING), E(NK_NUM_VEC), E(NK_MSIX_ADDR_LO), E(NK_MSIX_ADDR_HI), E(NK_MSIX_DATA),
    E(NK_MSIX_VCTRL), E(NK_MSIX_ADDR_LO_ADDR_MASK), E(NK_MSIX_VCTRL_MASKED_MASK), E(NK_MSIX_PBA),
    E(NK_MSIX_VEC_VECTOR_MASK), E(NK_NUM_IRQ_SRC), E(NK_IRQ_EPOCH), E(NK_IRQ_ERROR),
    E(NK_IRQ_CONTAIN), E(NK_ERRT_UR_PASID), E(NK_ERRT_UR_PREFIX), E(NK_PASID_H), E(NK_PASID_C),
    E(NK_PASID_SRC), E(NK_PASID_RID), E(NK_PASID_XLAT), E(NK_XCTRL_PASID_EN_MASK),
    E(NK_WIN_CTRL_GUEST_MASK), E(NK_PASID_XLAT_GUEST_MASK), E(NK_IRQ_EPOCH_G1),
    E(NK_TRK_BANK_STRIDE), E(NK_TRK_GUEST_EN), E(NK_TRK_GUEST_DRAINING), E(NK_TRK_OVF),
    E(NK_TRK_OVF_POOL_FULL_MASK), E(NK_TRK_OVF_POOL_FULL_SHIFT),
};

static unsigned missing;

/* some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

unsigned int nk_hdr(const char *name) {
  for (size_t i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    if (strcmp(entries[i].name, name) == 0) return (unsigned int)entries[i].value;
  }
  missing++;
  return 0xDEADBEEFu;
}

/* Offsets that take an index */
unsigned int nk_hdr_at(const char *name, int index) {
  if (strcmp(name, "NK_CNT_H") == 0) return NK_CNT(NK_CNT_H, index);
  if (strcmp(name, "NK_CNT_C") == 0) return NK_CNT(NK_CNT_C, index);
  if (strcmp(name, "NK_ERR_FIRST_HDR") == 0) return NK_ERR_FIRST_HDR(index);
  if (strcmp(name, "NK_ERR_CNT") == 0) return NK_ERR_CNT(index);
  if (strcmp(name, "NK_SPAD_OWN") == 0) return NK_SPAD_OWN(index);
  if (strcmp(name, "NK_SPAD_PEER") == 0) return NK_SPAD_PEER(index);
  if (strcmp(name, "NK_MSIX_ENTRY") == 0) return NK_MSIX_ENTRY(index);
  if (strcmp(name, "NK_MSIX_SRC_VEC") == 0) return NK_MSIX_SRC_VEC(index);
  if (strcmp(name, "NK_MSIX_DB_VEC") == 0) return NK_MSIX_DB_VEC(index);
  if (strcmp(name, "NK_WIN_H") == 0) return NK_WIN(NK_XLAT_H, index);
  if (strcmp(name, "NK_WIN_C") == 0) return NK_WIN(NK_XLAT_C, index);
  if (strcmp(name, "NK_RID_H") == 0) return NK_RID(NK_XLAT_H, index);
  if (strcmp(name, "NK_XCTRL_C") == 0) return NK_XCTRL(NK_XLAT_C);
  if (strcmp(name, "NK_PASID_VALID_H") == 0) return NK_PASID_VALID(NK_XLAT_H);
  if (strcmp(name, "NK_PASID_ENTRY_H") == 0) return NK_PASID(NK_PASID_H, index);
  if (strcmp(name, "NK_PASID_ENTRY_C") == 0) return NK_PASID(NK_PASID_C, index);
  missing++;
  return 0xDEADBEEFu;
}

unsigned int nk_hdr_missing(void) { return missing; }

#ifdef __cplusplus
}
#endif
