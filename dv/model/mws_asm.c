/* =============================================================================
 * mws_asm.c
 * Assembler for directed test programs
 * =============================================================================
 *
 * Case file syntax
 *
 * One statement per line. Comments start with ';', '#' or '//'. A line may
 * begin with one or more labels ("loop:"). Numbers are decimal or 0x hex and
 * may be combined with + - * and parentheses. Symbols are labels, .equ names
 * and '.', the address of the current instruction. Instructions are placed at
 * consecutive word addresses from 0, or from the last .org.
 *
 *   [@pN | @!pN] mnemonic operands      guarded instruction (guard optional)
 *
 *   iadd r1, r2, r3        isub imul and or xor shl shr sra imin imax
 *                          fadd fsub fmul fmin fmax take the same form
 *   imad r1, r2, r3, r4    ffma: r1 = r2 * r3 + r4
 *   mov r1, r2             i2f f2i rcp rsq sin cos ex2 lg2
 *   movi r1, 1000          immediate must fit 27 bits signed
 *   iaddi r1, r2, -4
 *   s2r r1, lane           lane, warp, wg or rank
 *   isetp.lt p1, r2, r3    eq ne lt le gt ge ltu geu (fsetp the same)
 *   ld r4, [r5+16]         word address r5 + 16, also [r5-16] and [r5]
 *   st [r5+16], r6
 *   bra label              target address, assembled relative to '.'
 *   exit  bar  nop
 *
 * Directives
 *
 *   .org ADDR                          next instruction address
 *   .word VALUE                        raw 64-bit instruction word
 *   .equ NAME VALUE                    named constant
 *   .launch wg=N size=N mask=M pc=L [count=N]
 *                                      launch entries in dispatcher order
 *   .knob name=value                   environment knob (.knob.a and
 *                                      .knob.b apply to one variant only)
 *   .mem ADDR VALUE                    initial memory word; VALUE may be a
 *                                      float literal such as 1.5f
 *   .fill ADDR COUNT VALUE [STEP]      COUNT words VALUE, VALUE+STEP, ...
 *   .poison_load ADDR                  loads of this word return an error
 *   .poison_fetch PC                   the instruction pair holding PC
 *                                      returns a fetch error
 *   .include FILE                      the lines of FILE, a path relative
 *                                      to the including case file, in place
 *                                      of this line (one level only)
 */

#include "mws_model.h"

#include <ctype.h>
#include <errno.h>
#include <stdlib.h>
#include <string.h>

/* -----------------------------------------------------------------------------
 * Assembler state
 * -----------------------------------------------------------------------------
 */
#define MAX_SYMBOLS  4096
#define MAX_OPERANDS 6
#define NAME_LEN     64

typedef struct {
  char    name[NAME_LEN];
  int64_t value;
} symbol_t;

typedef struct {
  const char *origin;
  int         line;
  int         pass;
  int         variant;
  uint32_t    pc;
  int         failed;
  symbol_t   *symbols;
  int         num_symbols;
  const char *cursor;
} asm_t;

static void asm_fail(asm_t *as, const char *message, const char *detail) {
  if (as->pass == 2 || as->failed == 0) {
    mws_error("%s:%d: %s%s%s", as->origin, as->line, message,
              detail ? " " : "", detail ? detail : "");
  }
  as->failed++;
}

static symbol_t *symbol_find(asm_t *as, const char *name) {
  for (int i = 0; i < as->num_symbols; i++) {
    if (!strcmp(as->symbols[i].name, name)) {
      return &as->symbols[i];
    }
  }
  return NULL;
}

static void symbol_define(asm_t *as, const char *name, int64_t value) {
  symbol_t *symbol = symbol_find(as, name);
  if (as->pass == 2) {
    return;
  }
  if (symbol) {
    asm_fail(as, "symbol defined twice:", name);
    return;
  }
  if (as->num_symbols >= MAX_SYMBOLS) {
    asm_fail(as, "too many symbols", NULL);
    return;
  }
  snprintf(as->symbols[as->num_symbols].name, NAME_LEN, "%s", name);
  as->symbols[as->num_symbols].value = value;
  as->num_symbols++;
}

/* -----------------------------------------------------------------------------
 * Expressions
 * -----------------------------------------------------------------------------
 */
static void skip_space(asm_t *as) {
  while (*as->cursor == ' ' || *as->cursor == '\t') {
    as->cursor++;
  }
}

static int is_name_start(int c) {
  return isalpha(c) || c == '_';
}

static int is_name_char(int c) {
  return isalnum(c) || c == '_' || c == '.';
}

static int64_t parse_expr(asm_t *as);

static int64_t parse_factor(asm_t *as) {
  char name[NAME_LEN];
  int  length = 0;

  skip_space(as);
  if (*as->cursor == '-') {
    as->cursor++;
    return -parse_factor(as);
  }
  if (*as->cursor == '(') {
    as->cursor++;
    int64_t value = parse_expr(as);
    skip_space(as);
    if (*as->cursor != ')') {
      asm_fail(as, "missing ')'", NULL);
      return 0;
    }
    as->cursor++;
    return value;
  }
  if (isdigit((unsigned char)*as->cursor)) {
    char *end;
    errno = 0;
    uint64_t value = strtoull(as->cursor, &end, 0);
    if (errno || is_name_char((unsigned char)*end)) {
      asm_fail(as, "bad number near", as->cursor);
      return 0;
    }
    as->cursor = end;
    return (int64_t)value;
  }
  if (*as->cursor == '.' && !is_name_char((unsigned char)as->cursor[1])) {
    as->cursor++;
    return (int64_t)as->pc;
  }
  if (!is_name_start((unsigned char)*as->cursor)) {
    asm_fail(as, "expected a value near", *as->cursor ? as->cursor : "end");
    return 0;
  }
  while (is_name_char((unsigned char)*as->cursor) && length < NAME_LEN - 1) {
    name[length++] = *as->cursor++;
  }
  name[length] = 0;
  symbol_t *symbol = symbol_find(as, name);
  if (!symbol) {
    if (as->pass == 2) {
      asm_fail(as, "undefined symbol", name);
    }
    return 0;
  }
  return symbol->value;
}

static int64_t parse_term(asm_t *as) {
  int64_t value = parse_factor(as);
  for (;;) {
    skip_space(as);
    if (*as->cursor != '*') {
      return value;
    }
    as->cursor++;
    value *= parse_factor(as);
  }
}

static int64_t parse_expr(asm_t *as) {
  int64_t value = parse_term(as);
  for (;;) {
    skip_space(as);
    if (*as->cursor == '+') {
      as->cursor++;
      value += parse_term(as);
    } else if (*as->cursor == '-') {
      as->cursor++;
      value -= parse_term(as);
    } else {
      return value;
    }
  }
}

static int64_t eval(asm_t *as, const char *text) {
  as->cursor    = text;
  int64_t value = parse_expr(as);
  skip_space(as);
  if (*as->cursor) {
    asm_fail(as, "unexpected text", as->cursor);
  }
  return value;
}

static int looks_like_float(const char *text) {
  const char *p = text;
  if (*p == '-' || *p == '+') {
    p++;
  }
  if (p[0] == '0' && (p[1] == 'x' || p[1] == 'X')) {
    return 0;
  }
  if (!isdigit((unsigned char)*p)) {
    return 0;
  }
  return strpbrk(p, ".eE") != NULL || p[strlen(p) - 1] == 'f';
}

/* Integer expression, or a float literal stored as its bit pattern */
static uint32_t eval_word(asm_t *as, const char *text) {
  if (looks_like_float(text)) {
    char *end;
    float value = strtof(text, &end);
    if (*end == 'f') {
      end++;
    }
    if (*end) {
      asm_fail(as, "bad float literal", text);
      return 0;
    }
    return mws_float_bits(value);
  }
  return (uint32_t)eval(as, text);
}

/* -----------------------------------------------------------------------------
 * Operands
 * -----------------------------------------------------------------------------
 */
static int split_operands(char *text, char **operands) {
  int   count = 0;
  int   depth = 0;
  char *start = text;

  while (*start == ' ' || *start == '\t') {
    start++;
  }
  if (!*start) {
    return 0;
  }
  for (char *p = start;; p++) {
    if (*p == '[' || *p == '(') {
      depth++;
    } else if (*p == ']' || *p == ')') {
      depth--;
    }
    if ((*p == ',' && depth == 0) || *p == 0) {
      int at_end = *p == 0;
      char *end  = p;
      *p = 0;
      while (end > start && (end[-1] == ' ' || end[-1] == '\t')) {
        *--end = 0;
      }
      if (count == MAX_OPERANDS) {
        return -1;
      }
      operands[count++] = start;
      if (at_end) {
        break;
      }
      start = p + 1;
      while (*start == ' ' || *start == '\t') {
        start++;
      }
    }
  }
  return count;
}

static unsigned parse_register(asm_t *as, const char *text, char kind,
                               unsigned limit) {
  char *end;
  if (text[0] != kind || !isdigit((unsigned char)text[1])) {
    char message[48];
    snprintf(message, sizeof message, "expected %c register, got", kind);
    asm_fail(as, message, text);
    return 0;
  }
  unsigned long value = strtoul(text + 1, &end, 10);
  if (*end || value >= limit) {
    asm_fail(as, "bad register", text);
    return 0;
  }
  return (unsigned)value;
}

static void parse_address(asm_t *as, const char *text, unsigned *reg,
                          int64_t *offset) {
  char buffer[128];
  size_t length = strlen(text);

  *reg    = 0;
  *offset = 0;
  if (length < 3 || text[0] != '[' || text[length - 1] != ']' ||
      length >= sizeof buffer) {
    asm_fail(as, "expected [rN+offset], got", text);
    return;
  }
  memcpy(buffer, text + 1, length - 2);
  buffer[length - 2] = 0;

  char *p = buffer;
  while (*p == ' ') {
    p++;
  }
  char *sign = p;
  while (*sign && *sign != '+' && *sign != '-' && *sign != ' ') {
    sign++;
  }
  char *rest = sign;
  while (*rest == ' ') {
    rest++;
  }
  char op = *rest;
  *sign   = 0;
  *reg    = parse_register(as, p, 'r', MWS_VREGS);
  if (op == 0) {
    return;
  }
  if (op != '+' && op != '-') {
    asm_fail(as, "bad address", text);
    return;
  }
  *offset = eval(as, rest + 1);
  if (op == '-') {
    *offset = -*offset;
  }
}

static int32_t check_imm(asm_t *as, int64_t value) {
  if (value < -(1 << 26) || value >= (1 << 26)) {
    asm_fail(as, "immediate does not fit 27 bits signed", NULL);
    return 0;
  }
  return (int32_t)value;
}

/* -----------------------------------------------------------------------------
 * Mnemonics
 * -----------------------------------------------------------------------------
 */
enum {
  FORM_NONE,
  FORM_BRA,
  FORM_R2,
  FORM_R3,
  FORM_R4,
  FORM_MOVI,
  FORM_IADDI,
  FORM_S2R,
  FORM_SETP,
  FORM_LD,
  FORM_ST
};

typedef struct {
  const char *name;
  unsigned    op;
  int         form;
} mnemonic_t;

static const mnemonic_t mnemonics[] = {
    {"nop",   OP_NOP,   FORM_NONE},
    {"exit",  OP_EXIT,  FORM_NONE},
    {"bar",   OP_BAR,   FORM_NONE},
    {"bra",   OP_BRA,   FORM_BRA},
    {"iadd",  OP_IADD,  FORM_R3},
    {"isub",  OP_ISUB,  FORM_R3},
    {"imul",  OP_IMUL,  FORM_R3},
    {"imad",  OP_IMAD,  FORM_R4},
    {"and",   OP_AND,   FORM_R3},
    {"or",    OP_OR,    FORM_R3},
    {"xor",   OP_XOR,   FORM_R3},
    {"shl",   OP_SHL,   FORM_R3},
    {"shr",   OP_SHR,   FORM_R3},
    {"sra",   OP_SRA,   FORM_R3},
    {"imin",  OP_IMIN,  FORM_R3},
    {"imax",  OP_IMAX,  FORM_R3},
    {"mov",   OP_MOV,   FORM_R2},
    {"movi",  OP_MOVI,  FORM_MOVI},
    {"iaddi", OP_IADDI, FORM_IADDI},
    {"fadd",  OP_FADD,  FORM_R3},
    {"fsub",  OP_FSUB,  FORM_R3},
    {"fmul",  OP_FMUL,  FORM_R3},
    {"ffma",  OP_FFMA,  FORM_R4},
    {"fmin",  OP_FMIN,  FORM_R3},
    {"fmax",  OP_FMAX,  FORM_R3},
    {"i2f",   OP_I2F,   FORM_R2},
    {"f2i",   OP_F2I,   FORM_R2},
    {"s2r",   OP_S2R,   FORM_S2R},
    {"isetp", OP_ISETP, FORM_SETP},
    {"fsetp", OP_FSETP, FORM_SETP},
    {"rcp",   OP_RCP,   FORM_R2},
    {"rsq",   OP_RSQ,   FORM_R2},
    {"sin",   OP_SIN,   FORM_R2},
    {"cos",   OP_COS,   FORM_R2},
    {"ex2",   OP_EX2,   FORM_R2},
    {"lg2",   OP_LG2,   FORM_R2},
    {"ld",    OP_LD,    FORM_LD},
    {"st",    OP_ST,    FORM_ST},
};

static const char *const conditions[] = {"eq", "ne", "lt", "le",
                                         "gt", "ge", "ltu", "geu"};
static const char *const specials[]   = {"lane", "warp", "wg", "rank"};

/* Operand count per form, in enum order */
static const int form_operands[] = {0, 1, 2, 3, 4, 2, 3, 2, 3, 2, 2};

static void assemble_instruction(asm_t *as, char *text) {
  char     mnemonic[NAME_LEN];
  char    *operands[MAX_OPERANDS];
  unsigned guard_en   = 0;
  unsigned guard_neg  = 0;
  unsigned guard_pred = 0;
  unsigned dst        = 0;
  unsigned src[3]     = {0, 0, 0};
  int64_t  imm        = 0;
  int      length     = 0;

  if (*text == '@') {
    text++;
    guard_en = 1;
    if (*text == '!') {
      guard_neg = 1;
      text++;
    }
    char guard[8];
    int  n = 0;
    while (*text && !isspace((unsigned char)*text) && n < 7) {
      guard[n++] = *text++;
    }
    guard[n]   = 0;
    guard_pred = parse_register(as, guard, 'p', MWS_PREGS);
    while (isspace((unsigned char)*text)) {
      text++;
    }
  }

  while (*text && !isspace((unsigned char)*text) && length < NAME_LEN - 1) {
    mnemonic[length++] = (char)tolower((unsigned char)*text++);
  }
  mnemonic[length] = 0;

  char *suffix = strchr(mnemonic, '.');
  if (suffix) {
    *suffix++ = 0;
  }
  const mnemonic_t *m = NULL;
  for (size_t i = 0; i < sizeof mnemonics / sizeof mnemonics[0]; i++) {
    if (!strcmp(mnemonics[i].name, mnemonic)) {
      m = &mnemonics[i];
    }
  }
  if (!m) {
    asm_fail(as, "unknown mnemonic", mnemonic);
    return;
  }
  if ((m->form == FORM_SETP) != (suffix != NULL)) {
    asm_fail(as, "compare condition missing or misplaced on", mnemonic);
    return;
  }

  int count = split_operands(text, operands);
  if (count != form_operands[m->form]) {
    asm_fail(as, "wrong number of operands for", mnemonic);
    return;
  }
  if (as->pass == 1) {
    return;
  }

  switch (m->form) {
    case FORM_NONE:
      break;
    case FORM_BRA:
      imm = eval(as, operands[0]) - (int64_t)as->pc;
      break;
    case FORM_R4:
      src[2] = parse_register(as, operands[3], 'r', MWS_VREGS);
      /* fall through */
    case FORM_R3:
      src[1] = parse_register(as, operands[2], 'r', MWS_VREGS);
      /* fall through */
    case FORM_R2:
      dst    = parse_register(as, operands[0], 'r', MWS_VREGS);
      src[0] = parse_register(as, operands[1], 'r', MWS_VREGS);
      break;
    case FORM_MOVI:
      dst = parse_register(as, operands[0], 'r', MWS_VREGS);
      imm = eval(as, operands[1]);
      break;
    case FORM_IADDI:
      dst    = parse_register(as, operands[0], 'r', MWS_VREGS);
      src[0] = parse_register(as, operands[1], 'r', MWS_VREGS);
      imm    = eval(as, operands[2]);
      break;
    case FORM_S2R: {
      dst = parse_register(as, operands[0], 'r', MWS_VREGS);
      int found = -1;
      for (int i = 0; i < 4; i++) {
        if (!strcmp(operands[1], specials[i])) {
          found = i;
        }
      }
      if (found < 0) {
        asm_fail(as, "unknown special register", operands[1]);
      }
      imm = found < 0 ? 0 : found;
      break;
    }
    case FORM_SETP: {
      int found = -1;
      for (int i = 0; i < 8; i++) {
        if (!strcmp(suffix, conditions[i])) {
          found = i;
        }
      }
      if (found < 0) {
        asm_fail(as, "unknown compare condition", suffix);
      }
      imm    = found < 0 ? 0 : found;
      dst    = parse_register(as, operands[0], 'p', MWS_PREGS);
      src[0] = parse_register(as, operands[1], 'r', MWS_VREGS);
      src[1] = parse_register(as, operands[2], 'r', MWS_VREGS);
      break;
    }
    case FORM_LD:
      dst = parse_register(as, operands[0], 'r', MWS_VREGS);
      parse_address(as, operands[1], &src[0], &imm);
      break;
    case FORM_ST:
      parse_address(as, operands[0], &src[0], &imm);
      src[1] = parse_register(as, operands[1], 'r', MWS_VREGS);
      break;
    default:
      break;
  }

  int32_t value = check_imm(as, imm);
  if (mws_image_word(as->pc, mws_encode(m->op, guard_en, guard_neg, guard_pred,
                                        dst, src[0], src[1], src[2], value))) {
    as->failed++;
  }
}

/* -----------------------------------------------------------------------------
 * Directives
 * -----------------------------------------------------------------------------
 */
static char *next_word(char **text) {
  char *p = *text;
  while (isspace((unsigned char)*p)) {
    p++;
  }
  if (!*p) {
    *text = p;
    return NULL;
  }
  char *start = p;
  while (*p && !isspace((unsigned char)*p)) {
    p++;
  }
  if (*p) {
    *p++ = 0;
  }
  *text = p;
  return start;
}

static void directive_launch(asm_t *as, char *text) {
  int64_t wg    = -1;
  int64_t size  = -1;
  int64_t mask  = -1;
  int64_t pc    = -1;
  int64_t count = 1;
  char   *word;

  while ((word = next_word(&text)) != NULL) {
    char *value = strchr(word, '=');
    if (!value) {
      asm_fail(as, "expected key=value in .launch, got", word);
      return;
    }
    *value++ = 0;
    int64_t number = eval(as, value);
    if (!strcmp(word, "wg")) {
      wg = number;
    } else if (!strcmp(word, "size")) {
      size = number;
    } else if (!strcmp(word, "mask")) {
      mask = number;
    } else if (!strcmp(word, "pc")) {
      pc = number;
    } else if (!strcmp(word, "count")) {
      count = number;
    } else {
      asm_fail(as, "unknown .launch key", word);
      return;
    }
  }
  if (wg < 0 || size < 0 || mask < 0 || pc < 0 || count < 1) {
    asm_fail(as, ".launch needs wg, size, mask and pc", NULL);
    return;
  }
  if (wg >= MWS_WGS || size < 1 || size > MWS_MAX_WG_SIZE ||
      mask > MWS_LANE_MASK || pc > MWS_PC_MASK) {
    asm_fail(as, ".launch value out of range", NULL);
    return;
  }
  for (int64_t i = 0; i < count; i++) {
    if (mws_image_launch((int)wg, (int)size, (uint32_t)pc, (uint32_t)mask)) {
      as->failed++;
      return;
    }
  }
}

static void directive_knob(asm_t *as, char *text, int variant_only) {
  char *word = next_word(&text);
  char *value;
  if (!word || !(value = strchr(word, '=')) || next_word(&text)) {
    asm_fail(as, ".knob expects name=value", NULL);
    return;
  }
  *value++ = 0;
  if (!mws_knob_known(word)) {
    asm_fail(as, "unknown knob", word);
    return;
  }
  int64_t number = eval(as, value);
  if (variant_only < 0 || variant_only == as->variant) {
    if (mws_knob_set(word, (int)number)) {
      as->failed++;
    }
  }
}

static void directive(asm_t *as, char *name, char *text) {
  char *args[4] = {NULL, NULL, NULL, NULL};
  int   count   = 0;

  if (!strcmp(name, ".launch")) {
    if (as->pass == 2) {
      directive_launch(as, text);
    }
    return;
  }
  if (!strcmp(name, ".knob") || !strcmp(name, ".knob.a") ||
      !strcmp(name, ".knob.b")) {
    if (as->pass == 2) {
      directive_knob(as, text, name[5] ? name[6] - 'a' : -1);
    }
    return;
  }

  char *word;
  while ((word = next_word(&text)) != NULL) {
    if (count == 4) {
      asm_fail(as, "too many arguments for", name);
      return;
    }
    args[count++] = word;
  }

  if (!strcmp(name, ".org")) {
    if (count != 1) {
      asm_fail(as, ".org expects one address", NULL);
      return;
    }
    as->cursor = args[0];
    int64_t value = parse_expr(as);
    if (*as->cursor) {
      asm_fail(as, "bad .org address", args[0]);
    }
    as->pc = (uint32_t)value & MWS_PC_MASK;
    return;
  }
  if (!strcmp(name, ".equ")) {
    if (count != 2 || !is_name_start((unsigned char)args[0][0])) {
      asm_fail(as, ".equ expects a name and a value", NULL);
      return;
    }
    int64_t value = looks_like_float(args[1])
                        ? (int64_t)eval_word(as, args[1])
                        : eval(as, args[1]);
    if (as->pass == 1) {
      symbol_define(as, args[0], value);
    } else {
      symbol_find(as, args[0])->value = value;
    }
    return;
  }
  if (!strcmp(name, ".word")) {
    if (count != 1) {
      asm_fail(as, ".word expects one value", NULL);
      return;
    }
    if (as->pass == 2 && mws_image_word(as->pc, (uint64_t)eval(as, args[0]))) {
      as->failed++;
    }
    as->pc = (as->pc + 1) & MWS_PC_MASK;
    return;
  }
  if (as->pass == 1) {
    return;
  }
  if (!strcmp(name, ".mem")) {
    if (count != 2) {
      asm_fail(as, ".mem expects an address and a value", NULL);
      return;
    }
    mws_image_mem((uint32_t)eval(as, args[0]), eval_word(as, args[1]));
    return;
  }
  if (!strcmp(name, ".fill")) {
    if (count < 3) {
      asm_fail(as, ".fill expects an address, a count and a value", NULL);
      return;
    }
    uint32_t addr   = (uint32_t)eval(as, args[0]);
    int64_t  number = eval(as, args[1]);
    int      real   = looks_like_float(args[2]) ||
                 (count == 4 && looks_like_float(args[3]));
    if (number < 0 || number > (1 << 20)) {
      asm_fail(as, "bad .fill count", args[1]);
      return;
    }
    if (real) {
      float start = mws_bits_float(eval_word(as, args[2]));
      float step  = count == 4 ? mws_bits_float(eval_word(as, args[3])) : 0;
      for (int64_t i = 0; i < number; i++) {
        mws_image_mem(addr + (uint32_t)i,
                      mws_float_bits(start + step * (float)i));
      }
    } else {
      uint32_t start = eval_word(as, args[2]);
      uint32_t step  = count == 4 ? eval_word(as, args[3]) : 0;
      for (int64_t i = 0; i < number; i++) {
        mws_image_mem(addr + (uint32_t)i, start + step * (uint32_t)i);
      }
    }
    return;
  }
  if (!strcmp(name, ".poison_load")) {
    if (count != 1) {
      asm_fail(as, ".poison_load expects one address", NULL);
      return;
    }
    mws_image_poison_load((uint32_t)eval(as, args[0]));
    return;
  }
  if (!strcmp(name, ".poison_fetch")) {
    if (count != 1) {
      asm_fail(as, ".poison_fetch expects one address", NULL);
      return;
    }
    mws_image_poison_fetch((uint32_t)eval(as, args[0]));
    return;
  }
  asm_fail(as, "unknown directive", name);
}

/* -----------------------------------------------------------------------------
 * Lines and passes
 * -----------------------------------------------------------------------------
 */
static void strip_comment(char *line) {
  for (char *p = line; *p; p++) {
    if (*p == ';' || *p == '#' || (p[0] == '/' && p[1] == '/')) {
      *p = 0;
      return;
    }
  }
}

static void assemble_line(asm_t *as, char *line) {
  strip_comment(line);

  for (;;) {
    while (isspace((unsigned char)*line)) {
      line++;
    }
    char *p = line;
    while (is_name_char((unsigned char)*p)) {
      p++;
    }
    if (p == line || *p != ':' || !is_name_start((unsigned char)*line)) {
      break;
    }
    *p = 0;
    if (strlen(line) >= NAME_LEN) {
      asm_fail(as, "label too long", line);
    } else {
      symbol_define(as, line, as->pc);
    }
    line = p + 1;
  }

  char *end = line + strlen(line);
  while (end > line && isspace((unsigned char)end[-1])) {
    *--end = 0;
  }
  if (!*line) {
    return;
  }
  if (*line == '.') {
    char *rest = line;
    char *name = next_word(&rest);
    directive(as, name, rest);
    return;
  }
  assemble_instruction(as, line);
  as->pc = (as->pc + 1) & MWS_PC_MASK;
}

int mws_asm_text(const char *text, const char *origin, int variant) {
  asm_t as;
  memset(&as, 0, sizeof as);
  as.origin  = origin;
  as.variant = variant;
  as.symbols = (symbol_t *)calloc(MAX_SYMBOLS, sizeof *as.symbols);
  if (!as.symbols) {
    mws_error("out of memory");
    return 1;
  }

  size_t length = strlen(text);
  char  *copy   = (char *)malloc(length + 1);
  if (!copy) {
    free(as.symbols);
    mws_error("out of memory");
    return 1;
  }

  for (as.pass = 1; as.pass <= 2 && !as.failed; as.pass++) {
    memcpy(copy, text, length + 1);
    as.pc   = 0;
    as.line = 0;
    char *line = copy;
    while (line) {
      char *next = strchr(line, '\n');
      if (next) {
        *next++ = 0;
      }
      as.line++;
      assemble_line(&as, line);
      line = next;
    }
  }

  free(copy);
  free(as.symbols);
  return as.failed != 0;
}

static char *read_case(const char *path) {
  FILE *file = fopen(path, "rb");
  if (!file) {
    mws_error("cannot open case file %s", path);
    return NULL;
  }
  fseek(file, 0, SEEK_END);
  long size = ftell(file);
  fseek(file, 0, SEEK_SET);
  if (size < 0 || size > (16L << 20)) {
    fclose(file);
    mws_error("case file %s has a bad size", path);
    return NULL;
  }
  char *text = (char *)malloc((size_t)size + 1);
  if (!text) {
    fclose(file);
    mws_error("out of memory");
    return NULL;
  }
  size_t got = fread(text, 1, (size_t)size, file);
  fclose(file);
  text[got] = 0;
  if (strlen(text) != got) {
    free(text);
    mws_error("case file %s contains a NUL byte", path);
    return NULL;
  }
  return text;
}

// Included lines replace the .include line before assembly, so error line
// numbers past that point count the expanded text.
static char *expand_includes(const char *text, const char *path) {
  size_t capacity = strlen(text) + 1;
  size_t length   = 0;
  char  *out      = (char *)malloc(capacity);
  if (!out) {
    mws_error("out of memory");
    return NULL;
  }

  const char *slash = strrchr(path, '/');
  size_t      dir   = slash ? (size_t)(slash - path + 1) : 0;
  const char *line  = text;
  while (*line) {
    const char *end  = strchr(line, '\n');
    size_t      size = end ? (size_t)(end - line + 1) : strlen(line);
    const char *word = line;
    while (word < line + size && (*word == ' ' || *word == '\t')) {
      word++;
    }

    char       *inserted = NULL;
    const char *piece    = line;
    size_t      count    = size;
    if (!strncmp(word, ".include", 8) && (word[8] == ' ' || word[8] == '\t')) {
      const char *name = word + 8;
      while (*name == ' ' || *name == '\t') {
        name++;
      }
      size_t name_length = 0;
      while (name + name_length < line + size && !isspace((unsigned char)name[name_length]) &&
             name[name_length] != ';') {
        name_length++;
      }
      char *target = (char *)malloc(dir + name_length + 1);
      if (!target || name_length == 0) {
        free(target);
        free(out);
        mws_error("bad .include in case file %s", path);
        return NULL;
      }
      memcpy(target, path, dir);
      memcpy(target + dir, name, name_length);
      target[dir + name_length] = 0;
      inserted = read_case(target);
      free(target);
      if (!inserted) {
        free(out);
        return NULL;
      }
      if (strstr(inserted, ".include")) {
        free(inserted);
        free(out);
        mws_error("nested .include in case file %s", path);
        return NULL;
      }
      piece = inserted;
      count = strlen(inserted);
    }

    if (length + count + 1 > capacity) {
      capacity = 2 * (length + count + 1);
      char *grown = (char *)realloc(out, capacity);
      if (!grown) {
        free(inserted);
        free(out);
        mws_error("out of memory");
        return NULL;
      }
      out = grown;
    }
    memcpy(out + length, piece, count);
    length += count;
    out[length] = 0;
    free(inserted);
    line += size;
  }
  return out;
}

int mws_asm_file(const char *path, int variant) {
  char *text = read_case(path);
  if (!text) {
    return 1;
  }
  char *expanded = expand_includes(text, path);
  free(text);
  if (!expanded) {
    return 1;
  }
  int status = mws_asm_text(expanded, path, variant);
  free(expanded);
  return status;
}
