/* ============================================================================
 * ade_mec_regs.h : memory-encryption controller register offsets and fields
 * ============================================================================ */

#ifndef ADE_MEC_REGS_H
#define ADE_MEC_REGS_H

/* ---------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */

#define ADE_MEC_REG_ID               0x000u
#define ADE_MEC_REG_BUILD            0x004u
#define ADE_MEC_REG_ZEROIZE_BOUND    0x008u
#define ADE_MEC_REG_DATA_BASE_LO     0x010u
#define ADE_MEC_REG_DATA_BASE_HI     0x014u
#define ADE_MEC_REG_META_BASE_LO     0x018u
#define ADE_MEC_REG_META_BASE_HI     0x01Cu
#define ADE_MEC_REG_LINES_LOG        0x020u
#define ADE_MEC_REG_LOCK_ON_FAIL     0x024u
#define ADE_MEC_REG_CMD              0x030u
#define ADE_MEC_REG_STATE            0x034u
#define ADE_MEC_REG_ERR_CODE         0x040u
#define ADE_MEC_REG_ERR_INDEX        0x044u
#define ADE_MEC_REG_ERR_LEVEL        0x048u
#define ADE_MEC_REG_ERR_COUNT(code)  (0x050u + 4u * ((unsigned)(code) - 1u))
#define ADE_MEC_REG_DECERR_COUNT     0x074u
#define ADE_MEC_REG_CNT_READS        0x080u
#define ADE_MEC_REG_CNT_WRITES       0x084u
#define ADE_MEC_REG_CNT_WALKS        0x088u
#define ADE_MEC_REG_CNT_WRITEBACKS   0x08Cu
#define ADE_MEC_REG_CNT_HITS         0x090u
#define ADE_MEC_REG_IRQ_ENABLE       0x0A0u
#define ADE_MEC_REG_IRQ_STATUS       0x0A4u

/* Error counters exist for codes 1 to 9 */
#define ADE_MEC_ERR_COUNT_FIRST      1u
#define ADE_MEC_ERR_COUNT_LAST       9u

/* ---------------------------------------------------------------------------
 * Identification and build
 * ------------------------------------------------------------------------- */

#define ADE_MEC_ID_VALUE             0x4D450100u

#define ADE_MEC_BUILD_MAX_LINES_LOG(v)  ((v) & 0xFFu)
#define ADE_MEC_BUILD_REQ_DEPTH(v)      (((v) >> 8) & 0xFFu)
#define ADE_MEC_BUILD_META_ENTRIES(v)   (((v) >> 16) & 0xFFu)
#define ADE_MEC_BUILD_WALKS(v)          (((v) >> 24) & 0xFFu)
#define ADE_MEC_ZEROIZE_BOUND_CYCLES(v) ((v) & 0xFFFFu)

/* ---------------------------------------------------------------------------
 * Configuration
 * ------------------------------------------------------------------------- */

/* Bases are 4 KiB aligned: LO holds bits 31:12, HI bits 39:32 */
#define ADE_MEC_BASE_LO_MASK         0xFFFFF000u
#define ADE_MEC_BASE_HI_MASK         0x000000FFu
#define ADE_MEC_BASE_LO(addr)        ((unsigned)((addr) & 0xFFFFF000u))
#define ADE_MEC_BASE_HI(addr)        ((unsigned)(((addr) >> 32) & 0xFFu))

#define ADE_MEC_LINES_LOG_MASK       0x1Fu
#define ADE_MEC_LINES_LOG_RESET      9u
#define ADE_MEC_LINES_LOG_MIN        9u

#define ADE_MEC_LOCK_ON_FAIL         (1u << 0)

/* ---------------------------------------------------------------------------
 * Command and state
 * ------------------------------------------------------------------------- */

#define ADE_MEC_CMD_INIT             (1u << 0)
#define ADE_MEC_CMD_FLUSH            (1u << 1)
#define ADE_MEC_CMD_ZEROIZE          (1u << 2)
#define ADE_MEC_CMD_ERR_CLEAR        (1u << 3)

#define ADE_MEC_STATE_STATE(v)       ((v) & 0x7u)
#define ADE_MEC_STATE_ZEROIZING      (1u << 3)
#define ADE_MEC_STATE_K1_LOADED      (1u << 4)
#define ADE_MEC_STATE_K2_LOADED      (1u << 5)
#define ADE_MEC_STATE_K3_LOADED      (1u << 6)
#define ADE_MEC_STATE_NONCE_LOADED   (1u << 7)
#define ADE_MEC_STATE_KEY_256        (1u << 8)

/* ---------------------------------------------------------------------------
 * Error log
 * ------------------------------------------------------------------------- */

#define ADE_MEC_ERR_CODE(v)          ((v) & 0xFu)
#define ADE_MEC_ERR_LEVEL_LEVEL(v)   ((v) & 0xFu)
#define ADE_MEC_ERR_LEVEL_NODE       (1u << 4)

/* ---------------------------------------------------------------------------
 * Interrupt
 * ------------------------------------------------------------------------- */

/* IRQ_STATUS bits, write one to clear; IRQ_ENABLE uses the same bits */
#define ADE_MEC_IRQ_ERROR            (1u << 0)
#define ADE_MEC_IRQ_INIT_DONE        (1u << 1)
#define ADE_MEC_IRQ_FLUSH_DONE       (1u << 2)
#define ADE_MEC_IRQ_ZEROIZE_DONE     (1u << 3)
#define ADE_MEC_IRQ_LOCKED           (1u << 4)
#define ADE_MEC_IRQ_MASK             0x1Fu

/* ---------------------------------------------------------------------------
 * Codes
 * ------------------------------------------------------------------------- */

enum ade_mec_state {
  ADE_MEC_ST_OFF    = 0,
  ADE_MEC_ST_INIT   = 1,
  ADE_MEC_ST_READY  = 2,
  ADE_MEC_ST_FLUSH  = 3,
  ADE_MEC_ST_LOCKED = 4
};

enum ade_mec_err {
  ADE_MEC_ERR_NONE      = 0,
  ADE_MEC_ERR_DATA_MAC  = 1,
  ADE_MEC_ERR_NODE_MAC  = 2,
  ADE_MEC_ERR_COUNTER   = 3,
  ADE_MEC_ERR_PARENT    = 4,
  ADE_MEC_ERR_MEM_READ  = 5,
  ADE_MEC_ERR_MEM_WRITE = 6,
  ADE_MEC_ERR_BURST     = 7,
  ADE_MEC_ERR_STATE     = 8,
  ADE_MEC_ERR_KEY       = 9
};

enum ade_mec_key_sel {
  ADE_MEC_KEY_K1    = 0,
  ADE_MEC_KEY_K2    = 1,
  ADE_MEC_KEY_K3    = 2,
  ADE_MEC_KEY_NONCE = 3
};

#endif
