#ifndef HFPS_SCENE_H
#define HFPS_SCENE_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum scene_kind {
  SCENE_STREET = 0,
  SCENE_ONE_CUBE = 1,
  SCENE_DUPLICATES = 2,
  SCENE_LIMITS = 3,
  SCENE_RADIUS_EDGE = 4,
  SCENE_UNIFORM = 5,
  SCENE_DROPS = 6,
  SCENE_KINDS = 7
};

typedef struct {
  int kind;
  int format;
  uint32_t n;
  int scale;
  int origin[3];
  uint32_t start_hint;
  uint32_t radius2_hint;
  size_t record_bytes;
  size_t size;
  uint8_t *bytes;
} scene_t;

int scene_make(scene_t *scene, int kind, uint32_t n, uint64_t seed, int format);
void scene_free(scene_t *scene);
const char *scene_kind_name(int kind);
int scene_kind_from_name(const char *name);

/* the generator's own random stream, also used by the testbench */
uint64_t scene_rand64(uint64_t *state);

#ifdef __cplusplus
}
#endif

#endif
