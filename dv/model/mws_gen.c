/* =============================================================================
 * mws_gen.c
 * Constrained-random program generator
 * =============================================================================
 */

#include "mws_model.h"

#include <stddef.h>
#include <stdlib.h>
#include <string.h>

/* -----------------------------------------------------------------------------
 * Register plan of generated programs
 * -----------------------------------------------------------------------------
 */
#define REG_LANE    0
#define REG_WG      1
#define REG_RANK    2
#define REG_SLOT    3
#define REG_DATA_LO 4
#define REG_DATA_HI 58
#define REG_MINUS   59
#define REG_ADDR    60
#define REG_COUNT   61
#define REG_ZERO    62
#define REG_SCRATCH 63

#define PRED_DATA   4
#define PRED_FALSE  4
#define PRED_TRUE   5
#define PRED_LOOP   6
#define PRED_FAULT  7

#define REGION_WORDS   256
#define INSTANCE_WORDS 0x4000
#define MEMORY_BASE    0x10000
#define PROGRAM_BASE   0x100
#define PROGRAM_GAP    16
#define MAX_WORDS      8192
#define MAX_LABELS     256
#define MAX_FIXUPS     256
#define HISTORY        8
#define JUNK_PCT       30

/* -----------------------------------------------------------------------------
 * Scenario parameters
 * -----------------------------------------------------------------------------
 */
typedef struct {
  const char *name;
  int groups_min;
  int groups_max;
  int size_min;
  int size_max;
  int body_min;
  int body_max;
  int weight_int;
  int weight_fp;
  int weight_cmp;
  int weight_sfu;
  int weight_load;
  int weight_store;
  int weight_control;
  int three_source_pct;
  int guard_pct;
  int dep_pct;
  int dep_max;
  int loop_pct;
  int trip_max;
  int partial_mask_pct;
  int exit_loads_pct;
  int fault_pct;
  int load_blocks;
  int working_min;
  int working_max;
  int barrier_pct;
} scenario_t;

/* Columns follow scenario_t: groups (min max), warps per group (min max),
 * body length (min max), class weights (int fp cmp sfu load store control),
 * three-source %, guard %, dependency % and distance, loop % and trips,
 * partial mask %, exit-with-loads %, fault %, load blocks, working set and
 * unguarded barriers %, which only the stress scenario sets. */
static const scenario_t scenarios[] = {
    {"random_mix",    10, 14, 1, 6, 60, 140, 46, 26, 8, 5, 8, 5, 2, 78, 25, 45, 6, 12, 4, 25, 30,  0,  0, 16, 40,  0},
    {"random_reset",  10, 14, 1, 6, 60, 140, 46, 26, 8, 5, 8, 5, 2, 78, 25, 45, 6, 12, 4, 25, 30,  0,  0, 16, 40,  0},
    {"random_dense",   8, 10, 1, 4, 60, 120, 50, 28, 8, 4, 6, 3, 1, 40, 20, 85, 2, 10, 4, 20, 20,  0,  0,  8, 16,  0},
    {"random_loads",   3,  3, 8, 8,  0,   0, 60, 40, 0, 0, 0, 0, 0, 35,  0, 30, 4,  0, 0,  0,  0,  0, 40, 24, 40,  0},
    {"random_faults", 10, 14, 1, 5, 30,  90, 46, 26, 8, 5, 8, 5, 2, 35, 25, 45, 6, 10, 3, 25, 30, 45,  0, 12, 32,  0},
    {"random_stress", 12, 16, 2, 8, 60, 120, 28, 12, 6, 16, 30, 5, 3, 35, 15, 20, 8, 10, 4, 15, 40,  0,  0, 16, 40,  4},
};

#define NUM_SCENARIOS (int)(sizeof scenarios / sizeof scenarios[0])

int mws_gen_known(const char *name) {
  size_t length = strcspn(name, ",");
  for (int i = 0; i < NUM_SCENARIOS; i++) {
    if (strlen(scenarios[i].name) == length &&
        !strncmp(scenarios[i].name, name, length)) {
      return 1;
    }
  }
  return 0;
}

/* Overrides after the name, e.g. "random_mix,dep_max=2,guard_pct=50" */
static int apply_overrides(scenario_t *scenario, const char *text) {
  static const struct {
    const char *key;
    size_t      offset;
  } keys[] = {
      {"groups_min",       offsetof(scenario_t, groups_min)},
      {"groups_max",       offsetof(scenario_t, groups_max)},
      {"size_max",         offsetof(scenario_t, size_max)},
      {"body_max",         offsetof(scenario_t, body_max)},
      {"guard_pct",        offsetof(scenario_t, guard_pct)},
      {"dep_pct",          offsetof(scenario_t, dep_pct)},
      {"dep_max",          offsetof(scenario_t, dep_max)},
      {"partial_mask_pct", offsetof(scenario_t, partial_mask_pct)},
      {"fault_pct",        offsetof(scenario_t, fault_pct)},
  };
  while (text && *text == ',') {
    char key[32];
    int  value;
    int  used = 0;
    if (sscanf(text, ",%31[a-z_]=%d%n", key, &value, &used) != 2) {
      mws_error("bad scenario override %s", text);
      return 1;
    }
    size_t i;
    for (i = 0; i < sizeof keys / sizeof keys[0]; i++) {
      if (!strcmp(keys[i].key, key)) {
        *(int *)((char *)scenario + keys[i].offset) = value;
        break;
      }
    }
    if (i == sizeof keys / sizeof keys[0]) {
      mws_error("unknown scenario override %s", key);
      return 1;
    }
    text += used;
  }
  if (text && *text) {
    mws_error("bad scenario override %s", text);
    return 1;
  }
  return 0;
}

/* -----------------------------------------------------------------------------
 * Program buffer
 * -----------------------------------------------------------------------------
 */
typedef struct {
  uint32_t start;
  int      count;
  uint64_t words[MAX_WORDS];
  int      label_at[MAX_LABELS];
  int      num_labels;
  int      fixup_at[MAX_FIXUPS];
  int      fixup_label[MAX_FIXUPS];
  int      num_fixups;
  int      overflow;
} program_t;

typedef struct {
  mws_rng_t        rng;
  const scenario_t *scenario;
  program_t        program;
  uint32_t         next_pc;
  int              working[MWS_VREGS];
  int              num_working;
  int              history[HISTORY];
  int              history_count;
  int              avoid[MWS_VREGS];
  uint16_t         launch_mask;
  uint32_t         region;
} gen_t;

static void program_begin(program_t *program, uint32_t start) {
  program->start      = start;
  program->count      = 0;
  program->num_labels = 0;
  program->num_fixups = 0;
  program->overflow   = 0;
}

static uint32_t program_pc(const program_t *program) {
  return program->start + (uint32_t)program->count;
}

static void emit(program_t *program, uint64_t word) {
  if (program->count >= MAX_WORDS) {
    program->overflow = 1;
    return;
  }
  program->words[program->count++] = word;
}

static void emit_op(program_t *program, unsigned op, unsigned dst,
                    unsigned src0, unsigned src1, unsigned src2, int32_t imm) {
  emit(program, mws_encode(op, 0, 0, 0, dst, src0, src1, src2, imm));
}

static int label_new(program_t *program) {
  if (program->num_labels >= MAX_LABELS) {
    program->overflow = 1;
    return 0;
  }
  program->label_at[program->num_labels] = -1;
  return program->num_labels++;
}

static void label_here(program_t *program, int label) {
  program->label_at[label] = program->count;
}

static void emit_branch(program_t *program, unsigned guard_en,
                        unsigned guard_neg, unsigned pred, int label) {
  if (program->num_fixups >= MAX_FIXUPS) {
    program->overflow = 1;
    return;
  }
  program->fixup_at[program->num_fixups]    = program->count;
  program->fixup_label[program->num_fixups] = label;
  program->num_fixups++;
  emit(program, mws_encode(OP_BRA, guard_en, guard_neg, pred, 0, 0, 0, 0, 0));
}

static int program_commit(program_t *program) {
  if (program->overflow) {
    mws_error("generated program too large");
    return 1;
  }
  for (int i = 0; i < program->num_fixups; i++) {
    int at     = program->fixup_at[i];
    int target = program->label_at[program->fixup_label[i]];
    if (target < 0) {
      mws_error("generator left a branch label unplaced");
      return 1;
    }
    program->words[at] =
        (program->words[at] & ~(uint64_t)MWS_IMM_MASK) |
        ((uint64_t)(uint32_t)(target - at) & MWS_IMM_MASK);
  }
  for (int i = 0; i < program->count; i++) {
    if (mws_image_word(program->start + (uint32_t)i, program->words[i])) {
      return 1;
    }
  }
  return 0;
}

/* -----------------------------------------------------------------------------
 * Operand choice
 * -----------------------------------------------------------------------------
 */
static int pick_working(gen_t *gen) {
  for (int tries = 0; tries < 16; tries++) {
    int reg = gen->working[mws_rng_below(&gen->rng, (uint32_t)gen->num_working)];
    if (!gen->avoid[reg]) {
      return reg;
    }
  }
  for (int i = 0; i < gen->num_working; i++) {
    if (!gen->avoid[gen->working[i]]) {
      return gen->working[i];
    }
  }
  return gen->working[0];
}

static int pick_source(gen_t *gen) {
  const scenario_t *s = gen->scenario;
  if (gen->history_count > 0 && mws_rng_pct(&gen->rng, s->dep_pct)) {
    int limit = gen->history_count < s->dep_max ? gen->history_count
                                                : s->dep_max;
    int distance = mws_rng_range(&gen->rng, 1, limit);
    return gen->history[(gen->history_count - distance) % HISTORY];
  }
  if (mws_rng_pct(&gen->rng, 6)) {
    return mws_rng_range(&gen->rng, REG_LANE, REG_SLOT);
  }
  return pick_working(gen);
}

static void note_write(gen_t *gen, int reg) {
  gen->history[gen->history_count % HISTORY] = reg;
  gen->history_count++;
}

static void pick_guard(gen_t *gen, unsigned *en, unsigned *neg,
                       unsigned *pred) {
  *en   = 0;
  *neg  = 0;
  *pred = 0;
  if (!mws_rng_pct(&gen->rng, gen->scenario->guard_pct)) {
    return;
  }
  *en  = 1;
  *neg = mws_rng_below(&gen->rng, 2);
  int which = (int)mws_rng_below(&gen->rng, 10);
  if (which < 7) {
    *pred = mws_rng_below(&gen->rng, PRED_DATA);
  } else if (which < 9) {
    *pred = PRED_FALSE;
  } else {
    *pred = PRED_TRUE;
  }
}

/* -----------------------------------------------------------------------------
 * Random instructions
 * -----------------------------------------------------------------------------
 */
static const unsigned int_two[]   = {OP_IADD, OP_ISUB, OP_IMUL, OP_AND,
                                     OP_OR,   OP_XOR,  OP_SHL,  OP_SHR,
                                     OP_SRA,  OP_IMIN, OP_IMAX};
static const unsigned fp_two[]    = {OP_FADD, OP_FSUB, OP_FMUL, OP_FMIN,
                                     OP_FMAX};
static const unsigned sfu_ops[]   = {OP_RCP, OP_RSQ, OP_SIN,
                                     OP_COS, OP_EX2, OP_LG2};

/* Fill fields the opcode ignores with random bits, for a share of the
 * instructions, so decode is tested against the "any value" rule. */
static uint64_t scramble(gen_t *gen, uint64_t word) {
  mws_instr_t in;
  if (!mws_rng_pct(&gen->rng, JUNK_PCT) || gen->scenario->load_blocks) {
    return word;
  }
  mws_decode(word, &in);
  unsigned sources = mws_op_sources(in.op);
  int      cls     = mws_op_class(in.op);
  uint64_t bits    = mws_rng_next(&gen->rng);
  uint32_t junk    = (uint32_t)(bits >> 32) & MWS_IMM_MASK;

  if (!in.guard_en) {
    in.guard_neg  = (unsigned)bits & 1u;
    in.guard_pred = (unsigned)(bits >> 1) & 7u;
  }
  for (int s = 0; s < 3; s++) {
    if (!(sources & (1u << s))) {
      in.src[s] = (unsigned)(bits >> (4 + 6 * s)) & 63u;
    }
  }
  if (cls == CLASS_CMP) {
    in.dst = (in.dst & 7u) | ((unsigned)(bits >> 22) & 7u) << 3;
    in.imm = (in.imm & 7u) | (junk & ~7u);
  } else if (in.op == OP_S2R) {
    in.imm = (in.imm & 3u) | (junk & ~3u);
  } else if (in.op != OP_MOVI && in.op != OP_IADDI && in.op != OP_BRA &&
             cls != CLASS_LOAD && cls != CLASS_STORE) {
    in.imm = junk;
  }
  if (cls == CLASS_STORE || cls == CLASS_CTRL) {
    in.dst = (unsigned)(bits >> 25) & 63u;
  }
  return mws_encode(in.op, in.guard_en, in.guard_neg, in.guard_pred, in.dst,
                    in.src[0], in.src[1], in.src[2], mws_sext_imm(in.imm));
}

#define PICK(gen, table) \
  (table)[mws_rng_below(&(gen)->rng, (uint32_t)(sizeof(table) / sizeof((table)[0])))]

static void gen_alu(gen_t *gen, int fp, unsigned en, unsigned neg,
                    unsigned pred) {
  program_t *program = &gen->program;
  int        dst     = pick_working(gen);
  unsigned   op;
  int        imm     = 0;
  int        roll    = (int)mws_rng_below(&gen->rng, 100);

  if (roll < gen->scenario->three_source_pct) {
    op = fp ? OP_FFMA : OP_IMAD;
  } else if (roll < 94) {
    op = fp ? PICK(gen, fp_two) : PICK(gen, int_two);
  } else if (fp) {
    op = mws_rng_below(&gen->rng, 2) ? OP_I2F : OP_F2I;
  } else {
    static const unsigned int_one[] = {OP_MOV, OP_MOVI, OP_IADDI, OP_S2R};
    op  = PICK(gen, int_one);
    imm = op == OP_S2R ? (int)mws_rng_below(&gen->rng, 4)
                       : mws_rng_range(&gen->rng, -100000, 100000);
  }

  unsigned sources = mws_op_sources(op);
  unsigned src[3]  = {0, 0, 0};
  for (int s = 0; s < 3; s++) {
    if (sources & (1u << s)) {
      src[s] = (unsigned)pick_source(gen);
    }
  }
  emit(program, scramble(gen, mws_encode(op, en, neg, pred, (unsigned)dst,
                                         src[0], src[1], src[2], imm)));
  note_write(gen, dst);
}

static void gen_compare(gen_t *gen, unsigned en, unsigned neg, unsigned pred) {
  unsigned op   = mws_rng_below(&gen->rng, 3) ? OP_ISETP : OP_FSETP;
  unsigned preg = mws_rng_below(&gen->rng, PRED_DATA);
  unsigned a    = (unsigned)pick_source(gen);
  unsigned b    = (unsigned)pick_source(gen);
  emit(&gen->program,
       scramble(gen, mws_encode(op, en, neg, pred, preg, a, b, 0,
                                (int32_t)mws_rng_below(&gen->rng, 8))));
}

static void gen_sfu(gen_t *gen, unsigned en, unsigned neg, unsigned pred) {
  int dst = pick_working(gen);
  emit(&gen->program,
       scramble(gen, mws_encode(PICK(gen, sfu_ops), en, neg, pred,
                                (unsigned)dst, (unsigned)pick_source(gen), 0,
                                0, 0)));
  note_write(gen, dst);
}

static int32_t region_offset(gen_t *gen) {
  return (int32_t)(MWS_LANES * mws_rng_below(&gen->rng,
                                             REGION_WORDS / MWS_LANES));
}

static void gen_load(gen_t *gen, unsigned en, unsigned neg, unsigned pred,
                     int dst) {
  if (dst < 0) {
    dst = pick_working(gen);
  }
  emit(&gen->program,
       scramble(gen, mws_encode(OP_LD, en, neg, pred, (unsigned)dst, REG_ADDR,
                                0, 0, region_offset(gen))));
  note_write(gen, dst);
}

static void gen_store(gen_t *gen, unsigned en, unsigned neg, unsigned pred) {
  emit(&gen->program,
       scramble(gen, mws_encode(OP_ST, en, neg, pred, 0, REG_ADDR,
                                (unsigned)pick_source(gen), 0,
                                region_offset(gen))));
}

/* Uniform control: the guard is all-true or all-false over the launch mask */
static void gen_control(gen_t *gen) {
  program_t *program = &gen->program;
  int        roll    = (int)mws_rng_below(&gen->rng, 6);
  switch (roll) {
    case 0:
      emit(program, scramble(gen, mws_encode(OP_BAR, 0, 0, 0, 0, 0, 0, 0, 0)));
      break;
    case 1:
      emit(program, mws_encode(OP_BAR, 1, mws_rng_below(&gen->rng, 2),
                               PRED_TRUE, 0, 0, 0, 0, 0));
      break;
    case 2:
      emit(program,
           scramble(gen, mws_encode(OP_EXIT, 1, 0, PRED_FALSE, 0, 0, 0, 0, 0)));
      break;
    case 3: {
      int skip = label_new(program);
      emit_branch(program, 1, 0, PRED_FALSE, skip);
      gen_alu(gen, 0, 0, 0, 0);
      label_here(program, skip);
      break;
    }
    case 4: {
      int skip = label_new(program);
      emit_branch(program, 1, 1, PRED_FALSE, skip);
      int dead = mws_rng_range(&gen->rng, 1, 3);
      for (int i = 0; i < dead; i++) {
        emit_op(program, OP_MOVI, (unsigned)pick_working(gen), 0, 0, 0, 7);
      }
      label_here(program, skip);
      break;
    }
    default:
      emit(program,
           scramble(gen, mws_encode(OP_NOP, mws_rng_below(&gen->rng, 2), 0,
                                    mws_rng_below(&gen->rng, 8), 0, 0, 0, 0,
                                    0)));
      break;
  }
}

static void gen_instruction(gen_t *gen) {
  const scenario_t *s     = gen->scenario;
  int total = s->weight_int + s->weight_fp + s->weight_cmp + s->weight_sfu +
              s->weight_load + s->weight_store + s->weight_control;
  int roll = (int)mws_rng_below(&gen->rng, (uint32_t)total);
  unsigned en;
  unsigned neg;
  unsigned pred;

  if (s->barrier_pct && mws_rng_pct(&gen->rng, s->barrier_pct)) {
    emit(&gen->program, mws_encode(OP_BAR, 0, 0, 0, 0, 0, 0, 0, 0));
    return;
  }
  pick_guard(gen, &en, &neg, &pred);
  if ((roll -= s->weight_int) < 0) {
    gen_alu(gen, 0, en, neg, pred);
  } else if ((roll -= s->weight_fp) < 0) {
    gen_alu(gen, 1, en, neg, pred);
  } else if ((roll -= s->weight_cmp) < 0) {
    gen_compare(gen, en, neg, pred);
  } else if ((roll -= s->weight_sfu) < 0) {
    gen_sfu(gen, en, neg, pred);
  } else if ((roll -= s->weight_load) < 0) {
    gen_load(gen, en, neg, pred, -1);
  } else if ((roll -= s->weight_store) < 0) {
    gen_store(gen, en, neg, pred);
  } else {
    gen_control(gen);
  }
}

/* -----------------------------------------------------------------------------
 * Program skeleton
 * -----------------------------------------------------------------------------
 */
static void choose_working_set(gen_t *gen) {
  int pool[REG_DATA_HI - REG_DATA_LO + 1];
  int count = REG_DATA_HI - REG_DATA_LO + 1;
  for (int i = 0; i < count; i++) {
    pool[i] = REG_DATA_LO + i;
  }
  for (int i = count - 1; i > 0; i--) {
    int j   = (int)mws_rng_below(&gen->rng, (uint32_t)(i + 1));
    int tmp = pool[i];
    pool[i] = pool[j];
    pool[j] = tmp;
  }
  gen->num_working = mws_rng_range(&gen->rng, gen->scenario->working_min,
                                   gen->scenario->working_max);
  for (int i = 0; i < gen->num_working; i++) {
    gen->working[i] = pool[i];
  }
  memset(gen->avoid, 0, sizeof gen->avoid);
  gen->history_count = 0;
}

static void gen_prologue(gen_t *gen, uint32_t base) {
  program_t *program = &gen->program;

  emit_op(program, OP_S2R, REG_LANE, 0, 0, 0, SR_LANE);
  emit_op(program, OP_S2R, REG_WG, 0, 0, 0, SR_WG);
  emit_op(program, OP_S2R, REG_RANK, 0, 0, 0, SR_RANK);
  emit_op(program, OP_S2R, REG_SLOT, 0, 0, 0, SR_WARP);
  emit_op(program, OP_MOVI, REG_ZERO, 0, 0, 0, 0);
  emit_op(program, OP_MOVI, REG_MINUS, 0, 0, 0, -1);
  emit_op(program, OP_MOVI, REG_SCRATCH, 0, 0, 0, REGION_WORDS);
  emit_op(program, OP_MOVI, REG_ADDR, 0, 0, 0, (int32_t)base);
  emit_op(program, OP_IMAD, REG_ADDR, REG_RANK, REG_SCRATCH, REG_ADDR, 0);
  emit_op(program, OP_IADD, REG_ADDR, REG_ADDR, REG_LANE, 0, 0);
  emit_op(program, OP_ISETP, PRED_FALSE, REG_LANE, REG_ZERO, 0, CMP_LT);
  emit_op(program, OP_ISETP, PRED_TRUE, REG_LANE, REG_ZERO, 0, CMP_GE);

  /* Seed a few registers, then derive the rest with three-source
   * instructions so the prologue does not dilute the source mix. */
  for (int i = 0; i < gen->num_working; i++) {
    unsigned reg = (unsigned)gen->working[i];
    if (i < 3) {
      emit_op(program, OP_MOVI, reg, 0, 0, 0,
              mws_rng_range(&gen->rng, -3000000, 3000000));
      emit_op(program, OP_IMAD, reg, REG_LANE, REG_SLOT, reg, 0);
      continue;
    }
    unsigned a = (unsigned)gen->working[i - 1];
    unsigned b = (unsigned)gen->working[i - 3 + (int)mws_rng_below(&gen->rng, 2)];
    switch (mws_rng_below(&gen->rng, 4)) {
      case 0:
        emit_op(program, OP_FFMA, reg, a, b, REG_LANE, 0);
        break;
      case 1:
        emit_op(program, OP_IMAD, reg, a, REG_LANE, b, 0);
        emit_op(program, OP_I2F, reg, reg, 0, 0, 0);
        break;
      default:
        emit_op(program, OP_IMAD, reg, a, b, REG_LANE, 0);
        break;
    }
  }

  for (unsigned p = 0; p < PRED_DATA; p++) {
    emit_op(program, OP_MOVI, REG_COUNT, 0, 0, 0,
            mws_rng_range(&gen->rng, 0, MWS_LANES));
    emit_op(program, OP_ISETP, p, REG_LANE, REG_COUNT, 0,
            mws_rng_below(&gen->rng, 2) ? CMP_LT : CMP_GE);
  }
}

static void gen_loop(gen_t *gen, int length) {
  program_t *program = &gen->program;
  int        top     = label_new(program);

  emit_op(program, OP_MOVI, REG_COUNT, 0, 0, 0,
          mws_rng_range(&gen->rng, 1, gen->scenario->trip_max));
  label_here(program, top);
  for (int i = 0; i < length; i++) {
    gen_instruction(gen);
  }
  emit_op(program, OP_IADD, REG_COUNT, REG_COUNT, REG_MINUS, 0, 0);
  emit_op(program, OP_ISETP, PRED_LOOP, REG_COUNT, REG_ZERO, 0, CMP_GT);
  emit_branch(program, 1, 0, PRED_LOOP, top);
}

static void gen_body(gen_t *gen, int length) {
  const scenario_t *s = gen->scenario;
  int emitted = 0;
  while (emitted < length) {
    if (mws_rng_pct(&gen->rng, s->loop_pct)) {
      int body = mws_rng_range(&gen->rng, 6, 24);
      gen_loop(gen, body);
      emitted += body + 4;
    } else {
      gen_instruction(gen);
      emitted++;
    }
  }
}

static void gen_epilogue(gen_t *gen) {
  program_t *program = &gen->program;
  if (mws_rng_pct(&gen->rng, gen->scenario->exit_loads_pct)) {
    int loads = mws_rng_range(&gen->rng, 1, 3);
    for (int i = 0; i < loads; i++) {
      gen_load(gen, 0, 0, 0, -1);
    }
  }
  if (mws_rng_pct(&gen->rng, 20)) {
    emit(program, mws_encode(OP_EXIT, 1, 0, PRED_TRUE, 0, 0, 0, 0, 0));
  }
  emit_op(program, OP_EXIT, 0, 0, 0, 0, 0);
}

/* Straight ALU work with one load per 16 ALU instructions. The loaded
 * register is read one block later, so the warp seldom waits on it. */
static void gen_load_blocks(gen_t *gen, int blocks) {
  int load_regs[2];
  load_regs[0] = gen->working[0];
  load_regs[1] = gen->working[1];
  gen->avoid[load_regs[0]] = 1;
  gen->avoid[load_regs[1]] = 1;
  for (int b = 0; b < blocks; b++) {
    int current = load_regs[b & 1];
    int older   = load_regs[(b + 1) & 1];
    emit(&gen->program, mws_encode(OP_LD, 0, 0, 0, (unsigned)current, REG_ADDR,
                                   0, 0, region_offset(gen)));
    for (int i = 0; i < 16; i++) {
      if (i == 8 && b > 0) {
        int dst = pick_working(gen);
        emit_op(&gen->program, OP_FADD, (unsigned)dst, (unsigned)dst,
                (unsigned)older, 0, 0);
        note_write(gen, dst);
      } else {
        gen_alu(gen, (int)mws_rng_below(&gen->rng, 2), 0, 0, 0);
      }
    }
  }
}

/* -----------------------------------------------------------------------------
 * Planned faults
 * -----------------------------------------------------------------------------
 */
enum {
  PLAN_NONE,
  PLAN_DIVERGENT,
  PLAN_LOAD,
  PLAN_LOAD_AFTER_EXIT,
  PLAN_ILLEGAL,
  PLAN_FETCH,
  PLAN_LAUNCH,
  PLAN_COUNT
};

static const unsigned illegal_ops[] = {0x04, 0x0F, 0x1F, 0x29, 0x2F, 0x32,
                                       0x3F, 0x46, 0x4F, 0x52, 0x80, 0xFF};

static int lowest_lane(uint16_t mask) {
  for (int l = 0; l < MWS_LANES; l++) {
    if (mask & (1u << l)) {
      return l;
    }
  }
  return 0;
}

static int popcount16(uint16_t mask) {
  int count = 0;
  for (; mask; mask &= (uint16_t)(mask - 1)) {
    count++;
  }
  return count;
}

static void poison_for_load(gen_t *gen, int32_t offset) {
  uint16_t mask  = gen->launch_mask;
  int      lanes = popcount16(mask);
  int      pick  = (int)mws_rng_below(&gen->rng, (uint32_t)lanes);
  int      lane  = 0;
  for (int l = 0; l < MWS_LANES; l++) {
    if ((mask & (1u << l)) && pick-- == 0) {
      lane = l;
      break;
    }
  }
  mws_image_poison_load(gen->region + (uint32_t)lane + (uint32_t)offset);
}

static void gen_fault(gen_t *gen, int plan) {
  program_t *program = &gen->program;
  switch (plan) {
    case PLAN_DIVERGENT: {
      static const unsigned ops[] = {OP_BRA, OP_EXIT, OP_BAR};
      uint16_t mask  = gen->launch_mask;
      int      first = lowest_lane(mask);
      emit_op(program, OP_MOVI, REG_SCRATCH, 0, 0, 0, first + 1);
      emit_op(program, OP_ISETP, PRED_FAULT, REG_LANE, REG_SCRATCH, 0, CMP_LT);
      unsigned op  = PICK(gen, ops);
      unsigned neg = mws_rng_below(&gen->rng, 2);
      if (op == OP_BRA) {
        int next = label_new(program);
        emit_branch(program, 1, neg, PRED_FAULT, next);
        label_here(program, next);
      } else {
        emit(program, mws_encode(op, 1, neg, PRED_FAULT, 0, 0, 0, 0, 0));
      }
      break;
    }
    case PLAN_LOAD: {
      int32_t offset = region_offset(gen);
      poison_for_load(gen, offset);
      emit(program, mws_encode(OP_LD, 0, 0, 0, (unsigned)pick_working(gen),
                               REG_ADDR, 0, 0, offset));
      break;
    }
    case PLAN_ILLEGAL:
      emit(program, mws_encode(PICK(gen, illegal_ops), 0, 0, 0,
                               (unsigned)pick_working(gen), 0, 0, 0, 0));
      break;
    case PLAN_FETCH:
      if (program_pc(program) & 1u) {
        gen_alu(gen, 0, 0, 0, 0);
      }
      mws_image_poison_fetch(program_pc(program));
      gen_alu(gen, 0, 0, 0, 0);
      gen_alu(gen, 0, 0, 0, 0);
      break;
    default:
      break;
  }
}

static void gen_load_error_exit(gen_t *gen) {
  int count = mws_rng_range(&gen->rng, 1, 2);
  int32_t offset = region_offset(gen);
  for (int i = 0; i < count; i++) {
    poison_for_load(gen, offset);
    emit(&gen->program, mws_encode(OP_LD, 0, 0, 0,
                                   (unsigned)pick_working(gen), REG_ADDR, 0,
                                   0, offset));
    offset = (offset + REGION_WORDS / 2) % REGION_WORDS;
  }
  emit_op(&gen->program, OP_EXIT, 0, 0, 0, 0, 0);
}

/* -----------------------------------------------------------------------------
 * Knobs of the environment
 * -----------------------------------------------------------------------------
 */
/* Each backpressure knob is left unset in about half of the seeds, so the
 * testbench applies its own random-test default. */
static void maybe_pct(mws_rng_t *rng, const char *knob, int low) {
  if (mws_rng_pct(rng, 50)) {
    mws_knob_set(knob, mws_rng_pct(rng, 40) ? 100 : mws_rng_range(rng, low, 99));
  }
}

static void random_knobs(gen_t *gen, const char *name) {
  static const char *const full[] = {
      "ic_req_ready_pct",  "alu_ready_pct",     "sfu_req_ready_pct",
      "sfu_rsp_ready_pct", "lsu_req_ready_pct", "lsu_rsp_ready_pct",
      "done_ready_pct"};
  mws_rng_t *rng = &gen->rng;
  int        min;

  mws_knob_set("ic_latency_min", 1);
  mws_knob_set("ic_latency_max", mws_rng_range(rng, 1, 12));
  mws_knob_set("ic_reorder", (int)mws_rng_below(rng, 2));
  min = mws_rng_range(rng, 2, 20);
  mws_knob_set("lsu_latency_min", min);
  mws_knob_set("lsu_latency_max", mws_rng_range(rng, min, 200));
  maybe_pct(rng, "ic_req_ready_pct", 50);
  maybe_pct(rng, "alu_ready_pct", 70);
  maybe_pct(rng, "sfu_req_ready_pct", 50);
  maybe_pct(rng, "sfu_rsp_ready_pct", 50);
  maybe_pct(rng, "lsu_req_ready_pct", 50);
  maybe_pct(rng, "lsu_rsp_ready_pct", 50);
  maybe_pct(rng, "done_ready_pct", 20);
  mws_knob_set("launch_gap", mws_rng_pct(rng, 50) ? 0 : mws_rng_range(rng, 1, 12));
  mws_knob_set("max_cycles", 200000);
  mws_knob_set("apb_test", (int)mws_rng_below(rng, 2));

  if (!strcmp(name, "random_mix")) {
    mws_knob_set("max_bank_stall_pct", 8);
  } else if (!strcmp(name, "random_reset")) {
    mws_knob_set("reset_cycle", mws_rng_range(rng, 300, 3000));
  } else if (!strcmp(name, "random_faults")) {
    mws_knob_set("apb_test", 1);
    mws_knob_set("fault_pop_start",
                 mws_rng_pct(rng, 50) ? mws_rng_range(rng, 1500, 5000) : 0);
  } else if (!strcmp(name, "random_loads")) {
    for (size_t i = 0; i < sizeof full / sizeof full[0]; i++) {
      mws_knob_set(full[i], 100);
    }
    mws_knob_set("ic_latency_max", 2);
    mws_knob_set("ic_reorder", 0);
    mws_knob_set("lsu_latency_min", 300);
    mws_knob_set("lsu_latency_max", 300);
    mws_knob_set("launch_gap", 0);
    mws_knob_set("apb_test", 0);
    mws_knob_set("target_alu_busy_pct", 85);
    mws_knob_set("target_min_warps", 24);
  } else if (!strcmp(name, "random_stress")) {
    /* Long loads keep every tag in use, the LSU stops for stretches of up
     * to 200 cycles and the SFU takes a request at a fraction of its rate.
     * Launches are spread out, so that many of them fall in a stretch. */
    mws_knob_set("lsu_latency_min", mws_rng_range(rng, 200, 300));
    mws_knob_set("lsu_latency_max", mws_rng_range(rng, 400, 600));
    mws_knob_set("lsu_stretch_max", 200);
    mws_knob_set("lsu_run_max", mws_rng_range(rng, 100, 400));
    mws_knob_set("sfu_req_ready_pct", mws_rng_range(rng, 20, 50));
    mws_knob_set("launch_gap", mws_rng_range(rng, 16, 48));
    mws_knob_set("max_cycles", 400000);
  }
}

/* -----------------------------------------------------------------------------
 * Scenario
 * -----------------------------------------------------------------------------
 */
static uint16_t random_mask(gen_t *gen) {
  if (!mws_rng_pct(&gen->rng, gen->scenario->partial_mask_pct)) {
    return MWS_LANE_MASK;
  }
  switch (mws_rng_below(&gen->rng, 4)) {
    case 0:
      return 0x0FFF;
    case 1:
      return (uint16_t)(1u << mws_rng_below(&gen->rng, MWS_LANES));
    default: {
      uint16_t mask = (uint16_t)mws_rng_next(&gen->rng);
      return mask ? mask : 0x8001;
    }
  }
}

static int gen_warp(gen_t *gen, uint32_t base, int rank, int plan) {
  const scenario_t *s       = gen->scenario;
  program_t        *program = &gen->program;

  gen->region = base + (uint32_t)rank * REGION_WORDS;
  program_begin(program, gen->next_pc);
  choose_working_set(gen);
  gen_prologue(gen, base);

  if (s->load_blocks > 0) {
    gen_load_blocks(gen, s->load_blocks);
    emit_op(program, OP_EXIT, 0, 0, 0, 0, 0);
  } else {
    int length = mws_rng_range(&gen->rng, s->body_min, s->body_max);
    int split  = plan != PLAN_NONE ? mws_rng_range(&gen->rng, 0, length) : 0;
    gen_body(gen, split);
    if (plan == PLAN_LOAD_AFTER_EXIT) {
      gen_load_error_exit(gen);
    } else {
      gen_fault(gen, plan);
      gen_body(gen, length - split);
      gen_epilogue(gen);
    }
  }

  uint32_t start = gen->next_pc;
  gen->next_pc = (program_pc(program) + PROGRAM_GAP + 1u) & ~1u;
  if (program_commit(program)) {
    return -1;
  }
  return (int)start;
}

int mws_gen_random(const char *name, uint32_t seed, int variant) {
  static gen_t gen;
  scenario_t   scenario;
  char         base_name[64];
  size_t       length = strcspn(name, ",");
  int          i;

  snprintf(base_name, sizeof base_name, "%.*s", (int)length, name);
  for (i = 0; i < NUM_SCENARIOS; i++) {
    if (!strcmp(scenarios[i].name, base_name)) {
      break;
    }
  }
  if (i == NUM_SCENARIOS) {
    mws_error("unknown random scenario %s", name);
    return 1;
  }
  scenario = scenarios[i];
  if (apply_overrides(&scenario, name + length)) {
    return 1;
  }

  memset(&gen, 0, sizeof gen);
  gen.scenario = &scenario;
  gen.next_pc  = PROGRAM_BASE;
  mws_rng_seed(&gen.rng, ((uint64_t)seed << 8) ^ (uint64_t)i ^
                             ((uint64_t)variant << 40));
  random_knobs(&gen, base_name);

  int groups = mws_rng_range(&gen.rng, scenario.groups_min, scenario.groups_max);
  for (int g = 0; g < groups; g++) {
    int      wg   = g % MWS_WGS;
    int      size = mws_rng_range(&gen.rng, scenario.size_min, scenario.size_max);
    uint32_t base = MEMORY_BASE + (uint32_t)g * INSTANCE_WORDS;
    for (int rank = 0; rank < size; rank++) {
      int      plan = PLAN_NONE;
      uint16_t mask = random_mask(&gen);
      if (scenario.fault_pct && mws_rng_pct(&gen.rng, scenario.fault_pct)) {
        plan = mws_rng_range(&gen.rng, PLAN_DIVERGENT, PLAN_COUNT - 1);
        if (plan == PLAN_LAUNCH && !mws_rng_pct(&gen.rng, 30)) {
          plan = PLAN_LOAD;
        }
        if (plan == PLAN_DIVERGENT && popcount16(mask) < 2) {
          mask = MWS_LANE_MASK;
        }
      }
      gen.launch_mask = mask;
      int pc = gen_warp(&gen, base, rank, plan);
      if (pc < 0) {
        return 1;
      }
      if (mws_image_launch(wg, size, (uint32_t)pc,
                           plan == PLAN_LAUNCH ? 0u : mask)) {
        return 1;
      }
    }
  }
  return 0;
}
