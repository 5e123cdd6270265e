#include "hfps_ref.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef struct {
  uint32_t n;
  uint8_t *admitted;
  uint16_t *q[3];
  uint32_t admitted_count;
  uint32_t crop_drops;
  uint32_t nan_drops;

  uint32_t m;
  uint32_t *samples;
  uint64_t *sample_dist2;

  uint32_t group_k;
  uint32_t *groups;

  uint32_t *biased;
} ref_state_t;

static ref_state_t state;

static void *grow(void *ptr, size_t bytes) {
  void *next = realloc(ptr, bytes ? bytes : 1);
  if (!next) {
    fprintf(stderr, "hfps_ref: out of memory\n");
    exit(2);
  }
  return next;
}

void ref_reset(void) {
  free(state.admitted);
  for (int axis = 0; axis < 3; axis++) free(state.q[axis]);
  free(state.samples);
  free(state.sample_dist2);
  free(state.groups);
  free(state.biased);
  memset(&state, 0, sizeof(state));
}

/* descriptor */

static uint32_t field(uint32_t word, int low, int width) {
  return (word >> low) & ((width == 32) ? 0xffffffffu : ((1u << width) - 1u));
}

static int sign_extend(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  return (int)((value ^ sign) - sign);
}

void ref_desc_pack(const ref_desc_t *desc, uint32_t words[16]) {
  memset(words, 0, 16 * sizeof(uint32_t));
  words[0] = (uint32_t)(desc->mode & 3) | ((uint32_t)(desc->format & 1) << 2) |
             ((uint32_t)(desc->split[0] & 15) << 8) |
             ((uint32_t)(desc->split[1] & 15) << 12) |
             ((uint32_t)(desc->split[2] & 15) << 16) |
             ((uint32_t)(desc->scale & 0xff) << 24);
  words[1] = desc->n & 0x3ffffu;
  words[2] = desc->m & 0x3ffffu;
  words[3] = desc->start & 0x1ffffu;
  words[4] = desc->k & 0x7fu;
  words[5] = desc->radius2;
  words[6] = ((uint32_t)desc->origin[0] & 0xffffu) |
             (((uint32_t)desc->origin[1] & 0xffffu) << 16);
  words[7] = (uint32_t)desc->origin[2] & 0xffffu;
  words[8] = desc->tag;
  words[9] = desc->input_addr;
  words[10] = desc->page_coord_addr;
  words[11] = desc->page_dist_addr;
  words[12] = desc->sample_addr;
  words[13] = desc->coord_addr;
  words[14] = desc->group_addr;
}

void ref_desc_unpack(const uint32_t words[16], ref_desc_t *desc) {
  desc->mode = (int)field(words[0], 0, 2);
  desc->format = (int)field(words[0], 2, 1);
  desc->split[0] = (int)field(words[0], 8, 4);
  desc->split[1] = (int)field(words[0], 12, 4);
  desc->split[2] = (int)field(words[0], 16, 4);
  desc->scale = sign_extend(field(words[0], 24, 8), 8);
  desc->n = field(words[1], 0, 18);
  desc->m = field(words[2], 0, 18);
  desc->start = field(words[3], 0, 17);
  desc->k = field(words[4], 0, 7);
  desc->radius2 = words[5];
  desc->origin[0] = sign_extend(field(words[6], 0, 16), 16);
  desc->origin[1] = sign_extend(field(words[6], 16, 16), 16);
  desc->origin[2] = sign_extend(field(words[7], 0, 16), 16);
  desc->tag = words[8];
  desc->input_addr = words[9];
  desc->page_coord_addr = words[10];
  desc->page_dist_addr = words[11];
  desc->sample_addr = words[12];
  desc->coord_addr = words[13];
  desc->group_addr = words[14];
}

int ref_desc_valid(const ref_desc_t *desc) {
  if (desc->mode > REF_MODE_KNN) return 0;
  int sum = 0;
  for (int axis = 0; axis < 3; axis++) {
    if (desc->split[axis] < 1 || desc->split[axis] > 8) return 0;
    sum += desc->split[axis];
  }
  if (sum != 17) return 0;
  if (desc->n < 1 || desc->n > REF_MAX_POINTS) return 0;
  if (desc->m < 1 || desc->m > desc->n) return 0;
  if (desc->start >= desc->n) return 0;
  if (desc->mode != REF_MODE_FPS && (desc->k < 1 || desc->k > REF_MAX_K))
    return 0;
  if (desc->origin[0] < -32768 || desc->origin[0] > 0) return 0;
  if (desc->origin[1] < -32768 || desc->origin[1] > 0) return 0;
  if (desc->origin[2] < -32768 || desc->origin[2] > 30720) return 0;
  if (desc->page_coord_addr & 0xfu) return 0;
  if (desc->page_dist_addr & 0xfu) return 0;

  /* every region must end at or below the top of the 40-bit address space */
  const uint64_t top = 1ull << 40;
  uint64_t group_bytes = desc->mode == REF_MODE_FPS ? 0 : 4ull * desc->m * desc->k;
  const uint64_t start[6] = {desc->input_addr, desc->page_coord_addr, desc->page_dist_addr,
                             desc->sample_addr, desc->coord_addr, desc->group_addr};
  const uint64_t size[6] = {(uint64_t)desc->n * (desc->format ? 8u : 16u),
                            128ull * REF_MAX_PAGES, 64ull * REF_MAX_PAGES, 4ull * desc->m,
                            8ull * desc->m, group_bytes};
  for (int region = 0; region < 6; region++)
    if ((start[region] << 8) + size[region] > top) return 0;
  return 1;
}

/* ingest */

static uint32_t load32(const uint8_t *bytes) {
  return (uint32_t)bytes[0] | ((uint32_t)bytes[1] << 8) |
         ((uint32_t)bytes[2] << 16) | ((uint32_t)bytes[3] << 24);
}

static int16_t load16(const uint8_t *bytes) {
  return (int16_t)(uint16_t)((uint32_t)bytes[0] | ((uint32_t)bytes[1] << 8));
}

static const double axis_limit[3] = {32768.0, 32768.0, 2048.0};

int ref_ingest(const uint8_t *records, uint32_t n, int format, int scale,
               const int origin[3]) {
  ref_reset();
  state.n = n;
  state.admitted = (uint8_t *)grow(NULL, n);
  memset(state.admitted, 0, n);
  for (int axis = 0; axis < 3; axis++)
    state.q[axis] = (uint16_t *)grow(NULL, (size_t)n * sizeof(uint16_t));

  for (uint32_t i = 0; i < n; i++) {
    double q[3];
    int nan_drop = 0;
    int crop_drop = 0;

    if (format == REF_FMT_FP32) {
      const uint8_t *record = records + 16u * i;
      for (int axis = 0; axis < 3; axis++) {
        uint32_t bits = load32(record + 4 * axis);
        float value;
        memcpy(&value, &bits, sizeof(value));
        if (!isfinite(value)) {
          nan_drop = 1;
          continue;
        }
        q[axis] = nearbyint(ldexp((double)value, scale)) - (double)origin[axis];
      }
    } else {
      const uint8_t *record = records + 8u * i;
      for (int axis = 0; axis < 3; axis++)
        q[axis] = (double)load16(record + 2 * axis) - (double)origin[axis];
    }

    if (!nan_drop) {
      for (int axis = 0; axis < 3; axis++)
        if (!(q[axis] >= 0.0 && q[axis] < axis_limit[axis])) crop_drop = 1;
    }

    if (nan_drop) {
      state.nan_drops++;
    } else if (crop_drop) {
      state.crop_drops++;
    } else {
      state.admitted[i] = 1;
      state.admitted_count++;
    }
    for (int axis = 0; axis < 3; axis++)
      state.q[axis][i] =
          (state.admitted[i]) ? (uint16_t)(int32_t)q[axis] : (uint16_t)0;
  }
  return 0;
}

uint32_t ref_count(void) { return state.n; }
uint32_t ref_admitted_count(void) { return state.admitted_count; }
uint32_t ref_crop_drops(void) { return state.crop_drops; }
uint32_t ref_nan_drops(void) { return state.nan_drops; }

int ref_admitted(uint32_t index) {
  return index < state.n && state.admitted[index];
}

uint32_t ref_coord(uint32_t index, int axis) {
  if (index >= state.n || axis < 0 || axis > 2) return 0;
  return state.q[axis][index];
}

static int compare_u64(const void *a, const void *b) {
  uint64_t x = *(const uint64_t *)a;
  uint64_t y = *(const uint64_t *)b;
  return (x > y) - (x < y);
}

static uint64_t packed_coord(uint32_t i) {
  return (uint64_t)state.q[0][i] | ((uint64_t)state.q[1][i] << 15) |
         ((uint64_t)state.q[2][i] << 30);
}

uint32_t ref_distinct_count(void) {
  uint64_t *keys = (uint64_t *)grow(NULL, (size_t)state.admitted_count * sizeof(uint64_t));
  uint32_t count = 0;
  for (uint32_t i = 0; i < state.n; i++)
    if (state.admitted[i]) keys[count++] = packed_coord(i);
  qsort(keys, count, sizeof(uint64_t), compare_u64);
  uint32_t distinct = 0;
  for (uint32_t i = 0; i < count; i++)
    if (i == 0 || keys[i] != keys[i - 1]) distinct++;
  free(keys);
  return distinct;
}

/* geometry */

uint64_t ref_dist2(uint32_t a, uint32_t b) {
  uint64_t sum = 0;
  for (int axis = 0; axis < 3; axis++) {
    int64_t delta = (int64_t)state.q[axis][a] - (int64_t)state.q[axis][b];
    sum += (uint64_t)(delta * delta);
  }
  return sum;
}

static const int axis_width[3] = {REF_X_BITS, REF_Y_BITS, REF_Z_BITS};

uint32_t ref_morton(uint32_t cx, uint32_t cy, uint32_t cz, const int split[3]) {
  uint32_t cube[3] = {cx, cy, cz};
  uint32_t code = 0;
  int bit = 0;
  for (int round = 0; round < 8; round++)
    for (int axis = 0; axis < 3; axis++)
      if (round < split[axis])
        code |= ((cube[axis] >> round) & 1u) << bit++;
  return code;
}

uint32_t ref_cube_code(uint32_t index, const int split[3]) {
  uint32_t cube[3];
  for (int axis = 0; axis < 3; axis++)
    cube[axis] = (uint32_t)state.q[axis][index] >> (axis_width[axis] - split[axis]);
  return ref_morton(cube[0], cube[1], cube[2], split);
}

/* cube and page counts as the build allocates them; returns the status the
   build reaches (cube or page overflow seen first, or REF_OK) */
int ref_layout(const int split[3], uint32_t *cubes, uint32_t *pages) {
  uint8_t *fill = (uint8_t *)grow(NULL, 1u << 17);
  memset(fill, 0, 1u << 17);
  uint32_t cube_count = 0;
  uint32_t page_count = 0;
  int status = REF_OK;
  for (uint32_t i = 0; i < state.n; i++) {
    if (!state.admitted[i]) continue;
    uint32_t code = ref_cube_code(i, split);
    if (fill[code] == 0) {
      cube_count++;
      page_count++;
      fill[code] = 1;
    } else if (fill[code] == 16) {
      page_count++;
      fill[code] = 1;
    } else {
      fill[code]++;
    }
    if (status == REF_OK && cube_count > REF_MAX_CUBES) status = REF_CUBE_OVERFLOW;
    if (status == REF_OK && page_count > REF_MAX_PAGES) status = REF_PAGE_OVERFLOW;
  }
  free(fill);
  if (cubes) *cubes = cube_count;
  if (pages) *pages = page_count;
  return status;
}

/* jobs */

int ref_expected_status(const ref_desc_t *desc) {
  if (!ref_desc_valid(desc)) return REF_DESC_ERROR;
  int layout = ref_layout(desc->split, NULL, NULL);
  if (layout != REF_OK) return layout;
  if (!ref_admitted(desc->start) || state.admitted_count < desc->m)
    return REF_NOT_ENOUGH;
  return (state.crop_drops || state.nan_drops) ? REF_OK_DROPS : REF_OK;
}

int ref_fps(uint32_t start, uint32_t m) {
  free(state.samples);
  free(state.sample_dist2);
  state.samples = NULL;
  state.sample_dist2 = NULL;
  state.m = 0;
  if (!ref_admitted(start) || m < 1 || m > state.admitted_count)
    return REF_NOT_ENOUGH;

  /* live points in any order, because the index is part of the key */
  uint32_t live = 0;
  uint32_t *index = (uint32_t *)grow(NULL, (size_t)state.admitted_count * sizeof(uint32_t));
  int32_t *coord[3];
  for (int axis = 0; axis < 3; axis++)
    coord[axis] = (int32_t *)grow(NULL, (size_t)state.admitted_count * sizeof(int32_t));
  uint32_t *nearest = (uint32_t *)grow(NULL, (size_t)state.admitted_count * sizeof(uint32_t));
  for (uint32_t i = 0; i < state.n; i++) {
    if (!state.admitted[i] || i == start) continue;
    index[live] = i;
    for (int axis = 0; axis < 3; axis++) coord[axis][live] = state.q[axis][i];
    nearest[live] = UINT32_MAX;
    live++;
  }

  state.samples = (uint32_t *)grow(NULL, (size_t)m * sizeof(uint32_t));
  state.sample_dist2 = (uint64_t *)grow(NULL, (size_t)m * sizeof(uint64_t));
  state.samples[0] = start;
  state.sample_dist2[0] = UINT64_MAX;

  int32_t center[3] = {state.q[0][start], state.q[1][start], state.q[2][start]};
  for (uint32_t j = 1; j < m; j++) {
    uint64_t best_key = 0;
    uint32_t best_slot = 0;
    for (uint32_t slot = 0; slot < live; slot++) {
      int32_t dx = coord[0][slot] - center[0];
      int32_t dy = coord[1][slot] - center[1];
      int32_t dz = coord[2][slot] - center[2];
      uint32_t d = (uint32_t)(dx * dx) + (uint32_t)(dy * dy) + (uint32_t)(dz * dz);
      if (d < nearest[slot]) nearest[slot] = d;
      uint64_t key = ((uint64_t)nearest[slot] << 17) | (0x1ffffu - index[slot]);
      if (key > best_key) {
        best_key = key;
        best_slot = slot;
      }
    }
    state.samples[j] = index[best_slot];
    state.sample_dist2[j] = nearest[best_slot];
    for (int axis = 0; axis < 3; axis++) center[axis] = coord[axis][best_slot];

    live--;
    index[best_slot] = index[live];
    nearest[best_slot] = nearest[live];
    for (int axis = 0; axis < 3; axis++) coord[axis][best_slot] = coord[axis][live];
  }
  state.m = m;
  free(index);
  free(nearest);
  for (int axis = 0; axis < 3; axis++) free(coord[axis]);
  return REF_OK;
}

uint32_t ref_sample_count(void) { return state.m; }

uint32_t ref_sample(uint32_t j) {
  return (j < state.m) ? state.samples[j] : UINT32_MAX;
}

uint64_t ref_sample_dist2(uint32_t j) {
  return (j < state.m) ? state.sample_dist2[j] : UINT64_MAX;
}

int ref_ball(uint32_t radius2, uint32_t k) {
  free(state.groups);
  state.group_k = k;
  state.groups = (uint32_t *)grow(NULL, (size_t)state.m * k * sizeof(uint32_t));
  for (uint32_t j = 0; j < state.m; j++) {
    uint32_t *row = state.groups + (size_t)j * k;
    uint32_t count = 0;
    uint32_t center = state.samples[j];
    for (uint32_t i = 0; i < state.n && count < k; i++) {
      if (!state.admitted[i]) continue;
      if (ref_dist2(i, center) <= (uint64_t)radius2) row[count++] = i;
    }
    for (uint32_t slot = count; slot < k; slot++) row[slot] = row[0];
  }
  return REF_OK;
}

int ref_knn(uint32_t k) {
  free(state.groups);
  state.group_k = k;
  state.groups = (uint32_t *)grow(NULL, (size_t)state.m * k * sizeof(uint32_t));
  uint64_t best_key[REF_MAX_K];
  for (uint32_t j = 0; j < state.m; j++) {
    uint32_t *row = state.groups + (size_t)j * k;
    uint32_t count = 0;
    uint32_t center = state.samples[j];
    for (uint32_t i = 0; i < state.n; i++) {
      if (!state.admitted[i]) continue;
      uint64_t key = (ref_dist2(i, center) << 17) | i;
      if (count == k && key >= best_key[k - 1]) continue;
      uint32_t slot = (count < k) ? count++ : k - 1;
      while (slot > 0 && best_key[slot - 1] > key) {
        best_key[slot] = best_key[slot - 1];
        slot--;
      }
      best_key[slot] = key;
    }
    for (uint32_t slot = 0; slot < k; slot++)
      row[slot] = (uint32_t)(best_key[slot < count ? slot : 0] & 0x1ffffu);
  }
  return REF_OK;
}

uint32_t ref_group(uint32_t j, uint32_t slot) {
  if (j >= state.m || slot >= state.group_k || !state.groups) return UINT32_MAX;
  return state.groups[(size_t)j * state.group_k + slot];
}

uint32_t ref_group_k(void) { return state.group_k; }

static int compare_u32(const void *a, const void *b) {
  uint32_t x = *(const uint32_t *)a;
  uint32_t y = *(const uint32_t *)b;
  return (x > y) - (x < y);
}

/* median over the rows of a kNN table of the squared distance from the
   sample to the last entry of its row. The upper median is taken, so that at
   least half of the samples hold K points within that distance. */
uint32_t ref_knn_median_dist2(void) {
  if (!state.groups || state.m == 0 || state.group_k == 0) return 0;
  uint32_t *far = (uint32_t *)grow(NULL, (size_t)state.m * sizeof(uint32_t));
  for (uint32_t j = 0; j < state.m; j++)
    far[j] = (uint32_t)ref_dist2(state.samples[j],
                                 state.groups[(size_t)j * state.group_k + state.group_k - 1]);
  qsort(far, state.m, sizeof(uint32_t), compare_u32);
  uint32_t median = far[state.m / 2];
  free(far);
  return median;
}

/* admitted points within radius2 of each sample, uncapped: the median count
   and the number of samples with fewer than k */
void ref_ball_count_stats(uint32_t radius2, uint32_t k, uint32_t *median, uint32_t *short_rows) {
  *median = 0;
  *short_rows = 0;
  if (state.m == 0) return;
  uint32_t *count = (uint32_t *)grow(NULL, (size_t)state.m * sizeof(uint32_t));
  for (uint32_t j = 0; j < state.m; j++) {
    uint32_t center = state.samples[j];
    uint32_t inside = 0;
    for (uint32_t i = 0; i < state.n; i++)
      if (state.admitted[i] && ref_dist2(i, center) <= (uint64_t)radius2) inside++;
    count[j] = inside;
    if (inside < k) (*short_rows)++;
  }
  qsort(count, state.m, sizeof(uint32_t), compare_u32);
  *median = count[(state.m - 1) / 2];
  free(count);
}

void ref_biased_prepare(uint32_t centers) {
  free(state.biased);
  state.biased = (uint32_t *)grow(NULL, (size_t)state.n * sizeof(uint32_t));
  uint64_t *nearest = (uint64_t *)grow(NULL, (size_t)state.n * sizeof(uint64_t));
  for (uint32_t i = 0; i < state.n; i++) nearest[i] = UINT64_MAX;
  if (centers > state.m) centers = state.m;
  for (uint32_t j = 0; j < centers; j++) {
    uint32_t center = state.samples[j];
    for (uint32_t i = 0; i < state.n; i++) {
      if (!state.admitted[i]) continue;
      uint64_t d = ref_dist2(i, center);
      if (d < nearest[i]) nearest[i] = d;
    }
  }
  for (uint32_t i = 0; i < state.n; i++)
    state.biased[i] = (nearest[i] == UINT64_MAX) ? 0xffffffffu : (uint32_t)(nearest[i] + 1);
  for (uint32_t j = 0; j < centers; j++) state.biased[state.samples[j]] = 0;
  free(nearest);
}

uint32_t ref_biased(uint32_t index) {
  if (!state.biased || index >= state.n) return 0xffffffffu;
  return state.biased[index];
}
