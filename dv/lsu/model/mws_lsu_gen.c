/* =============================================================================
 * mws_lsu_gen.c
 * Random load and store traffic for Malvasia-LSU
 * =============================================================================
 */

#include "mws_lsu_model.h"

#include <string.h>

/* -----------------------------------------------------------------------------
 * Profile parameters
 * -----------------------------------------------------------------------------
 */
enum {
  SHAPE_LINES,
  SHAPE_CONFLICT,
  SHAPE_BROADCAST,
  SHAPE_MIXED,
  SHAPE_SAME_WORD,
  SHAPE_SCATTER,
  SHAPE_COUNT
};

typedef struct {
  int pool_lines;
  int store_pct;
  int zero_mask_pct;
  int full_mask_pct;
  int weight[SHAPE_COUNT];
} profile_t;

/* Columns: pool lines, store %, zero mask %, full mask %, then the weights of
 * lines, conflict, broadcast, mixed, same word and scatter */
static const profile_t profiles[LSU_PROFILE_COUNT] = {
    {24, 45, 3, 65, {25,  20,  8, 20, 12, 15}}, /* mixed            */
    {8,  45, 0, 65, {100,  0,  0,  0,  0,  0}}, /* single line      */
    {48, 45, 0, 80, {100,  0,  0,  0,  0,  0}}, /* distinct lines   */
    {8,  45, 0, 65, {0,   75, 25,  0,  0,  0}}, /* no bank conflict */
    {8,  45, 0, 85, {0,  100,  0,  0,  0,  0}}, /* 16-way conflict  */
    {3,  50, 0, 65, {85,   0,  0,  0, 15,  0}}, /* hazards          */
    {24, 15, 3, 65, {28,  22,  8, 22,  6, 14}}, /* load heavy       */
};

/* -----------------------------------------------------------------------------
 * Generator state
 * -----------------------------------------------------------------------------
 */
typedef struct {
  uint64_t state;
  int      profile;
  int      smem_enable;
  uint32_t smem_base;
  int      pool_override;
  int      pool_ready;
  int      pool_size;
  uint32_t pool[LSU_GEN_POOL_MAX];
  int      last_store;
} generator_t;

static generator_t gen;

/* -----------------------------------------------------------------------------
 * Random numbers (xorshift64*)
 * -----------------------------------------------------------------------------
 */
void mws_lsu_gen_seed(uint32_t seed) {
  uint64_t mixed = (uint64_t)seed + 0x9E3779B97F4A7C15ull;
  mixed = (mixed ^ (mixed >> 30)) * 0xBF58476D1CE4E5B9ull;
  mixed = (mixed ^ (mixed >> 27)) * 0x94D049BB133111EBull;
  mixed ^= mixed >> 31;
  gen.state      = mixed ? mixed : 1;
  gen.pool_ready = 0;
  gen.last_store = 0;
}

static uint64_t next_random(void) {
  if (gen.state == 0) {
    mws_lsu_gen_seed(0);
  }
  uint64_t x = gen.state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  gen.state = x;
  return x * 0x2545F4914F6CDD1Dull;
}

static uint32_t below(uint32_t bound) {
  return (uint32_t)(((next_random() >> 32) * (uint64_t)bound) >> 32);
}

static int chance(int pct) {
  return (int)below(100) < pct;
}

static uint32_t random_word(void) {
  return (uint32_t)(next_random() >> 32);
}

uint32_t mws_lsu_gen_rand(uint32_t bound) {
  return below(bound);
}

static void shuffle(int *items, int count) {
  for (int k = count - 1; k > 0; k--) {
    int other    = (int)below((uint32_t)k + 1);
    int swap     = items[k];
    items[k]     = items[other];
    items[other] = swap;
  }
}

/* -----------------------------------------------------------------------------
 * Configuration and line pool
 * -----------------------------------------------------------------------------
 */
void mws_lsu_gen_config(int profile, int smem_enable, uint32_t smem_base) {
  gen.profile     = (profile >= 0 && profile < LSU_PROFILE_COUNT) ? profile : 0;
  gen.smem_enable = smem_enable != 0;
  gen.smem_base   = smem_base & LSU_BASE_MASK;
  gen.pool_ready  = 0;
  gen.last_store  = 0;
}

void mws_lsu_gen_set_pool(int lines) {
  gen.pool_override = lines;
  gen.pool_ready    = 0;
}

static int line_in_window(uint32_t line) {
  return gen.smem_enable && (line >> 9) == gen.smem_base;
}

static int pool_add(uint32_t line) {
  if (line_in_window(line)) {
    return 0;
  }
  for (int k = 0; k < gen.pool_size; k++) {
    if (gen.pool[k] == line) {
      return 0;
    }
  }
  gen.pool[gen.pool_size++] = line;
  return 1;
}

/* The pool is drawn on first use, so it follows the seed whatever the order of
 * the seed and configuration calls. */
static void build_pool(void) {
  int size = gen.pool_override > 0 ? gen.pool_override
                                   : profiles[gen.profile].pool_lines;
  if (size > LSU_GEN_POOL_MAX) {
    size = LSU_GEN_POOL_MAX;
  }

  uint32_t region_lines = LSU_GEN_REGION_WORDS >> 4;
  uint32_t low_first    = LSU_GEN_LOW_FIRST >> 4;
  uint32_t high_first   = LSU_GEN_HIGH_FIRST >> 4;

  gen.pool_size = 0;
  if (size >= 4) {
    pool_add(low_first);
    pool_add(high_first + region_lines - 1);
  }
  while (gen.pool_size < size) {
    uint32_t first = chance(50) ? low_first : high_first;
    pool_add(first + below(region_lines));
  }
  gen.pool_ready = 1;
}

int mws_lsu_gen_pool(uint32_t lines[LSU_GEN_POOL_MAX]) {
  if (!gen.pool_ready) {
    build_pool();
  }
  memcpy(lines, gen.pool, sizeof(uint32_t) * (size_t)gen.pool_size);
  return gen.pool_size;
}

/* -----------------------------------------------------------------------------
 * Lane shapes
 * -----------------------------------------------------------------------------
 */
static uint32_t shared_word(uint32_t bank, uint32_t row) {
  return (gen.smem_base << 13) | (row << 4) | bank;
}

static uint32_t pool_word(void) {
  return (gen.pool[below((uint32_t)gen.pool_size)] << 4) | below(16);
}

static int pick_count(int limit, int single_pct, int full_pct) {
  if (limit <= 1 || chance(single_pct)) {
    return 1;
  }
  if (chance(full_pct)) {
    return limit;
  }
  return 1 + (int)below((uint32_t)limit);
}

/* k distinct lines, each with at least one lane */
static void shape_lines(const int *lanes, int count, int lines,
                        uint32_t *address) {
  int order[LSU_GEN_POOL_MAX];
  for (int k = 0; k < gen.pool_size; k++) {
    order[k] = k;
  }
  shuffle(order, gen.pool_size);
  if (lines > gen.pool_size) {
    lines = gen.pool_size;
  }
  if (lines > count) {
    lines = count;
  }

  int slot[LSU_LANES];
  memcpy(slot, lanes, sizeof(int) * (size_t)count);
  shuffle(slot, count);
  for (int k = 0; k < count; k++) {
    int      pick = k < lines ? k : (int)below((uint32_t)lines);
    uint32_t line = gen.pool[order[pick]];
    address[slot[k]] = (line << 4) | below(16);
  }
}

/* k distinct rows in one bank, other lanes on banks of their own or
 * broadcast from one of those k words */
static void shape_conflict(const int *lanes, int count, int ways,
                           uint32_t *address) {
  if (ways > count) {
    ways = count;
  }
  uint32_t bank = below(16);
  uint32_t rows[LSU_LANES];
  for (int k = 0; k < ways; k++) {
    int fresh;
    do {
      rows[k] = below(512);
      fresh   = 1;
      for (int j = 0; j < k; j++) {
        fresh &= rows[j] != rows[k];
      }
    } while (!fresh);
  }

  int other_banks[LSU_LANES - 1];
  int num_other = 0;
  for (int b = 0; b < 16; b++) {
    if ((uint32_t)b != bank) {
      other_banks[num_other++] = b;
    }
  }
  shuffle(other_banks, num_other);

  int slot[LSU_LANES];
  memcpy(slot, lanes, sizeof(int) * (size_t)count);
  shuffle(slot, count);
  int next_bank = 0;
  for (int k = 0; k < count; k++) {
    if (k < ways) {
      address[slot[k]] = shared_word(bank, rows[k]);
    } else if (chance(30) || next_bank >= num_other) {
      address[slot[k]] = shared_word(bank, rows[below((uint32_t)ways)]);
    } else {
      address[slot[k]] =
          shared_word((uint32_t)other_banks[next_bank++], below(512));
    }
  }
}

static void shape_broadcast(const int *lanes, int count, uint32_t *address) {
  int      shared = gen.profile == LSU_PROFILE_NO_CONFLICT || chance(50);
  uint32_t word   = shared ? shared_word(below(16), below(512)) : pool_word();
  for (int k = 0; k < count; k++) {
    address[lanes[k]] = word;
  }
}

static void shape_mixed(const int *lanes, int count, uint32_t *address) {
  int shared[LSU_LANES];
  int global[LSU_LANES];
  int num_shared = 0;
  int num_global = 0;
  for (int k = 0; k < count; k++) {
    if (chance(50)) {
      shared[num_shared++] = lanes[k];
    } else {
      global[num_global++] = lanes[k];
    }
  }

  /* Keep both parts present when there are two lanes to split */
  if (count >= 2 && num_shared == 0) {
    shared[num_shared++] = global[--num_global];
  } else if (count >= 2 && num_global == 0) {
    global[num_global++] = shared[--num_shared];
  }

  if (num_shared > 0) {
    shape_conflict(shared, num_shared, pick_count(num_shared, 40, 10), address);
  }
  if (num_global > 0) {
    shape_lines(global, num_global, pick_count(num_global, 40, 10), address);
  }
}

static void shape_scatter(const int *lanes, int count, uint32_t *address) {
  for (int k = 0; k < count; k++) {
    address[lanes[k]] = (gen.smem_enable && chance(40))
                            ? shared_word(below(16), below(512))
                            : pool_word();
  }
}

/* Copies lane addresses onto other lanes, so that lanes meet on words */
static void shape_same_word(const int *lanes, int count, uint32_t *address) {
  int global_only = gen.profile == LSU_PROFILE_HAZARD;
  if (!global_only && chance(50)) {
    shape_conflict(lanes, count, pick_count(count, 30, 10), address);
  } else if (global_only || chance(70)) {
    shape_lines(lanes, count, pick_count(count, 30, 10), address);
  } else {
    shape_mixed(lanes, count, address);
  }
  if (count < 2) {
    return;
  }
  int copies = 1 + (int)below((uint32_t)count);
  for (int k = 0; k < copies; k++) {
    int from = lanes[below((uint32_t)count)];
    int to   = lanes[below((uint32_t)count)];
    address[to] = address[from];
  }
}

/* -----------------------------------------------------------------------------
 * Instructions
 * -----------------------------------------------------------------------------
 */
static uint32_t pick_mask(const profile_t *profile) {
  if (chance(profile->zero_mask_pct)) {
    return 0;
  }
  if (chance(profile->full_mask_pct)) {
    return LSU_LANE_MASK;
  }
  if (chance(15)) {
    return 1u << below(16);
  }
  uint32_t mask = 0;
  while (mask == 0) {
    mask = below(0x10000);
  }
  return mask;
}

static uint32_t pick_imm(void) {
  uint32_t pick = below(100);
  if (pick < 40) {
    return 0;
  }
  if (pick < 60) {
    return ((uint32_t)below(128) - 64u) & LSU_IMM_MASK;
  }
  if (pick < 80) {
    return LSU_IMM_SIGN | below(LSU_IMM_SIGN);
  }
  return below(LSU_IMM_MASK + 1u);
}

static int pick_shape(const profile_t *profile) {
  int total = 0;
  for (int s = 0; s < SHAPE_COUNT; s++) {
    total += profile->weight[s];
  }
  int pick = (int)below((uint32_t)total);
  for (int s = 0; s < SHAPE_COUNT; s++) {
    if (pick < profile->weight[s]) {
      return s;
    }
    pick -= profile->weight[s];
  }
  return SHAPE_LINES;
}

void mws_lsu_gen_next(mws_lsu_request_t *request) {
  if (!gen.pool_ready) {
    build_pool();
  }
  const profile_t *profile = &profiles[gen.profile];

  memset(request, 0, sizeof *request);
  request->mask = pick_mask(profile);
  request->imm  = pick_imm();
  request->warp = below(32);
  request->pc   = below(LSU_PC_MASK + 1u);

  int lanes[LSU_LANES];
  int count = 0;
  for (int lane = 0; lane < LSU_LANES; lane++) {
    if ((request->mask >> lane) & 1u) {
      lanes[count++] = lane;
    }
  }

  int shape = pick_shape(profile);
  if (gen.profile == LSU_PROFILE_HAZARD) {
    request->store = !gen.last_store;
  } else if (shape == SHAPE_SAME_WORD) {
    request->store = chance(75);
  } else {
    request->store = chance(profile->store_pct);
  }
  gen.last_store = request->store;

  /* Effective word addresses of the masked lanes */
  uint32_t address[LSU_LANES] = {0};
  if (count > 0) {
    switch (shape) {
      case SHAPE_LINES:
        if (gen.profile == LSU_PROFILE_SINGLE_LINE) {
          shape_lines(lanes, count, 1, address);
        } else if (gen.profile == LSU_PROFILE_LINES) {
          shape_lines(lanes, count, count, address);
        } else {
          shape_lines(lanes, count, pick_count(count, 35, 20), address);
        }
        break;
      case SHAPE_CONFLICT:
        if (gen.profile == LSU_PROFILE_NO_CONFLICT) {
          shape_conflict(lanes, count, 1, address);
        } else if (gen.profile == LSU_PROFILE_CONFLICT) {
          shape_conflict(lanes, count, count, address);
        } else {
          shape_conflict(lanes, count, pick_count(count, 30, 10), address);
        }
        break;
      case SHAPE_BROADCAST:
        shape_broadcast(lanes, count, address);
        break;
      case SHAPE_MIXED:
        shape_mixed(lanes, count, address);
        break;
      case SHAPE_SAME_WORD:
        shape_same_word(lanes, count, address);
        break;
      default:
        shape_scatter(lanes, count, address);
        break;
    }
  }

  /* Lane operands: the address less the immediate, so lanes wrap at 2^32 */
  uint32_t offset = mws_lsu_lane_address(0, request->imm);
  for (int lane = 0; lane < LSU_LANES; lane++) {
    if ((request->mask >> lane) & 1u) {
      request->addr[lane] = address[lane] - offset;
    } else if (chance(20)) {
      request->addr[lane] = shared_word(below(16), below(512)) - offset;
    } else {
      request->addr[lane] = random_word();
    }
    request->data[lane] = random_word();
  }
}
