/* calamander-bp register map, table check codes and stream field positions */
#ifndef CBP_REGS_H
#define CBP_REGS_H

#include <stdint.h>

/* Register offsets */
#define CBP_REG_ID                0x00u
#define CBP_REG_CAPABILITY        0x04u
#define CBP_REG_CONTROL           0x08u
#define CBP_REG_STATUS            0x0Cu
#define CBP_REG_ERROR             0x10u
#define CBP_REG_IRQ_ENABLE        0x14u
#define CBP_REG_LOAD_RESULT       0x18u
#define CBP_REG_SLOT_CODES        0x1Cu
#define CBP_REG_BUDGET            0x20u
#define CBP_REG_QUEUE_SHARE       0x24u
#define CBP_REG_ITER_FIRST        0x28u
#define CBP_REG_ITER_NEXT         0x2Cu
#define CBP_REG_LEGS              0x30u
#define CBP_REG_SOLUTIONS         0x34u
#define CBP_REG_ALPHA             0x38u
#define CBP_REG_TAG_STATUS        0x3Cu
#define CBP_REG_CNT_SYNDROMES     0x40u
#define CBP_REG_CNT_CORRECTIONS   0x44u
#define CBP_REG_CNT_CONVERGED     0x48u
#define CBP_REG_CNT_REJECTED      0x4Cu
#define CBP_REG_CNT_SEQ_GAP       0x50u
#define CBP_REG_CNT_LATE          0x54u
#define CBP_REG_CNT_EXPORT_SKIP   0x58u
#define CBP_REG_CNT_SWAP_REFUSED  0x5Cu
#define CBP_REG_CNT_CUTOFF        0x60u
#define CBP_REG_CNT_ITERATIONS    0x64u

/* Reset values */
#define CBP_ID_VALUE              0x43425031u
#define CBP_STATUS_RESET          0x00000000u
#define CBP_ERROR_RESET           0x00000000u
#define CBP_IRQ_ENABLE_RESET      0x00000000u
#define CBP_LOAD_RESULT_RESET     0x00000000u
#define CBP_SLOT_CODES_RESET      0x0000FFFFu
#define CBP_BUDGET_RESET          1150u
#define CBP_QUEUE_SHARE_RESET     256u
#define CBP_ITER_FIRST_RESET      20u
#define CBP_ITER_NEXT_RESET       10u
#define CBP_LEGS_RESET            1u
#define CBP_SOLUTIONS_RESET       1u
#define CBP_ALPHA_RESET           12u
#define CBP_TAG_STATUS_RESET      0x00000000u
#define CBP_COUNTER_RESET         0x00000000u

/* CAPABILITY */
#define CBP_CAPABILITY_DEFAULT          0x0C184083u
#define CBP_CAPABILITY_MINIMAL          0x0C184010u
#define CBP_CAP_RELAY_SHIFT             0u
#define CBP_CAP_RELAY_MASK              0x00000001u
#define CBP_CAP_POSTERIOR_EXPORT_SHIFT  1u
#define CBP_CAP_POSTERIOR_EXPORT_MASK   0x00000002u
#define CBP_CAP_LEGS_SHIFT              4u
#define CBP_CAP_LEGS_MASK               0x000000F0u
#define CBP_CAP_Z_SHIFT                 8u
#define CBP_CAP_Z_MASK                  0x0000FF00u
#define CBP_CAP_NB_SHIFT                16u
#define CBP_CAP_NB_MASK                 0x001F0000u
#define CBP_CAP_MB_SHIFT                24u
#define CBP_CAP_MB_MASK                 0x0F000000u

/* CONTROL */
#define CBP_CONTROL_SWAP_SHIFT            0u
#define CBP_CONTROL_SWAP_MASK             0x00000001u
#define CBP_CONTROL_CLEAR_COUNTERS_SHIFT  1u
#define CBP_CONTROL_CLEAR_COUNTERS_MASK   0x00000002u

/* STATUS */
#define CBP_STATUS_ACTIVE_BANK_SHIFT  0u
#define CBP_STATUS_ACTIVE_BANK_MASK   0x00000001u
#define CBP_STATUS_LOADING_SHIFT      1u
#define CBP_STATUS_LOADING_MASK       0x00000002u
#define CBP_STATUS_HOLD_OFF_SHIFT     2u
#define CBP_STATUS_HOLD_OFF_MASK      0x00000004u
#define CBP_STATUS_BUSY_SHIFT         3u
#define CBP_STATUS_BUSY_MASK          0x00000008u
#define CBP_STATUS_QUEUED_SHIFT       4u
#define CBP_STATUS_QUEUED_MASK        0x00000010u
#define CBP_STATUS_VALID_SHIFT        8u
#define CBP_STATUS_VALID_MASK         0x00000F00u
/* valid bit of one slot: bit 8 + 2 * bank + slot */
#define CBP_STATUS_SLOT_VALID(bank, slot) (1u << (8u + 2u * (uint32_t)(bank) + (uint32_t)(slot)))

/* ERROR and IRQ_ENABLE bits */
#define CBP_ERROR_SWAP_REFUSED   0x00000001u
#define CBP_ERROR_TABLE          0x00000002u
#define CBP_ERROR_TAG            0x00000004u
#define CBP_ERROR_SEQ_GAP        0x00000008u
#define CBP_ERROR_LATE           0x00000010u
#define CBP_ERROR_EXPORT_SKIP    0x00000020u
#define CBP_ERROR_MASK           0x0000003Fu
#define CBP_IRQ_ENABLE_MASK      0x0000003Fu

/* LOAD_RESULT */
#define CBP_LOAD_RESULT_CODE_SHIFT  0u
#define CBP_LOAD_RESULT_CODE_MASK   0x0000000Fu
#define CBP_LOAD_RESULT_SLOT_SHIFT  4u
#define CBP_LOAD_RESULT_SLOT_MASK   0x00000010u
#define CBP_LOAD_RESULT_BANK_SHIFT  5u
#define CBP_LOAD_RESULT_BANK_MASK   0x00000020u
#define CBP_LOAD_RESULT_DONE_SHIFT  8u
#define CBP_LOAD_RESULT_DONE_MASK   0x00000100u

/* SLOT_CODES: code of one slot at bit 8 * bank + 4 * slot */
#define CBP_SLOT_CODE_SHIFT(bank, slot) (8u * (uint32_t)(bank) + 4u * (uint32_t)(slot))
#define CBP_SLOT_CODE_MASK              0x0000000Fu

/* Settings: field masks and stored limits */
#define CBP_BUDGET_MASK           0x0000FFFFu
#define CBP_QUEUE_SHARE_MASK      0x0000FFFFu
#define CBP_QUEUE_SHARE_MIN       64u
#define CBP_ITER_FIRST_MASK       0x000000FFu
#define CBP_ITER_FIRST_MIN        1u
#define CBP_ITER_NEXT_MASK        0x000000FFu
#define CBP_ITER_NEXT_MIN         1u
#define CBP_LEGS_MASK             0x0000000Fu
#define CBP_LEGS_MIN              1u
#define CBP_LEGS_MAX              8u
#define CBP_SOLUTIONS_MASK        0x0000000Fu
#define CBP_SOLUTIONS_MIN         1u
#define CBP_SOLUTIONS_MAX         8u
#define CBP_ALPHA_MASK            0x0000001Fu
#define CBP_ALPHA_MAX             16u

/* TAG_STATUS bits */
#define CBP_TAG_BEAT_COUNT        0x00000001u
#define CBP_TAG_TUSER_CHANGE      0x00000002u
#define CBP_TAG_SLOT_INVALID      0x00000004u

/* Table check codes */
#define CBP_TBL_OK                0u
#define CBP_TBL_FRAME             1u
#define CBP_TBL_RANGE             3u
#define CBP_TBL_COLMAP            4u
#define CBP_TBL_DUPLICATE         5u
#define CBP_TBL_COUNT             6u
#define CBP_TBL_COL_WEIGHT        7u
#define CBP_TBL_ORDER_ROWS        8u
#define CBP_TBL_ORDER_BANK        9u
#define CBP_TBL_CRC               10u
#define CBP_TBL_LOADING           14u
#define CBP_TBL_EMPTY             15u

/* Configuration image */
#define CBP_IMAGE_MAGIC               0xCB50u
#define CBP_IMAGE_BEATS               989u
#define CBP_IMAGE_HEADER_BEAT         0u
#define CBP_IMAGE_COLMAP_BEAT         1u
#define CBP_IMAGE_ORDER_BEAT          4u
#define CBP_IMAGE_PRIOR_BEAT          28u
#define CBP_IMAGE_STRENGTH_BEAT       220u
#define CBP_IMAGE_STRENGTH_LEG_BEATS  96u
#define CBP_IMAGE_TRAILER_BEAT        988u

/* Image header (beat 0, 64-bit) */
#define CBP_HDR_MAGIC_SHIFT       0u
#define CBP_HDR_MAGIC_MASK        0x000000000000FFFFull
#define CBP_HDR_SLOT_SHIFT        16u
#define CBP_HDR_SLOT_MASK         0x0000000000010000ull
#define CBP_HDR_Z_SHIFT           17u
#define CBP_HDR_Z_MASK            0x0000000000FE0000ull
#define CBP_HDR_MB_SHIFT          24u
#define CBP_HDR_MB_MASK           0x000000000F000000ull
#define CBP_HDR_NB_SHIFT          28u
#define CBP_HDR_NB_MASK           0x00000001F0000000ull
#define CBP_HDR_NNZ_SHIFT         33u
#define CBP_HDR_NNZ_MASK          0x000000FE00000000ull
#define CBP_HDR_BEATS_SHIFT       40u
#define CBP_HDR_BEATS_MASK        0x00000F0000000000ull

/* Column map byte of one column */
#define CBP_COLMAP_BANK_SHIFT     0u
#define CBP_COLMAP_BANK_MASK      0x07u
#define CBP_COLMAP_WORD_SHIFT     3u
#define CBP_COLMAP_WORD_MASK      0x18u

/* Ordering entry, four 16-bit entries per image beat */
#define CBP_ORDER_SHIFT_SHIFT       0u
#define CBP_ORDER_SHIFT_MASK        0x003Fu
#define CBP_ORDER_COLUMN_SHIFT      6u
#define CBP_ORDER_COLUMN_MASK       0x07C0u
#define CBP_ORDER_ROW_SHIFT         11u
#define CBP_ORDER_ROW_MASK          0x7800u
#define CBP_ORDER_PAD               0x8000u
#define CBP_ORDER_ENTRIES           96u
#define CBP_ORDER_ENTRIES_PER_BEAT  8u

/* Trailer */
#define CBP_TRAILER_CRC_MASK      0x00000000FFFFFFFFull

/* Stream beats */
#define CBP_SYN_BEATS              12u
#define CBP_COR_BEATS              24u
#define CBP_COR_STATUS_BEAT        24u
#define CBP_POST_BEATS             216u
#define CBP_POST_BEATS_PER_COLUMN  9u

/* tuser of the syndrome and correction streams */
#define CBP_TUSER_SEQ_MASK        0x0FFFFu
#define CBP_SYN_TUSER_SLOT        0x10000u
#define CBP_COR_TUSER_STATUS      0x10000u

/* Correction status beat fields (64-bit) */
#define CBP_ST_SEQ_SHIFT          0u
#define CBP_ST_SEQ_MASK           0x000000000000FFFFull
#define CBP_ST_SLOT               (1ull << 16)
#define CBP_ST_BANK               (1ull << 17)
#define CBP_ST_CONVERGED          (1ull << 18)
#define CBP_ST_REJECTED           (1ull << 19)
#define CBP_ST_SEQ_GAP            (1ull << 20)
#define CBP_ST_LATE               (1ull << 21)
#define CBP_ST_EXPORT_SKIPPED     (1ull << 22)
#define CBP_ST_LEGS_SHIFT         24u
#define CBP_ST_LEGS_MASK          0x000000000F000000ull
#define CBP_ST_ITERATIONS_SHIFT   28u
#define CBP_ST_ITERATIONS_MASK    0x0000000FF0000000ull
#define CBP_ST_CYCLES_SHIFT       36u
#define CBP_ST_CYCLES_MASK        0x00007FF000000000ull
#define CBP_ST_WEIGHT_SHIFT       47u
#define CBP_ST_WEIGHT_MASK        0xFFFF800000000000ull

#endif /* CBP_REGS_H */
