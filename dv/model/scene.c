#include "scene.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PI 3.14159265358979323846

#define UNITS_PER_METER 256.0
#define STREET_SCALE 8
#define STREET_ORIGIN_XY -16384
#define STREET_ORIGIN_Z -512
#define SENSOR_HEIGHT 1.8
#define MAX_RANGE 60.0
#define RINGS 64
#define MAX_BUILDINGS 64
#define MAX_POLES 64
#define MAX_BOXES 96

uint64_t scene_rand64(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double uniform(uint64_t *state) {
  return (double)(scene_rand64(state) >> 11) * (1.0 / 9007199254740992.0);
}

static double between(uint64_t *state, double low, double high) {
  return low + (high - low) * uniform(state);
}

static uint32_t below(uint64_t *state, uint32_t limit) {
  return (uint32_t)(scene_rand64(state) % limit);
}

static const char *kind_names[SCENE_KINDS] = {
    "street", "one_cube", "duplicates", "limits", "radius_edge", "uniform", "drops"};

const char *scene_kind_name(int kind) {
  return (kind >= 0 && kind < SCENE_KINDS) ? kind_names[kind] : "unknown";
}

int scene_kind_from_name(const char *name) {
  for (int kind = 0; kind < SCENE_KINDS; kind++)
    if (strcmp(name, kind_names[kind]) == 0) return kind;
  return -1;
}

/* record output */

static void store32(uint8_t *bytes, uint32_t value) {
  for (int i = 0; i < 4; i++) bytes[i] = (uint8_t)(value >> (8 * i));
}

static void store16(uint8_t *bytes, int value) {
  bytes[0] = (uint8_t)value;
  bytes[1] = (uint8_t)((unsigned)value >> 8);
}

static void put_float(uint8_t *bytes, float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof(bits));
  store32(bytes, bits);
}

static int clamp16(double value) {
  if (value < -32768.0) return -32768;
  if (value > 32767.0) return 32767;
  return (int)value;
}

/* metres in the sensor frame */
static void put_point(scene_t *scene, uint32_t i, double x, double y, double z,
                      double intensity) {
  uint8_t *record = scene->bytes + scene->record_bytes * i;
  if (scene->format == 0) {
    put_float(record, (float)x);
    put_float(record + 4, (float)y);
    put_float(record + 8, (float)z);
    put_float(record + 12, (float)intensity);
  } else {
    store16(record, clamp16(nearbyint(x * UNITS_PER_METER)));
    store16(record + 2, clamp16(nearbyint(y * UNITS_PER_METER)));
    store16(record + 4, clamp16(nearbyint(z * UNITS_PER_METER)));
    store16(record + 6, clamp16(intensity * 1000.0));
  }
}

/* quantized units, written so that quantization returns exactly q */
static void put_quantized(scene_t *scene, uint32_t i, int qx, int qy, int qz) {
  double x = (qx + scene->origin[0]) / UNITS_PER_METER;
  double y = (qy + scene->origin[1]) / UNITS_PER_METER;
  double z = (qz + scene->origin[2]) / UNITS_PER_METER;
  put_point(scene, i, x, y, z, 0.5);
}

static void copy_record(scene_t *scene, uint32_t to, uint32_t from) {
  memcpy(scene->bytes + scene->record_bytes * to,
         scene->bytes + scene->record_bytes * from, scene->record_bytes);
}

/* street geometry */

typedef struct {
  double x0, x1;
  double y;
  double top;
} building_t;

typedef struct {
  double x, y, radius, top;
} pole_t;

typedef struct {
  double low[3], high[3];
} box_t;

typedef struct {
  double ground;
  double left_wall, right_wall;
  int building_count;
  building_t buildings[MAX_BUILDINGS];
  int pole_count;
  pole_t poles[MAX_POLES];
  int box_count;
  box_t boxes[MAX_BOXES];
  double elevation[RINGS];
} street_t;

static void add_side(street_t *street, uint64_t *rng, double side) {
  double wall = (side > 0) ? street->left_wall : street->right_wall;
  double x = -64.0;
  while (x < 64.0 && street->building_count < MAX_BUILDINGS) {
    double length = between(rng, 8.0, 25.0);
    if (uniform(rng) < 0.3) {
      x += between(rng, 8.0, 12.0);
      continue;
    }
    building_t *b = &street->buildings[street->building_count++];
    b->x0 = x;
    b->x1 = x + length;
    b->y = side * (wall + between(rng, -0.4, 0.6));
    b->top = street->ground + between(rng, 3.5, 5.6);
    x += length;
  }

  for (double px = -60.0 + between(rng, 0.0, 6.0); px < 60.0 && street->pole_count < MAX_POLES;
       px += between(rng, 9.0, 16.0)) {
    pole_t *p = &street->poles[street->pole_count++];
    p->x = px;
    p->y = side * (wall - 1.2);
    p->radius = between(rng, 0.08, 0.16);
    p->top = street->ground + between(rng, 3.0, 4.5);
  }

  for (double cx = -58.0; cx < 58.0 && street->box_count < MAX_BOXES;
       cx += between(rng, 5.0, 7.0)) {
    if (uniform(rng) < 0.35) continue;
    box_t *b = &street->boxes[street->box_count++];
    double length = between(rng, 3.9, 4.9);
    double width = between(rng, 1.7, 1.95);
    double center_y = side * (wall - 3.0 + between(rng, -0.2, 0.2));
    b->low[0] = cx;
    b->high[0] = cx + length;
    b->low[1] = center_y - width / 2;
    b->high[1] = center_y + width / 2;
    b->low[2] = street->ground;
    b->high[2] = street->ground + between(rng, 1.4, 1.9);
  }
}

static void street_init(street_t *street, uint64_t *rng) {
  memset(street, 0, sizeof(*street));
  street->ground = -SENSOR_HEIGHT;
  street->left_wall = between(rng, 11.0, 14.0);
  street->right_wall = between(rng, 11.0, 14.0);
  add_side(street, rng, 1.0);
  add_side(street, rng, -1.0);

  /* moving traffic in the lanes, clear of the sensor's own car */
  int lanes = 3 + (int)below(rng, 4);
  for (int i = 0; i < lanes && street->box_count < MAX_BOXES; i++) {
    box_t *b = &street->boxes[street->box_count++];
    double cx = between(rng, 6.0, 50.0) * ((uniform(rng) < 0.5) ? -1.0 : 1.0);
    double cy = between(rng, -3.0, 3.0);
    b->low[0] = cx - 2.2;
    b->high[0] = cx + 2.2;
    b->low[1] = cy - 0.9;
    b->high[1] = cy + 0.9;
    b->low[2] = street->ground;
    b->high[2] = street->ground + between(rng, 1.4, 2.8);
  }

  for (int ring = 0; ring < RINGS; ring++)
    street->elevation[ring] = (2.0 - 26.9 * ring / (RINGS - 1)) * PI / 180.0;
}

static void hit_box(const box_t *b, const double dir[3], double *best) {
  double near = 0.0, far = *best;
  for (int axis = 0; axis < 3; axis++) {
    if (fabs(dir[axis]) < 1e-12) {
      if (0.0 < b->low[axis] || 0.0 > b->high[axis]) return;
      continue;
    }
    double t0 = b->low[axis] / dir[axis];
    double t1 = b->high[axis] / dir[axis];
    if (t0 > t1) {
      double swap = t0;
      t0 = t1;
      t1 = swap;
    }
    if (t0 > near) near = t0;
    if (t1 < far) far = t1;
    if (near > far) return;
  }
  if (near > 0.5 && near < *best) *best = near;
}

/* distance along the ray to the nearest surface, or zero for no return */
static double cast(const street_t *street, const double dir[3]) {
  double best = MAX_RANGE;

  if (dir[2] < 0) {
    double t = street->ground / dir[2];
    if (t < best) best = t;
  }

  for (int i = 0; i < street->building_count; i++) {
    const building_t *b = &street->buildings[i];
    if (fabs(dir[1]) < 1e-12 || (b->y > 0) != (dir[1] > 0)) continue;
    double t = b->y / dir[1];
    if (t <= 0 || t >= best) continue;
    double x = t * dir[0], z = t * dir[2];
    if (x >= b->x0 && x < b->x1 && z >= street->ground && z <= b->top) best = t;
  }

  for (int i = 0; i < street->pole_count; i++) {
    const pole_t *p = &street->poles[i];
    double a = dir[0] * dir[0] + dir[1] * dir[1];
    double bq = -2.0 * (dir[0] * p->x + dir[1] * p->y);
    double c = p->x * p->x + p->y * p->y - p->radius * p->radius;
    double disc = bq * bq - 4 * a * c;
    if (a < 1e-12 || disc < 0) continue;
    double t = (-bq - sqrt(disc)) / (2 * a);
    if (t <= 0 || t >= best) continue;
    double z = t * dir[2];
    if (z >= street->ground && z <= p->top) best = t;
  }

  for (int i = 0; i < street->box_count; i++) hit_box(&street->boxes[i], dir, &best);

  if (best >= MAX_RANGE) return 0.0;
  double x = best * dir[0], y = best * dir[1];
  if (fabs(x) > 63.5 || fabs(y) > 63.5) return 0.0;
  return best;
}

static void ray(const street_t *street, double azimuth, int ring, double dir[3]) {
  double elevation = street->elevation[ring];
  dir[0] = cos(elevation) * cos(azimuth);
  dir[1] = cos(elevation) * sin(azimuth);
  dir[2] = sin(elevation);
}

static int make_street(scene_t *scene, uint64_t *rng, double duplicate_rate) {
  street_t street;
  street_init(&street, rng);

  /* columns per turn from a pilot pass */
  int pilot_columns = 512;
  uint32_t pilot_hits = 0;
  for (int column = 0; column < pilot_columns; column++) {
    double azimuth = -PI + 2 * PI * column / pilot_columns;
    for (int ring = 0; ring < RINGS; ring++) {
      double dir[3];
      ray(&street, azimuth, ring, dir);
      if (cast(&street, dir) > 0) pilot_hits++;
    }
  }
  double per_column = (double)pilot_hits / pilot_columns * (1.0 + duplicate_rate);
  uint32_t columns = (uint32_t)ceil(scene->n / per_column * 1.02);
  if (columns < 16) columns = 16;

  uint32_t count = 0;
  for (int turn = 0; count < scene->n; turn++) {
    double offset = (turn == 0) ? 0.0 : between(rng, 0.1, 0.9);
    for (uint32_t column = 0; column < columns && count < scene->n; column++) {
      double azimuth = -PI + 2 * PI * (column + offset) / columns;
      for (int ring = 0; ring < RINGS && count < scene->n; ring++) {
        double dir[3];
        ray(&street, azimuth, ring, dir);
        double range = cast(&street, dir);
        if (range <= 0) continue;
        range += between(rng, -0.015, 0.015);
        double intensity = between(rng, 0.05, 0.95);
        put_point(scene, count++, range * dir[0], range * dir[1], range * dir[2], intensity);
        if (count < scene->n && uniform(rng) < duplicate_rate) {
          copy_record(scene, count, count - 1);
          count++;
        }
      }
    }
  }
  return 0;
}

/* corner scenes */

static void make_one_cube(scene_t *scene, uint64_t *rng) {
  /* aligned so that the box is one cube at every split from 6/6/5 to 8/8/1 */
  int x0 = 512 * (int)(8 + below(rng, 48));
  int y0 = 512 * (int)(8 + below(rng, 48));
  int z0 = 1024 * (int)below(rng, 2);
  for (uint32_t i = 0; i < scene->n; i++) {
    if (i > 0 && uniform(rng) < 0.2) {
      copy_record(scene, i, below(rng, i));
      continue;
    }
    put_quantized(scene, i, x0 + (int)below(rng, 128), y0 + (int)below(rng, 128),
                  z0 + (int)below(rng, 64));
  }
  scene->start_hint = below(rng, scene->n);
}

static void make_duplicates(scene_t *scene, uint64_t *rng) {
  uint32_t distinct = scene->n / 16;
  if (distinct < 4) distinct = (scene->n < 4) ? scene->n : 4;
  for (uint32_t i = 0; i < distinct; i++)
    put_quantized(scene, i, 12000 + (int)below(rng, 9000), 12000 + (int)below(rng, 9000),
                  200 + (int)below(rng, 1200));
  for (uint32_t i = distinct; i < scene->n; i++) copy_record(scene, i, below(rng, distinct));

  /* shuffle so that copies of a point are far apart in the input */
  for (uint32_t i = scene->n - 1; i > 0; i--) {
    uint32_t j = below(rng, i + 1);
    uint8_t swap[16];
    memcpy(swap, scene->bytes + scene->record_bytes * i, scene->record_bytes);
    copy_record(scene, i, j);
    memcpy(scene->bytes + scene->record_bytes * j, swap, scene->record_bytes);
  }
  scene->start_hint = below(rng, scene->n);
}

static const int limit_values[3][6] = {
    {0, 1, 2, 32765, 32766, 32767}, {0, 1, 2, 32765, 32766, 32767}, {0, 1, 2, 2045, 2046, 2047}};

/* raw record values whose scaled value is a tie or just outside the box */
static const double tie_units[][3] = {
    {-16384.5, -16384.5, -512.5}, {16382.5, 16382.5, 1534.5}, {16383.5, 0.0, 0.0},
    {0.0, -16385.5, 0.0},         {0.0, 0.0, 1535.5},         {-16383.5, 16381.5, 1533.5},
    {-16384.25, 16383.25, -511.75}};

static void make_limits(scene_t *scene, uint64_t *rng) {
  uint32_t ties = (scene->format == 0) ? sizeof(tie_units) / sizeof(tie_units[0]) : 0;
  for (uint32_t i = 0; i < scene->n; i++) {
    if (i >= 8 && i < 8 + ties) {
      const double *u = tie_units[i - 8];
      put_point(scene, i, u[0] / UNITS_PER_METER, u[1] / UNITS_PER_METER,
                u[2] / UNITS_PER_METER, 0.5);
      continue;
    }
    int q[3];
    for (int axis = 0; axis < 3; axis++) {
      if (i < 8) {
        /* the eight corners of the box first */
        q[axis] = ((i >> axis) & 1) ? limit_values[axis][5] : 0;
      } else if (uniform(rng) < 0.75) {
        q[axis] = limit_values[axis][below(rng, 6)];
      } else {
        q[axis] = (int)below(rng, axis == 2 ? 2048 : 32768);
      }
    }
    put_quantized(scene, i, q[0], q[1], q[2]);
  }
  scene->start_hint = below(rng, 8);
}

static void make_radius_edge(scene_t *scene, uint64_t *rng) {
  /* x = 10240 is a cube boundary at every split from 6/6/5 to 8/8/1 */
  const int boundary = 10240, radius = 300;
  const int cy = 10240 + 200, cz = 1024 + 32, cx = boundary - radius;
  static const int offsets[][3] = {
      {0, 0, 0},        {300, 0, 0},     {300, 1, 0},    {180, 240, 0},  {301, 0, 0},
      {-300, 0, 0},     {0, 0, 300},     {350, 0, 0},    {0, -300, 0},   {180, 0, 240},
      {0, 180, -240},   {299, 0, 0},     {300, 0, 1},    {-180, -240, 0}, {0, 0, -300},
      {240, 0, -180}};
  uint32_t fixed = sizeof(offsets) / sizeof(offsets[0]);
  for (uint32_t i = 0; i < scene->n; i++) {
    if (i < fixed) {
      put_quantized(scene, i, cx + offsets[i][0], cy + offsets[i][1], cz + offsets[i][2]);
    } else {
      put_quantized(scene, i, cx - 900 + (int)below(rng, 1800), cy - 900 + (int)below(rng, 1800),
                    cz - 600 + (int)below(rng, 1200));
    }
  }
  scene->start_hint = 0;
  scene->radius2_hint = (uint32_t)(radius * radius);
}

static void make_uniform(scene_t *scene, uint64_t *rng) {
  for (uint32_t i = 0; i < scene->n; i++)
    put_quantized(scene, i, (int)below(rng, 32768), (int)below(rng, 32768), (int)below(rng, 2048));
  scene->start_hint = below(rng, scene->n);
}

static void make_drops(scene_t *scene, uint64_t *rng) {
  make_street(scene, rng, 0.01);
  uint32_t bad = scene->n / 40 + 1;
  for (uint32_t j = 0; j < bad; j++) {
    uint32_t i = below(rng, scene->n);
    uint8_t *record = scene->bytes + scene->record_bytes * i;
    int axis = (int)below(rng, 3);
    uint32_t pick = below(rng, 4);
    if (scene->format == 0 && pick < 2) {
      static const uint32_t specials[] = {0x7fc00000u, 0xff800000u, 0x7f800000u, 0x7f800001u};
      store32(record + 4 * axis, specials[below(rng, 4)]);
    } else if (scene->format == 0) {
      put_float(record + 4 * axis, (float)((pick == 2) ? 70.0 : -70.0));
    } else {
      store16(record + 2 * axis, (pick & 1) ? 32767 : -32768);
    }
  }
  scene->start_hint = below(rng, scene->n);
}

void scene_free(scene_t *scene) {
  free(scene->bytes);
  scene->bytes = NULL;
  scene->size = 0;
}

int scene_make(scene_t *scene, int kind, uint32_t n, uint64_t seed, int format) {
  scene_free(scene);
  memset(scene, 0, sizeof(*scene));
  if (n < 1 || n > 131072 || kind < 0 || kind >= SCENE_KINDS) return -1;
  scene->kind = kind;
  scene->format = format ? 1 : 0;
  scene->n = n;
  scene->record_bytes = scene->format ? 8 : 16;
  scene->size = scene->record_bytes * n;
  scene->bytes = (uint8_t *)calloc(1, scene->size);
  if (!scene->bytes) return -1;
  scene->scale = STREET_SCALE;
  scene->origin[0] = STREET_ORIGIN_XY;
  scene->origin[1] = STREET_ORIGIN_XY;
  scene->origin[2] = STREET_ORIGIN_Z;
  scene->radius2_hint = 65536;

  uint64_t rng = seed * 0x2545f4914f6cdd1dull + (uint64_t)kind;
  switch (kind) {
    case SCENE_STREET:
      make_street(scene, &rng, 0.01);
      scene->start_hint = below(&rng, n);
      break;
    case SCENE_ONE_CUBE: make_one_cube(scene, &rng); break;
    case SCENE_DUPLICATES: make_duplicates(scene, &rng); break;
    case SCENE_LIMITS: make_limits(scene, &rng); break;
    case SCENE_RADIUS_EDGE: make_radius_edge(scene, &rng); break;
    case SCENE_UNIFORM: make_uniform(scene, &rng); break;
    case SCENE_DROPS: make_drops(scene, &rng); break;
  }
  return 0;
}

#ifdef SCENE_MAIN
/* scene KIND N SEED FORMAT OUT: writes the records and prints the framing */
int main(int argc, char **argv) {
  if (argc != 6) {
    fprintf(stderr, "usage: %s KIND N SEED FORMAT OUT\n", argv[0]);
    return 2;
  }
  int kind = scene_kind_from_name(argv[1]);
  scene_t scene = {0};
  if (kind < 0 ||
      scene_make(&scene, kind, (uint32_t)strtoul(argv[2], NULL, 0),
                 strtoull(argv[3], NULL, 0), atoi(argv[4])) != 0) {
    fprintf(stderr, "bad scene arguments\n");
    return 2;
  }
  FILE *out = fopen(argv[5], "wb");
  if (!out || fwrite(scene.bytes, 1, scene.size, out) != scene.size) {
    fprintf(stderr, "cannot write %s\n", argv[5]);
    return 1;
  }
  fclose(out);
  printf("n %u format %d scale %d origin %d %d %d start %u radius2 %u\n", scene.n,
         scene.format, scene.scale, scene.origin[0], scene.origin[1], scene.origin[2],
         scene.start_hint, scene.radius2_hint);
  scene_free(&scene);
  return 0;
}
#endif
