#ifndef HFPS_REGS_H
#define HFPS_REGS_H

#include <stdint.h>

/* register offsets */
#define HFPS_ID                0x000u
#define HFPS_VERSION           0x004u
#define HFPS_DRING_BASE_LO     0x010u
#define HFPS_DRING_BASE_HI     0x014u
#define HFPS_DRING_SIZE        0x018u
#define HFPS_DRING_PROD        0x01Cu
#define HFPS_DRING_CONS        0x020u
#define HFPS_CRING_BASE_LO     0x030u
#define HFPS_CRING_BASE_HI     0x034u
#define HFPS_CRING_SIZE        0x038u
#define HFPS_CRING_PROD        0x03Cu
#define HFPS_CRING_CONS        0x040u
#define HFPS_IRQ_STATUS        0x050u
#define HFPS_IRQ_ENABLE        0x054u
#define HFPS_STATUS            0x058u
#define HFPS_ABORT             0x060u
#define HFPS_CHECKPOINT        0x064u
#define HFPS_RESUME            0x068u
#define HFPS_CPL_ERR_TAG       0x070u
#define HFPS_CPL_ERR_STATUS    0x074u
#define HFPS_BUSERR_INFO       0x080u
#define HFPS_BUSERR_ADDR_LO    0x084u
#define HFPS_BUSERR_ADDR_HI    0x088u
#define HFPS_JOB_TAG           0x090u
#define HFPS_ITERATION         0x094u
#define HFPS_BUILD_TAG         0x098u
#define HFPS_DBG_CTRL          0x0A0u
#define HFPS_DBG_ADDR          0x0A4u
#define HFPS_DBG_STATUS        0x0A8u
#define HFPS_DBG_DATA0         0x0B0u
#define HFPS_DBG_DATA1         0x0B4u
#define HFPS_DBG_DATA2         0x0B8u
#define HFPS_PERF(n)           (0x100u + 4u * (n))
#define HFPS_PERF_COUNT        16u

/* identification */
#define HFPS_ID_VALUE          0x48465053u
#define HFPS_VERSION_VALUE     0x00010101u

/* ring registers */
#define HFPS_DRING_BASE_LO_MASK 0xFFFFFFC0u
#define HFPS_CRING_BASE_LO_MASK 0xFFFFFFE0u
#define HFPS_RING_BASE_HI_MASK  0x000000FFu
#define HFPS_RING_SIZE_MASK     0x0001FFFFu
#define HFPS_RING_INDEX_MASK    0x0000FFFFu
#define HFPS_RING_SIZE_MAX      65536u

/* IRQ_STATUS and IRQ_ENABLE */
#define HFPS_IRQ_CPL_PENDING   (1u << 0)
#define HFPS_IRQ_CPL_ERROR     (1u << 1)
#define HFPS_IRQ_PAUSED        (1u << 2)
#define HFPS_IRQ_FETCH_ERROR   (1u << 3)
#define HFPS_IRQ_ALL           0xFu

/* STATUS */
#define HFPS_STATUS_ACTIVE     (1u << 0)
#define HFPS_STATUS_PAUSED     (1u << 1)
#define HFPS_STATUS_HALTED     (1u << 2)
#define HFPS_STATUS_PHASE_SHIFT 4
#define HFPS_STATUS_PHASE_MASK (0x7u << 4)
#define HFPS_STATUS_DBG_BUSY   (1u << 8)
#define HFPS_STATUS_BUILD_BUSY (1u << 9)
#define HFPS_STATUS_SAMPLE_BUSY (1u << 10)
#define HFPS_STATUS_REGION_WAIT (1u << 11)
#define HFPS_STATUS_BUILD_PHASE_SHIFT 12
#define HFPS_STATUS_BUILD_PHASE_MASK (0x7u << 12)

/* job phases in STATUS */
#define HFPS_PHASE_IDLE        0u
#define HFPS_PHASE_CLEAR       1u
#define HFPS_PHASE_BUILD       2u
#define HFPS_PHASE_SAMPLE      3u
#define HFPS_PHASE_GROUP       4u
#define HFPS_PHASE_FINISH      5u
#define HFPS_PHASE_DRAIN       6u
#define HFPS_PHASE_WAIT        7u

/* ABORT, CHECKPOINT and RESUME */
#define HFPS_ABORT_GO          (1u << 0)
#define HFPS_RESUME_GO         (1u << 0)
#define HFPS_CHECKPOINT_ITER_MASK 0x0003FFFFu
#define HFPS_CHECKPOINT_ENABLE (1u << 31)

/* CPL_ERR_STATUS */
#define HFPS_CPL_ERR_STATUS_MASK   0x000000FFu
#define HFPS_CPL_ERR_CLIENT_SHIFT  8
#define HFPS_CPL_ERR_CLIENT_MASK   (0x7u << 8)

/* BUSERR_INFO */
#define HFPS_BUSERR_VALID      (1u << 0)
#define HFPS_BUSERR_CLIENT_SHIFT 1
#define HFPS_BUSERR_CLIENT_MASK (0x7u << 1)
#define HFPS_BUSERR_RESP_SHIFT 4
#define HFPS_BUSERR_RESP_MASK  (0x3u << 4)
#define HFPS_BUSERR_ADDR_HI_MASK 0x000000FFu

/* debug window */
#define HFPS_DBG_CTRL_SEL_MASK 0x0000000Fu
#define HFPS_DBG_ADDR_MASK     0x000FFFFFu
#define HFPS_DBG_BUSY          (1u << 0)
#define HFPS_DBG_DONE          (1u << 1)
#define HFPS_DBG_REFUSED       (1u << 2)
#define HFPS_DBG_BUS_ERROR     (1u << 3)

#define HFPS_DBG_OCC_BITMAP    0u
#define HFPS_DBG_OCC_POINTER   1u
#define HFPS_DBG_PAGE_TABLE    2u
#define HFPS_DBG_NEXT_PAGE     3u
#define HFPS_DBG_PAGE_BOX      4u
#define HFPS_DBG_LEVEL0        5u
#define HFPS_DBG_LEVEL1        6u
#define HFPS_DBG_LEVEL2        7u
#define HFPS_DBG_LEVEL3        8u
#define HFPS_DBG_TOP           9u
#define HFPS_DBG_LEAF          10u
#define HFPS_DBG_PAGE_DIST     11u
#define HFPS_DBG_PAGE_DIST_ADDR(page, slot) (((uint32_t)(page) << 4) | ((uint32_t)(slot) & 0xFu))

/* performance counters */
#define HFPS_PERF_CYCLES_BUILD   0u
#define HFPS_PERF_CYCLES_SAMPLE  1u
#define HFPS_PERF_CYCLES_GROUP   2u
#define HFPS_PERF_CYCLES_FINISH  3u
#define HFPS_PERF_READ_BUILD     4u
#define HFPS_PERF_READ_SAMPLE    5u
#define HFPS_PERF_READ_GROUP     6u
#define HFPS_PERF_WRITE_BUILD    7u
#define HFPS_PERF_WRITE_SAMPLE   8u
#define HFPS_PERF_WRITE_GROUP    9u
#define HFPS_PERF_DIST_EVALS     10u
#define HFPS_PERF_CACHE_HITS     11u
#define HFPS_PERF_CACHE_MISSES   12u
#define HFPS_PERF_ITERATIONS     13u
#define HFPS_PERF_CYCLES_JOB     14u
#define HFPS_PERF_WRITE_FINISH   15u

/* job modes, input formats and completion status */
#define HFPS_MODE_FPS          0u
#define HFPS_MODE_BALL         1u
#define HFPS_MODE_KNN          2u
#define HFPS_FORMAT_FP32       0u
#define HFPS_FORMAT_INT16      1u

#define HFPS_STATUS_OK             0u
#define HFPS_STATUS_OK_DROPS       1u
#define HFPS_STATUS_DESC_ERROR     2u
#define HFPS_STATUS_BUS_ERROR      3u
#define HFPS_STATUS_CUBE_OVERFLOW  4u
#define HFPS_STATUS_PAGE_OVERFLOW  5u
#define HFPS_STATUS_FEW_POINTS     6u
#define HFPS_STATUS_ABORTED        7u

#define HFPS_CLIENT_DESC       0u
#define HFPS_CLIENT_INGEST     1u
#define HFPS_CLIENT_BUILD      2u
#define HFPS_CLIENT_CACHE_FILL 3u
#define HFPS_CLIENT_CACHE_WB   4u
#define HFPS_CLIENT_OUT        5u
#define HFPS_CLIENT_READBACK   6u

/* descriptor, 64 bytes, little endian */
#define HFPS_DESC_BYTES        64u
#define HFPS_DESC_MODE_MASK    0x00000003u
#define HFPS_DESC_FORMAT       (1u << 2)
#define HFPS_DESC_SX_SHIFT     8
#define HFPS_DESC_SY_SHIFT     12
#define HFPS_DESC_SZ_SHIFT     16
#define HFPS_DESC_SPLIT_MASK   0xFu
#define HFPS_DESC_SCALE_SHIFT  24
#define HFPS_DESC_COUNT_MASK   0x0003FFFFu
#define HFPS_DESC_START_MASK   0x0001FFFFu
#define HFPS_DESC_K_MASK       0x0000007Fu
#define HFPS_DESC_ADDR_SHIFT   8
#define HFPS_DESC_PAGE_ALIGN_MASK 0x0000000Fu

#define HFPS_DESC_WORD0(mode, format, sx, sy, sz, scale)                        \
  (((uint32_t)(mode) & HFPS_DESC_MODE_MASK) | ((format) ? HFPS_DESC_FORMAT : 0u) | \
   (((uint32_t)(sx) & HFPS_DESC_SPLIT_MASK) << HFPS_DESC_SX_SHIFT) |            \
   (((uint32_t)(sy) & HFPS_DESC_SPLIT_MASK) << HFPS_DESC_SY_SHIFT) |            \
   (((uint32_t)(sz) & HFPS_DESC_SPLIT_MASK) << HFPS_DESC_SZ_SHIFT) |            \
   (((uint32_t)(uint8_t)(scale)) << HFPS_DESC_SCALE_SHIFT))

typedef struct {
  uint32_t control;          /* mode, format, split, scale */
  uint32_t n;                /* input records */
  uint32_t m;                /* samples */
  uint32_t start;            /* start index */
  uint32_t k;                /* group size */
  uint32_t radius_sq;        /* ball query squared radius */
  int16_t  ox;
  int16_t  oy;
  int16_t  oz;
  uint16_t reserved7;
  uint32_t tag;
  uint32_t input_base;       /* byte address >> 8 */
  uint32_t page_coord_base;  /* byte address >> 8, 4 KiB aligned */
  uint32_t page_dist_base;   /* byte address >> 8, 4 KiB aligned */
  uint32_t sample_base;      /* byte address >> 8 */
  uint32_t coord_out_base;   /* byte address >> 8 */
  uint32_t group_base;       /* byte address >> 8 */
  uint32_t reserved15;
} hfps_desc_t;

/* completion record, 32 bytes, little endian */
#define HFPS_CPL_BYTES         32u
#define HFPS_CPL_STATUS_MASK   0x000000FFu
#define HFPS_CPL_CLIENT_SHIFT  8
#define HFPS_CPL_CLIENT_MASK   (0x7u << 8)

typedef struct {
  uint32_t tag;
  uint32_t status;           /* status 7:0, client 10:8 */
  uint32_t admitted;
  uint32_t crop_drops;
  uint32_t nan_drops;
  uint32_t samples;
  uint32_t cycles;
  uint32_t err_addr;         /* failing burst address 31:0, bus error status */
} hfps_cpl_t;

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(hfps_desc_t) == HFPS_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(hfps_cpl_t) == HFPS_CPL_BYTES, "completion record size");
#endif

#endif
