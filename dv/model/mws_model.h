/* =============================================================================
 * mws_model.h
 * Reference model internals shared by the model files
 * =============================================================================
 */

#ifndef MWS_MODEL_H
#define MWS_MODEL_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Sizes
 * -----------------------------------------------------------------------------
 */
#define MWS_LANES       16
#define MWS_VREGS       64
#define MWS_PREGS       8
#define MWS_WARPS       32
#define MWS_WGS         8
#define MWS_MAX_WG_SIZE 32
#define MWS_PC_MASK     0xFFFFFFu
#define MWS_IMM_MASK    0x7FFFFFFu
#define MWS_LANE_MASK   0xFFFFu

/* -----------------------------------------------------------------------------
 * Opcodes
 * -----------------------------------------------------------------------------
 */
enum {
  OP_NOP   = 0x00,
  OP_EXIT  = 0x01,
  OP_BAR   = 0x02,
  OP_BRA   = 0x03,
  OP_IADD  = 0x10,
  OP_ISUB  = 0x11,
  OP_IMUL  = 0x12,
  OP_IMAD  = 0x13,
  OP_AND   = 0x14,
  OP_OR    = 0x15,
  OP_XOR   = 0x16,
  OP_SHL   = 0x17,
  OP_SHR   = 0x18,
  OP_SRA   = 0x19,
  OP_IMIN  = 0x1A,
  OP_IMAX  = 0x1B,
  OP_MOV   = 0x1C,
  OP_MOVI  = 0x1D,
  OP_IADDI = 0x1E,
  OP_FADD  = 0x20,
  OP_FSUB  = 0x21,
  OP_FMUL  = 0x22,
  OP_FFMA  = 0x23,
  OP_FMIN  = 0x24,
  OP_FMAX  = 0x25,
  OP_I2F   = 0x26,
  OP_F2I   = 0x27,
  OP_S2R   = 0x28,
  OP_ISETP = 0x30,
  OP_FSETP = 0x31,
  OP_RCP   = 0x40,
  OP_RSQ   = 0x41,
  OP_SIN   = 0x42,
  OP_COS   = 0x43,
  OP_EX2   = 0x44,
  OP_LG2   = 0x45,
  OP_LD    = 0x50,
  OP_ST    = 0x51
};

enum {
  CMP_EQ  = 0,
  CMP_NE  = 1,
  CMP_LT  = 2,
  CMP_LE  = 3,
  CMP_GT  = 4,
  CMP_GE  = 5,
  CMP_LTU = 6,
  CMP_GEU = 7
};

enum {
  SR_LANE = 0,
  SR_WARP = 1,
  SR_WG   = 2,
  SR_RANK = 3
};

enum {
  CLASS_ILLEGAL = 0,
  CLASS_ALU,
  CLASS_CMP,
  CLASS_SFU,
  CLASS_LOAD,
  CLASS_STORE,
  CLASS_CTRL
};

enum {
  PIPE_NONE = 0,
  PIPE_ALU  = 1,
  PIPE_SFU  = 2,
  PIPE_LSU  = 3,
  PIPE_COUNT
};

enum {
  FAULT_NONE      = 0,
  FAULT_DIVERGENT = 1,
  FAULT_ILLEGAL   = 2,
  FAULT_FETCH     = 3,
  FAULT_LOAD      = 4,
  FAULT_LAUNCH    = 5
};

#define SRC0 1u
#define SRC1 2u
#define SRC2 4u

/* -----------------------------------------------------------------------------
 * Instruction word
 * -----------------------------------------------------------------------------
 */
typedef struct {
  unsigned op;
  unsigned guard_en;
  unsigned guard_neg;
  unsigned guard_pred;
  unsigned dst;
  unsigned src[3];
  uint32_t imm; /* raw 27 bits */
} mws_instr_t;

uint64_t mws_encode(unsigned op, unsigned guard_en, unsigned guard_neg,
                    unsigned guard_pred, unsigned dst, unsigned src0,
                    unsigned src1, unsigned src2, int32_t imm);
void     mws_decode(uint64_t word, mws_instr_t *instr);
int      mws_op_class(unsigned op);
unsigned mws_op_sources(unsigned op);
int      mws_op_pipe(unsigned op);
int32_t  mws_sext_imm(uint32_t imm);

/* -----------------------------------------------------------------------------
 * Lane arithmetic
 * -----------------------------------------------------------------------------
 */
uint32_t mws_alu_compute(unsigned op, uint32_t imm, unsigned warp, unsigned wg,
                         unsigned rank, unsigned lane, uint32_t a, uint32_t b,
                         uint32_t c);
uint32_t mws_sfu_compute(unsigned op, uint32_t a);
uint32_t mws_float_bits(float value);
float    mws_bits_float(uint32_t bits);

/* -----------------------------------------------------------------------------
 * Word map (open addressing, 32-bit keys)
 * -----------------------------------------------------------------------------
 */
typedef struct {
  uint32_t *keys;
  uint64_t *values;
  uint8_t  *used;
  size_t    capacity;
  size_t    count;
} mws_map_t;

void mws_map_clear(mws_map_t *map);
void mws_map_free(mws_map_t *map);
void mws_map_put(mws_map_t *map, uint32_t key, uint64_t value);
int  mws_map_get(const mws_map_t *map, uint32_t key, uint64_t *value);
void mws_map_copy(mws_map_t *dst, const mws_map_t *src);

/* -----------------------------------------------------------------------------
 * Random numbers (xorshift64*)
 * -----------------------------------------------------------------------------
 */
typedef struct {
  uint64_t state;
} mws_rng_t;

void     mws_rng_seed(mws_rng_t *rng, uint64_t seed);
uint64_t mws_rng_next(mws_rng_t *rng);
uint32_t mws_rng_below(mws_rng_t *rng, uint32_t bound);
int      mws_rng_range(mws_rng_t *rng, int low, int high);
int      mws_rng_pct(mws_rng_t *rng, int pct);

/* -----------------------------------------------------------------------------
 * Test image: programs, memory, poison, launches, knobs
 * -----------------------------------------------------------------------------
 */
typedef struct {
  int      wg;
  int      wg_size;
  uint32_t pc;
  uint32_t mask;
} mws_launch_t;

#define MWS_MAX_KNOBS 48

typedef struct {
  char name[32];
  int  value;
} mws_knob_t;

typedef struct {
  char         name[64];
  int          variant;
  int          seed;
  mws_map_t    imem;
  mws_map_t    mem_init;
  mws_map_t    poison_load;
  mws_map_t    poison_fetch;
  mws_launch_t *launches;
  int          num_launches;
  int          launch_capacity;
  mws_knob_t   knobs[MWS_MAX_KNOBS];
  int          num_knobs;
} mws_test_t;

extern mws_test_t mws_test;

int  mws_image_word(uint32_t pc, uint64_t word);
void mws_image_mem(uint32_t addr, uint32_t value);
void mws_image_poison_load(uint32_t addr);
void mws_image_poison_fetch(uint32_t pc);
int  mws_image_launch(int wg, int wg_size, uint32_t pc, uint32_t mask);
int  mws_knob_known(const char *name);
int  mws_knob_set(const char *name, int value);
int  mws_knob_get(const char *name);

/* -----------------------------------------------------------------------------
 * Scenario builders
 * -----------------------------------------------------------------------------
 */
int mws_asm_file(const char *path, int variant);
int mws_asm_text(const char *text, const char *origin, int variant);
int mws_gen_random(const char *name, uint32_t seed, int variant);
int mws_gen_known(const char *name);

/* -----------------------------------------------------------------------------
 * Model core
 * -----------------------------------------------------------------------------
 */
void     mws_set_case_dir(const char *dir);
int      mws_init(const char *test, int seed, int variant);
int      mws_init_source(const char *name, const char *text, int variant);
int      mws_reset(void);
void     mws_launched(int index, int slot);
uint64_t mws_imem_word(uint32_t pc);
int      mws_imem_poisoned(uint32_t pc);
uint32_t mws_tb_mem_load(uint32_t addr, int *error);
void     mws_tb_mem_store(uint32_t addr, uint32_t data);

int mws_chk_issue(int cycle, int warp, uint32_t pc, int elided, uint32_t mask);
int mws_chk_vwrite(int cycle, int warp, int reg, uint32_t pc, uint32_t mask,
                   const uint32_t *data);
int mws_chk_pwrite(int cycle, int warp, int preg, uint32_t pc, uint32_t mask,
                   uint32_t data);
int mws_chk_fault(int cycle, int warp, int wg, int code, int more, uint32_t pc,
                  uint32_t mask);
int mws_chk_done(int cycle, int wg, int fault);
int mws_chk_alu(int cycle, int warp, uint32_t pc, unsigned op, uint32_t mask,
                uint32_t imm, const uint32_t *a, const uint32_t *b,
                const uint32_t *c);
int mws_chk_sfu(int cycle, int warp, uint32_t pc, unsigned op, uint32_t mask,
                const uint32_t *a);
int mws_chk_lsu(int cycle, int warp, uint32_t pc, int store, uint32_t mask,
                uint32_t imm, const uint32_t *addr, const uint32_t *data);
int mws_final(void);

/* Reports */
void mws_error(const char *fmt, ...);
int  mws_error_count(void);

/* -----------------------------------------------------------------------------
 * Expected stream, exposed for the self-test and the loopback driver
 * -----------------------------------------------------------------------------
 */
typedef struct {
  uint32_t pc;
  uint8_t  op;
  uint8_t  elided;
  uint8_t  pipe;
  uint8_t  sources;
  uint8_t  store;
  uint8_t  load_error;
  int8_t   vreg;
  int8_t   preg;
  uint16_t mask;
  uint16_t write_defined;
  uint16_t operand_defined[3];
  uint32_t imm;
  uint32_t write_data[MWS_LANES];
  uint32_t operand[3][MWS_LANES];
} mws_dyn_t;

typedef struct {
  int       count;
  int       instructions;
  int       issued;
  int       elided;
  int       vwrites;
  int       pwrites;
  int       requests[PIPE_COUNT];
  int       faults;
  int       load_errors;
  int       sources;
  int       collector_instructions;
} mws_summary_t;

int              mws_warp_dyn_count(int index);
const mws_dyn_t *mws_warp_dyn(int index, int position);
int              mws_warp_fault(int index, int *code, uint32_t *pc,
                                uint32_t *mask);
int              mws_warp_state(int index);
int              mws_warp_group(int index);
const uint32_t  *mws_warp_vreg(int index, int reg);
uint32_t         mws_warp_preg(int index, int preg);
void             mws_summarize(mws_summary_t *summary);

#ifdef __cplusplus
}
#endif

#endif
