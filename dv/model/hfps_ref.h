#ifndef HFPS_REF_H
#define HFPS_REF_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define REF_MAX_POINTS 131072u
#define REF_MAX_CUBES 8192u
#define REF_MAX_PAGES 16384u
#define REF_MAX_K 64u
#define REF_X_BITS 15
#define REF_Y_BITS 15
#define REF_Z_BITS 11
#define REF_MAX_DIST2 2151542787u

enum ref_format { REF_FMT_FP32 = 0, REF_FMT_INT16 = 1 };
enum ref_mode { REF_MODE_FPS = 0, REF_MODE_BALL = 1, REF_MODE_KNN = 2 };

enum ref_status {
  REF_OK = 0,
  REF_OK_DROPS = 1,
  REF_DESC_ERROR = 2,
  REF_BUS_ERROR = 3,
  REF_CUBE_OVERFLOW = 4,
  REF_PAGE_OVERFLOW = 5,
  REF_NOT_ENOUGH = 6,
  REF_ABORTED = 7
};

typedef struct {
  int mode;
  int format;
  int split[3];
  int scale;
  uint32_t n;
  uint32_t m;
  uint32_t start;
  uint32_t k;
  uint32_t radius2;
  int origin[3];
  uint32_t tag;
  uint32_t input_addr;
  uint32_t page_coord_addr;
  uint32_t page_dist_addr;
  uint32_t sample_addr;
  uint32_t coord_addr;
  uint32_t group_addr;
} ref_desc_t;

/* descriptor */
void ref_desc_pack(const ref_desc_t *desc, uint32_t words[16]);
void ref_desc_unpack(const uint32_t words[16], ref_desc_t *desc);
int ref_desc_valid(const ref_desc_t *desc);

/* ingest */
int ref_ingest(const uint8_t *records, uint32_t n, int format, int scale,
               const int origin[3]);
uint32_t ref_count(void);
uint32_t ref_admitted_count(void);
uint32_t ref_crop_drops(void);
uint32_t ref_nan_drops(void);
int ref_admitted(uint32_t index);
uint32_t ref_coord(uint32_t index, int axis);
uint32_t ref_distinct_count(void);

/* geometry */
uint64_t ref_dist2(uint32_t a, uint32_t b);
uint32_t ref_cube_code(uint32_t index, const int split[3]);
uint32_t ref_morton(uint32_t cx, uint32_t cy, uint32_t cz, const int split[3]);
int ref_layout(const int split[3], uint32_t *cubes, uint32_t *pages);

/* jobs */
int ref_expected_status(const ref_desc_t *desc);
int ref_fps(uint32_t start, uint32_t m);
uint32_t ref_sample_count(void);
uint32_t ref_sample(uint32_t j);
uint64_t ref_sample_dist2(uint32_t j);
int ref_ball(uint32_t radius2, uint32_t k);
int ref_knn(uint32_t k);
uint32_t ref_group(uint32_t j, uint32_t slot);
uint32_t ref_group_k(void);

/* radius statistics for grouping runs */
uint32_t ref_knn_median_dist2(void);
void ref_ball_count_stats(uint32_t radius2, uint32_t k, uint32_t *median, uint32_t *short_rows);

/* biased distance after a number of centers */
void ref_biased_prepare(uint32_t centers);
uint32_t ref_biased(uint32_t index);

void ref_reset(void);

#ifdef __cplusplus
}
#endif

#endif
