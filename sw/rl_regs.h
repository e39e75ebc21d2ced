/* Reedling-MBIST register map */

#ifndef RL_REGS_H
#define RL_REGS_H

/* Register offsets */
#define RL_ID            0x000u
#define RL_BUILD         0x004u
#define RL_CTRL          0x008u
#define RL_CMD           0x00Cu
#define RL_ABORT         0x010u
#define RL_STATUS        0x014u
#define RL_CSTAT         0x018u
#define RL_CSTAT_POP     0x01Cu
#define RL_ERROR         0x020u
#define RL_IRQ_STATUS    0x024u
#define RL_IRQ_ENABLE    0x028u
#define RL_BUDGET        0x030u
#define RL_WATCHDOG      0x034u
#define RL_HOLD_TIMEOUT  0x038u
#define RL_PAUSE         0x03Cu
#define RL_PROG_LEN      0x040u
#define RL_LOG_COUNT     0x044u
#define RL_DROP_COUNT    0x048u
#define RL_LOG_POP       0x050u
#define RL_LOG_LO        0x054u
#define RL_LOG_HI        0x058u
#define RL_LOG_VALID     0x05Cu
#define RL_FAIL_LO       0x060u
#define RL_FAIL_HI       0x064u
#define RL_TESTED_LO     0x068u
#define RL_TESTED_HI     0x06Cu
#define RL_VERDICT(n)    (0x080u + 4u * (n))
#define RL_REPAIR_SEL    0x0C0u
#define RL_REPAIR_LO     0x0C4u
#define RL_REPAIR_HI     0x0C8u
#define RL_FUSE_STATUS   0x0CCu
#define RL_IMAGE_INDEX   0x0D0u
#define RL_IMAGE_DATA    0x0D4u
#define RL_IMAGE_LEN     0x0D8u
#define RL_SPARE_DEFECT  0x0DCu
#define RL_LANE(i)       (0x100u + 4u * (i))
#define RL_UCODE_OPS(e)  (0x200u + 8u * (e))
#define RL_UCODE_CTL(e)  (0x204u + 8u * (e))

/* Reset values */
#define RL_BUDGET_RESET        0x3FFu
#define RL_WATCHDOG_RESET      0xFFFFFFFFu
#define RL_HOLD_TIMEOUT_RESET  0x400u
#define RL_PAUSE_RESET         16u
#define RL_PROG_LEN_RESET      1u

/* Field masks of the configuration registers */
#define RL_BUDGET_MASK         0x3FFu
#define RL_HOLD_TIMEOUT_MASK   0xFFFFu
#define RL_PAUSE_MASK          0xFFFFFFu
#define RL_PROG_LEN_MASK       0x3Fu
#define RL_REPAIR_SEL_MASK     0x3Fu
#define RL_IMAGE_INDEX_MASK    0xFFu

/* Field masks of the counters */
#define RL_LOG_COUNT_MASK      0x7Fu
#define RL_IMAGE_LEN_MASK      0xFFu

/* ID fields */
#define RL_ID_MAGIC          0x524Cu
#define RL_ID_VERSION_1      1u
#define RL_ID_MAGIC_OF(v)    (((v) >> 16) & 0xFFFFu)
#define RL_ID_VERSION(v)     (((v) >> 8) & 0xFFu)
#define RL_ID_HAS_BIRA       (1u << 0)
#define RL_ID_HAS_SERIAL     (1u << 1)
#define RL_ID_HAS_TAP        (1u << 2)

/* BUILD fields */
#define RL_BUILD_NUM_MEM(v)      ((v) & 0x7Fu)
#define RL_BUILD_NUM_SLOT(v)     (((v) >> 8) & 0xFu)
#define RL_BUILD_FIFO_DEPTH(v)   (((v) >> 16) & 0x7Fu)
#define RL_BUILD_UCODE_DEPTH(v)  (((v) >> 24) & 0x3Fu)

/* CTRL fields */
#define RL_CTRL_STREAM       (1u << 0)

/* ABORT fields */
#define RL_ABORT_GO          (1u << 0)

/* STATUS fields */
#define RL_STATUS_RUNNING          (1u << 0)
#define RL_STATUS_QUEUED(v)        (((v) >> 1) & 0x7u)
#define RL_STATUS_LOCKED           (1u << 4)
#define RL_STATUS_CSTAT            (1u << 5)
#define RL_STATUS_LOG              (1u << 6)
#define RL_STATUS_OVERFLOW         (1u << 7)
#define RL_STATUS_POWER_ON_DONE    (1u << 8)
#define RL_STATUS_POWER_ON_RUNNING (1u << 9)

/* CSTAT fields */
#define RL_CSTAT_SEQ(v)      ((v) & 0xFFu)
#define RL_CSTAT_OPCODE(v)   (((v) >> 8) & 0xFu)
#define RL_CSTAT_SOURCE(v)   (((v) >> 12) & 0x3u)
#define RL_CSTAT_VALID       (1u << 15)
#define RL_CSTAT_CODE(v)     (((v) >> 16) & 0xFFu)

/* Command sources */
#define RL_SOURCE_APB        0u
#define RL_SOURCE_TAP        1u
#define RL_SOURCE_POWER_ON   2u

/* Power-on sequence: steps 0 to 3, then a confirmation run and a merged apply per round.
   Without rl_bira the sequence is steps 0 to 2. */
#define RL_POWER_ON_ROUNDS        2u
#define RL_POWER_ON_STEPS         (4u + 2u * RL_POWER_ON_ROUNDS)
#define RL_POWER_ON_STEPS_NO_BIRA 3u

/* ERROR fields */
#define RL_ERROR_CODE(v)     ((v) & 0xFFu)
#define RL_ERROR_COUNT(v)    (((v) >> 8) & 0xFFFFu)

/* LOG_VALID fields */
#define RL_LOG_VALID_HELD    (1u << 0)

/* IRQ bits */
#define RL_IRQ_COMPLETION    (1u << 0)
#define RL_IRQ_REJECTION     (1u << 1)
#define RL_IRQ_OVERFLOW      (1u << 2)

/* LANE fields */
#define RL_LANE_GROUP(g)     ((g) & 0xFu)
#define RL_LANE_ENABLE       (1u << 4)
#define RL_LANE_WEIGHT(w)    (((w) & 0xFu) << 8)
#define RL_LANE_GROUP_OF(v)  ((v) & 0xFu)
#define RL_LANE_WEIGHT_OF(v) (((v) >> 8) & 0xFu)

/* VERDICT fields, memory 8n + k in VERDICT[n] */
#define RL_VERDICT_OF(v, k)  (((v) >> (4u * (k))) & 0x7u)

/* Commands */
#define RL_OP_RUN            0x1u
#define RL_OP_FUSE_LOAD      0x2u
#define RL_OP_REPAIR_APPLY   0x3u
#define RL_OP_CLEAR_LOG      0x4u
#define RL_OP_SOFT_RESET     0x5u

#define RL_PROG_UCODE        0u
#define RL_PROG_MARCH_C      1u
#define RL_PROG_DIAG_RS      2u

#define RL_CMD_RUN(mask, prog, retest, hold) \
  (RL_OP_RUN | (((mask) & 0xFFFFu) << 4) | (((prog) & 0x3u) << 20) | \
   (((retest) & 0x7u) << 22) | (((hold) & 0x1u) << 25))
#define RL_CMD_FUSE_LOAD     RL_OP_FUSE_LOAD
#define RL_CMD_APPLY(merge)  (RL_OP_REPAIR_APPLY | (((merge) & 0x1u) << 4))
#define RL_CMD_CLEAR_LOG     RL_OP_CLEAR_LOG
#define RL_CMD_SOFT_RESET    RL_OP_SOFT_RESET

/* Status codes */
#define RL_ST_OK             0x00u
#define RL_ST_ABORTED        0x01u
#define RL_ST_TIMEOUT        0x02u
#define RL_ST_SKIPPED        0x03u
#define RL_ST_FUSE_CRC       0x10u
#define RL_ST_FUSE_HEADER    0x11u
#define RL_ST_FUSE_RANGE     0x12u
#define RL_ST_FUSE_NO_ACK    0x13u
#define RL_ST_VERIFY_FAIL    0x14u
#define RL_ST_NO_FUSE_IMAGE  0x15u
#define RL_ST_BAD_OPCODE     0x20u
#define RL_ST_RESERVED_SET   0x21u
#define RL_ST_BAD_GROUP      0x22u
#define RL_ST_BAD_PROGRAM    0x23u
#define RL_ST_OVER_BUDGET    0x24u
#define RL_ST_MIXED_GROUP    0x25u
#define RL_ST_NO_FEATURE     0x26u
#define RL_ST_QUEUE_FULL     0x27u
#define RL_ST_LOCKED         0x28u
#define RL_ST_BAD_ADDRESS    0x29u

/* Microcode operations */
#define RL_UOP_NONE          0x0u
#define RL_UOP_R0            0x1u
#define RL_UOP_R1            0x2u
#define RL_UOP_W0            0x3u
#define RL_UOP_W1            0x4u
#define RL_UOP_DR0           0x5u
#define RL_UOP_DR1           0x6u
#define RL_UOP_PAUSE         0x7u
#define RL_UOPS(k, op)       (((op) & 0xFu) << (4u * (k)))

/* Microcode control word */
#define RL_ORDER_UP          0u
#define RL_ORDER_DOWN        1u
#define RL_ORDER_EITHER      2u
#define RL_SCHEME_FAST_COL   0u
#define RL_SCHEME_FAST_ROW   1u
#define RL_SCHEME_COMPLEMENT 2u
#define RL_BG_SOLID          0u
#define RL_BG_CHECKER        1u
#define RL_BG_ROW_STRIPE     2u
#define RL_BG_COL_STRIPE     3u
#define RL_BG_BIT_INDEX      4u
#define RL_UCTL(order, scheme, bg, select, right) \
  (((order) & 0x3u) | (((scheme) & 0x3u) << 2) | (((bg) & 0x7u) << 4) | \
   (((select) & 0x7u) << 7) | (((right) & 0x1u) << 10))

/* Fail record fields, r is the 64-bit record (LOG_HI << 32 | LOG_LO) */
#define RL_REC_MEMORY(r)     ((unsigned)((r) & 0x3Fu))
#define RL_REC_ADDRESS(r)    ((unsigned)(((r) >> 6) & 0x3FFFu))
#define RL_REC_BIT(r)        ((unsigned)(((r) >> 20) & 0xFFu))
#define RL_REC_ELEMENT(r)    ((unsigned)(((r) >> 28) & 0x1Fu))
#define RL_REC_OPERATION(r)  ((unsigned)(((r) >> 33) & 0x7u))
#define RL_REC_BG_SELECT(r)  ((unsigned)(((r) >> 36) & 0x7u))
#define RL_REC_BG_CODE(r)    ((unsigned)(((r) >> 39) & 0x7u))
#define RL_REC_SECOND(r)     ((unsigned)(((r) >> 42) & 0x1u))
#define RL_REC_RIGHT(r)      ((unsigned)(((r) >> 43) & 0x1u))
#define RL_REC_SERIAL(r)     ((unsigned)(((r) >> 44) & 0x1u))
#define RL_REC_CLASS(r)      ((unsigned)(((r) >> 45) & 0x3u))
#define RL_REC_SUSPECT(r)    ((unsigned)(((r) >> 47) & 0x1u))
#define RL_REC_REPEAT(r)     ((unsigned)(((r) >> 48) & 0xFFu))

/* Retest classes */
#define RL_CLASS_NONE         0u
#define RL_CLASS_STABLE       1u
#define RL_CLASS_INTERMITTENT 2u
#define RL_CLASS_RETEST_ONLY  3u

/* Repair word fields, w is the 56-bit word (REPAIR_HI << 32 | REPAIR_LO) */
#define RL_REPAIR_ROW0(w)     ((unsigned)((w) & 0x3FFFu))
#define RL_REPAIR_ROW0_EN(w)  ((unsigned)(((w) >> 14) & 0x1u))
#define RL_REPAIR_ROW1(w)     ((unsigned)(((w) >> 15) & 0x3FFFu))
#define RL_REPAIR_ROW1_EN(w)  ((unsigned)(((w) >> 29) & 0x1u))
#define RL_REPAIR_COL0(w)     ((unsigned)(((w) >> 30) & 0xFFFu))
#define RL_REPAIR_COL0_EN(w)  ((unsigned)(((w) >> 42) & 0x1u))
#define RL_REPAIR_COL1(w)     ((unsigned)(((w) >> 43) & 0xFFFu))
#define RL_REPAIR_COL1_EN(w)  ((unsigned)(((w) >> 55) & 0x1u))

/* SPARE_DEFECT fields, memory selected by REPAIR_SEL */
#define RL_DEFECT_ROW0       (1u << 0)
#define RL_DEFECT_ROW1       (1u << 1)
#define RL_DEFECT_COL0       (1u << 2)
#define RL_DEFECT_COL1       (1u << 3)

/* FUSE_STATUS fields */
#define RL_FUSE_STATUS_VALID (1u << 0)

/* eFuse image */
#define RL_FUSE_MAGIC        0xF05Eu
#define RL_FUSE_VERSION_1    1u
#define RL_FUSE_VERSION_2    2u
#define RL_FUSE_HEADER(version, entries) \
  ((RL_FUSE_MAGIC << 16) | (((version) & 0xFFu) << 8) | ((entries) & 0xFFu))
#define RL_FUSE_WORD_A(row0, row0_en, row1, row1_en) \
  (((row0) & 0x3FFFu) | (((row0_en) & 0x1u) << 14) | (((row1) & 0x3FFFu) << 15) | \
   (((row1_en) & 0x1u) << 29))
#define RL_FUSE_WORD_B(col0, col0_en, col1, col1_en, memory) \
  (((col0) & 0xFFFu) | (((col0_en) & 0x1u) << 12) | (((col1) & 0xFFFu) << 13) | \
   (((col1_en) & 0x1u) << 25) | (((memory) & 0x3Fu) << 26))
#define RL_FUSE_WORD_C(flags) ((flags) & 0xFu)

/* Verdicts */
#define RL_VERDICT_NOT_TESTED   0u
#define RL_VERDICT_PASS         1u
#define RL_VERDICT_REPAIRABLE   2u
#define RL_VERDICT_UNREPAIRABLE 3u
#define RL_VERDICT_INCOMPLETE   4u
#define RL_VERDICT_FAIL         5u
#define RL_VERDICT_UNCONFIRMED  6u

/* TAP */
#define RL_TAP_IR_IDCODE     0x1u
#define RL_TAP_IR_REGACC     0x8u
#define RL_TAP_IR_BYPASS     0xFu
#define RL_TAP_IDCODE        0x1524C001u

/* REGACC data register, 46 bits shifted least significant bit first */
#define RL_REGACC_ADDR_LSB       32u
#define RL_REGACC_WRITE_BIT      44u
#define RL_REGACC_GO_BIT         45u
#define RL_REGACC_COMPLETED_BIT  32u
#define RL_REGACC_REJECTED_BIT   33u
#define RL_REGACC_CORE_READY_BIT 34u
#define RL_REGACC_PENDING_BIT    35u
#define RL_REGACC_DISCARDED_BIT  36u

#endif
