/* =============================================================================
 * mws_model.c
 * Instruction-level executor and event checker
 * =============================================================================
 */

#include "mws_model.h"

#include <math.h>
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

/* -----------------------------------------------------------------------------
 * Limits
 * -----------------------------------------------------------------------------
 */
#define DYN_LIMIT        400000
#define PRINT_LIMIT      100
#define CANONICAL_NAN    0x7FC00000u
#define DEFAULT_CASE_DIR "dv/tests/cases"

/* -----------------------------------------------------------------------------
 * Instruction word
 * -----------------------------------------------------------------------------
 */
uint64_t mws_encode(unsigned op, unsigned guard_en, unsigned guard_neg,
                    unsigned guard_pred, unsigned dst, unsigned src0,
                    unsigned src1, unsigned src2, int32_t imm) {
  uint64_t word = 0;
  word |= (uint64_t)(op & 0xFFu) << 56;
  word |= (uint64_t)(guard_en & 1u) << 55;
  word |= (uint64_t)(guard_neg & 1u) << 54;
  word |= (uint64_t)(guard_pred & 7u) << 51;
  word |= (uint64_t)(dst & 63u) << 45;
  word |= (uint64_t)(src0 & 63u) << 39;
  word |= (uint64_t)(src1 & 63u) << 33;
  word |= (uint64_t)(src2 & 63u) << 27;
  word |= (uint64_t)((uint32_t)imm & MWS_IMM_MASK);
  return word;
}

void mws_decode(uint64_t word, mws_instr_t *instr) {
  instr->op         = (unsigned)(word >> 56) & 0xFFu;
  instr->guard_en   = (unsigned)(word >> 55) & 1u;
  instr->guard_neg  = (unsigned)(word >> 54) & 1u;
  instr->guard_pred = (unsigned)(word >> 51) & 7u;
  instr->dst        = (unsigned)(word >> 45) & 63u;
  instr->src[0]     = (unsigned)(word >> 39) & 63u;
  instr->src[1]     = (unsigned)(word >> 33) & 63u;
  instr->src[2]     = (unsigned)(word >> 27) & 63u;
  instr->imm        = (uint32_t)word & MWS_IMM_MASK;
}

int32_t mws_sext_imm(uint32_t imm) {
  imm &= MWS_IMM_MASK;
  if (imm & 0x4000000u) {
    return (int32_t)(imm | 0xF8000000u);
  }
  return (int32_t)imm;
}

int mws_op_class(unsigned op) {
  switch (op) {
    case OP_NOP:
    case OP_EXIT:
    case OP_BAR:
    case OP_BRA:
      return CLASS_CTRL;
    case OP_ISETP:
    case OP_FSETP:
      return CLASS_CMP;
    case OP_RCP:
    case OP_RSQ:
    case OP_SIN:
    case OP_COS:
    case OP_EX2:
    case OP_LG2:
      return CLASS_SFU;
    case OP_LD:
      return CLASS_LOAD;
    case OP_ST:
      return CLASS_STORE;
    default:
      break;
  }
  if ((op >= OP_IADD && op <= OP_IADDI) || (op >= OP_FADD && op <= OP_S2R)) {
    return CLASS_ALU;
  }
  return CLASS_ILLEGAL;
}

unsigned mws_op_sources(unsigned op) {
  switch (op) {
    case OP_IMAD:
    case OP_FFMA:
      return SRC0 | SRC1 | SRC2;
    case OP_MOV:
    case OP_IADDI:
    case OP_I2F:
    case OP_F2I:
    case OP_LD:
      return SRC0;
    case OP_MOVI:
    case OP_S2R:
      return 0;
    default:
      break;
  }
  switch (mws_op_class(op)) {
    case CLASS_ALU:
    case CLASS_CMP:
    case CLASS_STORE:
      return SRC0 | SRC1;
    case CLASS_SFU:
      return SRC0;
    default:
      return 0;
  }
}

int mws_op_pipe(unsigned op) {
  switch (mws_op_class(op)) {
    case CLASS_ALU:
    case CLASS_CMP:
      return PIPE_ALU;
    case CLASS_SFU:
      return PIPE_SFU;
    case CLASS_LOAD:
    case CLASS_STORE:
      return PIPE_LSU;
    default:
      return PIPE_NONE;
  }
}

/* -----------------------------------------------------------------------------
 * Lane arithmetic
 * -----------------------------------------------------------------------------
 */
uint32_t mws_float_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

float mws_bits_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static int is_nan_bits(uint32_t bits) {
  return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x007FFFFFu) != 0;
}

static uint32_t fp_result(float value) {
  uint32_t bits = mws_float_bits(value);
  return is_nan_bits(bits) ? CANONICAL_NAN : bits;
}

/* A NaN operand yields the other operand. Equal operands of either sign are
 * ordered -0 < +0 so the result does not depend on the C library. */
static uint32_t fp_min_max(uint32_t a, uint32_t b, int want_max) {
  if (is_nan_bits(a) && is_nan_bits(b)) {
    return CANONICAL_NAN;
  }
  if (is_nan_bits(a)) {
    return b;
  }
  if (is_nan_bits(b)) {
    return a;
  }
  float fa = mws_bits_float(a);
  float fb = mws_bits_float(b);
  if (fa < fb) {
    return want_max ? b : a;
  }
  if (fb < fa) {
    return want_max ? a : b;
  }
  return want_max ? (a & b) : (a | b);
}

static uint32_t shift_right_arith(uint32_t a, unsigned shift) {
  if (shift == 0) {
    return a;
  }
  uint32_t result = a >> shift;
  if (a & 0x80000000u) {
    result |= ~(0xFFFFFFFFu >> shift);
  }
  return result;
}

static uint32_t float_to_int(uint32_t a) {
  if (is_nan_bits(a)) {
    return 0;
  }
  float value = mws_bits_float(a);
  if (value >= 2147483648.0f) {
    return 0x7FFFFFFFu;
  }
  if (value <= -2147483648.0f) {
    return 0x80000000u;
  }
  return (uint32_t)(int32_t)value;
}

static int int_compare(unsigned cond, uint32_t a, uint32_t b) {
  int32_t sa = (int32_t)a;
  int32_t sb = (int32_t)b;
  switch (cond & 7u) {
    case CMP_EQ:  return a == b;
    case CMP_NE:  return a != b;
    case CMP_LT:  return sa < sb;
    case CMP_LE:  return sa <= sb;
    case CMP_GT:  return sa > sb;
    case CMP_GE:  return sa >= sb;
    case CMP_LTU: return a < b;
    default:      return a >= b;
  }
}

static int float_compare(unsigned cond, uint32_t a, uint32_t b) {
  float fa = mws_bits_float(a);
  float fb = mws_bits_float(b);
  int unordered = is_nan_bits(a) || is_nan_bits(b);
  switch (cond & 7u) {
    case CMP_EQ:  return !unordered && fa == fb;
    case CMP_NE:  return unordered || fa != fb;
    case CMP_LT:  return !unordered && fa < fb;
    case CMP_LE:  return !unordered && fa <= fb;
    case CMP_GT:  return !unordered && fa > fb;
    case CMP_GE:  return !unordered && fa >= fb;
    case CMP_LTU: return unordered || fa < fb;
    default:      return unordered || fa >= fb;
  }
}

uint32_t mws_alu_compute(unsigned op, uint32_t imm, unsigned warp, unsigned wg,
                         unsigned rank, unsigned lane, uint32_t a, uint32_t b,
                         uint32_t c) {
  uint32_t simm = (uint32_t)mws_sext_imm(imm);
  float    fa   = mws_bits_float(a);
  float    fb   = mws_bits_float(b);
  float    fc   = mws_bits_float(c);

  switch (op & 0xFFu) {
    case OP_IADD:  return a + b;
    case OP_ISUB:  return a - b;
    case OP_IMUL:  return (uint32_t)((uint64_t)a * b);
    case OP_IMAD:  return (uint32_t)((uint64_t)a * b) + c;
    case OP_AND:   return a & b;
    case OP_OR:    return a | b;
    case OP_XOR:   return a ^ b;
    case OP_SHL:   return a << (b & 31u);
    case OP_SHR:   return a >> (b & 31u);
    case OP_SRA:   return shift_right_arith(a, b & 31u);
    case OP_IMIN:  return ((int32_t)a < (int32_t)b) ? a : b;
    case OP_IMAX:  return ((int32_t)a > (int32_t)b) ? a : b;
    case OP_MOV:   return a;
    case OP_MOVI:  return simm;
    case OP_IADDI: return a + simm;
    case OP_FADD:  return fp_result(fa + fb);
    case OP_FSUB:  return fp_result(fa - fb);
    case OP_FMUL:  return fp_result(fa * fb);
    case OP_FFMA:  return fp_result(fmaf(fa, fb, fc));
    case OP_FMIN:  return fp_min_max(a, b, 0);
    case OP_FMAX:  return fp_min_max(a, b, 1);
    case OP_I2F:   return mws_float_bits((float)(int32_t)a);
    case OP_F2I:   return float_to_int(a);
    case OP_S2R:
      switch (imm & 3u) {
        case SR_LANE: return lane;
        case SR_WARP: return warp;
        case SR_WG:   return wg;
        default:      return rank;
      }
    case OP_ISETP: return (uint32_t)int_compare(imm, a, b);
    case OP_FSETP: return (uint32_t)float_compare(imm, a, b);
    default:       return 0;
  }
}

uint32_t mws_sfu_compute(unsigned op, uint32_t a) {
  float x = mws_bits_float(a);
  switch (op & 0xFFu) {
    case OP_RCP: return fp_result(1.0f / x);
    case OP_RSQ: return fp_result(1.0f / sqrtf(x));
    case OP_SIN: return fp_result(sinf(x));
    case OP_COS: return fp_result(cosf(x));
    case OP_EX2: return fp_result(exp2f(x));
    case OP_LG2: return fp_result(log2f(x));
    default:     return 0;
  }
}

/* -----------------------------------------------------------------------------
 * Word map
 * -----------------------------------------------------------------------------
 */
static size_t map_slot(uint32_t key, size_t capacity) {
  uint32_t h = key * 0x9E3779B1u;
  h ^= h >> 15;
  return (size_t)h & (capacity - 1);
}

static void map_grow(mws_map_t *map) {
  mws_map_t bigger;
  bigger.capacity = map->capacity ? map->capacity * 2 : 1024;
  bigger.count    = 0;
  bigger.keys     = (uint32_t *)calloc(bigger.capacity, sizeof *bigger.keys);
  bigger.values   = (uint64_t *)calloc(bigger.capacity, sizeof *bigger.values);
  bigger.used     = (uint8_t *)calloc(bigger.capacity, sizeof *bigger.used);
  if (!bigger.keys || !bigger.values || !bigger.used) {
    fprintf(stderr, "MODEL-ERROR out of memory\n");
    abort();
  }
  for (size_t i = 0; i < map->capacity; i++) {
    if (map->used[i]) {
      mws_map_put(&bigger, map->keys[i], map->values[i]);
    }
  }
  mws_map_free(map);
  *map = bigger;
}

void mws_map_free(mws_map_t *map) {
  free(map->keys);
  free(map->values);
  free(map->used);
  memset(map, 0, sizeof *map);
}

void mws_map_clear(mws_map_t *map) {
  if (map->used) {
    memset(map->used, 0, map->capacity);
  }
  map->count = 0;
}

void mws_map_put(mws_map_t *map, uint32_t key, uint64_t value) {
  if ((map->count + 1) * 2 > map->capacity) {
    map_grow(map);
  }
  size_t i = map_slot(key, map->capacity);
  while (map->used[i] && map->keys[i] != key) {
    i = (i + 1) & (map->capacity - 1);
  }
  if (!map->used[i]) {
    map->used[i] = 1;
    map->keys[i] = key;
    map->count++;
  }
  map->values[i] = value;
}

int mws_map_get(const mws_map_t *map, uint32_t key, uint64_t *value) {
  if (!map->capacity) {
    return 0;
  }
  size_t i = map_slot(key, map->capacity);
  while (map->used[i]) {
    if (map->keys[i] == key) {
      if (value) {
        *value = map->values[i];
      }
      return 1;
    }
    i = (i + 1) & (map->capacity - 1);
  }
  return 0;
}

void mws_map_copy(mws_map_t *dst, const mws_map_t *src) {
  mws_map_clear(dst);
  for (size_t i = 0; i < src->capacity; i++) {
    if (src->used[i]) {
      mws_map_put(dst, src->keys[i], src->values[i]);
    }
  }
}

/* -----------------------------------------------------------------------------
 * Random numbers
 * -----------------------------------------------------------------------------
 */
void mws_rng_seed(mws_rng_t *rng, uint64_t seed) {
  uint64_t z = seed + 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  z ^= z >> 31;
  rng->state = z ? z : 0x2545F4914F6CDD1Dull;
}

uint64_t mws_rng_next(mws_rng_t *rng) {
  uint64_t x = rng->state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  rng->state = x;
  return x * 0x2545F4914F6CDD1Dull;
}

uint32_t mws_rng_below(mws_rng_t *rng, uint32_t bound) {
  if (bound <= 1) {
    return 0;
  }
  return (uint32_t)((mws_rng_next(rng) >> 32) % bound);
}

int mws_rng_range(mws_rng_t *rng, int low, int high) {
  if (high <= low) {
    return low;
  }
  return low + (int)mws_rng_below(rng, (uint32_t)(high - low + 1));
}

int mws_rng_pct(mws_rng_t *rng, int pct) {
  return (int)mws_rng_below(rng, 100) < pct;
}

/* -----------------------------------------------------------------------------
 * Reports
 * -----------------------------------------------------------------------------
 */
static int errors;
static int printed;

void mws_error(const char *fmt, ...) {
  va_list args;
  errors++;
  if (printed++ >= PRINT_LIMIT) {
    return;
  }
  va_start(args, fmt);
  fputs("MODEL-ERROR ", stdout);
  vfprintf(stdout, fmt, args);
  fputc('\n', stdout);
  va_end(args);
  fflush(stdout);
}

int mws_error_count(void) {
  return errors;
}

static int mismatch(int cycle, int warp, uint32_t pc, const char *expected,
                    const char *seen) {
  errors++;
  if (printed++ < PRINT_LIMIT) {
    printf("MODEL-MISMATCH cycle=%d warp=%d pc=0x%06x expected=%s seen=%s\n",
           cycle, warp, (unsigned)pc, expected, seen);
    fflush(stdout);
  }
  return 1;
}

/* -----------------------------------------------------------------------------
 * Test image and knobs
 * -----------------------------------------------------------------------------
 */
mws_test_t mws_test;

/* Knobs a test may set. An unset knob reads 0 and the testbench then uses
 * its own default. */
static const char *const knob_names[] = {
    "ic_latency_min",      "ic_latency_max",      "ic_reorder",
    "ic_req_ready_pct",    "alu_ready_pct",       "sfu_req_ready_pct",
    "sfu_rsp_ready_pct",   "lsu_latency_min",     "lsu_latency_max",
    "lsu_req_ready_pct",   "lsu_rsp_ready_pct",   "max_cycles",
    "idle_limit",          "done_ready_pct",      "launch_gap",
    "apb_test",            "fault_pop_start",     "reset_cycle",
    "target_ipc_pct",      "target_alu_busy_pct", "max_bank_stall_pct",
    "target_min_warps",    "lsu_stall_start",     "lsu_stall_cycles",
    "fault_pop_gap",       "lsu_stretch_max",     "lsu_run_max",
    "sfu_hold_loads",      "launch_hold",         "sfu_latency",
};

#define NUM_KNOB_NAMES (int)(sizeof knob_names / sizeof knob_names[0])

int mws_knob_known(const char *name) {
  for (int i = 0; i < NUM_KNOB_NAMES; i++) {
    if (!strcmp(knob_names[i], name)) {
      return 1;
    }
  }
  return 0;
}

int mws_knob_set(const char *name, int value) {
  if (!mws_knob_known(name)) {
    mws_error("unknown knob %s", name);
    return 1;
  }
  for (int i = 0; i < mws_test.num_knobs; i++) {
    if (!strcmp(mws_test.knobs[i].name, name)) {
      mws_test.knobs[i].value = value;
      return 0;
    }
  }
  if (mws_test.num_knobs >= MWS_MAX_KNOBS) {
    mws_error("too many knobs");
    return 1;
  }
  snprintf(mws_test.knobs[mws_test.num_knobs].name,
           sizeof mws_test.knobs[0].name, "%s", name);
  mws_test.knobs[mws_test.num_knobs].value = value;
  mws_test.num_knobs++;
  return 0;
}

int mws_knob_get(const char *name) {
  for (int i = 0; i < mws_test.num_knobs; i++) {
    if (!strcmp(mws_test.knobs[i].name, name)) {
      return mws_test.knobs[i].value;
    }
  }
  return 0;
}

int mws_image_word(uint32_t pc, uint64_t word) {
  pc &= MWS_PC_MASK;
  if (mws_map_get(&mws_test.imem, pc, NULL)) {
    mws_error("instruction word at pc 0x%06x written twice", (unsigned)pc);
    return 1;
  }
  mws_map_put(&mws_test.imem, pc, word);
  return 0;
}

void mws_image_mem(uint32_t addr, uint32_t value) {
  mws_map_put(&mws_test.mem_init, addr, value);
}

void mws_image_poison_load(uint32_t addr) {
  mws_map_put(&mws_test.poison_load, addr, 1);
}

void mws_image_poison_fetch(uint32_t pc) {
  mws_map_put(&mws_test.poison_fetch, pc & MWS_PC_MASK & ~1u, 1);
}

int mws_image_launch(int wg, int wg_size, uint32_t pc, uint32_t mask) {
  if (wg < 0 || wg >= MWS_WGS || wg_size < 1 || wg_size > MWS_MAX_WG_SIZE ||
      mask > MWS_LANE_MASK) {
    mws_error("bad launch wg=%d size=%d mask=0x%x", wg, wg_size, mask);
    return 1;
  }
  if (mws_test.num_launches == mws_test.launch_capacity) {
    int capacity = mws_test.launch_capacity ? mws_test.launch_capacity * 2 : 64;
    mws_launch_t *bigger = (mws_launch_t *)realloc(
        mws_test.launches, (size_t)capacity * sizeof *bigger);
    if (!bigger) {
      mws_error("out of memory");
      return 1;
    }
    mws_test.launches        = bigger;
    mws_test.launch_capacity = capacity;
  }
  mws_launch_t *launch = &mws_test.launches[mws_test.num_launches++];
  launch->wg      = wg;
  launch->wg_size = wg_size;
  launch->pc      = pc & MWS_PC_MASK;
  launch->mask    = mask;
  return 0;
}

static void image_clear(void) {
  mws_map_clear(&mws_test.imem);
  mws_map_clear(&mws_test.mem_init);
  mws_map_clear(&mws_test.poison_load);
  mws_map_clear(&mws_test.poison_fetch);
  mws_test.num_launches = 0;
  mws_test.num_knobs    = 0;
  mws_test.name[0]      = 0;
}

/* -----------------------------------------------------------------------------
 * Memories
 * -----------------------------------------------------------------------------
 */
static mws_map_t iss_mem;
static mws_map_t tb_mem;

/* Never-written words read as a hash of the address, so a wrong address
 * shows up as a data mismatch instead of a lucky zero. */
static uint32_t mem_default(uint32_t addr) {
  uint32_t h = addr ^ 0x5BD1E995u;
  h ^= h >> 16;
  h *= 0x7FEB352Du;
  h ^= h >> 15;
  h *= 0x846CA68Bu;
  h ^= h >> 16;
  return h;
}

static uint32_t mem_read(const mws_map_t *mem, uint32_t addr) {
  uint64_t value;
  if (mws_map_get(mem, addr, &value)) {
    return (uint32_t)value;
  }
  return mem_default(addr);
}

static int load_poisoned(uint32_t addr) {
  return mws_map_get(&mws_test.poison_load, addr, NULL);
}

uint32_t mws_tb_mem_load(uint32_t addr, int *error) {
  if (error) {
    *error = load_poisoned(addr);
  }
  return mem_read(&tb_mem, addr);
}

void mws_tb_mem_store(uint32_t addr, uint32_t data) {
  mws_map_put(&tb_mem, addr, data);
}

uint64_t mws_imem_word(uint32_t pc) {
  uint64_t word = 0;
  mws_map_get(&mws_test.imem, pc & MWS_PC_MASK, &word);
  return word;
}

int mws_imem_poisoned(uint32_t pc) {
  return mws_map_get(&mws_test.poison_fetch, pc & MWS_PC_MASK & ~1u, NULL);
}

/* -----------------------------------------------------------------------------
 * Warps and groups
 * -----------------------------------------------------------------------------
 */
enum {
  W_WAIT = 0,
  W_RUN,
  W_BAR,
  W_DONE
};

typedef struct {
  int        group;
  int        wg;
  int        rank;
  uint32_t   launch_pc;
  uint16_t   lmask;
  int        slot;
  int        state;
  int        broken;
  uint32_t   pc;
  uint32_t   v[MWS_VREGS][MWS_LANES];
  uint16_t   vdef[MWS_VREGS];
  uint16_t   p[MWS_PREGS];
  uint16_t   pdef[MWS_PREGS];
  mws_dyn_t *dyn;
  int        ndyn;
  int        capacity;
  int        fault_code;
  uint32_t   fault_pc;
  uint16_t   fault_mask;
  int        load_errors;
  int        issue_ptr;
  int        vcur[MWS_VREGS];
  int        pcur[MWS_PREGS];
  int        pipecur[PIPE_COUNT];
  int        fault_seen;
  int        ended;
  int        closed;
} warp_t;

typedef struct {
  int wg;
  int size;
  int members[MWS_MAX_WG_SIZE];
  int count;
  int done_seen;
  int end_pending;
  int done_cycle;
} group_t;

static warp_t  *warps;
static int      num_warps;
static group_t *groups;
static int      num_groups;
static int      slot_owner[MWS_WARPS];
static int      initialized;
static int      groups_pending;

static void flush_groups(int cycle, int all);
static char     case_dir[1024];

static void runtime_free(void) {
  for (int i = 0; i < num_warps; i++) {
    free(warps[i].dyn);
  }
  free(warps);
  free(groups);
  warps          = NULL;
  groups         = NULL;
  num_warps      = 0;
  num_groups     = 0;
  groups_pending = 0;
}

static int runtime_build(void) {
  int open_group[MWS_WGS];

  runtime_free();
  num_warps = mws_test.num_launches;
  warps  = (warp_t *)calloc((size_t)(num_warps ? num_warps : 1), sizeof *warps);
  groups = (group_t *)calloc((size_t)(num_warps ? num_warps : 1), sizeof *groups);
  if (!warps || !groups) {
    mws_error("out of memory");
    return 1;
  }
  for (int i = 0; i < MWS_WGS; i++) {
    open_group[i] = -1;
  }
  for (int i = 0; i < MWS_WARPS; i++) {
    slot_owner[i] = -1;
  }

  for (int i = 0; i < num_warps; i++) {
    const mws_launch_t *launch = &mws_test.launches[i];
    int g = open_group[launch->wg];
    if (g < 0) {
      g = num_groups++;
      groups[g].wg   = launch->wg;
      groups[g].size = launch->wg_size;
      open_group[launch->wg] = g;
    }
    warp_t *w = &warps[i];
    w->group     = g;
    w->wg        = launch->wg;
    w->rank      = groups[g].count;
    w->launch_pc = launch->pc;
    w->lmask     = (uint16_t)launch->mask;
    w->slot      = -1;
    w->state     = W_WAIT;
    groups[g].members[groups[g].count++] = i;
    if (groups[g].count == groups[g].size) {
      open_group[launch->wg] = -1;
    }
  }

  for (int i = 0; i < MWS_WGS; i++) {
    if (open_group[i] >= 0) {
      group_t *g = &groups[open_group[i]];
      mws_error("workgroup %d has %d launches for size %d", i, g->count,
                g->size);
      return 1;
    }
  }

  mws_map_copy(&iss_mem, &mws_test.mem_init);
  mws_map_copy(&tb_mem, &mws_test.mem_init);
  return 0;
}

/* -----------------------------------------------------------------------------
 * Instruction-level execution
 * -----------------------------------------------------------------------------
 */
static mws_dyn_t *dyn_new(warp_t *w) {
  if (w->ndyn == w->capacity) {
    int capacity = w->capacity ? w->capacity * 2 : 256;
    mws_dyn_t *bigger =
        (mws_dyn_t *)realloc(w->dyn, (size_t)capacity * sizeof *bigger);
    if (!bigger) {
      mws_error("out of memory");
      abort();
    }
    w->dyn      = bigger;
    w->capacity = capacity;
  }
  mws_dyn_t *d = &w->dyn[w->ndyn++];
  memset(d, 0, sizeof *d);
  d->vreg = -1;
  d->preg = -1;
  return d;
}

static int warp_index(const warp_t *w) {
  return (int)(w - warps);
}

static void warp_halt(warp_t *w, int code, uint32_t pc, uint16_t mask) {
  w->fault_code = code;
  w->fault_pc   = pc;
  w->fault_mask = mask;
  w->state      = W_DONE;
}

static void warp_broken(warp_t *w, const char *why) {
  mws_error("launch %d (wg %d rank %d) at pc 0x%06x: %s", warp_index(w), w->wg,
            w->rank, (unsigned)w->pc, why);
  w->broken = 1;
  w->state  = W_DONE;
}

static void execute_lanes(warp_t *w, const mws_instr_t *in, mws_dyn_t *d) {
  unsigned sources = mws_op_sources(in->op);
  uint16_t defined = d->mask;
  uint32_t result[MWS_LANES];
  int      cls     = mws_op_class(in->op);

  d->sources = (uint8_t)sources;
  d->pipe    = (uint8_t)mws_op_pipe(in->op);
  for (int s = 0; s < 3; s++) {
    if (sources & (1u << s)) {
      memcpy(d->operand[s], w->v[in->src[s]], sizeof d->operand[s]);
      d->operand_defined[s] = w->vdef[in->src[s]] & d->mask;
      defined &= d->operand_defined[s];
    }
  }

  memset(result, 0, sizeof result);
  switch (cls) {
    case CLASS_ALU:
    case CLASS_CMP:
      for (unsigned l = 0; l < MWS_LANES; l++) {
        if (d->mask & (1u << l)) {
          result[l] = mws_alu_compute(in->op, in->imm, (unsigned)w->slot,
                                      (unsigned)w->wg, (unsigned)w->rank, l,
                                      d->operand[0][l], d->operand[1][l],
                                      d->operand[2][l]);
        }
      }
      break;
    case CLASS_SFU:
      for (unsigned l = 0; l < MWS_LANES; l++) {
        if (d->mask & (1u << l)) {
          result[l] = mws_sfu_compute(in->op, d->operand[0][l]);
        }
      }
      break;
    default:
      break;
  }

  if (cls == CLASS_ALU || cls == CLASS_SFU) {
    d->vreg          = (int8_t)in->dst;
    d->write_defined = defined;
    memcpy(d->write_data, result, sizeof result);
    for (unsigned l = 0; l < MWS_LANES; l++) {
      if (d->mask & (1u << l)) {
        w->v[in->dst][l] = result[l];
      }
    }
    w->vdef[in->dst] = (uint16_t)((w->vdef[in->dst] & ~d->mask) | defined);
    return;
  }

  if (cls == CLASS_CMP) {
    unsigned preg = in->dst & 7u;
    uint16_t bits = 0;
    for (unsigned l = 0; l < MWS_LANES; l++) {
      if (result[l] & 1u) {
        bits |= (uint16_t)(1u << l);
      }
    }
    d->preg          = (int8_t)preg;
    d->write_defined = defined;
    d->write_data[0] = bits & d->mask;
    w->p[preg]    = (uint16_t)((w->p[preg] & ~d->mask) | (bits & d->mask));
    w->pdef[preg] = (uint16_t)((w->pdef[preg] & ~d->mask) | defined);
    return;
  }

  /* Loads and stores */
  int32_t offset = mws_sext_imm(in->imm);
  if ((d->operand_defined[0] & d->mask) != d->mask) {
    warp_broken(w, "memory address from undefined lanes");
    return;
  }
  if (cls == CLASS_LOAD) {
    int error = 0;
    for (unsigned l = 0; l < MWS_LANES; l++) {
      if ((d->mask & (1u << l)) &&
          load_poisoned(d->operand[0][l] + (uint32_t)offset)) {
        error = 1;
      }
    }
    if (error) {
      d->load_error = 1;
      w->load_errors++;
      return;
    }
    d->vreg          = (int8_t)in->dst;
    d->write_defined = d->mask;
    for (unsigned l = 0; l < MWS_LANES; l++) {
      if (d->mask & (1u << l)) {
        d->write_data[l] =
            mem_read(&iss_mem, d->operand[0][l] + (uint32_t)offset);
        w->v[in->dst][l] = d->write_data[l];
      }
    }
    w->vdef[in->dst] = (uint16_t)(w->vdef[in->dst] | d->mask);
    return;
  }

  d->store = 1;
  if ((d->operand_defined[1] & d->mask) != d->mask) {
    warp_broken(w, "store of undefined lanes");
    return;
  }
  for (unsigned l = 0; l < MWS_LANES; l++) {
    if (d->mask & (1u << l)) {
      mws_map_put(&iss_mem, d->operand[0][l] + (uint32_t)offset,
                  d->operand[1][l]);
    }
  }
}

static void run_warp(warp_t *w) {
  while (w->state == W_RUN) {
    uint32_t    pc = w->pc;
    uint64_t    word;
    mws_instr_t in;

    if (w->ndyn >= DYN_LIMIT) {
      warp_broken(w, "program does not terminate");
      return;
    }
    if (mws_imem_poisoned(pc)) {
      warp_halt(w, FAULT_FETCH, pc, w->lmask);
      return;
    }
    if (!mws_map_get(&mws_test.imem, pc, &word)) {
      warp_broken(w, "runs into unwritten instruction memory");
      return;
    }
    mws_decode(word, &in);
    int cls = mws_op_class(in.op);
    if (cls == CLASS_ILLEGAL) {
      warp_halt(w, FAULT_ILLEGAL, pc, w->lmask);
      return;
    }

    uint16_t guard = w->lmask;
    if (in.guard_en) {
      if ((w->pdef[in.guard_pred] & w->lmask) != w->lmask) {
        warp_broken(w, "guard predicate has undefined lanes");
        return;
      }
      uint16_t value = w->p[in.guard_pred];
      guard = (uint16_t)((in.guard_neg ? ~value : value) & w->lmask);
    }

    if (cls == CLASS_CTRL && in.op != OP_NOP && guard != 0 &&
        guard != w->lmask) {
      warp_halt(w, FAULT_DIVERGENT, pc, guard);
      return;
    }

    mws_dyn_t *d = dyn_new(w);
    d->pc   = pc;
    d->op   = (uint8_t)in.op;
    d->imm  = in.imm;
    d->mask = guard;
    w->pc   = (pc + 1) & MWS_PC_MASK;
    if (guard == 0) {
      d->elided = 1;
      continue;
    }

    if (cls != CLASS_CTRL) {
      execute_lanes(w, &in, d);
      continue;
    }
    switch (in.op) {
      case OP_EXIT:
        w->state = W_DONE;
        break;
      case OP_BAR:
        w->state = W_BAR;
        break;
      case OP_BRA:
        w->pc = (pc + (uint32_t)mws_sext_imm(in.imm)) & MWS_PC_MASK;
        break;
      default:
        break;
    }
  }
}

static void run_group(int g) {
  group_t *group = &groups[g];
  for (;;) {
    int all_launched = 1;
    int any_barrier  = 0;
    int any_running  = 0;

    for (int i = 0; i < group->count; i++) {
      warp_t *w = &warps[group->members[i]];
      if (w->state == W_RUN) {
        run_warp(w);
      }
    }
    for (int i = 0; i < group->count; i++) {
      int state = warps[group->members[i]].state;
      all_launched &= state != W_WAIT;
      any_barrier |= state == W_BAR;
      any_running |= state == W_RUN;
    }
    if (!all_launched || !any_barrier || any_running) {
      return;
    }
    for (int i = 0; i < group->count; i++) {
      warp_t *w = &warps[group->members[i]];
      if (w->state == W_BAR) {
        w->state = W_RUN;
      }
    }
  }
}

void mws_launched(int index, int slot) {
  if (!initialized) {
    mws_error("mws_model_launched before mws_model_init");
    return;
  }
  if (index < 0 || index >= num_warps || slot < 0 || slot >= MWS_WARPS) {
    mws_error("launched: bad index %d or slot %d", index, slot);
    return;
  }
  flush_groups(0, 1);
  warp_t *w = &warps[index];
  if (w->state != W_WAIT) {
    mws_error("launch %d reported twice", index);
    return;
  }
  /* A slot is free once its warp has drained, which can be long before its
   * group completes, but never before the warp has finished. */
  int previous = slot_owner[slot];
  if (previous >= 0 && warps[previous].state != W_DONE) {
    mismatch(-1, slot, warps[previous].pc, "{slot-held-by-running-warp}",
             "{launch-into-slot}");
  }
  slot_owner[slot] = index;
  w->slot          = slot;
  w->pc            = w->launch_pc;
  memset(w->p, 0, sizeof w->p);
  for (int p = 0; p < MWS_PREGS; p++) {
    w->pdef[p] = MWS_LANE_MASK;
  }
  if (w->lmask == 0) {
    warp_halt(w, FAULT_LAUNCH, w->launch_pc, 0);
  } else {
    w->state = W_RUN;
  }
  run_group(w->group);
}

/* -----------------------------------------------------------------------------
 * Set-up
 * -----------------------------------------------------------------------------
 */
void mws_set_case_dir(const char *dir) {
  snprintf(case_dir, sizeof case_dir, "%s", dir ? dir : "");
}

static int float_environment_ok(void) {
  volatile float tiny  = 1.0e-38f;
  volatile float scale = 1.0e-3f;
  return tiny * scale != 0.0f;
}

static int init_begin(const char *name, int seed, int variant) {
  initialized = 0;
  errors      = 0;
  printed     = 0;
  image_clear();
  runtime_free();

  if (!float_environment_ok()) {
    mws_error("floating point flushes denormals; the model needs IEEE mode");
    return 1;
  }
  if (!name || !*name) {
    mws_error("empty test name");
    return 1;
  }
  if (variant != 0 && variant != 1) {
    mws_error("variant %d is neither A (0) nor B (1)", variant);
    return 1;
  }
  snprintf(mws_test.name, sizeof mws_test.name, "%s", name);
  mws_test.variant = variant;
  mws_test.seed    = seed;
  return 0;
}

static int init_end(int status) {
  if (status || errors) {
    mws_error("test %s could not be built", mws_test.name);
    return 1;
  }
  if (mws_test.num_launches == 0) {
    mws_error("test %s launches no warp", mws_test.name);
    return 1;
  }
  if (runtime_build()) {
    return 1;
  }
  initialized = 1;
  printf("MODEL: test %s seed %d variant %c, %d launches in %d workgroups\n",
         mws_test.name, mws_test.seed, mws_test.variant ? 'B' : 'A',
         num_warps, num_groups);
  return 0;
}

int mws_init(const char *test, int seed, int variant) {
  char path[1400];
  int  status;

  if (init_begin(test, seed, variant)) {
    return 1;
  }
  if (mws_gen_known(test)) {
    status = mws_gen_random(test, (uint32_t)seed, variant);
  } else {
    const char *dir = case_dir[0] ? case_dir : getenv("MWS_CASE_DIR");
    if (!dir || !*dir) {
      dir = DEFAULT_CASE_DIR;
    }
    if (strchr(test, '/') || strstr(test, ".s")) {
      snprintf(path, sizeof path, "%s", test);
    } else {
      snprintf(path, sizeof path, "%s/%s.s", dir, test);
    }
    status = mws_asm_file(path, variant);
  }
  return init_end(status);
}

int mws_init_source(const char *name, const char *text, int variant) {
  if (init_begin(name, 0, variant)) {
    return 1;
  }
  return init_end(mws_asm_text(text, name, variant));
}

int mws_reset(void) {
  if (!initialized) {
    mws_error("mws_model_reset before mws_model_init");
    return 1;
  }
  return runtime_build();
}

/* -----------------------------------------------------------------------------
 * Checks
 * -----------------------------------------------------------------------------
 */
static int check_warp_end(int cycle, warp_t *w);

/* The end of a group is checked after its completion cycle, because events of
 * that cycle may reach the model in any order. */
static void flush_groups(int cycle, int all) {
  if (!groups_pending) {
    return;
  }
  for (int g = 0; g < num_groups; g++) {
    group_t *group = &groups[g];
    if (!group->end_pending || (!all && cycle <= group->done_cycle)) {
      continue;
    }
    for (int i = 0; i < group->count; i++) {
      warp_t *w = &warps[group->members[i]];
      check_warp_end(group->done_cycle, w);
      w->closed = 1;
    }
    group->end_pending = 0;
    groups_pending--;
  }
}

static warp_t *slot_warp(int cycle, int slot, uint32_t pc, const char *what) {
  char seen[96];
  if (!initialized) {
    mws_error("check before mws_model_init");
    return NULL;
  }
  flush_groups(cycle, 0);
  snprintf(seen, sizeof seen, "{%s}", what);
  if (slot < 0 || slot >= MWS_WARPS || slot_owner[slot] < 0) {
    mismatch(cycle, slot, pc, "{no-warp-in-slot}", seen);
    return NULL;
  }
  warp_t *w = &warps[slot_owner[slot]];
  if (w->closed || w->ended) {
    mismatch(cycle, slot, pc, "{nothing-after-warp-end}", seen);
    return NULL;
  }
  return w;
}

static int lane_diff(const uint32_t *expected, const uint32_t *seen,
                     uint16_t lanes) {
  for (int l = 0; l < MWS_LANES; l++) {
    if ((lanes & (1u << l)) && expected[l] != seen[l]) {
      return l;
    }
  }
  return -1;
}

static int next_matching(const warp_t *w, int from, int vreg, int preg,
                         int pipe) {
  for (int k = from; k < w->ndyn; k++) {
    const mws_dyn_t *d = &w->dyn[k];
    if (d->elided) {
      continue;
    }
    if (vreg >= 0 && d->vreg == vreg) {
      return k;
    }
    if (preg >= 0 && d->preg == preg) {
      return k;
    }
    if (pipe > 0 && d->pipe == pipe) {
      return k;
    }
  }
  return -1;
}

int mws_chk_issue(int cycle, int warp, uint32_t pc, int elided, uint32_t mask) {
  char     expected[128];
  char     seen[128];
  warp_t  *w = slot_warp(cycle, warp, pc, "issue");
  if (!w) {
    return 1;
  }
  snprintf(seen, sizeof seen, "{issue,pc=0x%06x,elided=%d,mask=0x%04x}",
           (unsigned)pc, elided ? 1 : 0, (unsigned)mask);
  if (w->issue_ptr >= w->ndyn) {
    return mismatch(cycle, warp, pc, "{no-further-issue}", seen);
  }
  const mws_dyn_t *d = &w->dyn[w->issue_ptr++];
  if (d->pc != pc || d->elided != (elided ? 1 : 0) || d->mask != mask) {
    snprintf(expected, sizeof expected,
             "{issue,pc=0x%06x,elided=%d,mask=0x%04x}", (unsigned)d->pc,
             d->elided, (unsigned)d->mask);
    return mismatch(cycle, warp, pc, expected, seen);
  }
  return 0;
}

static int check_order(int cycle, int warp, const warp_t *w, int k,
                       const char *what) {
  if (k >= w->issue_ptr) {
    char seen[96];
    snprintf(seen, sizeof seen, "{%s-before-its-issue}", what);
    return mismatch(cycle, warp, w->dyn[k].pc, "{issue-first}", seen);
  }
  return 0;
}

int mws_chk_vwrite(int cycle, int warp, int reg, uint32_t pc, uint32_t mask,
                   const uint32_t *data) {
  char    expected[160];
  char    seen[160];
  warp_t *w = slot_warp(cycle, warp, pc, "vwrite");
  if (!w) {
    return 1;
  }
  if (reg < 0 || reg >= MWS_VREGS) {
    return mismatch(cycle, warp, pc, "{register-0..63}", "{bad-register}");
  }
  int k = next_matching(w, w->vcur[reg], reg, -1, 0);
  if (k < 0) {
    snprintf(seen, sizeof seen, "{vwrite,r%d,pc=0x%06x,mask=0x%04x}", reg,
             (unsigned)pc, (unsigned)mask);
    return mismatch(cycle, warp, pc, "{no-further-write}", seen);
  }
  w->vcur[reg] = k + 1;
  const mws_dyn_t *d = &w->dyn[k];
  int bad = check_order(cycle, warp, w, k, "write");
  int lane = lane_diff(d->write_data, data, d->write_defined);
  if (d->pc != pc || d->mask != mask || lane >= 0) {
    if (lane < 0) {
      lane = 0;
    }
    snprintf(expected, sizeof expected,
             "{vwrite,r%d,pc=0x%06x,mask=0x%04x,lane%d=0x%08x}", reg,
             (unsigned)d->pc, (unsigned)d->mask, lane,
             (unsigned)d->write_data[lane]);
    snprintf(seen, sizeof seen,
             "{vwrite,r%d,pc=0x%06x,mask=0x%04x,lane%d=0x%08x}", reg,
             (unsigned)pc, (unsigned)mask, lane, (unsigned)data[lane]);
    return mismatch(cycle, warp, pc, expected, seen);
  }
  return bad;
}

int mws_chk_pwrite(int cycle, int warp, int preg, uint32_t pc, uint32_t mask,
                   uint32_t data) {
  char    expected[128];
  char    seen[128];
  warp_t *w = slot_warp(cycle, warp, pc, "pwrite");
  if (!w) {
    return 1;
  }
  if (preg < 0 || preg >= MWS_PREGS) {
    return mismatch(cycle, warp, pc, "{predicate-0..7}", "{bad-predicate}");
  }
  snprintf(seen, sizeof seen, "{pwrite,p%d,pc=0x%06x,mask=0x%04x,data=0x%04x}",
           preg, (unsigned)pc, (unsigned)mask, (unsigned)(data & 0xFFFFu));
  int k = next_matching(w, w->pcur[preg], -1, preg, 0);
  if (k < 0) {
    return mismatch(cycle, warp, pc, "{no-further-write}", seen);
  }
  w->pcur[preg] = k + 1;
  const mws_dyn_t *d = &w->dyn[k];
  int bad = check_order(cycle, warp, w, k, "write");
  uint32_t care = d->write_defined;
  if (d->pc != pc || d->mask != mask ||
      ((d->write_data[0] ^ data) & care) != 0) {
    snprintf(expected, sizeof expected,
             "{pwrite,p%d,pc=0x%06x,mask=0x%04x,data=0x%04x}", preg,
             (unsigned)d->pc, (unsigned)d->mask, (unsigned)d->write_data[0]);
    return mismatch(cycle, warp, pc, expected, seen);
  }
  return bad;
}

static int check_operand(int cycle, int warp, const mws_dyn_t *d, int s,
                         const uint32_t *seen_value, const char *what) {
  char expected[128];
  char seen[128];
  if (!(d->sources & (1u << s)) || !seen_value) {
    return 0;
  }
  int lane = lane_diff(d->operand[s], seen_value, d->operand_defined[s]);
  if (lane < 0) {
    return 0;
  }
  snprintf(expected, sizeof expected, "{%s,pc=0x%06x,operand%d,lane%d=0x%08x}",
           what, (unsigned)d->pc, s, lane, (unsigned)d->operand[s][lane]);
  snprintf(seen, sizeof seen, "{%s,pc=0x%06x,operand%d,lane%d=0x%08x}", what,
           (unsigned)d->pc, s, lane, (unsigned)seen_value[lane]);
  return mismatch(cycle, warp, d->pc, expected, seen);
}

static const mws_dyn_t *next_request(int cycle, int warp, warp_t *w, int pipe,
                                     uint32_t pc, const char *what) {
  char seen[96];
  int  k = next_matching(w, w->pipecur[pipe], -1, -1, pipe);
  if (k < 0) {
    snprintf(seen, sizeof seen, "{%s,pc=0x%06x}", what, (unsigned)pc);
    mismatch(cycle, warp, pc, "{no-further-request}", seen);
    return NULL;
  }
  w->pipecur[pipe] = k + 1;
  check_order(cycle, warp, w, k, what);
  return &w->dyn[k];
}

int mws_chk_alu(int cycle, int warp, uint32_t pc, unsigned op, uint32_t mask,
                uint32_t imm, const uint32_t *a, const uint32_t *b,
                const uint32_t *c) {
  char    expected[128];
  char    seen[128];
  warp_t *w = slot_warp(cycle, warp, pc, "alu-request");
  if (!w) {
    return 1;
  }
  int before = errors;
  const mws_dyn_t *d = next_request(cycle, warp, w, PIPE_ALU, pc, "alu");
  if (!d) {
    return 1;
  }
  imm &= MWS_IMM_MASK;
  if (d->pc != pc || d->op != (op & 0xFFu) || d->mask != mask ||
      d->imm != imm) {
    snprintf(expected, sizeof expected,
             "{alu,pc=0x%06x,op=0x%02x,mask=0x%04x,imm=0x%07x}",
             (unsigned)d->pc, d->op, (unsigned)d->mask, (unsigned)d->imm);
    snprintf(seen, sizeof seen,
             "{alu,pc=0x%06x,op=0x%02x,mask=0x%04x,imm=0x%07x}", (unsigned)pc,
             op & 0xFFu, (unsigned)mask, (unsigned)imm);
    return mismatch(cycle, warp, pc, expected, seen);
  }
  if (!check_operand(cycle, warp, d, 0, a, "alu") &&
      !check_operand(cycle, warp, d, 1, b, "alu")) {
    check_operand(cycle, warp, d, 2, c, "alu");
  }
  return errors != before;
}

int mws_chk_sfu(int cycle, int warp, uint32_t pc, unsigned op, uint32_t mask,
                const uint32_t *a) {
  char    expected[128];
  char    seen[128];
  warp_t *w = slot_warp(cycle, warp, pc, "sfu-request");
  if (!w) {
    return 1;
  }
  int before = errors;
  const mws_dyn_t *d = next_request(cycle, warp, w, PIPE_SFU, pc, "sfu");
  if (!d) {
    return 1;
  }
  if (d->pc != pc || d->op != (op & 0xFFu) || d->mask != mask) {
    snprintf(expected, sizeof expected, "{sfu,pc=0x%06x,op=0x%02x,mask=0x%04x}",
             (unsigned)d->pc, d->op, (unsigned)d->mask);
    snprintf(seen, sizeof seen, "{sfu,pc=0x%06x,op=0x%02x,mask=0x%04x}",
             (unsigned)pc, op & 0xFFu, (unsigned)mask);
    return mismatch(cycle, warp, pc, expected, seen);
  }
  check_operand(cycle, warp, d, 0, a, "sfu");
  return errors != before;
}

int mws_chk_lsu(int cycle, int warp, uint32_t pc, int store, uint32_t mask,
                uint32_t imm, const uint32_t *addr, const uint32_t *data) {
  char    expected[128];
  char    seen[128];
  warp_t *w = slot_warp(cycle, warp, pc, "lsu-request");
  if (!w) {
    return 1;
  }
  int before = errors;
  const mws_dyn_t *d = next_request(cycle, warp, w, PIPE_LSU, pc, "lsu");
  if (!d) {
    return 1;
  }
  imm &= MWS_IMM_MASK;
  if (d->pc != pc || d->store != (store ? 1 : 0) || d->mask != mask ||
      d->imm != imm) {
    snprintf(expected, sizeof expected,
             "{lsu,pc=0x%06x,store=%d,mask=0x%04x,imm=0x%07x}",
             (unsigned)d->pc, d->store, (unsigned)d->mask, (unsigned)d->imm);
    snprintf(seen, sizeof seen,
             "{lsu,pc=0x%06x,store=%d,mask=0x%04x,imm=0x%07x}", (unsigned)pc,
             store ? 1 : 0, (unsigned)mask, (unsigned)imm);
    return mismatch(cycle, warp, pc, expected, seen);
  }
  if (!check_operand(cycle, warp, d, 0, addr, "lsu-addr") && d->store) {
    check_operand(cycle, warp, d, 1, data, "lsu-data");
  }
  return errors != before;
}

/* -----------------------------------------------------------------------------
 * End of a warp
 * -----------------------------------------------------------------------------
 */
static int warp_faulted(const warp_t *w) {
  return w->fault_code != FAULT_NONE || w->load_errors > 0;
}

static int issued_load_errors(const warp_t *w) {
  int count = 0;
  for (int k = 0; k < w->issue_ptr && k < w->ndyn; k++) {
    count += w->dyn[k].load_error;
  }
  return count;
}

/* A warp halted by a load error stops anywhere after that load, so only the
 * instructions it was seen to issue must have completed. */
static int check_warp_end(int cycle, warp_t *w) {
  char expected[96];
  char seen[96];
  int  before = errors;
  int  slot   = w->slot;
  int  limit  = w->ndyn;

  if (w->ended) {
    return 0;
  }
  w->ended = 1;
  if (w->state == W_WAIT) {
    return mismatch(cycle, slot, w->launch_pc, "{launched}",
                    "{never-launched}");
  }
  if (w->broken) {
    return 1;
  }
  if (w->state != W_DONE) {
    snprintf(expected, sizeof expected, "{model-warp-%s}",
             w->state == W_BAR ? "waits-at-barrier" : "running");
    return mismatch(cycle, slot, w->pc, expected, "{warp-ended}");
  }
  if (warp_faulted(w) && !w->fault_seen) {
    snprintf(expected, sizeof expected, "{fault-record,code=%d}",
             w->fault_code ? w->fault_code : FAULT_LOAD);
    mismatch(cycle, slot, w->fault_pc, expected, "{none}");
  }
  if (w->load_errors > 0) {
    limit = w->issue_ptr;
  } else if (w->issue_ptr != w->ndyn) {
    snprintf(expected, sizeof expected, "{issue,pc=0x%06x}",
             (unsigned)w->dyn[w->issue_ptr].pc);
    mismatch(cycle, slot, w->dyn[w->issue_ptr].pc, expected, "{none}");
  }

  for (int r = 0; r < MWS_VREGS; r++) {
    int k = next_matching(w, w->vcur[r], r, -1, 0);
    if (k >= 0 && k < limit) {
      snprintf(expected, sizeof expected, "{vwrite,r%d,pc=0x%06x}", r,
               (unsigned)w->dyn[k].pc);
      mismatch(cycle, slot, w->dyn[k].pc, expected, "{none}");
    }
  }
  for (int p = 0; p < MWS_PREGS; p++) {
    int k = next_matching(w, w->pcur[p], -1, p, 0);
    if (k >= 0 && k < limit) {
      snprintf(expected, sizeof expected, "{pwrite,p%d,pc=0x%06x}", p,
               (unsigned)w->dyn[k].pc);
      mismatch(cycle, slot, w->dyn[k].pc, expected, "{none}");
    }
  }
  for (int pipe = PIPE_ALU; pipe < PIPE_COUNT; pipe++) {
    static const char *names[PIPE_COUNT] = {"", "alu", "sfu", "lsu"};
    int k = next_matching(w, w->pipecur[pipe], -1, -1, pipe);
    if (k >= 0 && k < limit) {
      snprintf(expected, sizeof expected, "{%s,pc=0x%06x}", names[pipe],
               (unsigned)w->dyn[k].pc);
      snprintf(seen, sizeof seen, "{no-%s-request}", names[pipe]);
      mismatch(cycle, slot, w->dyn[k].pc, expected, seen);
    }
  }
  return errors != before;
}

int mws_chk_fault(int cycle, int warp, int wg, int code, int more, uint32_t pc,
                  uint32_t mask) {
  char    expected[160];
  char    seen[160];
  warp_t *w = slot_warp(cycle, warp, pc, "fault-record");
  if (!w) {
    return 1;
  }
  int before = errors;
  more = more ? 1 : 0;
  snprintf(seen, sizeof seen,
           "{fault,code=%d,wg=%d,more=%d,pc=0x%06x,mask=0x%04x}", code, wg,
           more, (unsigned)pc, (unsigned)mask);
  if (w->fault_seen) {
    return mismatch(cycle, warp, pc, "{one-record-per-warp}", seen);
  }
  w->fault_seen = 1;

  int errs     = issued_load_errors(w);
  int precise  = w->fault_code != FAULT_NONE && w->fault_code != FAULT_LOAD;
  int reached  = precise && w->issue_ptr == w->ndyn;
  int ok       = 0;
  int want_more;

  if (code == FAULT_LOAD) {
    for (int k = 0; k < w->issue_ptr && k < w->ndyn; k++) {
      const mws_dyn_t *d = &w->dyn[k];
      if (d->load_error && d->pc == pc && d->mask == mask) {
        ok = 1;
        break;
      }
    }
    /* A load error halts the warp, so a precise fault can only follow it in
     * the response cycle, and it then makes the record itself. */
    want_more = errs >= 2;
  } else {
    ok = precise && code == w->fault_code && reached && pc == w->fault_pc &&
         mask == w->fault_mask;
    want_more = errs >= 1;
  }
  if (!ok || wg != w->wg || more != want_more) {
    if (precise) {
      snprintf(expected, sizeof expected,
               "{fault,code=%d,wg=%d,more=%d,pc=0x%06x,mask=0x%04x}",
               w->fault_code, w->wg, want_more, (unsigned)w->fault_pc,
               (unsigned)w->fault_mask);
    } else if (w->load_errors) {
      snprintf(expected, sizeof expected,
               "{fault,code=4,wg=%d,more=%d,one-of-%d-issued-failing-loads}",
               w->wg, want_more, errs);
    } else {
      snprintf(expected, sizeof expected, "{no-fault}");
    }
    mismatch(cycle, warp, pc, expected, seen);
  }
  return errors != before;
}

int mws_chk_done(int cycle, int wg, int fault) {
  char expected[96];
  char seen[96];
  int  before = errors;
  int  g;

  if (!initialized) {
    mws_error("check before mws_model_init");
    return 1;
  }
  flush_groups(cycle, 0);
  for (g = 0; g < num_groups; g++) {
    if (groups[g].wg == wg && !groups[g].done_seen) {
      break;
    }
  }
  snprintf(seen, sizeof seen, "{done,wg=%d,fault=%d}", wg, fault ? 1 : 0);
  if (g == num_groups) {
    return mismatch(cycle, -1, 0, "{no-open-workgroup}", seen);
  }
  group_t *group = &groups[g];
  group->done_seen = 1;

  int want_fault = 0;
  for (int i = 0; i < group->count; i++) {
    want_fault |= warp_faulted(&warps[group->members[i]]);
  }
  if ((fault ? 1 : 0) != want_fault) {
    snprintf(expected, sizeof expected, "{done,wg=%d,fault=%d}", wg,
             want_fault);
    mismatch(cycle, -1, 0, expected, seen);
  }
  for (int i = 0; i < group->count; i++) {
    const warp_t *w = &warps[group->members[i]];
    if (w->state == W_WAIT) {
      snprintf(expected, sizeof expected, "{launch-%d-first}",
               group->members[i]);
      mismatch(cycle, -1, 0, expected, seen);
    }
  }
  group->end_pending = 1;
  group->done_cycle  = cycle;
  groups_pending++;
  return errors != before;
}

int mws_final(void) {
  mws_summary_t summary;

  if (!initialized) {
    mws_error("mws_model_final without a built test");
    printf("MODEL: FAILED, %d errors\n", errors);
    return errors;
  }
  flush_groups(0, 1);
  for (int g = 0; g < num_groups; g++) {
    if (!groups[g].done_seen) {
      mws_error("workgroup %d (group %d of %d warps) never reported done",
                groups[g].wg, g, groups[g].size);
    }
  }
  for (int i = 0; i < num_warps; i++) {
    if (warps[i].state == W_WAIT) {
      mws_error("launch %d (wg %d) was never taken", i, warps[i].wg);
      warps[i].ended = 1;
    }
    check_warp_end(-1, &warps[i]);
  }
  mws_summarize(&summary);
  printf("MODEL: %d warps, %d instructions (%d issued, %d elided), "
         "%d vector writes, %d predicate writes, %d/%d/%d alu/sfu/lsu "
         "requests, %d faults\n",
         summary.count, summary.instructions, summary.issued, summary.elided,
         summary.vwrites, summary.pwrites, summary.requests[PIPE_ALU],
         summary.requests[PIPE_SFU], summary.requests[PIPE_LSU],
         summary.faults);
  if (errors) {
    printf("MODEL: FAILED, %d errors\n", errors);
  } else {
    printf("MODEL: PASSED\n");
  }
  fflush(stdout);
  return errors;
}

/* -----------------------------------------------------------------------------
 * Introspection
 * -----------------------------------------------------------------------------
 */
int mws_warp_dyn_count(int index) {
  return (index >= 0 && index < num_warps) ? warps[index].ndyn : 0;
}

const mws_dyn_t *mws_warp_dyn(int index, int position) {
  if (index < 0 || index >= num_warps || position < 0 ||
      position >= warps[index].ndyn) {
    return NULL;
  }
  return &warps[index].dyn[position];
}

int mws_warp_fault(int index, int *code, uint32_t *pc, uint32_t *mask) {
  if (index < 0 || index >= num_warps) {
    return 0;
  }
  const warp_t *w = &warps[index];
  *code = w->fault_code;
  *pc   = w->fault_pc;
  *mask = w->fault_mask;
  return warp_faulted(w);
}

int mws_warp_state(int index) {
  return (index >= 0 && index < num_warps) ? warps[index].state : -1;
}

int mws_warp_group(int index) {
  return (index >= 0 && index < num_warps) ? warps[index].group : -1;
}

const uint32_t *mws_warp_vreg(int index, int reg) {
  return (index >= 0 && index < num_warps) ? warps[index].v[reg & 63] : NULL;
}

uint32_t mws_warp_preg(int index, int preg) {
  return (index >= 0 && index < num_warps) ? warps[index].p[preg & 7] : 0;
}

void mws_summarize(mws_summary_t *summary) {
  memset(summary, 0, sizeof *summary);
  summary->count = num_warps;
  for (int i = 0; i < num_warps; i++) {
    const warp_t *w = &warps[i];
    summary->instructions += w->ndyn;
    summary->faults += warp_faulted(w);
    summary->load_errors += w->load_errors;
    for (int k = 0; k < w->ndyn; k++) {
      const mws_dyn_t *d = &w->dyn[k];
      if (d->elided) {
        summary->elided++;
        continue;
      }
      summary->issued++;
      summary->vwrites += d->vreg >= 0;
      summary->pwrites += d->preg >= 0;
      summary->requests[d->pipe]++;
      if (d->pipe != PIPE_NONE) {
        summary->collector_instructions++;
        for (int s = 0; s < 3; s++) {
          summary->sources += (d->sources >> s) & 1;
        }
      }
    }
  }
}
