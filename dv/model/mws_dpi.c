/* =============================================================================
 * mws_dpi.c
 * DPI entry points of the reference model
 * =============================================================================
 */

#include "mws_model.h"

#include <stdint.h>

/* The simulator passes bit [511:0] arguments as arrays of 32-bit words, which
 * is the layout of svBitVecVal, so svdpi.h is not needed here. */
typedef uint32_t dpi_vector_t;

/* Verilator builds these files as C++, so keep the entry points unmangled */
#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Test set-up
 * -----------------------------------------------------------------------------
 */
void mws_model_set_case_dir(const char *dir) {
  mws_set_case_dir(dir);
}

int mws_model_init(const char *test, int seed, int variant) {
  return mws_init(test, seed, variant);
}

int mws_model_reset(void) {
  return mws_reset();
}

int mws_model_knob(const char *name) {
  return mws_knob_get(name);
}

int mws_model_num_launches(void) {
  return mws_test.num_launches;
}

void mws_model_launch_info(int index, int *wg, int *wg_size, int *pc,
                           int *mask) {
  if (index < 0 || index >= mws_test.num_launches) {
    mws_error("launch_info: index %d out of range", index);
    *wg      = 0;
    *wg_size = 0;
    *pc      = 0;
    *mask    = 0;
    return;
  }
  const mws_launch_t *launch = &mws_test.launches[index];
  *wg      = launch->wg;
  *wg_size = launch->wg_size;
  *pc      = (int)launch->pc;
  *mask    = (int)launch->mask;
}

void mws_model_launched(int index, int warp_slot) {
  mws_launched(index, warp_slot);
}

/* -----------------------------------------------------------------------------
 * Environment models
 * -----------------------------------------------------------------------------
 */
int64_t mws_imem_read(int pc) {
  return (int64_t)mws_imem_word((uint32_t)pc);
}

int mws_imem_error(int pc_even) {
  return mws_imem_poisoned((uint32_t)pc_even);
}

int mws_alu_lane(int op, int imm, int warp, int wg, int rank, int lane, int a,
                 int b, int c) {
  return (int)mws_alu_compute((unsigned)op, (uint32_t)imm, (unsigned)warp,
                              (unsigned)wg, (unsigned)rank, (unsigned)lane,
                              (uint32_t)a, (uint32_t)b, (uint32_t)c);
}

int mws_sfu_lane(int op, int a) {
  return (int)mws_sfu_compute((unsigned)op, (uint32_t)a);
}

int mws_mem_load(int addr, int *error) {
  return (int)mws_tb_mem_load((uint32_t)addr, error);
}

void mws_mem_store(int addr, int data) {
  mws_tb_mem_store((uint32_t)addr, (uint32_t)data);
}

/* -----------------------------------------------------------------------------
 * Checks
 * -----------------------------------------------------------------------------
 */
int mws_check_issue(int cycle, int warp, int pc, int elided, int mask) {
  return mws_chk_issue(cycle, warp, (uint32_t)pc, elided, (uint32_t)mask);
}

int mws_check_vwrite(int cycle, int warp, int reg_index, int pc, int mask,
                     const dpi_vector_t *data) {
  return mws_chk_vwrite(cycle, warp, reg_index, (uint32_t)pc, (uint32_t)mask,
                        data);
}

int mws_check_pwrite(int cycle, int warp, int preg, int pc, int mask,
                     int data) {
  return mws_chk_pwrite(cycle, warp, preg, (uint32_t)pc, (uint32_t)mask,
                        (uint32_t)data);
}

int mws_check_fault(int cycle, int warp, int wg, int code, int more, int pc,
                    int mask) {
  return mws_chk_fault(cycle, warp, wg, code, more, (uint32_t)pc,
                       (uint32_t)mask);
}

int mws_check_done(int cycle, int wg, int fault) {
  return mws_chk_done(cycle, wg, fault);
}

int mws_check_alu_req(int cycle, int warp, int pc, int op, int mask, int imm,
                      const dpi_vector_t *a, const dpi_vector_t *b,
                      const dpi_vector_t *c) {
  return mws_chk_alu(cycle, warp, (uint32_t)pc, (unsigned)op, (uint32_t)mask,
                     (uint32_t)imm, a, b, c);
}

int mws_check_sfu_req(int cycle, int warp, int pc, int op, int mask,
                      const dpi_vector_t *a) {
  return mws_chk_sfu(cycle, warp, (uint32_t)pc, (unsigned)op, (uint32_t)mask,
                     a);
}

int mws_check_lsu_req(int cycle, int warp, int pc, int store, int mask,
                      int imm, const dpi_vector_t *addr,
                      const dpi_vector_t *data) {
  return mws_chk_lsu(cycle, warp, (uint32_t)pc, store, (uint32_t)mask,
                     (uint32_t)imm, addr, data);
}

int mws_model_final(void) {
  return mws_final();
}

#ifdef __cplusplus
}
#endif
