/* Nikko-NTB register BAR map, log record and completion record layouts */
#ifndef NK_NTB_REGS_H
#define NK_NTB_REGS_H

#include <stdint.h>

/*
 * Offsets are bytes into the 64 KiB register BAR. Every register is 32 bits wide and is
 * accessed as one dword, or as two dwords aligned to 8 bytes. A field FOO of register BAR
 * has NK_BAR_FOO_MASK (in place) and NK_BAR_FOO_SHIFT.
 */
#define NK_REG_BAR_BYTES 0x10000u

/* Global */
#define NK_ID 0x0000u
#define NK_ID_VALUE 0x4E4B0102u
#define NK_ID_NAME_MASK 0xFFFF0000u
#define NK_ID_NAME_SHIFT 16
#define NK_ID_MAJOR_MASK 0x0000FF00u
#define NK_ID_MAJOR_SHIFT 8
#define NK_ID_MINOR_MASK 0x000000FFu
#define NK_ID_MINOR_SHIFT 0

#define NK_BUILD 0x0004u
#define NK_BUILD_TRACKER_MASK 0x00000001u
#define NK_BUILD_TRACKER_SHIFT 0
#define NK_BUILD_SEGMENT_MASK 0x00000002u
#define NK_BUILD_SEGMENT_SHIFT 1
#define NK_BUILD_X16_MASK 0x00000004u
#define NK_BUILD_X16_SHIFT 2

#define NK_STATUS 0x0008u
#define NK_STATUS_H_LINK_UP_MASK 0x00000001u
#define NK_STATUS_H_LINK_UP_SHIFT 0
#define NK_STATUS_C_LINK_UP_MASK 0x00000002u
#define NK_STATUS_C_LINK_UP_SHIFT 1
#define NK_STATUS_MPS_MISMATCH_MASK 0x00000004u
#define NK_STATUS_MPS_MISMATCH_SHIFT 2
#define NK_STATUS_MRRS_MISMATCH_MASK 0x00000008u
#define NK_STATUS_MRRS_MISMATCH_SHIFT 3
#define NK_STATUS_H_CONTAINED_MASK 0x00000010u
#define NK_STATUS_H_CONTAINED_SHIFT 4
#define NK_STATUS_C_CONTAINED_MASK 0x00000020u
#define NK_STATUS_C_CONTAINED_SHIFT 5

/* Ingress counters, one bank per side; any write clears the counter written */
#define NK_CNT_H 0x0100u
#define NK_CNT_C 0x0140u
#define NK_CNT(bank, k) ((bank) + 4u * (k))
#define NK_CNT_FWD_P 0
#define NK_CNT_FWD_NP 1
#define NK_CNT_FWD_CPL 2
#define NK_CNT_DROP_P 3
#define NK_CNT_DROP_NP 4
#define NK_CNT_DROP_CPL 5
#define NK_CNT_MSG 6
#define NK_CNT_LOCAL_CPL 7
#define NK_NUM_CNT 8

/* Containment drop counters, one bank per side; any write clears the counter written */
#define NK_CDROP_H 0x0180u
#define NK_CDROP_C 0x0188u
#define NK_CDROP_LOG 0x0u
#define NK_CDROP_MSIX 0x4u

/* Translation, one block per side */
#define NK_XLAT_H 0x0400u
#define NK_XLAT_C 0x0800u
#define NK_NUM_WIN 8
#define NK_WIN(blk, w) ((blk) + 0x20u * (w))
#define NK_WIN_BASE_LO 0x00u
#define NK_WIN_BASE_HI 0x04u
#define NK_WIN_LIMIT_LO 0x08u
#define NK_WIN_LIMIT_HI 0x0Cu
#define NK_WIN_XLAT_LO 0x10u
#define NK_WIN_XLAT_HI 0x14u
#define NK_WIN_CTRL 0x18u
#define NK_WIN_WSTATUS 0x1Cu
#define NK_WIN_LO_ADDR_MASK 0xFFFFF000u
#define NK_WIN_LO_ADDR_SHIFT 12
#define NK_WIN_CTRL_ENABLE_MASK 0x00000001u
#define NK_WIN_CTRL_ENABLE_SHIFT 0
#define NK_WIN_CTRL_TRACKED_MASK 0x00000002u
#define NK_WIN_CTRL_TRACKED_SHIFT 1
#define NK_WIN_CTRL_SEGMENTED_MASK 0x00000004u
#define NK_WIN_CTRL_SEGMENTED_SHIFT 2
#define NK_WIN_CTRL_SEG_SHIFT_MASK 0x00003F00u
#define NK_WIN_CTRL_SEG_SHIFT_SHIFT 8
#define NK_WIN_CTRL_GUEST_MASK 0x00070000u
#define NK_WIN_CTRL_GUEST_SHIFT 16
#define NK_WIN_SEG_SHIFT_MIN 12
#define NK_WIN_SEG_SHIFT_MAX 40
#define NK_WIN_WSTATUS_BUSY_MASK 0x00000001u
#define NK_WIN_WSTATUS_BUSY_SHIFT 0

#define NK_NUM_SEG 32
#define NK_SEG(blk, i) ((blk) + 0x100u + 8u * (i))
#define NK_SEG_LO 0x0u
#define NK_SEG_HI 0x4u
#define NK_SEG_LO_VALID_MASK 0x00000001u
#define NK_SEG_LO_VALID_SHIFT 0
#define NK_SEG_LO_BASE_MASK 0xFFFFF000u
#define NK_SEG_LO_BASE_SHIFT 12

#define NK_NUM_RID 32
#define NK_RID(blk, i) ((blk) + 0x200u + 4u * (i))
#define NK_RID_SOURCE_MASK 0x0000FFFFu
#define NK_RID_SOURCE_SHIFT 0
#define NK_RID_XLAT_MASK 0xFFFF0000u
#define NK_RID_XLAT_SHIFT 16
#define NK_RID_VALID(blk) ((blk) + 0x280u)
#define NK_XCTRL(blk) ((blk) + 0x284u)
#define NK_XCTRL_RID_EN_MASK 0x00000001u
#define NK_XCTRL_RID_EN_SHIFT 0
#define NK_XCTRL_PASID_EN_MASK 0x00000002u
#define NK_XCTRL_PASID_EN_SHIFT 1
#define NK_PASID_VALID(blk) ((blk) + 0x288u)

/* PASID tables, one per side, entries of 16 bytes */
#define NK_PASID_H 0x5000u
#define NK_PASID_C 0x5200u
#define NK_NUM_PASID 32
#define NK_PASID(tbl, i) ((tbl) + 0x10u * (i))
#define NK_PASID_SRC 0x0u
#define NK_PASID_RID 0x4u
#define NK_PASID_XLAT 0x8u
#define NK_PASID_SRC_PASID_MASK 0x000FFFFFu
#define NK_PASID_SRC_PASID_SHIFT 0
#define NK_PASID_RID_SOURCE_MASK 0x0000FFFFu
#define NK_PASID_RID_SOURCE_SHIFT 0
#define NK_PASID_XLAT_PASID_MASK 0x000FFFFFu
#define NK_PASID_XLAT_PASID_SHIFT 0
#define NK_PASID_XLAT_GUEST_MASK 0x07000000u
#define NK_PASID_XLAT_GUEST_SHIFT 24

/* Non-posted trackers, by the port their requests leave on */
#define NK_NPT_H 0x0C00u
#define NK_NPT_C 0x0D00u
#define NK_NPT_TMO_PRESCALE 0x00u
#define NK_NPT_TMO_LIMIT 0x04u
#define NK_NPT_TMO_LIMIT_TICKS_MASK 0x000000FFu
#define NK_NPT_TMO_LIMIT_TICKS_SHIFT 0
#define NK_NPT_LIVE 0x08u
#define NK_NPT_LATE_CNT 0x0Cu
#define NK_NPT_UNEXP_CNT 0x10u
#define NK_NPT_TMO_CNT 0x14u

/* Errors and containment */
#define NK_ERR_STATUS 0x1000u
#define NK_ERR_MASK 0x1004u
#define NK_ERR_TYPES_MASK 0x0007FFFFu
#define NK_ERR_FIRST_INFO 0x1010u
#define NK_ERR_FIRST_INFO_TYPE_MASK 0x0000001Fu
#define NK_ERR_FIRST_INFO_TYPE_SHIFT 0
#define NK_ERR_FIRST_INFO_SIDE_MASK 0x00000100u
#define NK_ERR_FIRST_INFO_SIDE_SHIFT 8
#define NK_ERR_FIRST_INFO_PFX_MASK 0x00000200u
#define NK_ERR_FIRST_INFO_PFX_SHIFT 9
#define NK_ERR_FIRST_INFO_VALID_MASK 0x80000000u
#define NK_ERR_FIRST_INFO_VALID_SHIFT 31
#define NK_ERR_FIRST_HDR(i) (0x1020u + 4u * (i))
#define NK_ERR_FIRST_PFX 0x1030u
#define NK_ERR_CNT(t) (0x1040u + 4u * (t))
#define NK_ERR_CONTAIN 0x10C0u
#define NK_ERR_CONTAIN_H_MASK 0x00000001u
#define NK_ERR_CONTAIN_H_SHIFT 0
#define NK_ERR_CONTAIN_C_MASK 0x00000002u
#define NK_ERR_CONTAIN_C_SHIFT 1
#define NK_ERR_CONTAIN_FATAL_H_MASK 0x00000010u
#define NK_ERR_CONTAIN_FATAL_H_SHIFT 4
#define NK_ERR_CONTAIN_FATAL_C_MASK 0x00000020u
#define NK_ERR_CONTAIN_FATAL_C_SHIFT 5

/* Error types: bit positions in ERR_STATUS and ERR_MASK, index of ERR_CNT */
#define NK_ERRT_UR_WIN_MISS 0
#define NK_ERRT_UR_RID 1
#define NK_ERRT_MALFORMED 2
#define NK_ERRT_POISONED_P 3
#define NK_ERRT_POISONED_CPL 4
#define NK_ERRT_UNSUP_TYPE 5
#define NK_ERRT_REG_ACCESS 6
#define NK_ERRT_CPL_STATUS 7
#define NK_ERRT_CPL_UNEXPECTED 8
#define NK_ERRT_CPL_LATE 9
#define NK_ERRT_CPL_TIMEOUT 10
#define NK_ERRT_OVERSIZE 11
#define NK_ERRT_CONTAINED_DROP 12
#define NK_ERRT_BME_DROP 13
#define NK_ERRT_CFG_MISMATCH 14
#define NK_ERRT_LINK_DOWN 15
#define NK_ERRT_CPL_MISMATCH 16
#define NK_ERRT_UR_PASID 17
#define NK_ERRT_UR_PREFIX 18
#define NK_NUM_ERR_TYPES 19

/* Dirty-page tracker */
#define NK_TRK_CTRL 0x2000u
#define NK_TRK_CTRL_ENABLE_MASK 0x00000001u
#define NK_TRK_CTRL_ENABLE_SHIFT 0
#define NK_TRK_STATUS 0x2004u
#define NK_TRK_STATUS_INIT_DONE_MASK 0x00000001u
#define NK_TRK_STATUS_INIT_DONE_SHIFT 0
#define NK_TRK_STATUS_DRAINING_MASK 0x00000002u
#define NK_TRK_STATUS_DRAINING_SHIFT 1
#define NK_TRK_STATUS_PARITY_MASK 0x00000004u
#define NK_TRK_STATUS_PARITY_SHIFT 2
#define NK_TRK_STATUS_POOL_FULL_MASK 0x00000008u
#define NK_TRK_STATUS_POOL_FULL_SHIFT 3
#define NK_TRK_RING_BASE_LO 0x2008u
#define NK_TRK_RING_BASE_HI 0x200Cu
#define NK_TRK_RING_SIZE 0x2010u
#define NK_TRK_RING_SIZE_MIN 16u
#define NK_TRK_RING_SIZE_MAX (1u << 20)
#define NK_TRK_RING_CONS 0x2014u
#define NK_TRK_RING_PROD 0x2018u
#define NK_TRK_CREC_ADDR_LO 0x2020u
#define NK_TRK_CREC_ADDR_HI 0x2024u
#define NK_TRK_PIDX_ADDR_LO 0x2028u
#define NK_TRK_PIDX_ADDR_HI 0x202Cu
#define NK_TRK_CUT 0x2030u
#define NK_TRK_CUT_GO_MASK 0x00000001u
#define NK_TRK_CUT_GO_SHIFT 0
#define NK_TRK_EPOCH 0x2034u
#define NK_TRK_TIMER_LO 0x2038u
#define NK_TRK_TIMER_HI 0x203Cu
#define NK_TRK_TIMER_LOAD_LO 0x2040u
#define NK_TRK_TIMER_LOAD_HI 0x2044u
#define NK_TRK_CMP_LO 0x2048u
#define NK_TRK_CMP_HI 0x204Cu
#define NK_TRK_TIMER_CTRL 0x2050u
#define NK_TRK_TIMER_CTRL_CMP_CUT_MASK 0x00000001u
#define NK_TRK_TIMER_CTRL_CMP_CUT_SHIFT 0
#define NK_TRK_CUT_PERIOD 0x2054u
#define NK_TRK_STALL_LIMIT 0x2058u
#define NK_TRK_OVF 0x205Cu
#define NK_TRK_OVF_STICKY_MASK 0x00000001u
#define NK_TRK_OVF_STICKY_SHIFT 0
#define NK_TRK_OVF_CUT_OVERRUN_MASK 0x00000002u
#define NK_TRK_OVF_CUT_OVERRUN_SHIFT 1
#define NK_TRK_OVF_PENDING0_MASK 0x00000004u
#define NK_TRK_OVF_PENDING0_SHIFT 2
#define NK_TRK_OVF_PENDING1_MASK 0x00000008u
#define NK_TRK_OVF_PENDING1_SHIFT 3
#define NK_TRK_OVF_POOL_FULL_MASK 0x00000010u
#define NK_TRK_OVF_POOL_FULL_SHIFT 4
#define NK_TRK_RECORDS_CNT 0x2060u
#define NK_TRK_EPOCHS_CNT 0x2064u
#define NK_TRK_POOLFULL_CNT 0x2068u
#define NK_TRK_DISCARD_CNT 0x206Cu

/*
 * Guest banks. Guest g's bank has the layout above at NK_TRK_BANK(g) + the bank 0 offset,
 * for example NK_TRK_BANK(2) + NK_TRK_CUT - NK_TRK_CTRL cuts guest 2. NK_TRK_GUEST_REG
 * gives that address from the bank 0 name.
 */
#define NK_TRK_MAX_GUESTS 8
#define NK_TRK_BANK_STRIDE 0x100u
#define NK_TRK_BANK(g) (0x2000u + NK_TRK_BANK_STRIDE * (g))
#define NK_TRK_GUEST_REG(g, reg) (NK_TRK_BANK(g) + ((reg) - NK_TRK_CTRL))

/* Guest set registers, bit g for guest g */
#define NK_TRK_GUEST_EN 0x2800u
#define NK_TRK_GUEST_EN_RESET 0x00000001u
#define NK_TRK_GUEST_CUT 0x2804u
#define NK_TRK_TIMER_GUESTS 0x2808u
#define NK_TRK_TIMER_GUESTS_RESET 0x00000001u
#define NK_TRK_GUEST_OVF 0x280Cu
#define NK_TRK_GUEST_OVERRUN 0x2810u
#define NK_TRK_GUEST_DRAINING 0x2814u
#define NK_TRK_GUESTS_MASK 0x000000FFu
#define NK_TRK_GUEST_BIT(g) (1u << (g))

/* Doorbells and scratchpads, each side's own view */
#define NK_NUM_DOORBELL 32
#define NK_NUM_SPAD 8
#define NK_DB_STATUS 0x3000u
#define NK_DB_MASK 0x3004u
#define NK_DB_RING 0x3008u
#define NK_SPAD_OWN(i) (0x3020u + 4u * (i))
#define NK_SPAD_PEER(i) (0x3040u + 4u * (i))

/* MSI-X, each side's own */
#define NK_NUM_VEC 32
#define NK_MSIX_ENTRY(v) (0x4000u + 16u * (v))
#define NK_MSIX_ADDR_LO 0x0u
#define NK_MSIX_ADDR_HI 0x4u
#define NK_MSIX_DATA 0x8u
#define NK_MSIX_VCTRL 0xCu
#define NK_MSIX_ADDR_LO_ADDR_MASK 0xFFFFFFFCu
#define NK_MSIX_ADDR_LO_ADDR_SHIFT 2
#define NK_MSIX_VCTRL_MASKED_MASK 0x00000001u
#define NK_MSIX_VCTRL_MASKED_SHIFT 0
#define NK_MSIX_PBA 0x4800u
#define NK_MSIX_SRC_VEC(s) (0x4900u + 4u * (s))
#define NK_MSIX_DB_VEC(i) (0x4980u + 4u * (i))
#define NK_MSIX_VEC_VECTOR_MASK 0x0000001Fu
#define NK_MSIX_VEC_VECTOR_SHIFT 0

/* Interrupt sources, in vector map order */
#define NK_IRQ_EPOCH 0
#define NK_IRQ_OVERFLOW 1
#define NK_IRQ_POOL_FULL 2
#define NK_IRQ_CUT_OVERRUN 3
#define NK_IRQ_ERROR 4
#define NK_IRQ_CONTAIN 5
#define NK_IRQ_EPOCH_G1 6
#define NK_NUM_IRQ_SRC 13
/* epoch-complete source of guest g: 0 for guest 0, 5 + g for guests 1 to 7 */
#define NK_IRQ_EPOCH_GUEST(g) ((g) == 0 ? NK_IRQ_EPOCH : NK_IRQ_EPOCH_G1 + (g) - 1)

/*
 * Log ring. A slot is 16 bytes, little-endian, read as two 64-bit words: lo holds slot
 * bits [63:0] and hi bits [127:64]. A short record is one slot. A full record is a header
 * slot followed by four slots of bitmap, word 0 in the lo half of the first.
 */
#define NK_LOG_SLOT_BYTES 16u
#define NK_FULL_RECORD_SLOTS 5u
#define NK_REC_TYPE_SHORT 1u
#define NK_REC_TYPE_FULL 2u
#define NK_REC_TYPE_MASK 0x0000000000000003ull
#define NK_REC_TYPE_SHIFT 0
#define NK_REC_WORD_MASK 0x000000000000001Cull
#define NK_REC_WORD_SHIFT 2
#define NK_REC_WINDOW_MASK 0x00000000000000E0ull
#define NK_REC_WINDOW_SHIFT 5
#define NK_REC_EPOCH_MASK 0x000000000000FF00ull
#define NK_REC_EPOCH_SHIFT 8
#define NK_REC_REGION_MASK 0x07FFFFFFFFFF0000ull
#define NK_REC_REGION_SHIFT 16
#define NK_REGION_ADDR_SHIFT 21
#define NK_PAGE_SHIFT 12
#define NK_PAGES_PER_WORD 64u
#define NK_BITMAP_WORDS 8u

struct nk_log_slot {
  uint64_t lo;
  uint64_t hi;
};

/* Completion record, 32 bytes at CREC_ADDR */
#define NK_CREC_BYTES 32u
#define NK_CREC_FLAGS_OVERFLOW_MASK 0x00000001u
#define NK_CREC_FLAGS_OVERFLOW_SHIFT 0
#define NK_CREC_FLAGS_GUEST_MASK 0x00000700u
#define NK_CREC_FLAGS_GUEST_SHIFT 8

struct nk_crec {
  uint32_t epoch;
  uint32_t flags;
  uint32_t cut_time_lo;
  uint32_t cut_time_hi;
  uint32_t prod_idx;
  uint32_t reserved[3];
};

/* Host address of the first page that a record's region covers */
static inline uint64_t nk_rec_region_addr(uint64_t lo) {
  return ((lo & NK_REC_REGION_MASK) >> NK_REC_REGION_SHIFT) << NK_REGION_ADDR_SHIFT;
}

static inline uint64_t nk_crec_cut_time(const struct nk_crec *crec) {
  return ((uint64_t)crec->cut_time_hi << 32) | crec->cut_time_lo;
}

#endif
