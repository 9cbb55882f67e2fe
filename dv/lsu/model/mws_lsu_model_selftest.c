/* =============================================================================
 * mws_lsu_model_selftest.c
 * Standalone checks of the Malvasia-LSU model and generator
 * =============================================================================
 */

#include <stdint.h>

#ifdef MWS_LSU_NO_SVDPI
typedef uint32_t svBitVecVal;
#else
#include "svdpi.h"
#endif

#define MWS_LSU_DPI_DECLARE
#include "mws_lsu_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int passed;
static int failed;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    if (cond) {                                            \
      passed++;                                            \
    } else {                                               \
      failed++;                                            \
      printf("SELFTEST-FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                                 \
      printf("\n");                                        \
    }                                                      \
  } while (0)

#define ALL_LANES 0xFFFFu
#define GARBAGE   0xDEADBEEFu

/* -----------------------------------------------------------------------------
 * Request helpers
 * -----------------------------------------------------------------------------
 */
typedef struct {
  int      enable;
  uint32_t base;
} window_t;

static const window_t window_off = {0, 0x12};
static const window_t window_on  = {1, 0x12};

static int issue(int store, int tag, int warp, int pc, uint32_t mask,
                 uint32_t imm, const uint32_t *addr, const uint32_t *data,
                 window_t window) {
  svBitVecVal addr_bits[LSU_LANES];
  svBitVecVal data_bits[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    addr_bits[lane] = addr ? addr[lane] : GARBAGE;
    data_bits[lane] = data ? data[lane] : GARBAGE;
  }
  return lsu_model_request(store, tag, warp, pc, (int)mask, (int)imm, addr_bits,
                           data_bits, window.enable, (int)window.base);
}

static int respond(int tag, const uint32_t *data, int error) {
  svBitVecVal bits[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    bits[lane] = data ? data[lane] : GARBAGE;
  }
  return lsu_model_response(tag, bits, error);
}

/* One lane (lane 0) at a word address, immediate zero */
static int load1(int tag, uint32_t address, window_t window) {
  uint32_t addr[LSU_LANES] = {address};
  return issue(0, tag, 0, 0, 1u, 0, addr, NULL, window);
}

static int store1(uint32_t address, uint32_t value, window_t window) {
  uint32_t addr[LSU_LANES] = {address};
  uint32_t data[LSU_LANES] = {value};
  return issue(1, 0, 0, 0, 1u, 0, addr, data, window);
}

static int respond1(int tag, uint32_t value, int error) {
  uint32_t data[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    data[lane] = GARBAGE + (uint32_t)lane;
  }
  data[0] = value;
  return respond(tag, data, error);
}

static uint32_t shared_value(uint32_t offset, int *known) {
  unsigned int value = 0;
  *known = lsu_model_shared_known(offset, &value);
  return value;
}

static uint32_t global_value(uint32_t address, int *known) {
  uint32_t value = 0;
  *known = mws_lsu_global_get(address, &value);
  return value;
}

static void fresh_model(int seed) {
  lsu_model_init(seed);
  mws_lsu_set_quiet(1);
}

/* -----------------------------------------------------------------------------
 * Address add
 * -----------------------------------------------------------------------------
 */
static void test_address_add(void) {
  static const struct {
    uint32_t addr;
    uint32_t imm;
    uint32_t expected;
  } cases[] = {
      {0x00001000u, 0x7FFFFFFu, 0x00000FFFu},
      {0x00000005u, 0x7FFFFF0u, 0xFFFFFFF5u},
      {0xFFFFFFF0u, 0x0000020u, 0x00000010u},
      {0x04000000u, 0x4000000u, 0x00000000u},
      {0x00000000u, 0x4000000u, 0xFC000000u},
      {0xFC000001u, 0x3FFFFFFu, 0x00000000u},
      {0x80000000u, 0x4000001u, 0x7C000001u},
      {0x12345678u, 0x0000000u, 0x12345678u},
      {0x00000010u, 0xFFFFFFF0u, 0x00000000u},
  };
  int num_cases = (int)(sizeof cases / sizeof cases[0]);

  for (int k = 0; k < num_cases; k++) {
    uint32_t address = mws_lsu_lane_address(cases[k].addr, cases[k].imm);
    CHECK(address == cases[k].expected,
          "address 0x%08x + imm 0x%07x gave 0x%08x, expected 0x%08x",
          cases[k].addr, cases[k].imm, address, cases[k].expected);
  }

  /* Each case as a one-lane load on a different lane */
  fresh_model(1);
  for (int k = 0; k < num_cases; k++) {
    int      lane = k % LSU_LANES;
    uint32_t addr[LSU_LANES];
    uint32_t data[LSU_LANES];
    for (int j = 0; j < LSU_LANES; j++) {
      addr[j] = GARBAGE;
      data[j] = GARBAGE;
    }
    addr[lane] = cases[k].addr;
    lsu_global_set(cases[k].expected, 0xA0000000u + (uint32_t)k);

    CHECK(issue(0, 1, 0, 0, 1u << lane, cases[k].imm, addr, NULL,
                window_off) == 0,
          "load of case %d refused", k);
    data[lane] = 0xA0000000u + (uint32_t)k;
    CHECK(respond(1, data, 0) == LSU_MATCH, "case %d: %s", k,
          mws_lsu_last_message());

    CHECK(issue(0, 1, 0, 0, 1u << lane, cases[k].imm, addr, NULL,
                window_off) == 0,
          "load of case %d refused", k);
    data[lane] ^= 1u;
    CHECK(respond(1, data, 0) == LSU_DATA_MISMATCH,
          "case %d: wrong word accepted", k);
  }

  /* One negative immediate on lanes that wrap and lanes that do not */
  uint32_t addr[LSU_LANES] = {0x00000005u, 0x00000010u, 0x00000100u,
                              0x00000000u};
  uint32_t data[LSU_LANES] = {0x11u, 0x22u, 0x33u, 0x44u};
  lsu_global_set(0xFFFFFFF5u, 0x11u);
  lsu_global_set(0x00000000u, 0x22u);
  lsu_global_set(0x000000F0u, 0x33u);
  lsu_global_set(0xFFFFFFF0u, 0x44u);
  CHECK(issue(0, 2, 0, 0, 0xFu, 0x7FFFFF0u, addr, NULL, window_off) == 0,
        "wrap load refused");
  CHECK(respond(2, data, 0) == LSU_MATCH, "wrap load: %s",
        mws_lsu_last_message());
}

/* -----------------------------------------------------------------------------
 * Window split
 * -----------------------------------------------------------------------------
 */
static void test_window_split(void) {
  static const struct {
    int      enable;
    uint32_t base;
    uint32_t address;
    int      masked;
    int      kind;
  } cases[] = {
      {1, 0x00012u, 0x00024000u, 1, LSU_LANE_SHARED},
      {1, 0x00012u, 0x00025FFFu, 1, LSU_LANE_SHARED},
      {1, 0x00012u, 0x00023FFFu, 1, LSU_LANE_GLOBAL},
      {1, 0x00012u, 0x00026000u, 1, LSU_LANE_GLOBAL},
      {1, 0x00012u, 0x00024000u, 0, LSU_LANE_OFF},
      {0, 0x00012u, 0x00024000u, 1, LSU_LANE_GLOBAL},
      {0, 0x00012u, 0x00025FFFu, 1, LSU_LANE_GLOBAL},
      {1, 0x7FFFFu, 0xFFFFE000u, 1, LSU_LANE_SHARED},
      {1, 0x7FFFFu, 0xFFFFFFFFu, 1, LSU_LANE_SHARED},
      {1, 0x7FFFFu, 0xFFFFDFFFu, 1, LSU_LANE_GLOBAL},
      {1, 0x00000u, 0x00000000u, 1, LSU_LANE_SHARED},
      {1, 0x00000u, 0x00001FFFu, 1, LSU_LANE_SHARED},
      {1, 0x00000u, 0x00002000u, 1, LSU_LANE_GLOBAL},
  };
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    mws_lsu_window_t window = {cases[k].enable, cases[k].base};
    int kind = mws_lsu_lane_kind(cases[k].address, cases[k].masked, &window);
    CHECK(kind == cases[k].kind,
          "window %d/0x%05x address 0x%08x masked %d: kind %d, expected %d",
          cases[k].enable, cases[k].base, cases[k].address, cases[k].masked,
          kind, cases[k].kind);
  }

  fresh_model(2);
  int known;

  /* Global words at the window and around it */
  lsu_global_set(0x00024000u, 0xAAAA0000u);
  lsu_global_set(0x00025FFFu, 0xAAAA1FFFu);
  lsu_global_set(0x00023FFFu, 0xBBBB0000u);
  lsu_global_set(0x00026000u, 0xBBBB0001u);

  /* One store: two lanes at the window edges, two just outside */
  uint32_t addr[LSU_LANES] = {0x00024000u, 0x00025FFFu, 0x00023FFFu,
                              0x00026000u};
  uint32_t data[LSU_LANES] = {0x5000u, 0x5FFFu, 0x6000u, 0x6001u};
  CHECK(issue(1, 0, 0, 0, 0xFu, 0, addr, data, window_on) == 0,
        "edge store refused");
  CHECK(shared_value(0x0000u, &known) == 0x5000u && known,
        "shared offset 0 not written");
  CHECK(shared_value(0x1FFFu, &known) == 0x5FFFu && known,
        "shared offset 0x1FFF not written");
  CHECK(global_value(0x00023FFFu, &known) == 0x6000u && known,
        "word below the window not written");
  CHECK(global_value(0x00026000u, &known) == 0x6001u && known,
        "word above the window not written");
  CHECK(global_value(0x00024000u, &known) == 0xAAAA0000u,
        "shared store reached global memory");
  CHECK(global_value(0x00025FFFu, &known) == 0xAAAA1FFFu,
        "shared store reached global memory");

  /* The same addresses loaded with the window off and on */
  uint32_t expect_global[LSU_LANES] = {0xAAAA0000u, 0xAAAA1FFFu, 0x6000u,
                                       0x6001u};
  CHECK(issue(0, 3, 0, 0, 0xFu, 0, addr, NULL, window_off) == 0,
        "load refused");
  CHECK(respond(3, expect_global, 0) == LSU_MATCH, "window off: %s",
        mws_lsu_last_message());
  CHECK(issue(0, 3, 0, 0, 0xFu, 0, addr, NULL, window_on) == 0,
        "load refused");
  CHECK(respond(3, data, 0) == LSU_MATCH, "window on: %s",
        mws_lsu_last_message());
  CHECK(issue(0, 3, 0, 0, 0xFu, 0, addr, NULL, window_on) == 0,
        "load refused");
  CHECK(respond(3, expect_global, 0) == LSU_DATA_MISMATCH,
        "window on answered from global memory");

  /* A store with the window off goes to global memory only */
  CHECK(store1(0x00024001u, 0x7777u, window_off) == 0, "store refused");
  shared_value(0x0001u, &known);
  CHECK(!known, "store with the window off reached shared memory");
  CHECK(global_value(0x00024001u, &known) == 0x7777u && known,
        "store with the window off missed global memory");

  /* Window copy per request: base moved between two requests */
  window_t moved = {1, 0x13};
  CHECK(store1(0x00026000u, 0x8888u, moved) == 0, "store refused");
  CHECK(shared_value(0x0000u, &known) == 0x8888u && known,
        "moved window not applied");
  CHECK(global_value(0x00026000u, &known) == 0x6001u,
        "moved window store reached global memory");

  /* Window at the top of the address space, reached through a wrap */
  window_t top = {1, 0x7FFFF};
  uint32_t wrap_addr[LSU_LANES] = {0x0000000Fu};
  uint32_t wrap_data[LSU_LANES] = {0x9999u};
  CHECK(issue(1, 0, 0, 0, 1u, 0x7FFFFF0u, wrap_addr, wrap_data, top) == 0,
        "store refused");
  CHECK(shared_value(0x1FFFu, &known) == 0x9999u && known,
        "wrapped lane missed the top window");
  global_value(0xFFFFFFFFu, &known);
  CHECK(!known, "wrapped shared lane reached global memory");
}

/* -----------------------------------------------------------------------------
 * Lanes on one word
 * -----------------------------------------------------------------------------
 */
static void test_same_word(void) {
  fresh_model(3);
  int      known;
  uint32_t addr[LSU_LANES];
  uint32_t data[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    addr[lane] = 0x00030000u + (uint32_t)lane;
    data[lane] = 0x100u + (uint32_t)lane;
  }

  /* Shared store, lanes 2, 7 and 11 on offset 0x10 */
  addr[2]  = 0x00024010u;
  addr[7]  = 0x00024010u;
  addr[11] = 0x00024010u;
  CHECK(issue(1, 0, 0, 0, (1u << 2) | (1u << 7) | (1u << 11), 0, addr, data,
              window_on) == 0,
        "store refused");
  CHECK(shared_value(0x10u, &known) == 0x10Bu && known,
        "shared store kept 0x%x, expected lane 11", shared_value(0x10u, &known));

  /* Lane 11 outside the mask does not win */
  addr[2] = addr[7] = addr[11] = 0x00024011u;
  CHECK(issue(1, 0, 0, 0, (1u << 2) | (1u << 7), 0, addr, data, window_on) == 0,
        "store refused");
  CHECK(shared_value(0x11u, &known) == 0x107u && known,
        "shared store kept 0x%x, expected lane 7", shared_value(0x11u, &known));

  /* Global store, lanes 0, 5 and 15 on word 0x100 */
  for (int lane = 0; lane < LSU_LANES; lane++) {
    addr[lane] = 0x00000200u + (uint32_t)lane;
  }
  addr[0] = addr[5] = addr[15] = 0x00000100u;
  CHECK(issue(1, 0, 0, 0, ALL_LANES, 0, addr, data, window_on) == 0,
        "store refused");
  CHECK(global_value(0x100u, &known) == 0x10Fu && known,
        "global store kept 0x%x, expected lane 15", global_value(0x100u, &known));

  /* Two lines, one word each, met by lanes 0 and 2 and by lane 1 alone */
  uint32_t lines_addr[LSU_LANES] = {0x00000403u, 0x00000413u, 0x00000403u};
  uint32_t lines_data[LSU_LANES] = {0xA0u, 0xA1u, 0xA2u};
  CHECK(issue(1, 0, 0, 0, 0x7u, 0, lines_addr, lines_data, window_off) == 0,
        "store refused");
  CHECK(global_value(0x403u, &known) == 0xA2u, "line 0x40 word 3 not lane 2");
  CHECK(global_value(0x413u, &known) == 0xA1u, "line 0x41 word 3 not lane 1");

  /* Mixed store: shared pair on lanes 1 and 3, global pair on lanes 4 and 9 */
  uint32_t mixed_addr[LSU_LANES] = {0};
  uint32_t mixed_data[LSU_LANES] = {0};
  mixed_addr[1] = mixed_addr[3] = 0x00024020u;
  mixed_addr[4] = mixed_addr[9] = 0x00000500u;
  mixed_data[1] = 0xC1u;
  mixed_data[3] = 0xC3u;
  mixed_data[4] = 0xC4u;
  mixed_data[9] = 0xC9u;
  CHECK(issue(1, 0, 0, 0, (1u << 1) | (1u << 3) | (1u << 4) | (1u << 9), 0,
              mixed_addr, mixed_data, window_on) == 0,
        "store refused");
  CHECK(shared_value(0x20u, &known) == 0xC3u, "mixed store: shared not lane 3");
  CHECK(global_value(0x500u, &known) == 0xC9u, "mixed store: global not lane 9");

  /* A load with lanes on one word gives every lane the word */
  uint32_t load_addr[LSU_LANES];
  uint32_t load_data[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    load_addr[lane] = (lane & 1) ? 0x00024010u : 0x00000100u;
    load_data[lane] = (lane & 1) ? 0x10Bu : 0x10Fu;
  }
  CHECK(issue(0, 5, 0, 0, ALL_LANES, 0, load_addr, NULL, window_on) == 0,
        "load refused");
  CHECK(respond(5, load_data, 0) == LSU_MATCH, "broadcast load: %s",
        mws_lsu_last_message());
}

/* -----------------------------------------------------------------------------
 * Order of stores and loads
 * -----------------------------------------------------------------------------
 */
static void test_order(void) {
  fresh_model(4);

  /* Global word 0x200 and shared offset 0x30, each behind three stores */
  lsu_global_set(0x200u, 0x1111u);
  CHECK(store1(0x00024030u, 0x5111u, window_on) == 0, "store refused");

  uint32_t addr[LSU_LANES] = {0x200u, 0x00024030u};
  CHECK(issue(0, 1, 0, 0, 0x3u, 0, addr, NULL, window_on) == 0, "load refused");
  store1(0x200u, 0x2222u, window_on);
  store1(0x00024030u, 0x5222u, window_on);
  CHECK(issue(0, 2, 0, 0, 0x3u, 0, addr, NULL, window_on) == 0, "load refused");
  store1(0x200u, 0x3333u, window_on);
  store1(0x00024030u, 0x5333u, window_on);
  CHECK(issue(0, 3, 0, 0, 0x3u, 0, addr, NULL, window_on) == 0, "load refused");
  CHECK(lsu_model_outstanding() == 3, "outstanding %d, expected 3",
        lsu_model_outstanding());

  /* Answered in reverse order, each with the words of its own take */
  uint32_t third[LSU_LANES]  = {0x3333u, 0x5333u};
  uint32_t second[LSU_LANES] = {0x2222u, 0x5222u};
  uint32_t first[LSU_LANES]  = {0x1111u, 0x5111u};
  CHECK(respond(3, third, 0) == LSU_MATCH, "third load: %s",
        mws_lsu_last_message());
  CHECK(respond(2, second, 0) == LSU_MATCH, "second load: %s",
        mws_lsu_last_message());
  CHECK(respond(1, first, 0) == LSU_MATCH, "first load: %s",
        mws_lsu_last_message());

  /* A load must not see a store taken after it */
  CHECK(load1(4, 0x200u, window_on) == 0, "load refused");
  store1(0x200u, 0x4444u, window_on);
  CHECK(respond1(4, 0x4444u, 0) == LSU_DATA_MISMATCH,
        "load saw a later store");
  CHECK(strcmp(mws_lsu_last_message(),
               "LSU MISMATCH tag 4 lane 0 expected 0x00003333 seen 0x00004444") ==
            0,
        "message '%s'", mws_lsu_last_message());
  CHECK(lsu_model_outstanding() == 0, "outstanding %d, expected 0",
        lsu_model_outstanding());
}

/* -----------------------------------------------------------------------------
 * Zero masks, lanes outside the mask, unknown words
 * -----------------------------------------------------------------------------
 */
static void test_zero_mask(void) {
  fresh_model(5);
  int known;

  lsu_global_set(0x300u, 0x3000u);
  store1(0x00024040u, 0x4000u, window_on);
  lsu_poison_set(0x30u, 1);

  /* A zero-mask load names a poisoned line and still answers error low */
  uint32_t addr[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    addr[lane] = (lane & 1) ? 0x00024040u : 0x300u;
  }
  CHECK(issue(0, 9, 0, 0, 0, 0, addr, NULL, window_on) == 0,
        "zero-mask load refused");
  CHECK(lsu_model_outstanding() == 1, "zero-mask load not outstanding");
  uint32_t expected[LSU_LANES];
  uint32_t known_lanes = 1;
  int      error       = 1;
  CHECK(mws_lsu_expected(9, expected, &known_lanes, &error) && known_lanes == 0 &&
            error == 0,
        "zero-mask load expects lanes 0x%x error %d", known_lanes, error);
  CHECK(respond(9, NULL, 0) == LSU_MATCH, "zero-mask load: %s",
        mws_lsu_last_message());

  CHECK(issue(0, 9, 0, 0, 0, 0, addr, NULL, window_on) == 0,
        "zero-mask load refused");
  CHECK(respond(9, NULL, 1) == LSU_ERROR_MISMATCH,
        "zero-mask load accepted error high");
  CHECK(strcmp(mws_lsu_last_message(),
               "LSU MISMATCH tag 9 error expected 0 seen 1") == 0,
        "message '%s'", mws_lsu_last_message());

  /* A zero-mask store changes nothing and counts no error */
  uint32_t data[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    data[lane] = 0xFFFF0000u + (uint32_t)lane;
  }
  CHECK(issue(1, 0, 0, 0, 0, 0, addr, data, window_on) == 0,
        "zero-mask store refused");
  CHECK(shared_value(0x40u, &known) == 0x4000u && known,
        "zero-mask store wrote shared memory");
  CHECK(global_value(0x300u, &known) == 0x3000u,
        "zero-mask store wrote global memory");
  CHECK(lsu_model_write_errors() == 0, "zero-mask store counted an error");
  lsu_poison_set(0x30u, 0);

  /* Lanes outside the mask and unknown words are not compared */
  uint32_t partial_addr[LSU_LANES];
  uint32_t partial_data[LSU_LANES];
  for (int lane = 0; lane < LSU_LANES; lane++) {
    partial_addr[lane] = 0x300u;
    partial_data[lane] = 0x0BADu + (uint32_t)lane;
  }
  partial_addr[1] = 0x00777777u;
  partial_data[0] = 0x3000u;
  CHECK(issue(0, 10, 0, 0, 0x3u, 0, partial_addr, NULL, window_on) == 0,
        "load refused");
  CHECK(mws_lsu_expected(10, expected, &known_lanes, &error) && known_lanes == 1u,
        "unknown word counted as known: lanes 0x%x", known_lanes);
  CHECK(respond(10, partial_data, 0) == LSU_MATCH, "partial load: %s",
        mws_lsu_last_message());

  /* Shared words are unknown after init */
  CHECK(load1(11, 0x00024041u, window_on) == 0, "load refused");
  CHECK(respond1(11, 0x12345678u, 0) == LSU_MATCH, "unknown shared word: %s",
        mws_lsu_last_message());
}

/* -----------------------------------------------------------------------------
 * Poisoned lines and the write error log
 * -----------------------------------------------------------------------------
 */
static void test_poison(void) {
  fresh_model(6);
  int      known;
  unsigned line;
  int      warp;
  int      pc;

  for (uint32_t word = 0x400u; word < 0x430u; word++) {
    lsu_global_set(word, 0x10000u + word);
  }
  CHECK(lsu_model_first_error(&line, &warp, &pc) == 0, "log valid after init");

  /* SLVERR on line 0x40: a load with a lane there fails */
  lsu_poison_set(0x40u, 1);
  uint32_t addr[LSU_LANES] = {0x400u, 0x420u};
  CHECK(issue(0, 10, 0, 0, 0x3u, 0, addr, NULL, window_off) == 0,
        "load refused");
  CHECK(respond(10, NULL, 1) == LSU_MATCH, "failing load, garbage data: %s",
        mws_lsu_last_message());
  CHECK(issue(0, 11, 0, 0, 0x3u, 0, addr, NULL, window_off) == 0,
        "load refused");
  uint32_t good[LSU_LANES] = {0x10400u, 0x10420u};
  CHECK(respond(11, good, 0) == LSU_ERROR_MISMATCH,
        "failing load accepted error low");
  CHECK(strcmp(mws_lsu_last_message(),
               "LSU MISMATCH tag 11 error expected 1 seen 0") == 0,
        "message '%s'", mws_lsu_last_message());
  CHECK(load1(12, 0x420u, window_off) == 0, "load refused");
  CHECK(respond1(12, 0x10420u, 0) == LSU_MATCH, "clean line: %s",
        mws_lsu_last_message());

  /* DECERR on line 0x41 */
  lsu_poison_set(0x41u, 2);
  CHECK(load1(12, 0x41Fu, window_off) == 0, "load refused");
  CHECK(respond1(12, 0, 1) == LSU_MATCH, "DECERR line: %s",
        mws_lsu_last_message());

  /* One store on three lines, two poisoned: two errors, logged line 0x41 */
  uint32_t store_addr[LSU_LANES] = {0x421u, 0x413u, 0x402u, 0x414u};
  uint32_t store_data[LSU_LANES] = {0xE0u, 0xE1u, 0xE2u, 0xE3u};
  CHECK(issue(1, 0, 5, 0x123456, 0xFu, 0, store_addr, store_data,
              window_off) == 0,
        "store refused");
  CHECK(lsu_model_write_errors() == 2, "write errors %d, expected 2",
        lsu_model_write_errors());
  CHECK(lsu_model_first_error(&line, &warp, &pc) == 1 && line == 0x41u &&
            warp == 5 && pc == 0x123456,
        "log line 0x%x warp %d pc 0x%x", line, warp, pc);
  CHECK(global_value(0x421u, &known) == 0xE0u, "clean line not written");
  CHECK(global_value(0x413u, &known) == 0x10413u, "failing write changed 0x413");
  CHECK(global_value(0x414u, &known) == 0x10414u, "failing write changed 0x414");
  CHECK(global_value(0x402u, &known) == 0x10402u, "failing write changed 0x402");

  /* A later failure counts but keeps the log */
  CHECK(issue(1, 0, 7, 0x777, 0x1u, 0, store_addr + 2, store_data,
              window_off) == 0,
        "store refused");
  CHECK(lsu_model_write_errors() == 3, "write errors %d, expected 3",
        lsu_model_write_errors());
  CHECK(lsu_model_first_error(&line, &warp, &pc) == 1 && line == 0x41u &&
            warp == 5,
        "log overwritten: line 0x%x warp %d", line, warp);

  /* Cleared log takes the next failure */
  lsu_model_clear_error_log();
  CHECK(lsu_model_first_error(&line, &warp, &pc) == 0, "log valid after clear");
  CHECK(issue(1, 0, 9, 0x999, 0x1u, 0, store_addr + 2, store_data,
              window_off) == 0,
        "store refused");
  CHECK(lsu_model_first_error(&line, &warp, &pc) == 1 && line == 0x40u &&
            warp == 9 && pc == 0x999,
        "log line 0x%x warp %d pc 0x%x", line, warp, pc);
  CHECK(lsu_model_write_errors() == 4, "write errors %d, expected 4",
        lsu_model_write_errors());

  /* Cleared poison: the line answers with its old words */
  lsu_poison_set(0x40u, 0);
  CHECK(load1(13, 0x402u, window_off) == 0, "load refused");
  CHECK(respond1(13, 0x10402u, 0) == LSU_MATCH, "cleared poison: %s",
        mws_lsu_last_message());

  /* Poison never applies to shared lanes, even at the same address */
  lsu_poison_set(0x2400u, 1);
  CHECK(store1(0x00024000u, 0xF0u, window_on) == 0, "store refused");
  CHECK(lsu_model_write_errors() == 4, "shared store counted a write error");
  CHECK(load1(14, 0x00024000u, window_on) == 0, "load refused");
  CHECK(respond1(14, 0xF0u, 0) == LSU_MATCH, "shared lane failed: %s",
        mws_lsu_last_message());

  /* A mixed load fails through its global lane */
  uint32_t mixed_addr[LSU_LANES] = {0x00024000u, 0x41Fu};
  CHECK(issue(0, 15, 0, 0, 0x3u, 0, mixed_addr, NULL, window_on) == 0,
        "load refused");
  CHECK(respond(15, NULL, 1) == LSU_MATCH, "mixed failing load: %s",
        mws_lsu_last_message());

  /* An unknown poison kind is reported and ignored */
  lsu_poison_set(0x42u, 3);
  CHECK(strncmp(mws_lsu_last_message(), "LSU MODEL poison kind 3", 23) == 0,
        "message '%s'", mws_lsu_last_message());
  CHECK(load1(16, 0x421u, window_off) == 0, "load refused");
  CHECK(respond1(16, 0xE0u, 0) == LSU_MATCH, "kind 3 poisoned a line: %s",
        mws_lsu_last_message());
}

/* -----------------------------------------------------------------------------
 * Reset
 * -----------------------------------------------------------------------------
 */
static void test_reset(void) {
  fresh_model(7);
  int known;

  lsu_global_set(0x600u, 0x600u);
  store1(0x00024100u, 0xA1u, window_on);
  store1(0x00024101u, 0xB1u, window_on);
  lsu_model_idle();

  /* In flight at the reset: two shared stores, a global store, two loads */
  store1(0x00024101u, 0xB2u, window_on);
  store1(0x00024102u, 0xC2u, window_on);
  store1(0x600u, 0x601u, window_on);
  CHECK(load1(13, 0x00024100u, window_on) == 0, "load refused");
  CHECK(load1(14, 0x600u, window_on) == 0, "load refused");
  lsu_model_reset();

  CHECK(lsu_model_outstanding() == 0, "outstanding %d after reset",
        lsu_model_outstanding());
  CHECK(shared_value(0x100u, &known) == 0xA1u && known,
        "settled word lost at reset");
  shared_value(0x101u, &known);
  CHECK(!known, "word stored in flight still known");
  shared_value(0x102u, &known);
  CHECK(!known, "word stored in flight still known");
  CHECK(respond1(13, 0xA1u, 0) == LSU_NOT_OUTSTANDING,
        "load from before the reset answered");
  CHECK(strcmp(mws_lsu_last_message(), "LSU MISMATCH tag 13 not outstanding") ==
            0,
        "message '%s'", mws_lsu_last_message());

  /* The tag is free again, and the unsettled word is not compared */
  uint32_t addr[LSU_LANES] = {0x00024100u, 0x00024101u};
  uint32_t data[LSU_LANES] = {0xA1u, 0x12345u};
  CHECK(issue(0, 13, 0, 0, 0x3u, 0, addr, NULL, window_on) == 0,
        "tag refused after reset");
  CHECK(respond(13, data, 0) == LSU_MATCH, "load after reset: %s",
        mws_lsu_last_message());

  /* The testbench resynchronises global words after the reset */
  lsu_global_set(0x600u, 0x601u);
  CHECK(load1(14, 0x600u, window_on) == 0, "load refused");
  CHECK(respond1(14, 0x601u, 0) == LSU_MATCH, "global after reset: %s",
        mws_lsu_last_message());

  /* A word stored after the reset is known, and lost again by a second one */
  store1(0x00024101u, 0xB3u, window_on);
  CHECK(shared_value(0x101u, &known) == 0xB3u && known, "store after reset");
  lsu_model_reset();
  shared_value(0x101u, &known);
  CHECK(!known, "second reset kept a word stored since idle");
  CHECK(shared_value(0x100u, &known) == 0xA1u && known,
        "second reset lost a settled word");
}

/* -----------------------------------------------------------------------------
 * Tags
 * -----------------------------------------------------------------------------
 */
static void test_tags(void) {
  fresh_model(8);

  lsu_global_set(0x700u, 0x70u);
  CHECK(load1(20, 0x700u, window_off) == 0, "load refused");
  lsu_global_set(0x700u, 0x71u);
  CHECK(load1(20, 0x700u, window_off) == -1, "outstanding tag taken again");
  CHECK(lsu_model_outstanding() == 1, "outstanding %d, expected 1",
        lsu_model_outstanding());

  /* Stores ignore the tag field */
  uint32_t addr[LSU_LANES] = {0x701u};
  uint32_t data[LSU_LANES] = {0x7Au};
  CHECK(issue(1, 20, 0, 0, 1u, 0, addr, data, window_off) == 0,
        "store with a busy tag refused");

  CHECK(respond1(20, 0x70u, 0) == LSU_MATCH, "refused reuse changed the load: %s",
        mws_lsu_last_message());
  CHECK(respond1(20, 0x70u, 0) == LSU_NOT_OUTSTANDING, "tag answered twice");

  /* Reused tag after its response takes the new load's words */
  CHECK(load1(20, 0x700u, window_off) == 0, "freed tag refused");
  CHECK(respond1(20, 0x71u, 0) == LSU_MATCH, "reused tag: %s",
        mws_lsu_last_message());

  /* Tags out of range */
  CHECK(load1(40, 0x700u, window_off) == -1, "tag 40 taken");
  CHECK(respond1(32, 0x71u, 0) == LSU_NOT_OUTSTANDING, "tag 32 answered");
  CHECK(respond1(-1, 0x71u, 0) == LSU_NOT_OUTSTANDING, "tag -1 answered");

  /* All 32 tags at once */
  for (int tag = 0; tag < LSU_TAGS; tag++) {
    lsu_global_set(0x800u + (uint32_t)tag, 0x8000u + (uint32_t)tag);
    load1(tag, 0x800u + (uint32_t)tag, window_off);
  }
  CHECK(lsu_model_outstanding() == LSU_TAGS, "outstanding %d, expected 32",
        lsu_model_outstanding());
  int matched = 0;
  for (int tag = LSU_TAGS - 1; tag >= 0; tag--) {
    matched += respond1(tag, 0x8000u + (uint32_t)tag, 0) == LSU_MATCH;
  }
  CHECK(matched == LSU_TAGS, "%d of 32 tags matched", matched);
  CHECK(lsu_model_outstanding() == 0, "outstanding %d, expected 0",
        lsu_model_outstanding());
}

/* -----------------------------------------------------------------------------
 * Shadow memory: a plain second model for random traffic
 * -----------------------------------------------------------------------------
 */
typedef struct {
  window_t window;
  uint32_t low[LSU_GEN_REGION_WORDS];
  uint32_t high[LSU_GEN_REGION_WORDS];
  uint32_t window_global[LSU_SMEM_WORDS];
  uint32_t shared[LSU_SMEM_WORDS];
  uint8_t  poison_low[LSU_GEN_REGION_WORDS / 16];
  uint8_t  poison_high[LSU_GEN_REGION_WORDS / 16];
  int      write_errors;
  int      log_valid;
  uint32_t log_line;
  int      log_warp;
  int      log_pc;
  int      outside;
} shadow_t;

static shadow_t shadow;

static uint64_t local_state = 0x243F6A8885A308D3ull;

static uint32_t local_random(void) {
  local_state ^= local_state << 13;
  local_state ^= local_state >> 7;
  local_state ^= local_state << 17;
  return (uint32_t)(local_state >> 16);
}

static uint32_t shadow_address(uint32_t addr, uint32_t imm) {
  int64_t offset = (int32_t)((imm & LSU_IMM_MASK) << 5) >> 5;
  return (uint32_t)(((int64_t)addr + offset) & 0xFFFFFFFFll);
}

static int shadow_shared(uint32_t address) {
  return shadow.window.enable && (address >> 13) == shadow.window.base;
}

static uint32_t *shadow_global(uint32_t address) {
  if (address - LSU_GEN_LOW_FIRST < LSU_GEN_REGION_WORDS) {
    return &shadow.low[address - LSU_GEN_LOW_FIRST];
  }
  if (address - LSU_GEN_HIGH_FIRST < LSU_GEN_REGION_WORDS) {
    return &shadow.high[address - LSU_GEN_HIGH_FIRST];
  }
  if ((address >> 13) == shadow.window.base) {
    return &shadow.window_global[address & LSU_SMEM_OFFSET];
  }
  shadow.outside++;
  return NULL;
}

static uint8_t *shadow_poison(uint32_t line) {
  uint32_t address = line << 4;
  if (address - LSU_GEN_LOW_FIRST < LSU_GEN_REGION_WORDS) {
    return &shadow.poison_low[(address - LSU_GEN_LOW_FIRST) >> 4];
  }
  if (address - LSU_GEN_HIGH_FIRST < LSU_GEN_REGION_WORDS) {
    return &shadow.poison_high[(address - LSU_GEN_HIGH_FIRST) >> 4];
  }
  return NULL;
}

static int shadow_poisoned(uint32_t line) {
  uint8_t *kind = shadow_poison(line);
  return kind && *kind;
}

static void shadow_preload(window_t window) {
  memset(&shadow, 0, sizeof shadow);
  shadow.window = window;

  for (uint32_t k = 0; k < LSU_GEN_REGION_WORDS; k++) {
    shadow.low[k]  = local_random();
    shadow.high[k] = local_random();
    lsu_global_set(LSU_GEN_LOW_FIRST + k, shadow.low[k]);
    lsu_global_set(LSU_GEN_HIGH_FIRST + k, shadow.high[k]);
  }
  for (uint32_t k = 0; k < LSU_SMEM_WORDS; k++) {
    uint32_t address = (window.base << 13) | k;
    uint32_t *word   = shadow_global(address);
    if (word == &shadow.window_global[k]) {
      *word = local_random();
      lsu_global_set(address, *word);
    }
  }

  /* Every shared word written once, row by row */
  if (window.enable) {
    for (uint32_t row = 0; row < 512; row++) {
      uint32_t addr[LSU_LANES];
      uint32_t data[LSU_LANES];
      for (uint32_t bank = 0; bank < LSU_LANES; bank++) {
        addr[bank] = (window.base << 13) | (row << 4) | bank;
        data[bank] = local_random();
        shadow.shared[(row << 4) | bank] = data[bank];
      }
      issue(1, 0, 0, 0, ALL_LANES, 0, addr, data, window);
    }
    lsu_model_idle();
  }
}

typedef struct {
  int      valid;
  uint32_t mask;
  int      error;
  uint32_t data[LSU_LANES];
} shadow_load_t;

static void shadow_apply(const mws_lsu_request_t *request,
                         shadow_load_t *load) {
  uint32_t failed_lines[LSU_LANES];
  int      num_failed = 0;

  if (load) {
    memset(load, 0, sizeof *load);
    load->valid = 1;
    load->mask  = request->mask;
  }
  for (int lane = 0; lane < LSU_LANES; lane++) {
    if (!((request->mask >> lane) & 1u)) {
      continue;
    }
    uint32_t address = shadow_address(request->addr[lane], request->imm);
    if (shadow_shared(address)) {
      uint32_t *word = &shadow.shared[address & LSU_SMEM_OFFSET];
      if (load) {
        load->data[lane] = *word;
      } else {
        *word = request->data[lane];
      }
      continue;
    }
    uint32_t *word = shadow_global(address);
    if (!word) {
      continue;
    }
    int poisoned = shadow_poisoned(address >> 4);
    if (load) {
      load->data[lane] = *word;
      load->error |= poisoned;
    } else if (!poisoned) {
      *word = request->data[lane];
    } else {
      int seen = 0;
      for (int k = 0; k < num_failed; k++) {
        seen |= failed_lines[k] == address >> 4;
      }
      if (!seen) {
        failed_lines[num_failed++] = address >> 4;
      }
    }
  }

  shadow.write_errors += num_failed;
  if (num_failed > 0 && !shadow.log_valid) {
    shadow.log_valid = 1;
    shadow.log_line  = failed_lines[0];
    shadow.log_warp  = (int)request->warp;
    shadow.log_pc    = (int)request->pc;
  }
}

/* -----------------------------------------------------------------------------
 * Random traffic with planted faults
 * -----------------------------------------------------------------------------
 */
enum {
  PLANT_NONE,
  PLANT_LANE,
  PLANT_ERROR,
  PLANT_FREE_TAG,
  PLANT_COUNT
};

typedef struct {
  int planted[PLANT_COUNT];
  int caught[PLANT_COUNT];
  int loads;
  int stores;
  int model_differs;
  int refused;
} traffic_t;

static void answer(int tag, shadow_load_t *loads, traffic_t *traffic) {
  shadow_load_t *load = &loads[tag];
  uint32_t       data[LSU_LANES];
  int            error = load->error;
  int            plant = PLANT_NONE;

  memcpy(data, load->data, sizeof data);
  uint32_t pick = local_random() % 100;
  if (pick < 12 && !error && load->mask) {
    int lane;
    do {
      lane = (int)(local_random() % LSU_LANES);
    } while (!((load->mask >> lane) & 1u));
    data[lane] ^= 1u << (local_random() % 32);
    plant = PLANT_LANE;
  } else if (pick < 24) {
    error = !error;
    plant = PLANT_ERROR;
  } else if (pick < 40) {
    /* Don't-care lanes may hold anything */
    for (int lane = 0; lane < LSU_LANES; lane++) {
      if (error || !((load->mask >> lane) & 1u)) {
        data[lane] = local_random();
      }
    }
  }

  int result = respond(tag, data, error);
  load->valid = 0;
  traffic->planted[plant]++;
  if (plant == PLANT_NONE) {
    traffic->caught[plant] += result == LSU_MATCH;
  } else if (plant == PLANT_LANE) {
    traffic->caught[plant] += result == LSU_DATA_MISMATCH;
  } else {
    traffic->caught[plant] += result == LSU_ERROR_MISMATCH;
  }
}

static int pick_tag(const shadow_load_t *loads, int want_valid) {
  int candidates[LSU_TAGS];
  int count = 0;
  for (int tag = 0; tag < LSU_TAGS; tag++) {
    if (loads[tag].valid == want_valid) {
      candidates[count++] = tag;
    }
  }
  return count ? candidates[local_random() % (uint32_t)count] : -1;
}

static void run_traffic(int profile, window_t window, int seed, int steps,
                        traffic_t *traffic) {
  fresh_model(seed);
  lsu_gen_config(profile, window.enable, (int)window.base);
  shadow_preload(window);

  uint32_t pool[LSU_GEN_POOL_MAX];
  int      pool_size = mws_lsu_gen_pool(pool);
  shadow_load_t loads[LSU_TAGS];
  memset(loads, 0, sizeof loads);

  for (int step = 0; step < steps; step++) {
    /* Poison moves between pool lines now and then */
    if (step % 97 == 0) {
      uint32_t line = pool[local_random() % (uint32_t)pool_size];
      int      kind = (int)(local_random() % 3);
      lsu_poison_set(line, kind);
      uint8_t *entry = shadow_poison(line);
      if (entry) {
        *entry = (uint8_t)kind;
      }
    }

    int busy = lsu_model_outstanding();
    if (busy > 0 && (local_random() % 100 < 35 || busy == LSU_TAGS)) {
      answer(pick_tag(loads, 1), loads, traffic);
      continue;
    }
    if (local_random() % 100 < 3) {
      int tag = pick_tag(loads, 0);
      int result = respond(tag, NULL, 0);
      traffic->planted[PLANT_FREE_TAG]++;
      traffic->caught[PLANT_FREE_TAG] +=
          result == LSU_NOT_OUTSTANDING && lsu_model_outstanding() == busy;
      continue;
    }

    int         store;
    int         mask;
    int         imm;
    int         warp;
    int         pc;
    svBitVecVal addr[LSU_LANES];
    svBitVecVal data[LSU_LANES];
    lsu_gen_next(&store, &mask, &imm, addr, data, &warp, &pc);

    mws_lsu_request_t request;
    request.store = store;
    request.mask  = (uint32_t)mask;
    request.imm   = (uint32_t)imm;
    request.warp  = (uint32_t)warp;
    request.pc    = (uint32_t)pc;
    for (int lane = 0; lane < LSU_LANES; lane++) {
      request.addr[lane] = addr[lane];
      request.data[lane] = data[lane];
    }

    if (store) {
      shadow_apply(&request, NULL);
      traffic->refused += issue(1, 0, warp, pc, request.mask, request.imm,
                                request.addr, request.data, window) != 0;
      traffic->stores++;
      continue;
    }

    int tag = pick_tag(loads, 0);
    shadow_apply(&request, &loads[tag]);
    traffic->refused += issue(0, tag, warp, pc, request.mask, request.imm,
                              request.addr, request.data, window) != 0;
    traffic->loads++;

    /* The model's expectation against the shadow before any response */
    uint32_t expected[LSU_LANES];
    uint32_t known;
    int      error;
    int      differs = !mws_lsu_expected((uint32_t)tag, expected, &known, &error);
    differs |= known != request.mask || error != loads[tag].error;
    for (int lane = 0; lane < LSU_LANES && !differs; lane++) {
      differs |= ((known >> lane) & 1u) && expected[lane] != loads[tag].data[lane];
    }
    traffic->model_differs += differs;
  }

  while (lsu_model_outstanding() > 0) {
    answer(pick_tag(loads, 1), loads, traffic);
  }

  unsigned line;
  int      warp;
  int      pc;
  int      log_valid = lsu_model_first_error(&line, &warp, &pc);
  CHECK(lsu_model_write_errors() == shadow.write_errors,
        "profile %d: write errors %d, shadow %d", profile,
        lsu_model_write_errors(), shadow.write_errors);
  CHECK(log_valid == shadow.log_valid &&
            (!log_valid || (line == shadow.log_line && warp == shadow.log_warp &&
                            pc == shadow.log_pc)),
        "profile %d: log %d line 0x%x, shadow %d line 0x%x", profile, log_valid,
        line, shadow.log_valid, shadow.log_line);
  CHECK(shadow.outside == 0, "profile %d: %d global lanes outside the regions",
        profile, shadow.outside);
}

static void test_traffic(void) {
  static const window_t windows[] = {
      {1, 0x00012u}, {0, 0x00012u}, {1, 0x00001u}, {1, 0x7FFFFu}};
  int num_windows = (int)(sizeof windows / sizeof windows[0]);
  traffic_t total;
  memset(&total, 0, sizeof total);

  for (int profile = 0; profile < LSU_PROFILE_COUNT; profile++) {
    for (int w = 0; w < num_windows; w++) {
      traffic_t traffic;
      memset(&traffic, 0, sizeof traffic);
      run_traffic(profile, windows[w], 100 + profile * 10 + w, 1500, &traffic);
      CHECK(traffic.model_differs == 0 && traffic.refused == 0,
            "profile %d window %d/0x%05x: %d loads differ from the shadow, %d "
            "requests refused",
            profile, windows[w].enable, windows[w].base, traffic.model_differs,
            traffic.refused);
      for (int k = 0; k < PLANT_COUNT; k++) {
        total.planted[k] += traffic.planted[k];
        total.caught[k] += traffic.caught[k];
      }
      total.loads += traffic.loads;
      total.stores += traffic.stores;
    }
  }

  static const char *names[PLANT_COUNT] = {"clean response", "wrong lane",
                                           "wrong error flag", "free tag"};
  for (int k = 0; k < PLANT_COUNT; k++) {
    CHECK(total.planted[k] >= 100 && total.caught[k] == total.planted[k],
          "%s: %d of %d handled", names[k], total.caught[k], total.planted[k]);
  }
  printf("traffic: %d loads, %d stores, %d clean responses accepted, planted "
         "faults caught: %d wrong lanes, %d error flags, %d free tags\n",
         total.loads, total.stores, total.caught[PLANT_NONE],
         total.caught[PLANT_LANE], total.caught[PLANT_ERROR],
         total.caught[PLANT_FREE_TAG]);
}

/* -----------------------------------------------------------------------------
 * Generator
 * -----------------------------------------------------------------------------
 */
typedef struct {
  int      store;
  uint32_t mask;
  int      lanes;
  int      shared;
  int      global;
  int      lines;
  int      worst_rows;
  int      broadcast;
  int      same_word_shared;
  int      same_word_global;
  int      wrapped;
  int      negative_imm;
  uint32_t line[LSU_LANES];
} shape_t;

static void classify(window_t window, int store, uint32_t mask, uint32_t imm,
                     const svBitVecVal *addr, shape_t *shape) {
  uint32_t address[LSU_LANES];
  int      kind[LSU_LANES];
  int      rows_in_bank[LSU_LANES] = {0};
  uint32_t rows_seen[LSU_LANES][LSU_LANES];

  memset(shape, 0, sizeof *shape);
  shape->store        = store;
  shape->mask         = mask;
  shape->negative_imm = (imm & LSU_IMM_SIGN) != 0;
  int64_t offset      = (int32_t)((imm & LSU_IMM_MASK) << 5) >> 5;

  for (int lane = 0; lane < LSU_LANES; lane++) {
    kind[lane] = 0;
    if (!((mask >> lane) & 1u)) {
      continue;
    }
    int64_t sum   = (int64_t)addr[lane] + offset;
    address[lane] = (uint32_t)(sum & 0xFFFFFFFFll);
    shape->wrapped |= sum < 0 || sum > 0xFFFFFFFFll;
    shape->lanes++;
    if (window.enable && (address[lane] >> 13) == window.base) {
      kind[lane] = 1;
      shape->shared++;
      uint32_t bank = address[lane] & 15u;
      uint32_t row  = (address[lane] >> 4) & 511u;
      int      seen = 0;
      for (int k = 0; k < rows_in_bank[bank]; k++) {
        seen |= rows_seen[bank][k] == row;
      }
      if (!seen) {
        rows_seen[bank][rows_in_bank[bank]++] = row;
      }
    } else {
      kind[lane] = 2;
      shape->global++;
      int seen = 0;
      for (int k = 0; k < shape->lines; k++) {
        seen |= shape->line[k] == address[lane] >> 4;
      }
      if (!seen) {
        shape->line[shape->lines++] = address[lane] >> 4;
      }
    }
  }

  for (int bank = 0; bank < LSU_LANES; bank++) {
    if (rows_in_bank[bank] > shape->worst_rows) {
      shape->worst_rows = rows_in_bank[bank];
    }
  }

  int first = -1;
  shape->broadcast = shape->lanes >= 2;
  for (int lane = 0; lane < LSU_LANES; lane++) {
    if (!kind[lane]) {
      continue;
    }
    if (first < 0) {
      first = lane;
    }
    shape->broadcast &= address[lane] == address[first];
    for (int other = 0; other < lane; other++) {
      if (kind[other] && address[other] == address[lane]) {
        shape->same_word_shared |= kind[lane] == 1;
        shape->same_word_global |= kind[lane] == 2;
      }
    }
  }
}

static void next_shape(window_t window, shape_t *shape) {
  int         store;
  int         mask;
  int         imm;
  int         warp;
  int         pc;
  svBitVecVal addr[LSU_LANES];
  svBitVecVal data[LSU_LANES];
  lsu_gen_next(&store, &mask, &imm, addr, data, &warp, &pc);
  classify(window, store, (uint32_t)mask, (uint32_t)imm, addr, shape);
}

static void test_generator_mix(void) {
  fresh_model(11);
  lsu_gen_config(LSU_PROFILE_MIXED, 1, 0x12);

  int zero = 0;
  int single_line = 0;
  int sixteen_lines = 0;
  int broadcast = 0;
  int mixed = 0;
  int same_shared = 0;
  int same_global = 0;
  int wrapped = 0;
  int negative = 0;
  int stores = 0;
  int ways[LSU_LANES + 1]  = {0};
  int lines[LSU_LANES + 1] = {0};
  int steps = 6000;

  for (int step = 0; step < steps; step++) {
    shape_t shape;
    next_shape(window_on, &shape);
    stores += shape.store;
    zero += shape.mask == 0;
    single_line += shape.global >= 2 && shape.lines == 1 && !shape.shared;
    sixteen_lines += shape.lines == 16;
    broadcast += shape.broadcast;
    mixed += shape.shared > 0 && shape.global > 0;
    same_shared += shape.store && shape.same_word_shared;
    same_global += shape.store && shape.same_word_global;
    wrapped += shape.wrapped;
    negative += shape.negative_imm;
    if (shape.shared) {
      ways[shape.worst_rows]++;
    }
    lines[shape.lines]++;
  }

  CHECK(zero > 0, "profile 0 made no zero mask");
  CHECK(single_line > 0, "profile 0 made no single-line access");
  CHECK(sixteen_lines > 0, "profile 0 made no 16-line access");
  CHECK(broadcast > 0, "profile 0 made no broadcast");
  CHECK(mixed > 0, "profile 0 made no mixed instruction");
  CHECK(same_shared > 0, "profile 0 made no shared store with lanes on a word");
  CHECK(same_global > 0, "profile 0 made no global store with lanes on a word");
  CHECK(wrapped > 0, "profile 0 made no lane address that wraps");
  CHECK(negative > 0, "profile 0 made no negative immediate");
  CHECK(stores > steps / 4 && stores < steps * 3 / 4, "profile 0: %d stores",
        stores);
  for (int k = 1; k <= LSU_LANES; k++) {
    CHECK(ways[k] > 0, "profile 0 made no %d-way bank conflict", k);
    CHECK(lines[k] > 0, "profile 0 made no access of %d lines", k);
  }
}

static int line_in_regions(uint32_t line) {
  uint32_t address = line << 4;
  return address - LSU_GEN_LOW_FIRST < LSU_GEN_REGION_WORDS ||
         address - LSU_GEN_HIGH_FIRST < LSU_GEN_REGION_WORDS;
}

static void test_generator_pool(void) {
  static const window_t windows[] = {{1, 0x00000u}, {1, 0x7FFFFu}, {0, 0x00000u}};
  uint32_t pool[LSU_GEN_POOL_MAX];

  for (size_t w = 0; w < sizeof windows / sizeof windows[0]; w++) {
    for (int profile = 0; profile < LSU_PROFILE_COUNT; profile++) {
      fresh_model(40 + profile);
      lsu_gen_config(profile, windows[w].enable, (int)windows[w].base);
      int size = mws_lsu_gen_pool(pool);
      int bad  = size < 1;
      for (int k = 0; k < size; k++) {
        bad += !line_in_regions(pool[k]);
        bad += windows[w].enable && (pool[k] >> 9) == windows[w].base;
        for (int j = 0; j < k; j++) {
          bad += pool[j] == pool[k];
        }
      }
      CHECK(!bad, "profile %d window %d/0x%05x: pool of %d lines misplaced",
            profile, windows[w].enable, windows[w].base, size);
    }
  }

  /* A pool of two lines: every global lane of the stream on one of them */
  fresh_model(50);
  lsu_gen_config(LSU_PROFILE_MIXED, 1, 0x12);
  mws_lsu_gen_set_pool(2);
  int size = mws_lsu_gen_pool(pool);
  CHECK(size == 2, "pool override gave %d lines", size);
  int stray = 0;
  for (int step = 0; step < 500; step++) {
    shape_t shape;
    next_shape(window_on, &shape);
    for (int k = 0; k < shape.lines; k++) {
      stray += shape.line[k] != pool[0] && shape.line[k] != pool[1];
    }
  }
  CHECK(stray == 0, "%d lines outside a pool of two", stray);
  mws_lsu_gen_set_pool(0);
}

static void test_generator_profiles(void) {
  for (int profile = 1; profile < LSU_PROFILE_COUNT; profile++) {
    fresh_model(20 + profile);
    lsu_gen_config(profile, 1, 0x12);

    int      steps = 1500;
    int      bad   = 0;
    int      stores = 0;
    int      last_store = -1;
    uint32_t lines[64];
    int      num_lines = 0;

    for (int step = 0; step < steps; step++) {
      shape_t shape;
      next_shape(window_on, &shape);
      stores += shape.store;
      if (shape.lanes == 0) {
        bad += profile != LSU_PROFILE_LOAD_HEAVY;
        continue;
      }
      switch (profile) {
        case LSU_PROFILE_SINGLE_LINE:
          bad += shape.shared != 0 || shape.lines != 1;
          break;
        case LSU_PROFILE_LINES:
          bad += shape.shared != 0 || shape.lines != shape.lanes;
          break;
        case LSU_PROFILE_NO_CONFLICT:
          bad += shape.global != 0 || shape.worst_rows != 1;
          break;
        case LSU_PROFILE_CONFLICT:
          bad += shape.global != 0 || shape.worst_rows != shape.lanes;
          break;
        case LSU_PROFILE_HAZARD:
          bad += shape.shared != 0 || shape.store == last_store;
          for (int k = 0; k < shape.lines; k++) {
            int seen = 0;
            for (int j = 0; j < num_lines; j++) {
              seen |= lines[j] == shape.line[k];
            }
            if (!seen && num_lines < 64) {
              lines[num_lines++] = shape.line[k];
            }
          }
          break;
        default:
          break;
      }
      last_store = shape.store;
    }
    CHECK(bad == 0, "profile %d: %d instructions off the profile", profile, bad);
    if (profile == LSU_PROFILE_HAZARD) {
      CHECK(num_lines <= 3, "profile 5 used %d lines", num_lines);
    }
    if (profile == LSU_PROFILE_LOAD_HEAVY) {
      CHECK(stores < steps / 4, "profile 6: %d stores of %d", stores, steps);
    }
  }
}

static uint32_t stream_hash(int seed, int config_first) {
  if (config_first) {
    lsu_gen_config(LSU_PROFILE_MIXED, 1, 0x12);
    lsu_model_init(seed);
  } else {
    lsu_model_init(seed);
    lsu_gen_config(LSU_PROFILE_MIXED, 1, 0x12);
  }
  uint32_t hash = 2166136261u;
  for (int step = 0; step < 200; step++) {
    int         store;
    int         mask;
    int         imm;
    int         warp;
    int         pc;
    svBitVecVal addr[LSU_LANES];
    svBitVecVal data[LSU_LANES];
    lsu_gen_next(&store, &mask, &imm, addr, data, &warp, &pc);
    uint32_t words[] = {(uint32_t)store, (uint32_t)mask, (uint32_t)imm,
                        (uint32_t)warp, (uint32_t)pc, addr[0], addr[15],
                        data[7], lsu_gen_rand(1000)};
    for (size_t k = 0; k < sizeof words / sizeof words[0]; k++) {
      hash = (hash ^ words[k]) * 16777619u;
    }
  }
  return hash;
}

static void test_generator_seed(void) {
  uint32_t first  = stream_hash(31, 0);
  uint32_t again  = stream_hash(31, 1);
  uint32_t other  = stream_hash(32, 0);
  CHECK(first == again, "one seed gave two streams");
  CHECK(first != other, "two seeds gave one stream");

  lsu_model_init(33);
  int in_range = 1;
  for (int k = 0; k < 10000; k++) {
    in_range &= lsu_gen_rand(1) == 0;
    in_range &= lsu_gen_rand(7) < 7;
    in_range &= lsu_gen_rand(0xFFFFFFFFu) < 0xFFFFFFFFu;
  }
  CHECK(in_range, "lsu_gen_rand left its bound");
}

/* -----------------------------------------------------------------------------
 * Main
 * -----------------------------------------------------------------------------
 */
int main(void) {
  test_address_add();
  test_window_split();
  test_same_word();
  test_order();
  test_zero_mask();
  test_poison();
  test_reset();
  test_tags();
  test_generator_mix();
  test_generator_profiles();
  test_generator_pool();
  test_generator_seed();
  test_traffic();

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
