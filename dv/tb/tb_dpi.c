#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "../model/hfps_ref.h"
#include "../model/scene.h"

#ifdef __cplusplus
extern "C" {
#endif

/* sparse memory of 4 KiB pages, open addressing on the page number */

#define MEM_PAGE_BITS 12
#define MEM_PAGE_BYTES (1u << MEM_PAGE_BITS)

typedef struct {
  uint64_t key;
  uint8_t *bytes;
} mem_page_t;

static mem_page_t *mem_table;
static size_t mem_slots;
static size_t mem_used;

static size_t mem_hash(uint64_t key) {
  key ^= key >> 33;
  key *= 0xff51afd7ed558ccdull;
  key ^= key >> 33;
  return (size_t)key;
}

static void mem_insert(uint64_t key, uint8_t *bytes) {
  size_t slot = mem_hash(key) & (mem_slots - 1);
  while (mem_table[slot].bytes) slot = (slot + 1) & (mem_slots - 1);
  mem_table[slot].key = key;
  mem_table[slot].bytes = bytes;
}

static uint8_t *mem_page(uint64_t addr, int create) {
  uint64_t key = addr >> MEM_PAGE_BITS;
  if (mem_slots) {
    size_t slot = mem_hash(key) & (mem_slots - 1);
    while (mem_table[slot].bytes) {
      if (mem_table[slot].key == key) return mem_table[slot].bytes;
      slot = (slot + 1) & (mem_slots - 1);
    }
  }
  if (!create) return NULL;

  if (2 * (mem_used + 1) > mem_slots) {
    mem_page_t *old = mem_table;
    size_t old_slots = mem_slots;
    mem_slots = old_slots ? 2 * old_slots : 4096;
    mem_table = (mem_page_t *)calloc(mem_slots, sizeof(mem_page_t));
    if (!mem_table) {
      fprintf(stderr, "tb_dpi: out of memory\n");
      exit(2);
    }
    for (size_t i = 0; i < old_slots; i++)
      if (old[i].bytes) mem_insert(old[i].key, old[i].bytes);
    free(old);
  }
  uint8_t *bytes = (uint8_t *)calloc(1, MEM_PAGE_BYTES);
  if (!bytes) {
    fprintf(stderr, "tb_dpi: out of memory\n");
    exit(2);
  }
  mem_insert(key, bytes);
  mem_used++;
  return bytes;
}

static void mem_write(uint64_t addr, const uint8_t *data, size_t size) {
  while (size) {
    size_t offset = addr & (MEM_PAGE_BYTES - 1);
    size_t chunk = MEM_PAGE_BYTES - offset;
    if (chunk > size) chunk = size;
    memcpy(mem_page(addr, 1) + offset, data, chunk);
    addr += chunk;
    data += chunk;
    size -= chunk;
  }
}

static void mem_read(uint64_t addr, uint8_t *data, size_t size) {
  while (size) {
    size_t offset = addr & (MEM_PAGE_BYTES - 1);
    size_t chunk = MEM_PAGE_BYTES - offset;
    if (chunk > size) chunk = size;
    uint8_t *page = mem_page(addr, 0);
    if (page)
      memcpy(data, page + offset, chunk);
    else
      memset(data, 0, chunk);
    addr += chunk;
    data += chunk;
    size -= chunk;
  }
}

void dram_clear(void) {
  for (size_t i = 0; i < mem_slots; i++) free(mem_table[i].bytes);
  free(mem_table);
  mem_table = NULL;
  mem_slots = 0;
  mem_used = 0;
}

void dram_read_beat(uint64_t addr, svBitVecVal *data) {
  uint8_t bytes[32];
  mem_read(addr & ~31ull, bytes, 32);
  for (int word = 0; word < 8; word++) {
    const uint8_t *b = bytes + 4 * word;
    data[word] = (uint32_t)b[0] | ((uint32_t)b[1] << 8) | ((uint32_t)b[2] << 16) |
                 ((uint32_t)b[3] << 24);
  }
}

void dram_write_beat(uint64_t addr, const svBitVecVal *data, const svBitVecVal *strobe) {
  uint64_t base = addr & ~31ull;
  for (int byte = 0; byte < 32; byte++) {
    if (!((strobe[0] >> byte) & 1u)) continue;
    uint8_t value = (uint8_t)(data[byte / 4] >> (8 * (byte % 4)));
    mem_write(base + (uint64_t)byte, &value, 1);
  }
}

uint32_t dram_read32(uint64_t addr) {
  uint8_t b[4];
  mem_read(addr, b, 4);
  return (uint32_t)b[0] | ((uint32_t)b[1] << 8) | ((uint32_t)b[2] << 16) | ((uint32_t)b[3] << 24);
}

void dram_write32(uint64_t addr, uint32_t value) {
  uint8_t b[4] = {(uint8_t)value, (uint8_t)(value >> 8), (uint8_t)(value >> 16),
                  (uint8_t)(value >> 24)};
  mem_write(addr, b, 4);
}

uint64_t dram_read64(uint64_t addr) {
  return (uint64_t)dram_read32(addr) | ((uint64_t)dram_read32(addr + 4) << 32);
}

void dram_fill(uint64_t addr, uint64_t size, uint32_t value) {
  uint8_t chunk[256];
  for (int i = 0; i < 256; i++) chunk[i] = (uint8_t)(value >> (8 * (i % 4)));
  while (size) {
    size_t part = size > sizeof(chunk) ? sizeof(chunk) : (size_t)size;
    mem_write(addr, chunk, part);
    addr += part;
    size -= part;
  }
}

/* scenes */

static scene_t scene;

int tb_scene_make(int kind, int n, uint64_t seed, int format) {
  return scene_make(&scene, kind, (uint32_t)n, seed, format);
}

void tb_scene_load(uint64_t addr) { mem_write(addr, scene.bytes, scene.size); }
int tb_scene_scale(void) { return scene.scale; }
int tb_scene_origin(int axis) { return (axis >= 0 && axis < 3) ? scene.origin[axis] : 0; }
uint32_t tb_scene_start_hint(void) { return scene.start_hint; }
uint32_t tb_scene_radius2_hint(void) { return scene.radius2_hint; }
uint32_t tb_scene_record_bytes(void) { return (uint32_t)scene.record_bytes; }

uint64_t tb_rand64(uint64_t seed, uint64_t step) {
  uint64_t state = seed + step * 0x632be59bd9b4e019ull;
  return scene_rand64(&state);
}

/* model, fed from memory so that chained jobs read what the block wrote */

int tb_ref_ingest_dram(uint64_t addr, uint32_t n, int format, int scale, int ox, int oy,
                       int oz) {
  size_t size = (size_t)n * (format ? 8u : 16u);
  uint8_t *bytes = (uint8_t *)malloc(size ? size : 1);
  if (!bytes) return -1;
  mem_read(addr, bytes, size);
  int origin[3] = {ox, oy, oz};
  int result = ref_ingest(bytes, n, format, scale, origin);
  free(bytes);
  return result;
}

static void read_desc(uint64_t addr, ref_desc_t *desc) {
  uint32_t words[16];
  for (int i = 0; i < 16; i++) words[i] = dram_read32(addr + 4u * i);
  ref_desc_unpack(words, desc);
}

int tb_ref_desc_valid(uint64_t addr) {
  ref_desc_t desc;
  read_desc(addr, &desc);
  return ref_desc_valid(&desc);
}

int tb_ref_expected_status(uint64_t addr) {
  ref_desc_t desc;
  read_desc(addr, &desc);
  return ref_expected_status(&desc);
}

int tb_ref_layout(int sx, int sy, int sz, uint32_t *cubes, uint32_t *pages) {
  int split[3] = {sx, sy, sz};
  return ref_layout(split, cubes, pages);
}

uint32_t tb_ref_cube_code(uint32_t index, int sx, int sy, int sz) {
  int split[3] = {sx, sy, sz};
  return ref_cube_code(index, split);
}

/* toggle count from a value-change dump: value changes in (from, to] of
   every variable whose scope path contains none of the excluded words and
   whose identifier differs from the clock's. The value lists that
   $dumpvars, $dumpon and $dumpoff write are not changes. */

typedef struct {
  char *code;
  char *path;
  int counted;
  int enable;
  char value;
} vcd_var_t;

static int vcd_enables_found;
static int vcd_enables_high;

int tb_vcd_enables_found(void) { return vcd_enables_found; }
int tb_vcd_enables_high(void) { return vcd_enables_high; }

/* SRAM macro enables, by port name */
static int vcd_is_enable(const char *name) {
  return !strcmp(name, "ce_in") || !strcmp(name, "ren_in") || !strcmp(name, "wen_in");
}

static int vcd_excluded(const char *path, const char *exclude) {
  char words[512];
  snprintf(words, sizeof(words), "%s", exclude);
  for (char *word = strtok(words, ","); word; word = strtok(NULL, ","))
    if (*word && strstr(path, word)) return 1;
  return 0;
}

static size_t vcd_hash(const char *code) {
  size_t h = 1469598103934665603ull;
  for (; *code; code++) h = (h ^ (unsigned char)*code) * 1099511628211ull;
  return h;
}

int tb_vcd_toggles(const char *file, uint64_t from, uint64_t to, const char *exclude,
                   const char *clock_name, int report) {
  FILE *in = fopen(file, "r");
  if (!in) {
    fprintf(stderr, "tb_vcd_toggles: cannot open %s\n", file);
    return -1;
  }
  size_t var_count = 0, var_cap = 1024;
  vcd_var_t *vars = (vcd_var_t *)malloc(var_cap * sizeof(vcd_var_t));
  size_t table_size = 0;
  long *table = NULL;
  char scope[4096] = "";
  char clock_code[64] = "";
  static char token[1 << 16];
  int toggles = 0, reported = 0;
  uint64_t now = 0;
  int in_defs = 1;
  int in_list = 0;
  size_t depth_len[256];
  int depth = 0;

  while (fscanf(in, "%65535s", token) == 1) {
    if (in_defs) {
      if (!strcmp(token, "$scope")) {
        char kind[64], name[1024];
        if (fscanf(in, "%63s %1023s", kind, name) != 2) break;
        if (depth < 256) depth_len[depth++] = strlen(scope);
        strncat(scope, ".", sizeof(scope) - strlen(scope) - 1);
        strncat(scope, name, sizeof(scope) - strlen(scope) - 1);
      } else if (!strcmp(token, "$upscope")) {
        if (depth > 0) scope[depth_len[--depth]] = 0;
      } else if (!strcmp(token, "$var")) {
        char type[64], width[32], code[64], name[1024];
        if (fscanf(in, "%63s %31s %63s %1023s", type, width, code, name) != 4) break;
        char path[5200];
        snprintf(path, sizeof(path), "%s.%s", scope, name);
        /* a simulator may put its own root scope in front of the testbench's */
        size_t path_len = strlen(path), clock_len = clock_name ? strlen(clock_name) : 0;
        if (clock_name && path_len >= clock_len && !strcmp(path + path_len - clock_len, clock_name) &&
            !clock_code[0])
          snprintf(clock_code, sizeof(clock_code), "%s", code);
        if (var_count == var_cap) {
          var_cap *= 2;
          vars = (vcd_var_t *)realloc(vars, var_cap * sizeof(vcd_var_t));
        }
        vars[var_count].code = strdup(code);
        vars[var_count].path = strdup(path);
        /* some simulators dump the whole model whatever scope is asked for, so only the block counts */
        vars[var_count].counted = strstr(path, ".tb_top.u_dut.") && !vcd_excluded(path, exclude);
        vars[var_count].enable = vcd_is_enable(name);
        vars[var_count].value = 'x';
        var_count++;
      } else if (!strcmp(token, "$enddefinitions")) {
        in_defs = 0;
        /* an alias shares its identifier, so a code is counted only when
           every variable behind it is */
        table_size = 1;
        while (table_size < 2 * var_count + 2) table_size <<= 1;
        table = (long *)malloc(table_size * sizeof(long));
        for (size_t i = 0; i < table_size; i++) table[i] = -1;
        for (size_t i = 0; i < var_count; i++) {
          size_t slot = vcd_hash(vars[i].code) & (table_size - 1);
          while (table[slot] >= 0 && strcmp(vars[table[slot]].code, vars[i].code))
            slot = (slot + 1) & (table_size - 1);
          if (table[slot] < 0)
            table[slot] = (long)i;
          else if (!vars[i].counted)
            vars[table[slot]].counted = 0;
        }
      }
      continue;
    }
    if (token[0] == '#') {
      now = strtoull(token + 1, NULL, 10);
      continue;
    }
    if (!strcmp(token, "$dumpvars") || !strcmp(token, "$dumpon") || !strcmp(token, "$dumpoff") ||
        !strcmp(token, "$dumpall")) {
      in_list = !strcmp(token, "$dumpoff") ? 2 : 1;
      continue;
    }
    if (!strcmp(token, "$end")) {
      in_list = 0;
      continue;
    }
    if (token[0] == '$') continue;
    const char *code;
    char scalar = 0;
    if (token[0] == 'b' || token[0] == 'B' || token[0] == 'r' || token[0] == 'R') {
      if (fscanf(in, "%65535s", token) != 1) break;
      code = token;
    } else {
      scalar = token[0];
      code = token + 1;
    }
    if (clock_code[0] && !strcmp(code, clock_code)) continue;
    size_t slot = vcd_hash(code) & (table_size - 1);
    while (table[slot] >= 0 && strcmp(vars[table[slot]].code, code))
      slot = (slot + 1) & (table_size - 1);
    if (table[slot] < 0 || in_list == 2 || now > to) continue;
    if (scalar) vars[table[slot]].value = scalar;
    if (in_list || now <= from || !vars[table[slot]].counted) continue;
    toggles++;
    if (report && reported < 20) {
      fprintf(stderr, "idle toggle at %llu: %s\n", (unsigned long long)now,
              vars[table[slot]].path);
      reported++;
    }
  }
  fclose(in);
  vcd_enables_found = 0;
  vcd_enables_high = 0;
  for (size_t i = 0; i < var_count; i++) {
    if (!vars[i].enable) continue;
    size_t slot = vcd_hash(vars[i].code) & (table_size - 1);
    while (table[slot] >= 0 && strcmp(vars[table[slot]].code, vars[i].code))
      slot = (slot + 1) & (table_size - 1);
    vcd_enables_found++;
    if (table[slot] >= 0 && vars[table[slot]].value != '0') {
      vcd_enables_high++;
      if (report) fprintf(stderr, "SRAM enable not low while idle: %s\n", vars[i].path);
    }
  }
  for (size_t i = 0; i < var_count; i++) {
    free(vars[i].code);
    free(vars[i].path);
  }
  free(vars);
  free(table);
  return toggles;
}

#ifdef __cplusplus
}
#endif
