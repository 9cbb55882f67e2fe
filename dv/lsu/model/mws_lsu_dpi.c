/* =============================================================================
 * mws_lsu_dpi.c
 * DPI entry points of the Malvasia-LSU model
 * =============================================================================
 */

#include <stdint.h>

/* The standalone self-test build has no simulator headers */
#ifdef MWS_LSU_NO_SVDPI
typedef uint32_t svBitVecVal;
#else
#include "svdpi.h"
#endif

#define MWS_LSU_DPI_DECLARE
#include "mws_lsu_model.h"

/* Verilator builds these files as C++, so keep the entry points unmangled */
#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Model
 * -----------------------------------------------------------------------------
 */
void lsu_model_init(int seed) {
  mws_lsu_init((uint32_t)seed);
}

void lsu_global_set(unsigned int word_addr, unsigned int value) {
  mws_lsu_global_set(word_addr, value);
}

void lsu_poison_set(unsigned int line, int kind) {
  mws_lsu_poison_set(line, kind);
}

int lsu_model_request(int store, int tag, int warp, int pc, int mask, int imm,
                      const svBitVecVal *addr, const svBitVecVal *data,
                      int smem_en, int smem_base) {
  mws_lsu_request_t request;
  mws_lsu_window_t  window;

  request.store = store != 0;
  request.tag   = (uint32_t)tag;
  request.warp  = (uint32_t)warp;
  request.pc    = (uint32_t)pc;
  request.mask  = (uint32_t)mask;
  request.imm   = (uint32_t)imm;
  for (int lane = 0; lane < LSU_LANES; lane++) {
    request.addr[lane] = (uint32_t)addr[lane];
    request.data[lane] = (uint32_t)data[lane];
  }
  window.enable = smem_en != 0;
  window.base   = (uint32_t)smem_base & LSU_BASE_MASK;
  return mws_lsu_request(&request, &window);
}

int lsu_model_response(int tag, const svBitVecVal *data, int error) {
  uint32_t lanes[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    lanes[lane] = (uint32_t)data[lane];
  }
  return mws_lsu_response((uint32_t)tag, lanes, error);
}

int lsu_model_outstanding(void) {
  return mws_lsu_outstanding();
}

void lsu_model_reset(void) {
  mws_lsu_reset();
}

void lsu_model_idle(void) {
  mws_lsu_idle();
}

int lsu_model_write_errors(void) {
  return mws_lsu_write_errors();
}

int lsu_model_first_error(unsigned int *line, int *warp, int *pc) {
  uint32_t log_line;
  uint32_t log_warp;
  uint32_t log_pc;
  int      valid = mws_lsu_first_error(&log_line, &log_warp, &log_pc);
  *line = log_line;
  *warp = (int)log_warp;
  *pc   = (int)log_pc;
  return valid;
}

void lsu_model_clear_error_log(void) {
  mws_lsu_clear_error_log();
}

int lsu_model_shared_known(unsigned int offset, unsigned int *value) {
  uint32_t word;
  int      known = mws_lsu_shared_known(offset, &word);
  *value = word;
  return known;
}

/* -----------------------------------------------------------------------------
 * Generator
 * -----------------------------------------------------------------------------
 */
void lsu_gen_config(int profile, int smem_en, int smem_base) {
  mws_lsu_gen_config(profile, smem_en, (uint32_t)smem_base);
}

void lsu_gen_next(int *store, int *mask, int *imm, svBitVecVal *addr,
                  svBitVecVal *data, int *warp, int *pc) {
  mws_lsu_request_t request;
  mws_lsu_gen_next(&request);

  *store = request.store;
  *mask  = (int)request.mask;
  *imm   = (int)request.imm;
  *warp  = (int)request.warp;
  *pc    = (int)request.pc;
  for (int lane = 0; lane < LSU_LANES; lane++) {
    addr[lane] = request.addr[lane];
    data[lane] = request.data[lane];
  }
}

unsigned int lsu_gen_rand(unsigned int bound) {
  return mws_lsu_gen_rand(bound);
}

#ifdef __cplusplus
}
#endif
