/* =============================================================================
 * nas_lsu_regs.h : Nasturtium-LSU register offsets and fields
 * ============================================================================= */

#ifndef NAS_LSU_REGS_H
#define NAS_LSU_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (bytes, every register is 64 bits wide)
 * ----------------------------------------------------------------------------- */
#define NAS_LSU_REG_CONTROL             0x00u
#define NAS_LSU_REG_EPOCH_INTERVAL      0x08u
#define NAS_LSU_REG_EPOCH_COUNT         0x10u
#define NAS_LSU_REG_CNT_FORWARD         0x18u
#define NAS_LSU_REG_CNT_ORD_FLUSH       0x20u
#define NAS_LSU_REG_CNT_COH_REPLAY      0x28u
#define NAS_LSU_REG_CNT_SQ_CMP0         0x30u
#define NAS_LSU_REG_CNT_SQ_CMP1         0x38u
#define NAS_LSU_REG_CNT_TRAIN           0x40u
#define NAS_LSU_REG_CNT_TRAIN_DROP      0x48u

/* -----------------------------------------------------------------------------
 * CONTROL fields
 * ----------------------------------------------------------------------------- */
#define NAS_LSU_CONTROL_TRAIN_EN_SHIFT  0u
#define NAS_LSU_CONTROL_TRAIN_EN        (1ull << NAS_LSU_CONTROL_TRAIN_EN_SHIFT)
#define NAS_LSU_CONTROL_CLEAR_SHIFT     1u
#define NAS_LSU_CONTROL_CLEAR           (1ull << NAS_LSU_CONTROL_CLEAR_SHIFT)
#define NAS_LSU_CONTROL_RESET           NAS_LSU_CONTROL_TRAIN_EN

/* -----------------------------------------------------------------------------
 * EPOCH_INTERVAL and EPOCH_COUNT fields
 * ----------------------------------------------------------------------------- */
#define NAS_LSU_EPOCH_INTERVAL_MASK     0xffffffffull
#define NAS_LSU_EPOCH_INTERVAL_NEVER    0ull
#define NAS_LSU_EPOCH_INTERVAL_RESET    NAS_LSU_EPOCH_INTERVAL_NEVER
#define NAS_LSU_EPOCH_COUNT_MASK        0xffffffffull

/* -----------------------------------------------------------------------------
 * Event counters (64 bits, read-only, zero after reset)
 * ----------------------------------------------------------------------------- */
#define NAS_LSU_CNT_MASK                0xffffffffffffffffull
#define NAS_LSU_CNT_FIRST               NAS_LSU_REG_CNT_FORWARD
#define NAS_LSU_CNT_LAST                NAS_LSU_REG_CNT_TRAIN_DROP

#endif /* NAS_LSU_REGS_H */
