/* Reedling-LBIST register map */

#ifndef RL_LBIST_REGS_H
#define RL_LBIST_REGS_H

/* Register offsets */
#define RL_LBIST_ID               0x000u
#define RL_LBIST_BUILD            0x004u
#define RL_LBIST_MAX_SHIFT        0x008u
#define RL_LBIST_CMD              0x010u
#define RL_LBIST_STATUS           0x014u
#define RL_LBIST_IRQ              0x018u
#define RL_LBIST_IRQ_ENABLE       0x01Cu
#define RL_LBIST_ERROR            0x020u
#define RL_LBIST_MISR_LO          0x024u
#define RL_LBIST_MISR_HI          0x028u
#define RL_LBIST_POWERON          0x030u
#define RL_LBIST_SHIFT_LEN        0x040u
#define RL_LBIST_PATTERN_COUNT    0x044u
#define RL_LBIST_STOP             0x048u
#define RL_LBIST_CAPTURE          0x04Cu
#define RL_LBIST_DOMAIN_MASK      0x050u
#define RL_LBIST_CAPTURE_TIMEOUT  0x054u
#define RL_LBIST_SEED_LO          0x058u
#define RL_LBIST_SEED_HI          0x05Cu
#define RL_LBIST_SIGNATURE_LO     0x060u
#define RL_LBIST_SIGNATURE_HI     0x064u
#define RL_LBIST_TESTER_CFG       0x068u
#define RL_LBIST_CHAIN_MASK(n)    (0x080u + 4u * (n))
#define RL_LBIST_CHAIN_MASK_WORDS 8u

/* Configuration registers, locked while busy or in a tester session */
#define RL_LBIST_CONFIG_FIRST     0x040u
#define RL_LBIST_CONFIG_LAST      0x09Cu

/* Reset values */
#define RL_LBIST_ID_VALUE                0x4C420100u
#define RL_LBIST_CAPTURE_RESET           0x00000412u
#define RL_LBIST_CAPTURE_TIMEOUT_RESET   0x00000100u

/* BUILD fields */
#define RL_LBIST_BUILD_NUM_CHAIN(v)      ((v) & 0x1FFu)
#define RL_LBIST_BUILD_NUM_SCAN_IN(v)    (((v) >> 9) & 0x1Fu)
#define RL_LBIST_BUILD_NUM_SCAN_OUT(v)   (((v) >> 14) & 0x1Fu)
#define RL_LBIST_BUILD_NUM_DOMAIN(v)     (((v) >> 19) & 0xFu)
#define RL_LBIST_BUILD_HAS_TDR           (1u << 23)

/* MAX_SHIFT fields */
#define RL_LBIST_MAX_SHIFT_OF(v)         ((v) & 0xFFFFu)

/* CMD fields and opcodes */
#define RL_LBIST_CMD_OPCODE_MASK         0xFu
#define RL_LBIST_OP_START_LBIST          0x1u
#define RL_LBIST_OP_ENTER_COMPRESSION    0x2u
#define RL_LBIST_OP_ENTER_BYPASS         0x3u
#define RL_LBIST_OP_EXIT_TESTER          0x4u
#define RL_LBIST_OP_ABORT                0x5u
#define RL_LBIST_OP_CLEAR_STATUS         0x6u

/* STATUS fields */
#define RL_LBIST_STATUS_BUSY             (1u << 0)
#define RL_LBIST_STATUS_MODE(v)          (((v) >> 1) & 0x3u)
#define RL_LBIST_STATUS_CODEC_SCAN       (1u << 3)
#define RL_LBIST_STATUS_RESULT(v)        (((v) >> 4) & 0x7u)
#define RL_LBIST_STATUS_TIMEOUT_SOURCE(v) (((v) >> 8) & 0xFu)
#define RL_LBIST_STATUS_TESTER_PROTOCOL  (1u << 12)
#define RL_LBIST_STATUS_TESTER_TIMEOUT   (1u << 13)
#define RL_LBIST_STATUS_OCC_READY        (1u << 14)
#define RL_LBIST_STATUS_OCC_TEST         (1u << 15)
#define RL_LBIST_STATUS_CAPTURES(v)      (((v) >> 16) & 0xFFFFu)

/* Session modes */
#define RL_LBIST_MODE_IDLE               0u
#define RL_LBIST_MODE_LBIST              1u
#define RL_LBIST_MODE_COMPRESSION        2u
#define RL_LBIST_MODE_BYPASS             3u

/* Completion results */
#define RL_LBIST_RESULT_NONE             0u
#define RL_LBIST_RESULT_PASS             1u
#define RL_LBIST_RESULT_FAIL             2u
#define RL_LBIST_RESULT_ABORTED          3u
#define RL_LBIST_RESULT_TIMEOUT          4u
#define RL_LBIST_RESULT_ERROR            5u

/* Time-out sources beyond the domain indices 0 to 7 */
#define RL_LBIST_SOURCE_SWITCH           8u
#define RL_LBIST_SOURCE_WATCHDOG         9u

/* IRQ and IRQ_ENABLE fields */
#define RL_LBIST_IRQ_DONE                (1u << 0)
#define RL_LBIST_IRQ_ENABLE_EN           (1u << 0)

/* ERROR fields */
#define RL_LBIST_ERROR_CODE(v)           ((v) & 0x1Fu)
#define RL_LBIST_ERROR_SOURCE(v)         (((v) >> 5) & 0x3u)
#define RL_LBIST_ERROR_COUNT(v)          (((v) >> 8) & 0xFFu)
#define RL_LBIST_ERROR_COUNT_MAX         255u

/* Rejection sources */
#define RL_LBIST_ERROR_SOURCE_APB        0u
#define RL_LBIST_ERROR_SOURCE_TDR        1u
#define RL_LBIST_ERROR_SOURCE_POWERON    2u

/* Rejection codes, in check order */
#define RL_LBIST_ERR_NONE                0u
#define RL_LBIST_ERR_BAD_ACCESS          1u
#define RL_LBIST_ERR_LOCKED              2u
#define RL_LBIST_ERR_UNKNOWN_OPCODE      3u
#define RL_LBIST_ERR_RESERVED_BITS       4u
#define RL_LBIST_ERR_BUSY                5u
#define RL_LBIST_ERR_NOT_ALLOWED         6u
#define RL_LBIST_ERR_OCC_NOT_READY       7u
#define RL_LBIST_ERR_SHIFT_LEN           8u
#define RL_LBIST_ERR_PATTERN_COUNT       9u
#define RL_LBIST_ERR_STOP                10u
#define RL_LBIST_ERR_DOMAIN_MASK         11u
#define RL_LBIST_ERR_PULSES              12u
#define RL_LBIST_ERR_DIVIDER             13u
#define RL_LBIST_ERR_CAPTURE_TIMEOUT     14u
#define RL_LBIST_ERR_SEED                15u

/* POWERON fields */
#define RL_LBIST_POWERON_AUTOSTART       (1u << 0)
#define RL_LBIST_POWERON_LBIST_DONE      (1u << 1)
#define RL_LBIST_POWERON_LBIST_PASS      (1u << 2)

/* Configuration field masks */
#define RL_LBIST_SHIFT_LEN_MASK          0xFFFFu
#define RL_LBIST_PATTERN_COUNT_MASK      0xFFFFu
#define RL_LBIST_CAPTURE_TIMEOUT_MASK    0xFFFFu
#define RL_LBIST_DOMAIN_MASK_MASK        0xFFu

/* STOP fields */
#define RL_LBIST_STOP_PATTERN(k)         ((k) & 0xFFFFu)
#define RL_LBIST_STOP_EN                 (1u << 16)

/* CAPTURE fields */
#define RL_LBIST_CAPTURE_VALUE(pulses, divider, settle) \
  (((pulses) & 0x3u) | (((divider) & 0xFu) << 4) | (((settle) & 0xFFu) << 8))
#define RL_LBIST_CAPTURE_PULSES(v)       ((v) & 0x3u)
#define RL_LBIST_CAPTURE_DIVIDER(v)      (((v) >> 4) & 0xFu)
#define RL_LBIST_CAPTURE_SETTLE(v)       (((v) >> 8) & 0xFFu)

/* TESTER_CFG fields */
#define RL_LBIST_TESTER_PATTERN_MASK_EN  (1u << 0)

/* TDR, 43 bits, bit 0 shifted out first */
#define RL_LBIST_TDR_LENGTH              43u
#define RL_LBIST_TDR_ADDR_LSB            32u
#define RL_LBIST_TDR_WRITE_BIT           42u
#define RL_LBIST_TDR_ERROR_BIT           32u
#define RL_LBIST_TDR_READY_BIT           33u
#define RL_LBIST_TDR_FRAME(write, offset, data) \
  ((((unsigned long long)((write) & 0x1u)) << 42) | \
   (((unsigned long long)(((offset) >> 2) & 0x3FFu)) << 32) | \
   ((unsigned long long)((data) & 0xFFFFFFFFu)))

#endif
