#include <stddef.h>
#include <stdint.h>
#include <string.h>

#include "../../../sw/hfps_regs.h"

/* some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static const uint32_t offsets[] = {
  HFPS_ID,            HFPS_VERSION,        HFPS_DRING_BASE_LO, HFPS_DRING_BASE_HI,
  HFPS_DRING_SIZE,    HFPS_DRING_PROD,     HFPS_DRING_CONS,    HFPS_CRING_BASE_LO,
  HFPS_CRING_BASE_HI, HFPS_CRING_SIZE,     HFPS_CRING_PROD,    HFPS_CRING_CONS,
  HFPS_IRQ_STATUS,    HFPS_IRQ_ENABLE,     HFPS_STATUS,        HFPS_ABORT,
  HFPS_CHECKPOINT,    HFPS_RESUME,         HFPS_CPL_ERR_TAG,   HFPS_CPL_ERR_STATUS,
  HFPS_BUSERR_INFO,   HFPS_BUSERR_ADDR_LO, HFPS_BUSERR_ADDR_HI, HFPS_JOB_TAG,
  HFPS_ITERATION,     HFPS_DBG_CTRL,       HFPS_DBG_ADDR,      HFPS_DBG_STATUS,
  HFPS_DBG_DATA0,     HFPS_DBG_DATA1,      HFPS_DBG_DATA2,     HFPS_PERF(0),
  HFPS_BUILD_TAG
};

static const uint32_t constants[] = {
  HFPS_ID_VALUE,          HFPS_VERSION_VALUE,
  HFPS_PERF_COUNT,        HFPS_PERF(15),
  HFPS_STATUS_OK,         HFPS_STATUS_OK_DROPS,   HFPS_STATUS_DESC_ERROR, HFPS_STATUS_BUS_ERROR,
  HFPS_STATUS_CUBE_OVERFLOW, HFPS_STATUS_PAGE_OVERFLOW, HFPS_STATUS_FEW_POINTS, HFPS_STATUS_ABORTED,
  HFPS_CLIENT_DESC,       HFPS_CLIENT_INGEST,     HFPS_CLIENT_BUILD,      HFPS_CLIENT_CACHE_FILL,
  HFPS_CLIENT_CACHE_WB,   HFPS_CLIENT_OUT,
  HFPS_MODE_FPS,          HFPS_MODE_BALL,         HFPS_MODE_KNN,
  HFPS_FORMAT_FP32,       HFPS_FORMAT_INT16,
  HFPS_PHASE_IDLE,        HFPS_PHASE_CLEAR,       HFPS_PHASE_BUILD,       HFPS_PHASE_SAMPLE,
  HFPS_PHASE_GROUP,       HFPS_PHASE_FINISH,      HFPS_PHASE_DRAIN,
  HFPS_DBG_OCC_BITMAP,    HFPS_DBG_OCC_POINTER,   HFPS_DBG_PAGE_TABLE,    HFPS_DBG_NEXT_PAGE,
  HFPS_DBG_PAGE_BOX,      HFPS_DBG_LEVEL0,        HFPS_DBG_LEVEL1,        HFPS_DBG_LEVEL2,
  HFPS_DBG_LEVEL3,        HFPS_DBG_TOP,           HFPS_DBG_LEAF,          HFPS_DBG_PAGE_DIST,
  HFPS_PERF_CYCLES_BUILD, HFPS_PERF_CYCLES_SAMPLE, HFPS_PERF_CYCLES_GROUP, HFPS_PERF_CYCLES_FINISH,
  HFPS_PERF_READ_BUILD,   HFPS_PERF_READ_SAMPLE,  HFPS_PERF_READ_GROUP,   HFPS_PERF_WRITE_BUILD,
  HFPS_PERF_WRITE_SAMPLE, HFPS_PERF_WRITE_GROUP,  HFPS_PERF_DIST_EVALS,   HFPS_PERF_CACHE_HITS,
  HFPS_PERF_CACHE_MISSES, HFPS_PERF_ITERATIONS,   HFPS_PERF_CYCLES_JOB,   HFPS_PERF_WRITE_FINISH,
  HFPS_DESC_BYTES,        HFPS_CPL_BYTES,
  HFPS_CLIENT_READBACK,   HFPS_PHASE_WAIT
};

static const uint32_t status_fields[] = {
  HFPS_STATUS_ACTIVE,      HFPS_STATUS_PAUSED,      HFPS_STATUS_HALTED,
  HFPS_STATUS_PHASE_MASK,  HFPS_STATUS_DBG_BUSY,    HFPS_STATUS_BUILD_BUSY,
  HFPS_STATUS_SAMPLE_BUSY, HFPS_STATUS_REGION_WAIT, HFPS_STATUS_BUILD_PHASE_MASK,
  HFPS_STATUS_PHASE_SHIFT, HFPS_STATUS_BUILD_PHASE_SHIFT
};

int hfps_header_offset(int index) {
  if (index < 0 || index >= (int)(sizeof(offsets) / sizeof(offsets[0]))) {
    return -1;
  }
  return (int)offsets[index];
}

int hfps_header_constant(int index) {
  if (index < 0 || index >= (int)(sizeof(constants) / sizeof(constants[0]))) {
    return -1;
  }
  return (int)constants[index];
}

int hfps_header_status_field(int index) {
  if (index < 0 || index >= (int)(sizeof(status_fields) / sizeof(status_fields[0]))) {
    return -1;
  }
  return (int)status_fields[index];
}

/* a descriptor built with the header's struct and macros, returned word by word */
int hfps_header_desc_word(int mode, int format, int sx, int sy, int sz, int scale, int n, int m,
                          int start, int k, int radius_sq, int ox, int oy, int oz, int tag,
                          int input_base, int page_coord_base, int page_dist_base,
                          int sample_base, int coord_out_base, int group_base, int word) {
  hfps_desc_t desc;
  uint32_t words[HFPS_DESC_BYTES / 4];

  memset(&desc, 0, sizeof(desc));
  desc.control = HFPS_DESC_WORD0(mode, format, sx, sy, sz, scale);
  desc.n = (uint32_t)n & HFPS_DESC_COUNT_MASK;
  desc.m = (uint32_t)m & HFPS_DESC_COUNT_MASK;
  desc.start = (uint32_t)start & HFPS_DESC_START_MASK;
  desc.k = (uint32_t)k & HFPS_DESC_K_MASK;
  desc.radius_sq = (uint32_t)radius_sq;
  desc.ox = (int16_t)ox;
  desc.oy = (int16_t)oy;
  desc.oz = (int16_t)oz;
  desc.tag = (uint32_t)tag;
  desc.input_base = (uint32_t)input_base;
  desc.page_coord_base = (uint32_t)page_coord_base;
  desc.page_dist_base = (uint32_t)page_dist_base;
  desc.sample_base = (uint32_t)sample_base;
  desc.coord_out_base = (uint32_t)coord_out_base;
  desc.group_base = (uint32_t)group_base;
  memcpy(words, &desc, sizeof(words));
  return (int)words[word & 15];
}

/* byte offset of each completion record field */
int hfps_header_cpl_offset(int field) {
  switch (field) {
    case 0: return (int)offsetof(hfps_cpl_t, tag);
    case 1: return (int)offsetof(hfps_cpl_t, status);
    case 2: return (int)offsetof(hfps_cpl_t, admitted);
    case 3: return (int)offsetof(hfps_cpl_t, crop_drops);
    case 4: return (int)offsetof(hfps_cpl_t, nan_drops);
    case 5: return (int)offsetof(hfps_cpl_t, samples);
    case 6: return (int)offsetof(hfps_cpl_t, cycles);
    case 7: return (int)offsetof(hfps_cpl_t, err_addr);
    case 8: return HFPS_CPL_CLIENT_SHIFT;
    case 9: return (int)HFPS_CPL_STATUS_MASK;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
