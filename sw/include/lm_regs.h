/* Lalitpur-MIMO registers, descriptor, completion and block records */
#ifndef LM_REGS_H
#define LM_REGS_H

#include <stdint.h>

/* Register offsets */
#define LM_REG_ID             0x000u
#define LM_REG_CONFIG         0x004u
#define LM_REG_CTRL           0x008u
#define LM_REG_STATUS         0x00Cu
#define LM_REG_DESC_BASE_LO   0x010u
#define LM_REG_DESC_BASE_HI   0x014u
#define LM_REG_DESC_SIZE      0x018u
#define LM_REG_DESC_HEAD      0x01Cu
#define LM_REG_DESC_TAIL      0x020u
#define LM_REG_CPL_BASE_LO    0x030u
#define LM_REG_CPL_BASE_HI    0x034u
#define LM_REG_CPL_SIZE       0x038u
#define LM_REG_CPL_HEAD       0x03Cu
#define LM_REG_CPL_TAIL       0x040u
#define LM_REG_IRQ_STATUS     0x050u
#define LM_REG_IRQ_ENABLE     0x054u
#define LM_REG_IRQ_COAL_COUNT 0x058u
#define LM_REG_IRQ_COAL_TIMER 0x05Cu
#define LM_REG_ABORT          0x060u
#define LM_REG_WDOG_LIMIT     0x064u
#define LM_REG_PROGRESS       0x070u
#define LM_REG_SAT_COUNT(k)   (0x080u + 4u * (uint32_t)(k))
#define LM_REG_CLIP_COUNT     0x0C0u
#define LM_REG_DROP_COUNT     0x0C4u
#define LM_REG_RETRY_COUNT    0x0C8u
#define LM_REG_FAIL_COUNT     0x0CCu
#define LM_REG_DL_SAT_COUNT   0x0D0u
#define LM_REG_COUNTER_CLEAR  0x0FCu

/* Reset values of the identification registers */
#define LM_ID_VALUE     0x4C4D0100u
#define LM_CONFIG_VALUE 0xCF201040u

/* CONFIG */
#define LM_CONFIG_M_MAX(v)      ((v) & 0xFFu)
#define LM_CONFIG_K_MAX(v)      (((v) >> 8) & 0xFFu)
#define LM_CONFIG_QUEUE_DEPTH(v) (((v) >> 16) & 0xFFu)
#define LM_CONFIG_MAX_FBLOCKS(v) (((v) >> 24) & 0xFFu)

/* CTRL */
#define LM_CTRL_ENABLE (1u << 0)

/* STATUS */
#define LM_STATUS_JOBS(v) ((v) & 0x3Fu)
#define LM_STATUS_IDLE    (1u << 8)

/* Rings: base alignment, pointer width and size field */
#define LM_DESC_BASE_ALIGN 64u
#define LM_CPL_BASE_ALIGN  32u
#define LM_RING_PTR_MASK   0xFFFFu
#define LM_RING_SIZE_MASK  0xFu

/* IRQ_STATUS and IRQ_ENABLE */
#define LM_IRQ_COMPLETE (1u << 0)
#define LM_IRQ_ERROR    (1u << 1)
#define LM_IRQ_TB_READY (1u << 2)
#define LM_IRQ_COAL_COUNT_MASK 0xFFu
#define LM_IRQ_COAL_TIMER_MASK 0xFFFFFFu

/* ABORT */
#define LM_ABORT_GO        (1u << 31)
#define LM_ABORT(jobnum)   (LM_ABORT_GO | ((uint32_t)(jobnum) & 0xFFu))

/* PROGRESS */
#define LM_PROGRESS_JOB(v)      ((v) & 0xFFu)
#define LM_PROGRESS_VALID       (1u << 8)
#define LM_PROGRESS_FIRST_TB    (1u << 9)
#define LM_PROGRESS_TBS(v)      (((v) >> 16) & 0xFu)

/* Limits */
#define LM_M_MAX     64u
#define LM_K_MAX     16u
#define LM_NB_MAX    16u
#define LM_NT_MAX    14u
#define LM_NSYM_MAX  14u
#define LM_NFB_MAX   207u
#define LM_QUEUE_DEPTH 32u

/* Descriptor, 64 bytes, little endian */
enum lm_dir { LM_DIR_UL = 0, LM_DIR_DL = 1 };
enum lm_alg { LM_ALG_MMSE = 0, LM_ALG_ZF = 1, LM_ALG_RZF = 2 };

struct lm_desc {
  uint32_t cfg;         /* word 0: [0] dir, [2:1] alg, [14:8] M, [20:16] K, [28:24] nb */
  uint32_t shape;       /* word 1: [11:0] nsc, [19:16] nsym, [27:24] nt */
  uint32_t noise_var;   /* word 2 */
  uint32_t reg_term;    /* word 3 */
  uint32_t out_shift;   /* word 4: [7:0] signed */
  uint32_t reserved5;
  uint32_t h_base_lo;   /* word 6 */
  uint32_t h_base_hi;   /* word 7: [7:0] */
  uint32_t h_stride;    /* word 8: [23:0] bytes */
  uint32_t reserved9;
  uint32_t rec_base_lo; /* word 10 */
  uint32_t rec_base_hi; /* word 11: [7:0] */
  uint32_t cookie;      /* word 12 */
  uint32_t reserved13[3];
};

#define LM_DESC_CFG(dir, alg, m, k, nb)                                            \
  (((uint32_t)(dir) & 1u) | (((uint32_t)(alg) & 3u) << 1) |                        \
   (((uint32_t)(m) & 0x7Fu) << 8) | (((uint32_t)(k) & 0x1Fu) << 16) |              \
   (((uint32_t)(nb) & 0x1Fu) << 24))
#define LM_DESC_SHAPE(nsc, nsym, nt)                                               \
  (((uint32_t)(nsc) & 0xFFFu) | (((uint32_t)(nsym) & 0xFu) << 16) |                \
   (((uint32_t)(nt) & 0xFu) << 24))

/* Completion record, 32 bytes */
struct lm_cpl {
  uint32_t status;      /* [7:0] job number, [11:8] code, [31:16] flags */
  uint32_t ring_index;  /* [15:0] */
  uint32_t cookie;
  uint32_t reserved[5];
};

#define LM_CPL_JOBNUM(s) ((s) & 0xFFu)
#define LM_CPL_CODE(s)   (((s) >> 8) & 0xFu)
#define LM_CPL_FLAGS(s)  (((s) >> 16) & 0xFFFFu)

/* Block record, 128 bytes at record_base + 128 (t nfb + f), little endian */
struct lm_rec {
  float value[16];       /* bytes 0-63: uplink SINR or downlink column power of layer k */
  uint16_t dead_mask;    /* bytes 64-65 */
  uint16_t weak_mask;    /* bytes 66-67 */
  uint8_t retries;       /* byte 68 */
  uint8_t flags;         /* byte 69: LM_REC_* */
  uint8_t s;             /* byte 70: normalization exponent */
  uint8_t jobnum;        /* byte 71 */
  uint16_t t;            /* bytes 72-73: time block */
  uint16_t f;            /* bytes 74-75: frequency block */
  uint8_t reserved[52];
};

#define LM_REC_FAILED    (1u << 0)
#define LM_REC_DMA_ERR   (1u << 1)
#define LM_REC_DOWNLINK  (1u << 2)

/* Status codes */
enum lm_status_code {
  LM_ST_OK = 0,
  LM_ST_MALFORMED = 1,
  LM_ST_DESC_ERR = 2,
  LM_ST_ABORTED = 3,
  LM_ST_TIMEOUT = 4
};

/* Status flags */
#define LM_FLAG_DEAD       (1u << 0)
#define LM_FLAG_WEAK       (1u << 1)
#define LM_FLAG_RETRIED    (1u << 2)
#define LM_FLAG_PIVOT_FAIL (1u << 3)
#define LM_FLAG_H_ERR      (1u << 4)
#define LM_FLAG_REC_ERR    (1u << 5)
#define LM_FLAG_DROPPED    (1u << 6)
#define LM_FLAG_SHORT      (1u << 7)
#define LM_FLAG_EXCESS     (1u << 8)
#define LM_FLAG_CLIPPED    (1u << 9)
#define LM_FLAG_OUT_SAT    (1u << 10)
#define LM_FLAG_MISSING    (1u << 11)

/* Flags that raise IRQ_STATUS.ERROR, together with any code other than OK */
#define LM_FLAGS_ERROR (LM_FLAG_PIVOT_FAIL | LM_FLAG_H_ERR | LM_FLAG_REC_ERR)

#ifdef __cplusplus
static_assert(sizeof(struct lm_desc) == 64, "descriptor is 64 bytes");
static_assert(sizeof(struct lm_cpl) == 32, "completion record is 32 bytes");
static_assert(sizeof(struct lm_rec) == 128, "block record is 128 bytes");
#else
_Static_assert(sizeof(struct lm_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct lm_cpl) == 32, "completion record is 32 bytes");
_Static_assert(sizeof(struct lm_rec) == 128, "block record is 128 bytes");
#endif

#endif
