/* ============================================================================
 * ade_cte_regs.h : Addison-CTE register offsets and fields
 * ============================================================================ */

#ifndef ADE_CTE_REGS_H
#define ADE_CTE_REGS_H

/* ---------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */

#define ADE_REG_ID              0x000u
#define ADE_REG_VERSION         0x004u
#define ADE_REG_PARAM0          0x008u
#define ADE_REG_PARAM1          0x00Cu
#define ADE_REG_CTRL            0x010u
#define ADE_REG_STATUS          0x014u
#define ADE_REG_IRQ_STATUS      0x018u
#define ADE_REG_CPL0            0x020u
#define ADE_REG_CPL1            0x024u
#define ADE_REG_CTX_SEL         0x030u
#define ADE_REG_CTX_GRAN        0x034u
#define ADE_REG_CTX_STATE       0x038u
#define ADE_REG_CTX_SEQ_LO      0x03Cu
#define ADE_REG_CTX_SEQ_HI      0x040u
#define ADE_REG_ZEROIZE         0x050u
#define ADE_REG_ERR_COUNT(code) (0x060u + 4u * (unsigned)(code))

/* ---------------------------------------------------------------------------
 * Identification
 * ------------------------------------------------------------------------- */

#define ADE_ID_VALUE            0x41444531u
#define ADE_VERSION_VALUE       0x00010000u

#define ADE_PARAM0_NUM_CTX(v)        ((v) & 0xFFu)
#define ADE_PARAM0_HASH_LOG(v)       (((v) >> 8) & 0xFFu)
#define ADE_PARAM0_GHASH_LANES(v)    (((v) >> 16) & 0xFFu)
#define ADE_PARAM0_ZEROIZE_CYCLES(v) (((v) >> 24) & 0xFFu)

/* ---------------------------------------------------------------------------
 * Control and status
 * ------------------------------------------------------------------------- */

#define ADE_CTRL_SEAL_EN        (1u << 0)
#define ADE_CTRL_OPEN_EN        (1u << 1)
#define ADE_CTRL_IRQ_EN_SHIFT   8u
#define ADE_CTRL_IRQ_EN_MASK    (0xFu << ADE_CTRL_IRQ_EN_SHIFT)

#define ADE_STATUS_READY        (1u << 0)
#define ADE_STATUS_KEY_BUSY     (1u << 1)
#define ADE_STATUS_ZEROIZE_BUSY (1u << 2)
#define ADE_STATUS_CPL_COUNT(v)  (((v) >> 8) & 0x1Fu)
#define ADE_STATUS_SEAL_QUEUE(v) (((v) >> 16) & 0xFu)
#define ADE_STATUS_OPEN_QUEUE(v) (((v) >> 24) & 0xFu)

#define ADE_IRQ_CPL             (1u << 0)
#define ADE_IRQ_ERR             (1u << 1)
#define ADE_IRQ_ZEROIZE_DONE    (1u << 2)
#define ADE_IRQ_SETUP_DONE      (1u << 3)

/* ---------------------------------------------------------------------------
 * Completion queue
 * ------------------------------------------------------------------------- */

#define ADE_CPL0_VALID          (1u << 0)
#define ADE_CPL0_OP_OPEN        (1u << 1)
#define ADE_CPL0_ERR(v)         (((v) >> 4) & 0xFu)
#define ADE_CPL0_TAG(v)         (((v) >> 8) & 0xFFu)
#define ADE_CPL0_CTX(v)         (((v) >> 16) & 0xFFu)
#define ADE_CPL1_LEN(v)         ((v) & 0xFFFFu)

/* ---------------------------------------------------------------------------
 * Context window and zeroize
 * ------------------------------------------------------------------------- */

#define ADE_CTX_STATE_STATE(v)        ((v) & 0x3u)
#define ADE_CTX_STATE_KEY_256         (1u << 4)
#define ADE_CTX_STATE_LOAD_PENDING    (1u << 5)

#define ADE_ZEROIZE_GO                (1u << 31)
#define ADE_ZEROIZE_CMD(ctx)          (ADE_ZEROIZE_GO | ((unsigned)(ctx) & 0xFFu))

/* ---------------------------------------------------------------------------
 * Codes
 * ------------------------------------------------------------------------- */

enum ade_ctx_state {
  ADE_CTX_EMPTY   = 0,
  ADE_CTX_LOADING = 1,
  ADE_CTX_READY   = 2,
  ADE_CTX_LOCKED  = 3
};

enum ade_granule {
  ADE_GRAN_64   = 0,
  ADE_GRAN_256  = 1,
  ADE_GRAN_1024 = 2,
  ADE_GRAN_4096 = 3
};

enum ade_err {
  ADE_ERR_OK       = 0,
  ADE_ERR_NO_KEY   = 1,
  ADE_ERR_LOCKED   = 2,
  ADE_ERR_LENGTH   = 3,
  ADE_ERR_FRAMING  = 4,
  ADE_ERR_HEADER   = 5,
  ADE_ERR_AUTH     = 6,
  ADE_ERR_FORMAT   = 7,
  ADE_ERR_LZ4      = 8,
  ADE_ERR_ZEROIZED = 9
};

#endif
