#ifndef MT_REGS_H
#define MT_REGS_H

#include <stdint.h>

/* byte offsets */
#define MT_ID 0x000u
#define MT_STATUS 0x004u
#define MT_IRQ_STATUS 0x008u
#define MT_IRQ_ENABLE 0x00Cu
#define MT_CAPS 0x010u
#define MT_CLOCK_CTRL 0x014u
#define MT_LMS_CTRL 0x018u
#define MT_LMS_STATUS 0x01Cu
#define MT_STAGE_NORMAL 0x040u
#define MT_STAGE_RECOVERY 0x060u
#define MT_ACTIVE_NORMAL 0x080u
#define MT_ACTIVE_RECOVERY 0x0A0u
#define MT_APPLY 0x0C0u
#define MT_JOB_PUSH 0x100u
#define MT_ABORT 0x104u
#define MT_RECOVER 0x108u
#define MT_RELEASE 0x10Cu
#define MT_TAG_UNRESERVE 0x110u
#define MT_EW0 0x114u
#define MT_EW1 0x118u
#define MT_EW_CTRL 0x11Cu
#define MT_REC0 0x120u
#define MT_REC1 0x124u
#define MT_REC_POP 0x128u
#define MT_EW_READERS 0x12Cu
#define MT_JOB_PUSH_B 0x130u
#define MT_COUNTERS 0x140u
#define MT_COUNT_CLEAR 0x17Cu
#define MT_R1_STAGE_NORMAL 0x200u
#define MT_R1_STAGE_RECOVERY 0x220u
#define MT_R1_ACTIVE_NORMAL 0x240u
#define MT_R1_ACTIVE_RECOVERY 0x260u
#define MT_ENC_GROUP 0x300u
#define MT_OEC_OPEN 0x304u
#define MT_OEC_REBUILD 0x308u
#define MT_OEC_STATUS 0x30Cu
#define MT_CTX_STATUS(c) (0x310u + 0x10u * (c))
#define MT_CTX_FLAGS(c) (0x314u + 0x10u * (c))
#define MT_CTX_BITMAP_LO(c) (0x318u + 0x10u * (c))
#define MT_CTX_BITMAP_HI(c) (0x31Cu + 0x10u * (c))
#define MT_OEC_CONTEXTS 4u

#define MT_ID_VALUE 0x4D540100u

/* parameter registers, offsets within a set */
#define MT_PARAM_TARGET0 0x00u
#define MT_PARAM_TARGET1 0x04u
#define MT_PARAM_NP(n) (0x08u + 4u * (n))
#define MT_PARAM_DET_SCALE 0x18u
#define MT_PARAM_DEC_CTRL 0x1Cu
#define MT_PARAM_REGS 8u

#define MT_TARGET0_RESET 0x00020C0Au
#define MT_TARGET1_RESET 0x00000000u
#define MT_NP_RESET 0x00000000u
#define MT_DET_SCALE_RESET 0x01040302u
#define MT_DEC_CTRL_RESET 0x0A280621u

/* reader 1 block, offsets within a block; target and predictor fields as in a set */
#define MT_R1_TARGET0 0x00u
#define MT_R1_TARGET1 0x04u
#define MT_R1_NP(n) (0x08u + 4u * (n))
#define MT_R1_DET_SCALE 0x18u
#define MT_R1_READER_MODE 0x1Cu
#define MT_R1_REGS 8u

#define MT_R1_TARGET0_RESET 0x00020C0Au
#define MT_R1_TARGET1_RESET 0x00000000u
#define MT_R1_NP_RESET 0x00000000u
#define MT_R1_DET_SCALE_RESET 0x00000002u
#define MT_READER_MODE_RESET 0x00000000u

/* field access: value of a field, and a field placed in a register */
#define MT_GET(reg, field) (((reg) >> field##_SHIFT) & field##_MASK)
#define MT_SET(field, value) (((uint32_t)(value) & field##_MASK) << field##_SHIFT)

/* CAPS */
#define MT_CAPS_READERS_SHIFT 0
#define MT_CAPS_READERS_MASK 0xFu
#define MT_CAPS_CODE_B (1u << 4)
#define MT_CAPS_VALUE 0x00000012u

/* CLOCK_CTRL */
#define MT_CLOCK_CTRL_ENGINE_CLOCKS_ON_SHIFT 0
#define MT_CLOCK_CTRL_ENGINE_CLOCKS_ON_MASK 0x1u
#define MT_CLOCK_CTRL_RESET 0x00000000u

/* LMS_CTRL */
#define MT_LMS_CTRL_EN0 (1u << 0)
#define MT_LMS_CTRL_EN1 (1u << 1)
#define MT_LMS_CTRL_MU_SHIFT 4
#define MT_LMS_CTRL_MU_MASK 0x7u
#define MT_LMS_CTRL_RESET 0x00000020u

/* LMS_STATUS */
#define MT_LMS_STATUS_VERSION_SHIFT 0
#define MT_LMS_STATUS_VERSION_MASK 0xFFFFu
#define MT_LMS_STATUS_TRAINING (1u << 16)
#define MT_LMS_STATUS_PLACES_SHIFT 17
#define MT_LMS_STATUS_PLACES_MASK 0x3u

/* STATUS */
#define MT_STATUS_QUEUED_SHIFT 0
#define MT_STATUS_QUEUED_MASK 0x1Fu
#define MT_STATUS_BUSY_SHIFT 8
#define MT_STATUS_BUSY_MASK 0xFFu
#define MT_STATUS_HELD_SHIFT 16
#define MT_STATUS_HELD_MASK 0xFFu
#define MT_STATUS_RECORD_SHIFT 24
#define MT_STATUS_RECORD_MASK 0x1u

/* IRQ_STATUS and IRQ_ENABLE */
#define MT_IRQ_RECORD (1u << 0)
#define MT_IRQ_JOB_REJECT (1u << 1)
#define MT_IRQ_UNKNOWN_TAG (1u << 2)
#define MT_IRQ_ABORT_UNKNOWN (1u << 3)
#define MT_IRQ_RECORD_OVERFLOW (1u << 4)
#define MT_IRQ_ENC_ERROR (1u << 5)
#define MT_IRQ_MEMBER_DROP (1u << 6)
#define MT_IRQ_GROUP_BROKEN (1u << 7)
#define MT_IRQ_ENABLE_RESET 0x00000000u

/* APPLY, each set with its reader 1 block */
#define MT_APPLY_NORMAL (1u << 0)
#define MT_APPLY_RECOVERY (1u << 1)

/* TARGET0, tap n of 0 to 3, and TARGET1 */
#define MT_TARGET0_TAP_SHIFT(n) (8 * (n))
#define MT_TARGET_TAP_MASK 0x3Fu

/* NPn: set 2n in the low half, set 2n + 1 in the high half */
#define MT_NP_P1_SHIFT(half) (16 * (half))
#define MT_NP_P2_SHIFT(half) (16 * (half) + 8)
#define MT_NP_COEF_MASK 0x1Fu

/* DET_SCALE */
#define MT_DET_SCALE_DSHIFT_SHIFT 0
#define MT_DET_SCALE_DSHIFT_MASK 0x7u
#define MT_DET_SCALE_ASHIFT_SHIFT 8
#define MT_DET_SCALE_ASHIFT_MASK 0x7u
#define MT_DET_SCALE_OSHIFT_SHIFT 16
#define MT_DET_SCALE_OSHIFT_MASK 0xFu
#define MT_DET_SCALE_OSCALE_SHIFT 24
#define MT_DET_SCALE_OSCALE_MASK 0xFu

/* R1_DET_SCALE */
#define MT_R1_DET_SCALE_DSHIFT_SHIFT 0
#define MT_R1_DET_SCALE_DSHIFT_MASK 0x7u

/* READER_MODE, where 3 acts as reader 0 alone */
#define MT_READER_MODE_SHIFT 0
#define MT_READER_MODE_MASK 0x3u
#define MT_MODE_READER0 0u
#define MT_MODE_READER1 1u
#define MT_MODE_JOINT 2u

/* DEC_CTRL */
#define MT_DEC_CTRL_OFFSET_SHIFT 0
#define MT_DEC_CTRL_OFFSET_MASK 0x7u
#define MT_DEC_CTRL_OFFSET_B_SHIFT 4
#define MT_DEC_CTRL_OFFSET_B_MASK 0x7u
#define MT_DEC_CTRL_PASS_CAP_SHIFT 8
#define MT_DEC_CTRL_PASS_CAP_MASK 0x7u
#define MT_DEC_CTRL_ITER_CAP_SHIFT 16
#define MT_DEC_CTRL_ITER_CAP_MASK 0x3Fu
#define MT_DEC_CTRL_BUDGET_SHIFT 24
#define MT_DEC_CTRL_BUDGET_MASK 0x3Fu

/* JOB_PUSH and JOB_PUSH_B, ABORT, RELEASE, TAG_UNRESERVE */
#define MT_JOB_TAG_SHIFT 0
#define MT_JOB_TAG_MASK 0xFFu
#define MT_JOB_IN_ORDER (1u << 8)
#define MT_JOB_HOLD_ON_FAIL (1u << 9)
#define MT_JOB_MEMBER (1u << 10)
#define MT_JOB_INDEX_SHIFT 11
#define MT_JOB_INDEX_MASK 0x3Fu
#define MT_JOB_GROUP_SHIFT 17
#define MT_JOB_GROUP_MASK 0x7FFFu

/* RECOVER */
#define MT_RECOVER_HELD_TAG_SHIFT 0
#define MT_RECOVER_HELD_TAG_MASK 0xFFu
#define MT_RECOVER_NEW_TAG_SHIFT 8
#define MT_RECOVER_NEW_TAG_MASK 0xFFu

/* EW0, EW1, EW_CTRL */
#define MT_EW_FIRST_SHIFT 0
#define MT_EW_FIRST_MASK 0xFFFFu
#define MT_EW_LAST_SHIFT 16
#define MT_EW_LAST_MASK 0xFFFFu
#define MT_EW_CTRL_EW0 (1u << 0)
#define MT_EW_CTRL_EW1 (1u << 1)
#define MT_EW_RESET 0x00000000u
#define MT_EW_CTRL_RESET 0x00000000u

/* EW_READERS, one field a window */
#define MT_EW_READERS_SHIFT(window) (2 * (window))
#define MT_EW_READERS_MASK 0x3u
#define MT_EW_BOTH 0u
#define MT_EW_READER0 1u
#define MT_EW_READER1 2u
#define MT_EW_READERS_RESET 0x00000000u

/* REC0 and REC1 */
#define MT_REC0_VALID (1u << 31)
#define MT_REC0_TAG_SHIFT 0
#define MT_REC0_TAG_MASK 0xFFu
#define MT_REC0_STATUS_SHIFT 8
#define MT_REC0_STATUS_MASK 0x7u
#define MT_REC0_PASSES_SHIFT 12
#define MT_REC0_PASSES_MASK 0x7u
#define MT_REC0_ITERS_SHIFT 16
#define MT_REC0_ITERS_MASK 0x3Fu
#define MT_REC0_HELD (1u << 24)
#define MT_REC0_CODE (1u << 25)
#define MT_REC1_UNSAT_SHIFT 0
#define MT_REC1_UNSAT_MASK 0xFFFu
#define MT_REC1_TRAINED (1u << 12)
#define MT_REC1_VERSION_SHIFT 16
#define MT_REC1_VERSION_MASK 0xFFu

/* completion status */
#define MT_ST_GOOD 0u
#define MT_ST_FAILED 1u
#define MT_ST_MISCORRECTED 2u
#define MT_ST_ABORTED 3u
#define MT_ST_FORMAT_ERROR 4u
#define MT_ST_RECOVERED 5u
#define MT_ST_RECOVERY_MISMATCH 6u

/* counters, at MT_COUNTERS + 4 * index */
#define MT_CNT_SECTORS 0u
#define MT_CNT_GOOD 1u
#define MT_CNT_FAILED 2u
#define MT_CNT_MISCORRECTED 3u
#define MT_CNT_ABORTED 4u
#define MT_CNT_FORMAT_ERROR 5u
#define MT_CNT_UNKNOWN 6u
#define MT_CNT_RECORD_DROPS 7u
#define MT_CNT_ITERATIONS 8u
#define MT_CNT_PASSES 9u
#define MT_CNT_RECOVERED 10u
#define MT_CNT_RECOVERY_MISMATCH 11u
#define MT_COUNTER(index) (MT_COUNTERS + 4u * (index))

/* ENC_GROUP: G data and E parity payloads a group, G + E at most 64 */
#define MT_ENC_GROUP_G_SHIFT 0
#define MT_ENC_GROUP_G_MASK 0x3Fu
#define MT_ENC_GROUP_E_SHIFT 8
#define MT_ENC_GROUP_E_MASK 0x3u
#define MT_ENC_GROUP_ENABLE (1u << 16)
#define MT_ENC_GROUP_CODE (1u << 24)
#define MT_ENC_GROUP_RESET 0x00000000u

/* OEC_OPEN */
#define MT_OEC_OPEN_GROUP_SHIFT 0
#define MT_OEC_OPEN_GROUP_MASK 0x7FFFu
#define MT_OEC_OPEN_G_SHIFT 16
#define MT_OEC_OPEN_G_MASK 0x3Fu
#define MT_OEC_OPEN_E_SHIFT 24
#define MT_OEC_OPEN_E_MASK 0x3u
#define MT_OEC_OPEN_CTX_SHIFT 28
#define MT_OEC_OPEN_CTX_MASK 0x3u
#define MT_OEC_OPEN_CODE (1u << 31)

/* OEC_REBUILD, with index b only where MT_OEC_REBUILD_B_NAMED is set */
#define MT_OEC_REBUILD_TAG_SHIFT 0
#define MT_OEC_REBUILD_TAG_MASK 0xFFu
#define MT_OEC_REBUILD_CTX_SHIFT 8
#define MT_OEC_REBUILD_CTX_MASK 0x3u
#define MT_OEC_REBUILD_A_SHIFT 16
#define MT_OEC_REBUILD_A_MASK 0x3Fu
#define MT_OEC_REBUILD_B_SHIFT 24
#define MT_OEC_REBUILD_B_MASK 0x3Fu
#define MT_OEC_REBUILD_B_NAMED (1u << 31)

/* OEC_STATUS */
#define MT_OEC_STATUS_BUSY (1u << 0)
#define MT_OEC_STATUS_CTX_SHIFT 4
#define MT_OEC_STATUS_CTX_MASK 0x3u
#define MT_OEC_STATUS_TAG_SHIFT 8
#define MT_OEC_STATUS_TAG_MASK 0xFFu

/* CTX_STATUS */
#define MT_CTX_STATUS_GROUP_SHIFT 0
#define MT_CTX_STATUS_GROUP_MASK 0x7FFFu
#define MT_CTX_STATUS_OPEN (1u << 15)
#define MT_CTX_STATUS_G_SHIFT 16
#define MT_CTX_STATUS_G_MASK 0x3Fu
#define MT_CTX_STATUS_E_SHIFT 22
#define MT_CTX_STATUS_E_MASK 0x3u
#define MT_CTX_STATUS_COUNT_SHIFT 24
#define MT_CTX_STATUS_COUNT_MASK 0x7Fu
#define MT_CTX_STATUS_CODE (1u << 31)

/* CTX_FLAGS */
#define MT_CTX_FLAGS_BROKEN (1u << 0)
#define MT_CTX_FLAGS_NOT_COLLECTED (1u << 1)
#define MT_CTX_FLAGS_FROZEN (1u << 2)
#define MT_CTX_FLAGS_COLLECTING (1u << 3)

#endif
