/* calamander-bp sliding-window front end: register map, table entries and stream fields */
#ifndef CBP_WINDOW_REGS_H
#define CBP_WINDOW_REGS_H

#include <stdint.h>

/* Register offsets */
#define CBP_WINDOW_REG_ID                 0x000u
#define CBP_WINDOW_REG_CONTROL            0x004u
#define CBP_WINDOW_REG_STATUS             0x008u
#define CBP_WINDOW_REG_ERROR              0x00Cu
#define CBP_WINDOW_REG_IRQ_ENABLE         0x010u
#define CBP_WINDOW_REG_GEOMETRY           0x014u
#define CBP_WINDOW_REG_MODES              0x018u
#define CBP_WINDOW_REG_TABLE_LEN          0x01Cu
#define CBP_WINDOW_REG_TIMEOUT            0x020u
#define CBP_WINDOW_REG_NEXT_SEQ           0x024u
#define CBP_WINDOW_REG_BASE_X             0x028u
#define CBP_WINDOW_REG_BASE_Z             0x02Cu
#define CBP_WINDOW_REG_ROUND_NEXT         0x030u
#define CBP_WINDOW_REG_CNT_ROUNDS         0x040u
#define CBP_WINDOW_REG_CNT_STALL          0x044u
#define CBP_WINDOW_REG_CNT_ROUND_LENGTH   0x048u
#define CBP_WINDOW_REG_CNT_NO_FINAL       0x04Cu
#define CBP_WINDOW_REG_CNT_WINDOWS        0x050u
#define CBP_WINDOW_REG_CNT_COMMITS        0x054u
#define CBP_WINDOW_REG_CNT_LOST           0x058u
#define CBP_WINDOW_REG_CNT_DRAINED        0x05Cu
#define CBP_WINDOW_REG_CNT_TIMEOUT        0x060u
#define CBP_WINDOW_REG_CNT_NO_FIRST       0x064u
#define CBP_WINDOW_REG_TABLE_X(i)         (0x400u + 4u * (uint32_t)(i))
#define CBP_WINDOW_REG_TABLE_Z(i)         (0x800u + 4u * (uint32_t)(i))
#define CBP_WINDOW_TABLE_ENTRIES          96u

/* Reset values */
#define CBP_WINDOW_ID_VALUE               0x43425731u
#define CBP_WINDOW_CONTROL_RESET          0x00000000u
#define CBP_WINDOW_STATUS_RESET           0x00000000u
#define CBP_WINDOW_ERROR_RESET            0x00000000u
#define CBP_WINDOW_IRQ_ENABLE_RESET       0x00000000u
#define CBP_WINDOW_GEOMETRY_RESET         0x00401112u
#define CBP_WINDOW_MODES_RESET            0x00000020u
#define CBP_WINDOW_TABLE_LEN_RESET        0x00000000u
#define CBP_WINDOW_TIMEOUT_RESET          2048u
#define CBP_WINDOW_NEXT_SEQ_RESET         1u
#define CBP_WINDOW_COUNTER_RESET          0x00000000u

/* CONTROL */
#define CBP_WINDOW_CONTROL_ENABLE               0x00000001u
#define CBP_WINDOW_CONTROL_CLEAR_COUNTERS       0x00000002u

/* STATUS */
#define CBP_WINDOW_STATUS_ENABLED               0x00000001u
#define CBP_WINDOW_STATUS_CHECKING              0x00000002u
#define CBP_WINDOW_STATUS_IDLE                  0x00000004u
#define CBP_WINDOW_STATUS_DRAINING              0x00000008u
#define CBP_WINDOW_STATUS_X_IN_FLIGHT           0x00000010u
#define CBP_WINDOW_STATUS_Z_IN_FLIGHT           0x00000020u
#define CBP_WINDOW_STATUS_EXPERIMENT_OPEN       0x00000040u
#define CBP_WINDOW_STATUS_FINAL_SEEN            0x00000080u
#define CBP_WINDOW_STATUS_ROUNDS_SHIFT          8u
#define CBP_WINDOW_STATUS_ROUNDS_MASK           0x00003F00u

/* ERROR and IRQ_ENABLE bits */
#define CBP_WINDOW_ERROR_ENABLE_REFUSED   0x00000001u
#define CBP_WINDOW_ERROR_WRITE_REFUSED    0x00000002u
#define CBP_WINDOW_ERROR_ROUND_LENGTH     0x00000004u
#define CBP_WINDOW_ERROR_NO_FINAL         0x00000008u
#define CBP_WINDOW_ERROR_NO_FIRST         0x00000010u
#define CBP_WINDOW_ERROR_TIMEOUT          0x00000020u
#define CBP_WINDOW_ERROR_REJECTED         0x00000040u
#define CBP_WINDOW_ERROR_SKIPPED          0x00000080u
#define CBP_WINDOW_ERROR_UNMATCHED        0x00000100u
#define CBP_WINDOW_ERROR_MALFORMED        0x00000200u
#define CBP_WINDOW_ERROR_MASK             0x000003FFu
#define CBP_WINDOW_IRQ_ENABLE_MASK        0x000003FFu

/* GEOMETRY */
#define CBP_WINDOW_GEOMETRY_W_SHIFT       0u
#define CBP_WINDOW_GEOMETRY_W_MASK        0x0000000Fu
#define CBP_WINDOW_GEOMETRY_C_SHIFT       4u
#define CBP_WINDOW_GEOMETRY_C_MASK        0x000000F0u
#define CBP_WINDOW_GEOMETRY_RB_X_SHIFT    8u
#define CBP_WINDOW_GEOMETRY_RB_X_MASK     0x00000700u
#define CBP_WINDOW_GEOMETRY_RB_Z_SHIFT    12u
#define CBP_WINDOW_GEOMETRY_RB_Z_MASK     0x00007000u
#define CBP_WINDOW_GEOMETRY_Z_SHIFT       16u
#define CBP_WINDOW_GEOMETRY_Z_MASK        0x007F0000u
#define CBP_WINDOW_GEOMETRY(w, c, rb_x, rb_z, z)          \
  (((uint32_t)(w) << CBP_WINDOW_GEOMETRY_W_SHIFT) |       \
   ((uint32_t)(c) << CBP_WINDOW_GEOMETRY_C_SHIFT) |       \
   ((uint32_t)(rb_x) << CBP_WINDOW_GEOMETRY_RB_X_SHIFT) | \
   ((uint32_t)(rb_z) << CBP_WINDOW_GEOMETRY_RB_Z_SHIFT) | \
   ((uint32_t)(z) << CBP_WINDOW_GEOMETRY_Z_SHIFT))

/* Geometry limits */
#define CBP_WINDOW_W_MIN                  2u
#define CBP_WINDOW_W_MAX                  12u
#define CBP_WINDOW_RB_MAX                 6u
#define CBP_WINDOW_SYN_BEATS              12u
#define CBP_WINDOW_Z_MAX                  64u
#define CBP_WINDOW_RING_ROWS              32u
#define CBP_WINDOW_TIMEOUT_MIN            1200u

/* MODES */
#define CBP_WINDOW_MODES_FIRST_MASK_X     0x00000001u
#define CBP_WINDOW_MODES_FIRST_MASK_Z     0x00000002u
#define CBP_WINDOW_MODES_FINAL_MASK_X     0x00000004u
#define CBP_WINDOW_MODES_FINAL_MASK_Z     0x00000008u
#define CBP_WINDOW_MODES_SLOT_X           0x00000010u
#define CBP_WINDOW_MODES_SLOT_Z           0x00000020u

/* TABLE_LEN */
#define CBP_WINDOW_TABLE_LEN_X_SHIFT      0u
#define CBP_WINDOW_TABLE_LEN_X_MASK       0x0000007Fu
#define CBP_WINDOW_TABLE_LEN_Z_SHIFT      8u
#define CBP_WINDOW_TABLE_LEN_Z_MASK       0x00007F00u

/* TIMEOUT, NEXT_SEQ, BASE_X, BASE_Z and ROUND_NEXT */
#define CBP_WINDOW_TIMEOUT_MASK           0x0000FFFFu
#define CBP_WINDOW_NEXT_SEQ_MASK          0x0000FFFFu
#define CBP_WINDOW_ROUND_MASK             0x00FFFFFFu

/* Commit table entry */
#define CBP_WINDOW_ENTRY_SOURCE_SHIFT     0u
#define CBP_WINDOW_ENTRY_SOURCE_MASK      0x0000001Fu
#define CBP_WINDOW_ENTRY_ROUND_SHIFT      5u
#define CBP_WINDOW_ENTRY_ROUND_MASK       0x000001E0u
#define CBP_WINDOW_ENTRY_SHIFT_SHIFT      9u
#define CBP_WINDOW_ENTRY_SHIFT_MASK       0x00007E00u
#define CBP_WINDOW_ENTRY_FRAME            0x00008000u
#define CBP_WINDOW_ENTRY_TARGET_SHIFT     16u
#define CBP_WINDOW_ENTRY_TARGET_MASK      0x001F0000u
#define CBP_WINDOW_ENTRY(source, round, shift, frame, target) \
  (((uint32_t)(source) << CBP_WINDOW_ENTRY_SOURCE_SHIFT) |     \
   ((uint32_t)(round) << CBP_WINDOW_ENTRY_ROUND_SHIFT) |       \
   ((uint32_t)(shift) << CBP_WINDOW_ENTRY_SHIFT_SHIFT) |       \
   ((frame) ? CBP_WINDOW_ENTRY_FRAME : 0u) |                   \
   ((uint32_t)(target) << CBP_WINDOW_ENTRY_TARGET_SHIFT))

/* Round stream tuser */
#define CBP_WINDOW_RND_FIRST              0x1u
#define CBP_WINDOW_RND_FINAL              0x2u

/* Syndrome and commit streams */
#define CBP_WINDOW_SYN_TUSER_SEQ_MASK     0x0FFFFu
#define CBP_WINDOW_SYN_TUSER_SLOT         0x10000u
#define CBP_WINDOW_COMMIT_FRAME_BEATS     24u
#define CBP_WINDOW_COMMIT_STATUS_BEAT     24u
#define CBP_WINDOW_COMMIT_TUSER_STATUS    0x1u

/* Commit status beat fields (64-bit) */
#define CBP_WINDOW_ST_SEQ_SHIFT           0u
#define CBP_WINDOW_ST_SEQ_MASK            0x000000000000FFFFull
#define CBP_WINDOW_ST_TYPE_Z              (1ull << 16)
#define CBP_WINDOW_ST_CONVERGED           (1ull << 17)
#define CBP_WINDOW_ST_FINAL               (1ull << 18)
#define CBP_WINDOW_ST_LOST                (1ull << 19)
#define CBP_WINDOW_ST_ROUNDS_SHIFT        20u
#define CBP_WINDOW_ST_ROUNDS_MASK         0x0000000000F00000ull
#define CBP_WINDOW_ST_FIRST_ROUND_SHIFT   24u
#define CBP_WINDOW_ST_FIRST_ROUND_MASK    0x0000FFFFFF000000ull

#endif /* CBP_WINDOW_REGS_H */
