/* =============================================================================
 * mws_lsu_model.h
 * Malvasia-LSU reference model and generator internals
 * =============================================================================
 */

#ifndef MWS_LSU_MODEL_H
#define MWS_LSU_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Sizes
 * -----------------------------------------------------------------------------
 */
#define LSU_LANES        16
#define LSU_TAGS         32
#define LSU_SMEM_WORDS   8192
#define LSU_SMEM_OFFSET  0x1FFFu
#define LSU_BASE_MASK    0x7FFFFu
#define LSU_IMM_MASK     0x7FFFFFFu
#define LSU_IMM_SIGN     0x4000000u
#define LSU_LANE_MASK    0xFFFFu
#define LSU_TAG_MASK     0x1Fu
#define LSU_WARP_MASK    0x1Fu
#define LSU_PC_MASK      0xFFFFFFu
#define LSU_LINE_MASK    0x0FFFFFFFu

/* Global words of generated traffic lie in these two regions, or in the
 * window given to the generator while the window is disabled. */
#define LSU_GEN_REGION_WORDS 0x4000u
#define LSU_GEN_LOW_FIRST    0x00000000u
#define LSU_GEN_HIGH_FIRST   0xFFFFC000u
#define LSU_GEN_POOL_MAX     64

/* -----------------------------------------------------------------------------
 * Lane split
 * -----------------------------------------------------------------------------
 */
enum {
  LSU_LANE_OFF    = 0,
  LSU_LANE_SHARED = 1,
  LSU_LANE_GLOBAL = 2
};

typedef struct {
  int      enable;
  uint32_t base;
} mws_lsu_window_t;

uint32_t mws_lsu_lane_address(uint32_t addr, uint32_t imm);
int      mws_lsu_lane_kind(uint32_t address, int masked,
                           const mws_lsu_window_t *window);

/* -----------------------------------------------------------------------------
 * Requests and checks
 * -----------------------------------------------------------------------------
 */
typedef struct {
  int      store;
  uint32_t tag;
  uint32_t warp;
  uint32_t pc;
  uint32_t mask;
  uint32_t imm;
  uint32_t addr[LSU_LANES];
  uint32_t data[LSU_LANES];
} mws_lsu_request_t;

enum {
  LSU_MATCH           = 0,
  LSU_NOT_OUTSTANDING = 1,
  LSU_ERROR_MISMATCH  = 2,
  LSU_DATA_MISMATCH   = 3
};

void mws_lsu_init(uint32_t seed);
void mws_lsu_global_set(uint32_t word_address, uint32_t value);
int  mws_lsu_global_get(uint32_t word_address, uint32_t *value);
void mws_lsu_poison_set(uint32_t line, int kind);
int  mws_lsu_request(const mws_lsu_request_t *request,
                     const mws_lsu_window_t *window);
int  mws_lsu_response(uint32_t tag, const uint32_t data[LSU_LANES], int error);
int  mws_lsu_outstanding(void);
void mws_lsu_reset(void);
void mws_lsu_idle(void);
int  mws_lsu_write_errors(void);
int  mws_lsu_first_error(uint32_t *line, uint32_t *warp, uint32_t *pc);
void mws_lsu_clear_error_log(void);
int  mws_lsu_shared_known(uint32_t offset, uint32_t *value);

/* Expected response of an outstanding load: data, lanes checked, error */
int mws_lsu_expected(uint32_t tag, uint32_t data[LSU_LANES], uint32_t *known,
                     int *error);

/* Mismatch lines go to stdout unless quiet; the last one is kept */
void        mws_lsu_set_quiet(int quiet);
const char *mws_lsu_last_message(void);

/* -----------------------------------------------------------------------------
 * Generator
 * -----------------------------------------------------------------------------
 */
enum {
  LSU_PROFILE_MIXED       = 0,
  LSU_PROFILE_SINGLE_LINE = 1,
  LSU_PROFILE_LINES       = 2,
  LSU_PROFILE_NO_CONFLICT = 3,
  LSU_PROFILE_CONFLICT    = 4,
  LSU_PROFILE_HAZARD      = 5,
  LSU_PROFILE_LOAD_HEAVY  = 6,
  LSU_PROFILE_COUNT       = 7
};

void     mws_lsu_gen_seed(uint32_t seed);
void     mws_lsu_gen_config(int profile, int smem_enable, uint32_t smem_base);
void     mws_lsu_gen_set_pool(int lines);
int      mws_lsu_gen_pool(uint32_t lines[LSU_GEN_POOL_MAX]);
void     mws_lsu_gen_next(mws_lsu_request_t *request);
uint32_t mws_lsu_gen_rand(uint32_t bound);

/* -----------------------------------------------------------------------------
 * DPI entry points
 * -----------------------------------------------------------------------------
 */
/* Declared only where svBitVecVal is known (the DPI file and the self-test) */
#ifdef MWS_LSU_DPI_DECLARE
void lsu_model_init(int seed);
void lsu_global_set(unsigned int word_addr, unsigned int value);
void lsu_poison_set(unsigned int line, int kind);
int  lsu_model_request(int store, int tag, int warp, int pc, int mask, int imm,
                       const svBitVecVal *addr, const svBitVecVal *data,
                       int smem_en, int smem_base);
int  lsu_model_response(int tag, const svBitVecVal *data, int error);
int  lsu_model_outstanding(void);
void lsu_model_reset(void);
void lsu_model_idle(void);
int  lsu_model_write_errors(void);
int  lsu_model_first_error(unsigned int *line, int *warp, int *pc);
void lsu_model_clear_error_log(void);
int  lsu_model_shared_known(unsigned int offset, unsigned int *value);
void lsu_gen_config(int profile, int smem_en, int smem_base);
void lsu_gen_next(int *store, int *mask, int *imm, svBitVecVal *addr,
                  svBitVecVal *data, int *warp, int *pc);
unsigned int lsu_gen_rand(unsigned int bound);
#endif

#ifdef __cplusplus
}
#endif

#endif
