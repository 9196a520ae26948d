/* ==========================================================================
 * nwl_regs.h : Newlyn-PRS register map for software
 * ========================================================================== */
#ifndef NWL_REGS_H
#define NWL_REGS_H

/* --------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */
#define NWL_REG_ID             0x000u
#define NWL_REG_VERSION        0x004u
#define NWL_REG_CTRL           0x008u
#define NWL_REG_STATUS         0x00Cu
#define NWL_REG_IRQ_STATUS     0x010u
#define NWL_REG_IRQ_ENABLE     0x014u
#define NWL_REG_EPOCH          0x018u
#define NWL_REG_INFLIGHT       0x01Cu
#define NWL_REG_COMMIT_STATUS  0x020u
#define NWL_REG_COMMIT_SEQ     0x024u
#define NWL_REG_BANK_STATUS    0x028u
#define NWL_REG_COMMIT_CRC     0x02Cu
#define NWL_REG_COMMIT_CTRL    0x030u
#define NWL_REG_CHECK_CTRL     0x034u
#define NWL_REG_CHECK_STATUS   0x038u
#define NWL_REG_CHECK_CRC      0x03Cu
#define NWL_REG_DATA(n)        (0x040u + 4u * (unsigned)(n))
#define NWL_REG_CMD            0x070u
#define NWL_REG_CNT_STARTS     0x080u
#define NWL_REG_CNT_WIN_DROP   0x084u
#define NWL_REG_CNT_START_DROP 0x088u
#define NWL_REG_CNT_RES_DROP   0x08Cu
#define NWL_REG_CNT_RX_BREAK   0x090u
#define NWL_REG_CNT_ORPHAN     0x094u
#define NWL_REG_CNT_RESULTS    0x098u
#define NWL_REG_CNT_ECC_CORR   0x09Cu
#define NWL_REG_CNT_ECC_UNCORR 0x0A0u
#define NWL_REG_CNT_COMMIT     0x0A4u
#define NWL_REG_CNT_REVERT     0x0A8u
#define NWL_REG_CNT_REFUSED    0x0ACu
#define NWL_REG_ECC_LOG        0x0B0u
#define NWL_REG_CNT_KIND(k)    (0x0C0u + 4u * (unsigned)(k))

#define NWL_DATA_WORDS         12u
#define NWL_KIND_COUNT         11u

/* --------------------------------------------------------------------------
 * Fixed values
 * -------------------------------------------------------------------------- */
#define NWL_ID_VALUE           0x4E574C50u
#define NWL_VERSION_VALUE      0x00030000u

/* --------------------------------------------------------------------------
 * CTRL and STATUS
 * -------------------------------------------------------------------------- */
#define NWL_CTRL_PARSE_EN      (1u << 0)

#define NWL_STATUS_PARSE_EN    (1u << 0)
#define NWL_STATUS_DONE        (1u << 1)
#define NWL_STATUS_BUSY        (1u << 2)
#define NWL_STATUS_CHECK_BUSY  (1u << 3)

/* --------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * -------------------------------------------------------------------------- */
#define NWL_IRQ_TBL_ERR        (1u << 0)
#define NWL_IRQ_ADDR_ERR       (1u << 1)
#define NWL_IRQ_WIN_DROP       (1u << 2)
#define NWL_IRQ_RES_DROP       (1u << 3)
#define NWL_IRQ_RX_BREAK       (1u << 4)
#define NWL_IRQ_ORPHAN         (1u << 5)
#define NWL_IRQ_COMMIT_REFUSED (1u << 6)
#define NWL_IRQ_DRAIN_DONE     (1u << 7)
#define NWL_IRQ_CHECK_DONE     (1u << 8)
#define NWL_IRQ_ECC_CORR       (1u << 9)
#define NWL_IRQ_ECC_UNCORR     (1u << 10)
#define NWL_IRQ_ALL            0x7FFu

/* --------------------------------------------------------------------------
 * EPOCH and INFLIGHT
 * -------------------------------------------------------------------------- */
#define NWL_EPOCH_VALUE(r)          ((r) & 0xFFu)
#define NWL_EPOCH_BANK(r)           (((r) >> 8) & 1u)
#define NWL_INFLIGHT_BANK0(r)       ((r) & 0x1FFu)
#define NWL_INFLIGHT_BANK1(r)       (((r) >> 16) & 0x1FFu)

/* --------------------------------------------------------------------------
 * COMMIT_STATUS, COMMIT_CTRL and BANK_STATUS
 * -------------------------------------------------------------------------- */
#define NWL_COMMIT_SEEN                (1u << 0)
#define NWL_COMMIT_ACCEPTED            (1u << 1)
#define NWL_COMMIT_ACTION(r)           (((r) >> 2) & 3u)
#define NWL_COMMIT_REASON(r)           (((r) >> 4) & 0xFu)

#define NWL_COMMIT_REASON_NONE         0u
#define NWL_COMMIT_REASON_NOT_ARMED    1u
#define NWL_COMMIT_REASON_NOT_CHECKED  2u
#define NWL_COMMIT_REASON_CHECK_FAILED 3u
#define NWL_COMMIT_REASON_CRC_MISMATCH 4u
#define NWL_COMMIT_REASON_BANK_IN_USE  5u
#define NWL_COMMIT_REASON_ACCESS_BUSY  6u
#define NWL_COMMIT_REASON_NO_REVERT    7u

#define NWL_ACTION_NONE                0u
#define NWL_ACTION_COMMIT              1u
#define NWL_ACTION_REVERT              2u
#define NWL_COMMIT_CTRL_ACTION(a)      ((unsigned)(a) & 3u)
#define NWL_COMMIT_CTRL_STROBE         (1u << 8)

#define NWL_BANK_ACTIVE(r)             ((r) & 1u)
#define NWL_BANK_IN_USE(r, b)          (((r) >> (1u + (unsigned)(b))) & 1u)
#define NWL_BANK_COMMITTED(r, b)       (((r) >> (3u + (unsigned)(b))) & 1u)
#define NWL_BANK_CHECKED(r, b)         (((r) >> (5u + (unsigned)(b))) & 1u)

/* --------------------------------------------------------------------------
 * CHECK_CTRL and CHECK_STATUS
 * -------------------------------------------------------------------------- */
#define NWL_CHECK_START                (1u << 0)
#define NWL_CHECK_BUSY                 (1u << 0)
#define NWL_CHECK_DONE                 (1u << 1)
#define NWL_CHECK_PASS                 (1u << 2)
#define NWL_CHECK_BANK(r)              (((r) >> 3) & 1u)
#define NWL_CHECK_RULE(r)              (((r) >> 4) & 0xFu)
#define NWL_CHECK_STEP(r)              (((r) >> 8) & 0xFu)
#define NWL_CHECK_INDEX(r)             (((r) >> 12) & 0x1Fu)
#define NWL_CHECK_CYCLES               600u

/* --------------------------------------------------------------------------
 * ECC_LOG, write NWL_ECC_LOG_VALID to clear
 * -------------------------------------------------------------------------- */
#define NWL_ECC_LOG_VALID              (1u << 0)
#define NWL_ECC_LOG_UNCORR             (1u << 1)
#define NWL_ECC_LOG_TABLE              (1u << 2)
#define NWL_ECC_LOG_ENGINE(r)          (((r) >> 3) & 1u)
#define NWL_ECC_LOG_BANK(r)            (((r) >> 4) & 1u)
#define NWL_ECC_LOG_STEP(r)            (((r) >> 8) & 0xFu)
#define NWL_ECC_LOG_INDEX(r)           (((r) >> 12) & 0xFu)
#define NWL_ECC_LOG_CHUNK(r)           (((r) >> 16) & 7u)

/* --------------------------------------------------------------------------
 * CMD
 * -------------------------------------------------------------------------- */
#define NWL_TABLE_UCODE        0u
#define NWL_TABLE_TCAM         1u
#define NWL_TABLE_PORT         2u

#define NWL_CMD(table, bank, write, step, index)                         \
  (((unsigned)(table) & 3u) | (((unsigned)(bank) & 1u) << 2) |           \
   (((unsigned)(write) & 1u) << 3) | (((unsigned)(step) & 0xFu) << 4) |  \
   (((unsigned)(index) & 0x1Fu) << 8))

/* --------------------------------------------------------------------------
 * Table geometry
 * -------------------------------------------------------------------------- */
#define NWL_STEPS              12u
#define NWL_UCODE_WORDS        16u
#define NWL_TCAM_ENTRIES       32u
#define NWL_PORTS              8u
#define NWL_UCODE_BITS         384u
#define NWL_TCAM_BITS          87u
#define NWL_PORT_BITS          13u

#endif
