/* =============================================================================
 * mws_lsu_model.c
 * Transaction-level reference model of Malvasia-LSU
 * =============================================================================
 */

#include "mws_lsu_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* -----------------------------------------------------------------------------
 * Word map (open addressing, 32-bit keys and values)
 * -----------------------------------------------------------------------------
 */
#define MAP_FIRST_CAPACITY 1024u

typedef struct {
  uint32_t *keys;
  uint32_t *values;
  uint8_t  *used;
  size_t    capacity;
  size_t    count;
} word_map_t;

static size_t map_slot(const word_map_t *map, uint32_t key) {
  uint32_t hash = key;
  hash ^= hash >> 16;
  hash *= 0x7FEB352Du;
  hash ^= hash >> 15;
  hash *= 0x846CA68Bu;
  hash ^= hash >> 16;
  return (size_t)hash & (map->capacity - 1);
}

static void map_free(word_map_t *map) {
  free(map->keys);
  free(map->values);
  free(map->used);
  memset(map, 0, sizeof *map);
}

static void map_put(word_map_t *map, uint32_t key, uint32_t value);

static void map_grow(word_map_t *map) {
  word_map_t old = *map;
  size_t capacity = old.capacity ? old.capacity * 2 : MAP_FIRST_CAPACITY;

  map->keys     = (uint32_t *)calloc(capacity, sizeof(uint32_t));
  map->values   = (uint32_t *)calloc(capacity, sizeof(uint32_t));
  map->used     = (uint8_t *)calloc(capacity, sizeof(uint8_t));
  map->capacity = capacity;
  map->count    = 0;
  if (!map->keys || !map->values || !map->used) {
    fprintf(stderr, "LSU MODEL out of memory\n");
    exit(2);
  }

  for (size_t slot = 0; slot < old.capacity; slot++) {
    if (old.used[slot]) {
      map_put(map, old.keys[slot], old.values[slot]);
    }
  }
  map_free(&old);
}

static void map_put(word_map_t *map, uint32_t key, uint32_t value) {
  if (2 * (map->count + 1) > map->capacity) {
    map_grow(map);
  }
  size_t slot = map_slot(map, key);
  while (map->used[slot] && map->keys[slot] != key) {
    slot = (slot + 1) & (map->capacity - 1);
  }
  if (!map->used[slot]) {
    map->used[slot] = 1;
    map->keys[slot] = key;
    map->count++;
  }
  map->values[slot] = value;
}

static int map_get(const word_map_t *map, uint32_t key, uint32_t *value) {
  if (map->capacity == 0) {
    return 0;
  }
  size_t slot = map_slot(map, key);
  while (map->used[slot]) {
    if (map->keys[slot] == key) {
      *value = map->values[slot];
      return 1;
    }
    slot = (slot + 1) & (map->capacity - 1);
  }
  return 0;
}

/* -----------------------------------------------------------------------------
 * Model state
 * -----------------------------------------------------------------------------
 */
typedef struct {
  int      valid;
  uint32_t mask;
  uint32_t known;
  int      error;
  uint32_t data[LSU_LANES];
} load_t;

typedef struct {
  uint32_t   shared[LSU_SMEM_WORDS];
  uint8_t    shared_known[LSU_SMEM_WORDS];
  uint8_t    shared_unsettled[LSU_SMEM_WORDS];
  word_map_t global;
  word_map_t poison;
  load_t     loads[LSU_TAGS];
  int        outstanding;
  int        write_errors;
  int        log_valid;
  uint32_t   log_line;
  uint32_t   log_warp;
  uint32_t   log_pc;
  int        quiet;
  char       message[160];
} model_t;

static model_t model;

static void report(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(model.message, sizeof model.message, format, args);
  va_end(args);
  if (!model.quiet) {
    printf("%s\n", model.message);
    fflush(stdout);
  }
}

void mws_lsu_set_quiet(int quiet) {
  model.quiet = quiet;
}

const char *mws_lsu_last_message(void) {
  return model.message;
}

/* -----------------------------------------------------------------------------
 * Lane split
 * -----------------------------------------------------------------------------
 */
uint32_t mws_lsu_lane_address(uint32_t addr, uint32_t imm) {
  uint32_t offset = imm & LSU_IMM_MASK;
  if (offset & LSU_IMM_SIGN) {
    offset |= ~LSU_IMM_MASK;
  }
  return addr + offset;
}

int mws_lsu_lane_kind(uint32_t address, int masked,
                      const mws_lsu_window_t *window) {
  if (!masked) {
    return LSU_LANE_OFF;
  }
  if (window->enable && (address >> 13) == (window->base & LSU_BASE_MASK)) {
    return LSU_LANE_SHARED;
  }
  return LSU_LANE_GLOBAL;
}

/* -----------------------------------------------------------------------------
 * Set-up and memories
 * -----------------------------------------------------------------------------
 */
void mws_lsu_init(uint32_t seed) {
  map_free(&model.global);
  map_free(&model.poison);
  int quiet = model.quiet;
  memset(&model, 0, sizeof model);
  model.quiet = quiet;
  mws_lsu_gen_seed(seed);
}

void mws_lsu_global_set(uint32_t word_address, uint32_t value) {
  map_put(&model.global, word_address, value);
}

int mws_lsu_global_get(uint32_t word_address, uint32_t *value) {
  return map_get(&model.global, word_address, value);
}

void mws_lsu_poison_set(uint32_t line, int kind) {
  if (kind < 0 || kind > 2) {
    report("LSU MODEL poison kind %d for line 0x%07x is not 0, 1 or 2", kind,
           line & LSU_LINE_MASK);
    return;
  }
  map_put(&model.poison, line & LSU_LINE_MASK, (uint32_t)kind);
}

static int line_poisoned(uint32_t line) {
  uint32_t kind;
  return map_get(&model.poison, line, &kind) && kind != 0;
}

int mws_lsu_shared_known(uint32_t offset, uint32_t *value) {
  offset &= LSU_SMEM_OFFSET;
  *value = model.shared[offset];
  return model.shared_known[offset];
}

/* -----------------------------------------------------------------------------
 * Requests
 * -----------------------------------------------------------------------------
 */
static void apply_store(const mws_lsu_request_t *request,
                        const uint32_t address[LSU_LANES],
                        const int kind[LSU_LANES]) {
  uint32_t failed[LSU_LANES];
  int      num_failed = 0;

  /* Ascending lanes, so the higher lane's value stays on a shared word */
  for (int lane = 0; lane < LSU_LANES; lane++) {
    if (kind[lane] == LSU_LANE_SHARED) {
      uint32_t offset = address[lane] & LSU_SMEM_OFFSET;
      model.shared[offset]           = request->data[lane];
      model.shared_known[offset]     = 1;
      model.shared_unsettled[offset] = 1;
    } else if (kind[lane] == LSU_LANE_GLOBAL) {
      uint32_t line = address[lane] >> 4;
      if (!line_poisoned(line)) {
        mws_lsu_global_set(address[lane], request->data[lane]);
        continue;
      }
      int seen = 0;
      for (int k = 0; k < num_failed; k++) {
        seen |= failed[k] == line;
      }
      if (!seen) {
        failed[num_failed++] = line;
      }
    }
  }

  /* Lines leave in order of their lowest lane, and B returns in that order */
  model.write_errors += num_failed;
  if (num_failed > 0 && !model.log_valid) {
    model.log_valid = 1;
    model.log_line  = failed[0];
    model.log_warp  = request->warp & LSU_WARP_MASK;
    model.log_pc    = request->pc & LSU_PC_MASK;
  }
}

static void open_load(load_t *load, const uint32_t address[LSU_LANES],
                      const int kind[LSU_LANES]) {
  memset(load, 0, sizeof *load);
  load->valid = 1;

  for (int lane = 0; lane < LSU_LANES; lane++) {
    uint32_t bit = 1u << lane;
    if (kind[lane] == LSU_LANE_OFF) {
      continue;
    }
    load->mask |= bit;
    if (kind[lane] == LSU_LANE_SHARED) {
      uint32_t offset = address[lane] & LSU_SMEM_OFFSET;
      if (model.shared_known[offset]) {
        load->data[lane] = model.shared[offset];
        load->known |= bit;
      }
    } else {
      if (line_poisoned(address[lane] >> 4)) {
        load->error = 1;
      }
      if (map_get(&model.global, address[lane], &load->data[lane])) {
        load->known |= bit;
      }
    }
  }
}

int mws_lsu_request(const mws_lsu_request_t *request,
                    const mws_lsu_window_t *window) {
  uint32_t mask = request->mask & LSU_LANE_MASK;
  uint32_t address[LSU_LANES];
  int      kind[LSU_LANES];

  for (int lane = 0; lane < LSU_LANES; lane++) {
    address[lane] = mws_lsu_lane_address(request->addr[lane], request->imm);
    kind[lane]    = mws_lsu_lane_kind(address[lane], (mask >> lane) & 1u, window);
  }

  if (request->store) {
    apply_store(request, address, kind);
    return 0;
  }

  if (request->tag > LSU_TAG_MASK) {
    report("LSU MODEL load tag %u out of range", request->tag);
    return -1;
  }
  load_t *load = &model.loads[request->tag];
  if (load->valid) {
    report("LSU MODEL load tag %u taken while outstanding", request->tag);
    return -1;
  }
  open_load(load, address, kind);
  model.outstanding++;
  return 0;
}

/* -----------------------------------------------------------------------------
 * Responses
 * -----------------------------------------------------------------------------
 */
int mws_lsu_response(uint32_t tag, const uint32_t data[LSU_LANES], int error) {
  if (tag > LSU_TAG_MASK || !model.loads[tag].valid) {
    report("LSU MISMATCH tag %u not outstanding", tag);
    return LSU_NOT_OUTSTANDING;
  }

  load_t *load = &model.loads[tag];
  load->valid = 0;
  model.outstanding--;

  int seen_error = error != 0;
  if (seen_error != load->error) {
    report("LSU MISMATCH tag %u error expected %d seen %d", tag, load->error,
           seen_error);
    return LSU_ERROR_MISMATCH;
  }
  if (seen_error) {
    return LSU_MATCH;
  }

  for (int lane = 0; lane < LSU_LANES; lane++) {
    if (((load->known >> lane) & 1u) && data[lane] != load->data[lane]) {
      report("LSU MISMATCH tag %u lane %d expected 0x%08x seen 0x%08x", tag,
             lane, load->data[lane], data[lane]);
      return LSU_DATA_MISMATCH;
    }
  }
  return LSU_MATCH;
}

int mws_lsu_expected(uint32_t tag, uint32_t data[LSU_LANES], uint32_t *known,
                     int *error) {
  if (tag > LSU_TAG_MASK || !model.loads[tag].valid) {
    return 0;
  }
  const load_t *load = &model.loads[tag];
  memcpy(data, load->data, sizeof load->data);
  *known = load->known;
  *error = load->error;
  return 1;
}

int mws_lsu_outstanding(void) {
  return model.outstanding;
}

/* -----------------------------------------------------------------------------
 * Reset and idle
 * -----------------------------------------------------------------------------
 */
void mws_lsu_reset(void) {
  for (int tag = 0; tag < LSU_TAGS; tag++) {
    model.loads[tag].valid = 0;
  }
  model.outstanding = 0;

  /* A store still in flight may or may not have reached the banks */
  for (int offset = 0; offset < LSU_SMEM_WORDS; offset++) {
    if (model.shared_unsettled[offset]) {
      model.shared_known[offset]     = 0;
      model.shared_unsettled[offset] = 0;
    }
  }
}

void mws_lsu_idle(void) {
  memset(model.shared_unsettled, 0, sizeof model.shared_unsettled);
}

/* -----------------------------------------------------------------------------
 * Write errors
 * -----------------------------------------------------------------------------
 */
int mws_lsu_write_errors(void) {
  return model.write_errors;
}

int mws_lsu_first_error(uint32_t *line, uint32_t *warp, uint32_t *pc) {
  *line = model.log_valid ? model.log_line : 0;
  *warp = model.log_valid ? model.log_warp : 0;
  *pc   = model.log_valid ? model.log_pc : 0;
  return model.log_valid;
}

void mws_lsu_clear_error_log(void) {
  model.log_valid = 0;
}
