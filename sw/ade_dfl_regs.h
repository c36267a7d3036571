/* ============================================================================
 * ade_dfl_regs.h : DEFLATE engine register offsets and fields
 * ============================================================================ */

#ifndef ADE_DFL_REGS_H
#define ADE_DFL_REGS_H

/* ---------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */

#define ADE_DFL_REG_ID              0x000u
#define ADE_DFL_REG_VERSION         0x004u
#define ADE_DFL_REG_PARAM           0x008u
#define ADE_DFL_REG_CTRL            0x010u
#define ADE_DFL_REG_STATUS          0x014u
#define ADE_DFL_REG_IRQ_STATUS      0x018u
#define ADE_DFL_REG_CPL0            0x020u
#define ADE_DFL_REG_CPL1            0x024u
#define ADE_DFL_REG_CPL2            0x028u
#define ADE_DFL_REG_CPL3            0x02Cu
#define ADE_DFL_REG_JOBS_CMP        0x030u
#define ADE_DFL_REG_JOBS_DEC        0x034u
#define ADE_DFL_REG_ERR_COUNT(code) (0x040u + 4u * (unsigned)(code))

/* Error counters exist for codes 1 to 10 */
#define ADE_DFL_ERR_COUNT_FIRST     1u
#define ADE_DFL_ERR_COUNT_LAST      10u

/* ---------------------------------------------------------------------------
 * Identification
 * ------------------------------------------------------------------------- */

#define ADE_DFL_ID_VALUE            0x41444631u
#define ADE_DFL_VERSION_VALUE       0x00010000u

#define ADE_DFL_PARAM_HASH_LOG(v)       ((v) & 0xFFu)
#define ADE_DFL_PARAM_BLOCK_LOG(v)      (((v) >> 8) & 0xFFu)
#define ADE_DFL_PARAM_DEF_WINDOW_LOG(v) (((v) >> 16) & 0xFFu)
#define ADE_DFL_PARAM_INF_WINDOW_LOG(v) (((v) >> 24) & 0xFFu)

/* ---------------------------------------------------------------------------
 * Control and status
 * ------------------------------------------------------------------------- */

#define ADE_DFL_CTRL_CMP_EN         (1u << 0)
#define ADE_DFL_CTRL_DEC_EN         (1u << 1)
#define ADE_DFL_CTRL_IRQ_EN_SHIFT   8u
#define ADE_DFL_CTRL_IRQ_EN_MASK    (0x3u << ADE_DFL_CTRL_IRQ_EN_SHIFT)
#define ADE_DFL_CTRL_RESET_VALUE    (ADE_DFL_CTRL_CMP_EN | ADE_DFL_CTRL_DEC_EN)

#define ADE_DFL_STATUS_READY        (1u << 0)
#define ADE_DFL_STATUS_CMP_BUSY     (1u << 1)
#define ADE_DFL_STATUS_DEC_BUSY     (1u << 2)
#define ADE_DFL_STATUS_CPL_COUNT(v) (((v) >> 8) & 0x1Fu)
#define ADE_DFL_STATUS_CMP_QUEUE(v) (((v) >> 16) & 0xFu)
#define ADE_DFL_STATUS_DEC_QUEUE(v) (((v) >> 24) & 0xFu)

/* IRQ_STATUS bits, write one to clear; IRQ_EN uses the same bits above 8 */
#define ADE_DFL_IRQ_CPL             (1u << 0)
#define ADE_DFL_IRQ_ERR             (1u << 1)

/* ---------------------------------------------------------------------------
 * Completion queue
 * ------------------------------------------------------------------------- */

/* Read CPL0 to CPL2 first: reading CPL3 pops the head entry */
#define ADE_DFL_CPL0_VALID          (1u << 0)
#define ADE_DFL_CPL0_OP_DECOMPRESS  (1u << 1)
#define ADE_DFL_CPL0_STATUS(v)      (((v) >> 4) & 0xFu)
#define ADE_DFL_CPL0_TAG(v)         (((v) >> 16) & 0xFFFFu)
#define ADE_DFL_CPL1_IN_BYTES(v)    ((v) & 0xFFFFFFu)
#define ADE_DFL_CPL2_OUT_BYTES(v)   ((v) & 0x1FFFFFFu)

/* ---------------------------------------------------------------------------
 * Limits
 * ------------------------------------------------------------------------- */

#define ADE_DFL_QUEUE_DEPTH         8u
#define ADE_DFL_CPL_DEPTH           16u
#define ADE_DFL_LEN_MAX             0xFFFFFFu

/* ---------------------------------------------------------------------------
 * Codes
 * ------------------------------------------------------------------------- */

enum ade_dfl_op {
  ADE_DFL_OP_COMPRESS   = 0,
  ADE_DFL_OP_DECOMPRESS = 1
};

enum ade_dfl_status {
  ADE_DFL_ST_OK         = 0,
  ADE_DFL_ST_LENGTH     = 1,
  ADE_DFL_ST_FRAMING    = 2,
  ADE_DFL_ST_BLOCK_TYPE = 3,
  ADE_DFL_ST_STORED     = 4,
  ADE_DFL_ST_HEADER     = 5,
  ADE_DFL_ST_SYMBOL     = 6,
  ADE_DFL_ST_DISTANCE   = 7,
  ADE_DFL_ST_OVERRUN    = 8,
  ADE_DFL_ST_TRUNCATED  = 9,
  ADE_DFL_ST_TRAILING   = 10
};

#endif
