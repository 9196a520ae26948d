/* ==========================================================================
 * nwl_randprog.c : Seeded generator of random legal programs
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nwl_model.h"
#include "nwl_prog.h"

#define TYPE_COUNT      6u
#define STATS_LEN_MIN   64u
#define STATS_LEN_MAX   300u
#define CLEAN_PERCENT   90u
#define DEEP_CLEAN      97u
#define STAMP_KEY_FIRST 52u

/* ==========================================================================
 * Random numbers
 * ========================================================================== */
static uint64_t rng_state;

/* Deep programs: fewer faults and ends, short headers, every step with a
 * CONTINUE wildcard, so that most packets enter all twelve steps */
static int deep;

/* Checked programs pass the table check, so they can be committed */
static int checked;

/* Programs with room for a version stamp in every word */
static int room;

/* Programs with the header checksum enabled on some words */
static int csum;
#define CSUM_PERCENT    35u

/* Programs with a strided field and CTZ operations in some words */
static int stride;
#define STRIDE_PERCENT  45u
#define REGION_LAST_BIT 511u
#define OPND_ZERO       12u
#define OP_PASS         0u
#define OP_ADD          1u
#define OP_OR           4u
#define OP_SHL          6u
#define OP_CTZ          12u

static void rng_seed(uint64_t seed)
{
  int i;

  rng_state = seed ^ 0x6A09E667F3BCC909ull;
  if (rng_state == 0)
    rng_state = 1;
  for (i = 0; i < 8; i++) {
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
  }
}

static uint64_t rng_next(void)
{
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 0x2545F4914F6CDD1Dull;
}

static unsigned below(unsigned limit)
{
  return limit == 0 ? 0 : (unsigned)((rng_next() >> 32) % limit);
}

static unsigned between(unsigned low, unsigned high)
{
  return low + below(high - low + 1u);
}

static int chance(unsigned percent)
{
  return below(100) < percent;
}

/* ==========================================================================
 * Microcode words
 * ========================================================================== */
/* A clean word keeps its reach within the span and its size at least the
 * reach. Each other word breaks one rule, so every exception has a source. */
enum fault {
  FAULT_NONE,
  FAULT_FIELD,          /* field anywhere in the region */
  FAULT_LOOK,           /* look-ahead field anywhere in the region */
  FAULT_COPY,           /* region copy anywhere in the region */
  FAULT_SHORT,          /* C1 below the header length */
  FAULT_NO_REACH,       /* look-ahead fields only, size 0 to 5 */
  FAULT_FREE_SIZE,      /* size from an unshaped pipeline */
  FAULT_COUNT
};

struct word_plan {
  unsigned   region_off;
  unsigned   span;      /* bytes of the region that reach may use */
  unsigned   length;    /* intended header size */
  enum fault fault;
  int        bare;      /* no field enabled */
};

static void put(uint32_t *word, unsigned lsb, unsigned width, uint64_t value)
{
  nwl_bits_set(word, lsb, width, value);
}

static uint64_t get(const uint32_t *word, unsigned lsb, unsigned width)
{
  return nwl_bits_get(word, lsb, width);
}

/* Field in the header, a look-ahead field near it, or anywhere in the region */
static void make_field(uint32_t *word, unsigned k, const struct word_plan *plan)
{
  unsigned base = NWL_UC_EXT(k);
  unsigned width = chance(70) ? between(1, 16) : between(17, 32);
  unsigned look = plan->fault == FAULT_NO_REACH || chance(25);
  unsigned enable = !plan->bare && chance(85);
  int far = (plan->fault == FAULT_FIELD && !look) || (plan->fault == FAULT_LOOK && look);
  unsigned bit;

  if (!enable) {
    if (chance(50)) {
      put(word, base + NWL_EXT_LOOK, 1, below(2));
      put(word, base + NWL_EXT_BIT, 9, below(512));
      put(word, base + NWL_EXT_WIDTH, 5, below(32));
    }
    return;
  }
  if (far && chance(30)) {
    bit = between(513u - width, 511);
  } else if (far && chance(50)) {
    bit = below(512);
  } else if (!look) {
    unsigned bits = 8u * plan->span;
    if (width > bits)
      width = bits;
    bit = below(bits - width + 1u);
  } else {
    unsigned bits = 8u * (plan->span + 4u);
    bit = below(bits - width + 1u);
  }
  put(word, base + NWL_EXT_EN, 1, 1);
  put(word, base + NWL_EXT_LOOK, 1, look);
  put(word, base + NWL_EXT_BIT, 9, bit);
  put(word, base + NWL_EXT_WIDTH, 5, width - 1u);
}

/* Any legal operand and operation chain */
static void make_pipe_free(uint32_t *word, unsigned p)
{
  unsigned base = NWL_UC_PIPE(p);
  unsigned ops = below(5);
  unsigned i;

  for (i = 0; i < 5; i++)
    put(word, base + NWL_PIPE_OPND(i), 4, below(16));
  for (i = 1; i <= 4; i++)
    put(word, base + NWL_PIPE_OP(i), 4, i <= ops ? below(12) : (chance(80) ? 0 : below(12)));
}

/* Chain ending in a compare, so the result is 0 or 1 */
static void make_pipe_test(uint32_t *word, unsigned p)
{
  make_pipe_free(word, p);
  put(word, NWL_UC_PIPE(p) + NWL_PIPE_OP(4), 4, between(8, 11));
}

/* Packet bits: a field, at times combined with a second one */
static void make_pipe_select(uint32_t *word, unsigned p)
{
  static const unsigned mixes[] = { 0, 1, 4, 5, 7 };
  unsigned base = NWL_UC_PIPE(p);

  make_pipe_free(word, p);
  put(word, base + NWL_PIPE_OPND(0), 4, below(8));
  put(word, base + NWL_PIPE_OP(1), 4, mixes[below(5)]);
  put(word, base + NWL_PIPE_OPND(1), 4, below(8));
  put(word, base + NWL_PIPE_OP(2), 4, 0);
  put(word, base + NWL_PIPE_OP(3), 4, 0);
  put(word, base + NWL_PIPE_OP(4), 4, 0);
}

/* Chain ending in AND C2 and ADD C1, so the size stays near C1 */
static void make_pipe_size(uint32_t *word, unsigned p, int shaped)
{
  unsigned base = NWL_UC_PIPE(p);

  make_pipe_free(word, p);
  if (shaped) {
    put(word, base + NWL_PIPE_OPND(3), 4, 10);
    put(word, base + NWL_PIPE_OP(3), 4, 3);
    put(word, base + NWL_PIPE_OPND(4), 4, 9);
    put(word, base + NWL_PIPE_OP(4), 4, 1);
  }
}

/* Key write inside the header, anywhere in the region, or a value */
static void make_key_write(uint32_t *word, unsigned w, const struct word_plan *plan)
{
  unsigned base = NWL_UC_KW(w);

  if (!chance(60)) {
    if (chance(5)) {
      put(word, base + NWL_KW_COPY, 1, below(2));
      put(word, base + NWL_KW_SRC, 6, below(64));
      put(word, base + NWL_KW_KEY_OFF, 6, below(64));
      put(word, base + NWL_KW_COUNT, 4, below(16));
    }
    return;
  }
  put(word, base + NWL_KW_EN, 1, 1);
  put(word, base + NWL_KW_KEY_OFF, 6, below(64));
  if (plan->fault != FAULT_NO_REACH && chance(40)) {
    unsigned source;
    unsigned count;
    put(word, base + NWL_KW_COPY, 1, 1);
    if (plan->fault != FAULT_COPY || chance(50)) {
      count = between(1, plan->span < 16 ? plan->span : 16);
      source = below(plan->span - count + 1u);
    } else if (chance(40)) {
      count = between(2, 16);
      source = between(65u - count, 63);
    } else {
      count = between(1, 16);
      source = below(64);
    }
    put(word, base + NWL_KW_SRC, 6, source);
    put(word, base + NWL_KW_COUNT, 4, count - 1u);
  } else {
    unsigned source = below(15);
    unsigned count_m1 = below(4);
    if (chance(10))
      source |= below(4) << 4;
    if (chance(4))
      count_m1 |= between(1, 3) << 2;
    put(word, base + NWL_KW_SRC, 6, source);
    put(word, base + NWL_KW_COUNT, 4, count_m1);
  }
}

/* Largest reach of the word's fields and copies, none for a strided field */
static unsigned word_reach(const uint32_t *word)
{
  unsigned region_off = (unsigned)get(word, NWL_UC_REGION, 6);
  unsigned strided = get(word, NWL_UC_STRIDE, 2) != 0 ? (unsigned)get(word, NWL_UC_STRIDE_FIELD, 3)
                                                     : NWL_FIELDS;
  unsigned reach = 0;
  unsigned k;

  for (k = 0; k < NWL_FIELDS; k++) {
    unsigned base = NWL_UC_EXT(k);
    unsigned end = (unsigned)get(word, base + NWL_EXT_BIT, 9) +
                   (unsigned)get(word, base + NWL_EXT_WIDTH, 5) + 1u;
    if (k != strided && get(word, base + NWL_EXT_EN, 1) && !get(word, base + NWL_EXT_LOOK, 1) &&
        region_off + (end + 7u) / 8u > reach)
      reach = region_off + (end + 7u) / 8u;
  }
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned end = region_off + (unsigned)get(word, base + NWL_KW_SRC, 6) +
                   (unsigned)get(word, base + NWL_KW_COUNT, 4) + 1u;
    if (get(word, base + NWL_KW_EN, 1) && get(word, base + NWL_KW_COPY, 1) && end > reach)
      reach = end;
  }
  return reach;
}

static void make_word(uint32_t *word, const unsigned *types)
{
  struct word_plan plan;
  unsigned sel = below(5);
  unsigned size;
  unsigned p;
  unsigned k;
  unsigned slack;

  memset(word, 0, NWL_UC_WORDS32 * sizeof *word);
  if (chance(deep ? 1 : 3)) {
    /* Invalid word, at times with content */
    if (chance(50))
      for (k = 0; k < NWL_UC_WORDS32 - 1u; k++)
        word[k] = (uint32_t)rng_next();
    put(word, NWL_UC_VALID, 1, 0);
    put(word, NWL_UC_CSUM, 1, 0);
    put(word, NWL_UC_SEL, 3, below(5));
    put(word, NWL_UC_SIZE, 3, below(5));
    for (p = 0; p < NWL_PIPES; p++)
      make_pipe_free(word, p);
    for (k = 0; k < NWL_KEY_WRITES; k++)
      if (get(word, NWL_UC_KW(k) + NWL_KW_EN, 1) && !get(word, NWL_UC_KW(k) + NWL_KW_COPY, 1) &&
          get(word, NWL_UC_KW(k) + NWL_KW_SRC, 4) == 15)
        put(word, NWL_UC_KW(k) + NWL_KW_SRC, 4, below(15));
    return;
  }

  plan.fault = chance(deep ? DEEP_CLEAN : CLEAN_PERCENT) ? FAULT_NONE
                                                        : (enum fault)between(1, FAULT_COUNT - 1);
  plan.region_off = chance(75) ? 0 : (chance(deep ? 100 : 88) ? between(1, 4) : below(64));
  plan.span = chance(85) ? between(1, 4) : between(5, 16);
  slack = chance(85) ? below(3) : between(3, 12);
  if (plan.fault == FAULT_NO_REACH)
    plan.length = chance(60) ? 0 : below(6);
  else
    plan.length = plan.region_off + plan.span + slack;
  plan.bare = plan.fault == FAULT_NO_REACH && chance(30);

  /* Header, then fields, pipelines and key writes */
  put(word, NWL_UC_VALID, 1, 1);
  put(word, NWL_UC_TYPE, 8, types[below(TYPE_COUNT)]);
  put(word, NWL_UC_REGION, 6, plan.region_off);
  put(word, NWL_UC_MAP, 1, below(2));
  for (k = 0; k < NWL_FIELDS; k++)
    make_field(word, k, &plan);

  size = chance(30) ? 3 : (chance(40) ? 4 : below(3));
  if (plan.fault == FAULT_NO_REACH && chance(50))
    sel = 3;
  put(word, NWL_UC_SEL, 3, sel);
  put(word, NWL_UC_SIZE, 3, size);
  for (p = 0; p < NWL_PIPES; p++) {
    int sized = (size == p) || (size == 4 && p != 0);
    if (sized)
      make_pipe_size(word, p, plan.fault != FAULT_FREE_SIZE);
    else if (sel == p && chance(60))
      make_pipe_select(word, p);
    else if (p == 0 && (size == 4 || sel == 4) && chance(70))
      make_pipe_test(word, p);
    else
      make_pipe_free(word, p);
  }
  for (k = 0; k < NWL_KEY_WRITES; k++)
    make_key_write(word, k, &plan);

  /* Copy that runs past region byte 63, which reads as zero */
  if (plan.fault == FAULT_COPY) {
    unsigned count = between(2, 16);
    put(word, NWL_UC_KW(0) + NWL_KW_EN, 1, 1);
    put(word, NWL_UC_KW(0) + NWL_KW_COPY, 1, 1);
    put(word, NWL_UC_KW(0) + NWL_KW_SRC, 6, between(65u - count, 63));
    put(word, NWL_UC_KW(0) + NWL_KW_KEY_OFF, 6, below(64u - count + 1u));
    put(word, NWL_UC_KW(0) + NWL_KW_COUNT, 4, count - 1u);
  }

  /* Half of the far reads are covered by the size, so that they succeed */
  if ((plan.fault == FAULT_FIELD || plan.fault == FAULT_COPY) && chance(50) &&
      word_reach(word) > plan.length)
    plan.length = word_reach(word);

  /* Half of the unshaped sizes take {C1, C0}, which saturates the offset */
  if (plan.fault == FAULT_FREE_SIZE && chance(50)) {
    unsigned pipe = below(3);
    for (k = 1; k <= 4; k++)
      put(word, NWL_UC_PIPE(pipe) + NWL_PIPE_OP(k), 4, 0);
    put(word, NWL_UC_PIPE(pipe) + NWL_PIPE_OPND(0), 4, 11);
    put(word, NWL_UC_SIZE, 3, pipe);
    size = pipe;
  }

  /* Constants: C0 a select, C1 the size base, C2 a small mask */
  put(word, NWL_UC_CONST(0), 16, chance(50) ? below(16) : below(0x10000));
  if (plan.fault == FAULT_SHORT)
    put(word, NWL_UC_CONST(1), 16, below(plan.length + 1u));
  else if (plan.fault == FAULT_FREE_SIZE)
    put(word, NWL_UC_CONST(1), 16, between(1, 0xFFFF));
  else
    put(word, NWL_UC_CONST(1), 16, plan.length);
  if (deep)
    put(word, NWL_UC_CONST(2), 16, chance(85) ? (1u << below(3)) - 1u : below(8));
  else
    put(word, NWL_UC_CONST(2), 16, chance(85) ? (1u << below(5)) - 1u : below(0x10000));
}

/* ==========================================================================
 * Transition and port entries
 * ========================================================================== */
static void make_entry(uint32_t *entry, unsigned valid, unsigned action, uint64_t value,
                       uint64_t mask, unsigned next)
{
  memset(entry, 0, NWL_TC_WORDS32 * sizeof *entry);
  put(entry, NWL_TC_VALID, 1, valid);
  put(entry, NWL_TC_ACTION, 2, action);
  put(entry, NWL_TC_NEXT, 4, next);
  put(entry, NWL_TC_VALUE, 40, value);
  put(entry, NWL_TC_MASK, 40, mask);
}

static unsigned pick_action(void)
{
  unsigned roll = below(100);

  if (deep)
    return roll < 96 ? 0 : (roll < 98 ? 1 : 2);
  return roll < 88 ? 0 : (roll < 94 ? 1 : 2);
}

/* Select bits to compare: a few bits, low bits mostly, or every bit */
static uint64_t pick_select_mask(void)
{
  uint64_t mask = 0;
  unsigned bits;
  unsigned i;

  if (chance(10))
    return 0xFFFFFFFFull;
  bits = between(1, 4);
  for (i = 0; i < bits; i++)
    mask |= 1ull << (chance(60) ? below(8) : below(32));
  return mask;
}

static void make_step_table(struct nwl_image *image, unsigned step, const unsigned *types)
{
  unsigned count = between(6, 28);
  unsigned tail = below(deep ? 85 : 100);
  unsigned e;

  unsigned first = 0;
  unsigned index;

  /* Words without reach that select C0 are often ended by DONE, which must
   * not raise NO_PROGRESS for a size of 0 */
  for (index = 0; index < NWL_UCODE_WORDS && first < 4u; index++) {
    const uint32_t *word = image->ucode[step][index];
    if (get(word, NWL_UC_VALID, 1) && get(word, NWL_UC_SEL, 3) == 3 && word_reach(word) == 0 &&
        chance(50)) {
      make_entry(image->tcam[step][first], 1, 1,
                 (get(word, NWL_UC_TYPE, 8) << 32) | get(word, NWL_UC_CONST(0), 16),
                 0xFFFFFFFFFFull, below(16));
      first++;
    }
  }

  for (e = first; e < NWL_TCAM_ENTRIES; e++) {
    uint32_t *entry = image->tcam[step][e];
    uint64_t type_mask;
    uint64_t select_mask;
    uint64_t value;
    unsigned type = types[below(TYPE_COUNT)];
    unsigned roll;

    if (e == count) {
      /* Low-priority wildcard, or none so that misses reject */
      if (tail < 85)
        make_entry(entry, 1, 0, chance(30) ? rng_next() & 0xFFFFFFFFFFull : 0, 0, below(16));
      else if (tail < 93)
        make_entry(entry, 1, 1, 0, 0, below(16));
      continue;
    }
    if (e > count && chance(60)) {
      memset(entry, 0, NWL_TC_WORDS32 * sizeof *entry);
      continue;
    }

    roll = below(100);
    type_mask = roll < 60 ? 0xFF : (roll < 75 ? below(256) : 0);
    select_mask = pick_select_mask();
    if (select_mask == 0xFFFFFFFFull && chance(60))
      value = get(image->ucode[step][below(NWL_UCODE_WORDS)], NWL_UC_CONST(0), 16);
    else
      value = chance(50) ? below(16) : (rng_next() & 0xFFFFFFFFull);
    value |= (uint64_t)type << 32;
    if (chance(30))
      value &= (type_mask << 32) | select_mask;
    make_entry(entry, chance(deep ? 97 : 90), pick_action(), value, (type_mask << 32) | select_mask,
               below(16));
  }
}

static void make_ports(struct nwl_image *image)
{
  unsigned port;

  for (port = 0; port < NWL_PORTS; port++) {
    unsigned roll = below(100);
    unsigned offset = roll < 75 ? below(25) : (roll < 90 ? between(25, 127) : between(128, 255));
    if (deep)
      offset = below(25);
    else if (roll >= 75 && chance(25))
      offset = roll < 90 ? 127 : 128;
    uint32_t *entry = image->port[port];
    entry[0] = 0;
    put(entry, NWL_PORT_VALID, 1, chance(95));
    put(entry, NWL_PORT_INDEX, 4, below(16));
    put(entry, NWL_PORT_OFFSET, 8, offset);
  }
}

static void make_program(struct nwl_image *image)
{
  unsigned types[TYPE_COUNT];
  unsigned step;
  unsigned index;
  unsigned t;

  memset(image, 0, sizeof *image);
  for (t = 0; t < TYPE_COUNT; t++)
    types[t] = t == 0 && chance(20) ? 0 : below(256);
  for (step = 0; step < NWL_STEPS; step++) {
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      make_word(image->ucode[step][index], types);
    make_step_table(image, step, types);
  }
  make_ports(image);
}

/* Sets csum_en on some valid words, after the rest of the program is drawn,
 * so that the other words of a seed are those drawn without the option. */
static void add_csum(struct nwl_image *image)
{
  unsigned step;
  unsigned index;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      if (get(image->ucode[step][index], NWL_UC_VALID, 1) && chance(CSUM_PERCENT))
        put(image->ucode[step][index], NWL_UC_CSUM, 1, 1);
}

/* Last region bit gathered by a strided field of stride code s */
static unsigned stride_last_bit(unsigned bit, unsigned width, unsigned code)
{
  return bit + (8u << code) * (width - 1u);
}

/* Pipeline p counts with CTZ, so its result is 0 to 32 or a shift of it.
 * A count pipeline ORs in C0 as a cap on the count, a shift pipeline shifts
 * the field left by C2 first, so that counts of 15 to 32 and operands with
 * bit 31 set are common, and a zero pipeline mostly counts zero operands. */
static void make_pipe_ctz(uint32_t *word, unsigned p, unsigned field)
{
  unsigned base = NWL_UC_PIPE(p);
  unsigned other = below(8);
  unsigned i;

  for (i = 0; i < 5; i++)
    put(word, base + NWL_PIPE_OPND(i), 4, OPND_ZERO);
  for (i = 1; i <= 4; i++)
    put(word, base + NWL_PIPE_OP(i), 4, OP_PASS);
  put(word, base + NWL_PIPE_OPND(0), 4, chance(80) ? field : other);

  switch (below(3)) {
  case 0:
    if (get(word, NWL_UC_SEL, 3) != 3)
      put(word, NWL_UC_CONST(0), 16, chance(70) ? 1u << below(16) : 0);
    put(word, base + NWL_PIPE_OP(1), 4, OP_OR);
    put(word, base + NWL_PIPE_OPND(1), 4, 8);
    put(word, base + NWL_PIPE_OP(2), 4, OP_CTZ);
    put(word, base + NWL_PIPE_OPND(2), 4, chance(50) ? OPND_ZERO : other);
    if (chance(50)) {
      put(word, base + NWL_PIPE_OP(3), 4, OP_ADD);
      put(word, base + NWL_PIPE_OPND(3), 4, 9);
    }
    if (chance(50)) {
      put(word, base + NWL_PIPE_OP(4), 4, OP_SHL);
      put(word, base + NWL_PIPE_OPND(4), 4, 10);
      put(word, NWL_UC_CONST(2), 16, below(4));
    }
    break;
  case 1:
    put(word, NWL_UC_CONST(2), 16, chance(40) ? 31u : below(32));
    put(word, base + NWL_PIPE_OP(1), 4, OP_SHL);
    put(word, base + NWL_PIPE_OPND(1), 4, 10);
    put(word, base + NWL_PIPE_OP(2), 4, OP_CTZ);
    put(word, base + NWL_PIPE_OPND(2), 4, chance(60) ? OPND_ZERO : below(16));
    if (chance(30)) {
      put(word, base + NWL_PIPE_OP(3), 4, below(12));
      put(word, base + NWL_PIPE_OPND(3), 4, below(16));
    }
    break;
  default:
    if (chance(50))
      put(word, base + NWL_PIPE_OPND(0), 4, OPND_ZERO);
    put(word, base + NWL_PIPE_OP(1), 4, OP_CTZ);
    put(word, base + NWL_PIPE_OPND(1), 4, chance(60) ? OPND_ZERO : below(16));
    if (chance(30)) {
      put(word, base + NWL_PIPE_OP(2), 4, OP_CTZ);
      put(word, base + NWL_PIPE_OPND(2), 4, chance(50) ? OPND_ZERO : below(16));
    }
    break;
  }
}

/* Makes field k of some valid words strided, after the rest of the program
 * is drawn, so that the other words of a seed are those drawn without the
 * option. Every drawn field passes rule STRIDE: a stride of S bytes takes
 * up to 512 / 8S elements, and the last gathered bit is often region bit
 * 511. A word whose size is a CTZ count has no reach in half of the cases,
 * so that a count of zero raises NO_PROGRESS rather than MALFORMED. */
static void add_stride(struct nwl_image *image)
{
  unsigned step;
  unsigned index;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      uint32_t *word = image->ucode[step][index];
      unsigned field = below(NWL_FIELDS);
      unsigned code = between(1, 3);
      unsigned widest = code == 1 ? 32u : code == 2 ? 16u : 8u;
      unsigned width = chance(25) ? widest : between(1, widest);
      unsigned low = stride_last_bit(0, width, code);
      unsigned roll = below(100);
      unsigned last;
      unsigned k;

      if (!get(word, NWL_UC_VALID, 1) || !chance(STRIDE_PERCENT))
        continue;
      if (roll < 35 || low == REGION_LAST_BIT)
        last = REGION_LAST_BIT;
      else if (roll < 70)
        last = between(low > 480u ? low : 480u, REGION_LAST_BIT - 1u);
      else
        last = between(low, REGION_LAST_BIT);
      put(word, NWL_UC_STRIDE, 2, code);
      put(word, NWL_UC_STRIDE_FIELD, 3, field);
      put(word, NWL_UC_EXT(field), 16, 0);
      put(word, NWL_UC_EXT(field) + NWL_EXT_EN, 1, 1);
      put(word, NWL_UC_EXT(field) + NWL_EXT_LOOK, 1, below(2));
      put(word, NWL_UC_EXT(field) + NWL_EXT_BIT, 9, last - low);
      put(word, NWL_UC_EXT(field) + NWL_EXT_WIDTH, 5, width - 1u);

      if (chance(70)) {
        unsigned pipe = below(NWL_PIPES);
        make_pipe_ctz(word, pipe, field);
        if (chance(45)) {
          put(word, NWL_UC_SIZE, 3, pipe);
          if (chance(50)) {
            for (k = 0; k < NWL_FIELDS; k++)
              if (get(word, NWL_UC_EXT(k) + NWL_EXT_EN, 1))
                put(word, NWL_UC_EXT(k) + NWL_EXT_LOOK, 1, 1);
            for (k = 0; k < NWL_KEY_WRITES; k++)
              if (get(word, NWL_UC_KW(k) + NWL_KW_COPY, 1))
                put(word, NWL_UC_KW(k), 18, 0);
          }
        } else if (chance(30)) {
          put(word, NWL_UC_SEL, 3, pipe);
        }
      }
    }
}

/* ==========================================================================
 * Legality
 * ========================================================================== */
static int check_word(const uint32_t *word, unsigned step, unsigned index)
{
  unsigned k;
  unsigned i;

  unsigned code = (unsigned)get(word, NWL_UC_STRIDE, 2);
  unsigned field = (unsigned)get(word, NWL_UC_STRIDE_FIELD, 3);

  if ((get(word, NWL_UC_CSUM, 1) && !csum) || get(word, NWL_UC_SEL, 3) > 4 ||
      get(word, NWL_UC_SIZE, 3) > 4)
    goto illegal;
  if (code == 0 && field != 0)
    goto illegal;
  if (code != 0 && get(word, NWL_UC_VALID, 1) &&
      (!stride || !get(word, NWL_UC_EXT(field) + NWL_EXT_EN, 1) ||
       stride_last_bit((unsigned)get(word, NWL_UC_EXT(field) + NWL_EXT_BIT, 9),
                       (unsigned)get(word, NWL_UC_EXT(field) + NWL_EXT_WIDTH, 5) + 1u, code) >
         REGION_LAST_BIT))
    goto illegal;
  for (k = 0; k < NWL_PIPES; k++)
    for (i = 1; i <= 4; i++)
      if (get(word, NWL_UC_PIPE(k) + NWL_PIPE_OP(i), 4) > (stride ? OP_CTZ : 11u))
        goto illegal;
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    if (get(word, base + NWL_KW_EN, 1) && !get(word, base + NWL_KW_COPY, 1) &&
        get(word, base + NWL_KW_SRC, 4) == 15)
      goto illegal;
  }
  return 0;

illegal:
  fprintf(stderr, "nwl_randprog: illegal word at step %u index %u\n", step, index);
  return 1;
}

static int check_program(const struct nwl_image *image)
{
  unsigned step;
  unsigned i;
  int errors = 0;

  for (step = 0; step < NWL_STEPS; step++) {
    for (i = 0; i < NWL_UCODE_WORDS; i++)
      errors += check_word(image->ucode[step][i], step, i);
    for (i = 0; i < NWL_TCAM_ENTRIES; i++) {
      if (get(image->tcam[step][i], NWL_TC_ACTION, 2) > 2) {
        fprintf(stderr, "nwl_randprog: illegal action at step %u entry %u\n", step, i);
        errors++;
      }
    }
  }
  return errors;
}

/* ==========================================================================
 * Table check rules
 * ========================================================================== */
/* Key bytes written by key write k, 0 when it is disabled. A value write
 * takes only the low two bits of its count. */
static unsigned key_write_bytes(const uint32_t *word, unsigned k)
{
  unsigned base = NWL_UC_KW(k);
  unsigned count = (unsigned)get(word, base + NWL_KW_COUNT, 4);

  if (!get(word, base + NWL_KW_EN, 1))
    return 0;
  return (get(word, base + NWL_KW_COPY, 1) ? count : count & 3u) + 1u;
}

/* Clamps every enabled field, copy and key write into its range and drops
 * the ignored upper source bits of value writes. */
static void clamp_word(uint32_t *word)
{
  unsigned k;

  for (k = 0; k < NWL_FIELDS; k++) {
    unsigned base = NWL_UC_EXT(k);
    unsigned width = (unsigned)get(word, base + NWL_EXT_WIDTH, 5) + 1u;

    if (get(word, base + NWL_EXT_EN, 1) && get(word, base + NWL_EXT_BIT, 9) + width > 512u)
      put(word, base + NWL_EXT_BIT, 9, 512u - width);
  }
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned copy = (unsigned)get(word, base + NWL_KW_COPY, 1);
    unsigned bytes = key_write_bytes(word, k);

    if (bytes == 0)
      continue;
    if (copy && get(word, base + NWL_KW_SRC, 6) + bytes > 64u)
      put(word, base + NWL_KW_SRC, 6, 64u - bytes);
    if (!copy)
      put(word, base + NWL_KW_SRC, 6, get(word, base + NWL_KW_SRC, 4));
    if (get(word, base + NWL_KW_KEY_OFF, 6) + bytes > 64u)
      put(word, base + NWL_KW_KEY_OFF, 6, 64u - bytes);
  }
}

static uint16_t next_set(const struct nwl_image *image, unsigned step, uint16_t set)
{
  uint16_t next = 0;
  unsigned entry;
  unsigned index;

  for (entry = 0; entry < NWL_TCAM_ENTRIES; entry++) {
    const uint32_t *tran = image->tcam[step][entry];
    uint64_t type_value = get(tran, NWL_TC_VALUE + 32u, 8);
    uint64_t type_mask = get(tran, NWL_TC_MASK + 32u, 8);

    if (!get(tran, NWL_TC_VALID, 1) || get(tran, NWL_TC_ACTION, 2) != 0)
      continue;
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      const uint32_t *word = image->ucode[step][index];
      if ((set >> index & 1u) && get(word, NWL_UC_VALID, 1) &&
          ((get(word, NWL_UC_TYPE, 8) ^ type_value) & type_mask) == 0) {
        next |= (uint16_t)(1u << get(tran, NWL_TC_NEXT, 4));
        break;
      }
    }
  }
  return next;
}

/* Every valid word is clamped, and every reachable invalid word is made
 * valid with its content, step by step, because a word made valid can pass
 * its type on to the next step. */
static void make_checked(struct nwl_image *image)
{
  uint16_t set = 0;
  unsigned step;
  unsigned index;

  for (index = 0; index < NWL_PORTS; index++)
    if (get(image->port[index], NWL_PORT_VALID, 1))
      set |= (uint16_t)(1u << get(image->port[index], NWL_PORT_INDEX, 4));
  for (step = 0; step < NWL_STEPS; step++) {
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      uint32_t *word = image->ucode[step][index];
      if (set >> index & 1u)
        put(word, NWL_UC_VALID, 1, 1);
      if (get(word, NWL_UC_VALID, 1))
        clamp_word(word);
    }
    if (step + 1u < NWL_STEPS)
      set = next_set(image, step, set);
  }
}

/* Key write 3 is left disabled, C2 is read nowhere, and the key bytes from
 * STAMP_KEY_FIRST on are written by no key write. */
static void make_room(struct nwl_image *image)
{
  unsigned step;
  unsigned index;
  unsigned k;
  unsigned i;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      uint32_t *word = image->ucode[step][index];

      put(word, NWL_UC_KW(NWL_KEY_WRITES - 1u), 18, 0);
      for (k = 0; k < NWL_PIPES; k++)
        for (i = 0; i < 5; i++)
          if (get(word, NWL_UC_PIPE(k) + NWL_PIPE_OPND(i), 4) == 10)
            put(word, NWL_UC_PIPE(k) + NWL_PIPE_OPND(i), 4, 12);
      for (k = 0; k < NWL_KEY_WRITES; k++) {
        unsigned base = NWL_UC_KW(k);
        unsigned copy = (unsigned)get(word, base + NWL_KW_COPY, 1);
        unsigned bytes = key_write_bytes(word, k);

        if (bytes == 0)
          continue;
        if (!copy && get(word, base + NWL_KW_SRC, 4) == 13)
          put(word, base + NWL_KW_SRC, 4, 11);
        if (get(word, base + NWL_KW_KEY_OFF, 6) + bytes > STAMP_KEY_FIRST)
          put(word, base + NWL_KW_KEY_OFF, 6, STAMP_KEY_FIRST - bytes);
      }
    }
}

/* ==========================================================================
 * Program text
 * ========================================================================== */
/* Disabled key writes with content and value writes of more than four bytes
 * have no text form, so such words are written raw. */
static int needs_raw(const uint32_t *word)
{
  unsigned k;

  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    if (!get(word, base + NWL_KW_EN, 1) && get(word, base + 1u, 17) != 0)
      return 1;
    if (get(word, base + NWL_KW_EN, 1) && !get(word, base + NWL_KW_COPY, 1) &&
        get(word, base + NWL_KW_COUNT, 4) > 3)
      return 1;
  }
  return 0;
}

static void write_raw(FILE *out, const uint32_t *words, unsigned count)
{
  int i;

  fprintf(out, "0x");
  for (i = (int)count - 1; i >= 0; i--)
    fprintf(out, "%08x%s", (unsigned)words[i], i > 0 ? "_" : "");
}

static void write_word(FILE *out, const uint32_t *word, unsigned step, unsigned index)
{
  unsigned k;
  unsigned i;

  if (needs_raw(word)) {
    fprintf(out, "raw word %u %u ", step, index);
    write_raw(out, word, NWL_UC_WORDS32);
    fprintf(out, "\n");
    return;
  }
  fprintf(out, "word %u %u valid %u type 0x%02x region %u map %u sel %s size %s", step, index,
          (unsigned)get(word, NWL_UC_VALID, 1), (unsigned)get(word, NWL_UC_TYPE, 8),
          (unsigned)get(word, NWL_UC_REGION, 6), (unsigned)get(word, NWL_UC_MAP, 1),
          nwl_result_names[get(word, NWL_UC_SEL, 3)], nwl_result_names[get(word, NWL_UC_SIZE, 3)]);
  if (get(word, NWL_UC_CSUM, 1))
    fprintf(out, " csum 1");
  fprintf(out, " c0 0x%04x c1 %u c2 0x%04x\n", (unsigned)get(word, NWL_UC_CONST(0), 16),
          (unsigned)get(word, NWL_UC_CONST(1), 16), (unsigned)get(word, NWL_UC_CONST(2), 16));

  for (k = 0; k < NWL_FIELDS; k++) {
    unsigned base = NWL_UC_EXT(k);
    if (get(word, base, 16) == 0)
      continue;
    fprintf(out, "  field %u bit %u width %u look %u en %u", k,
            (unsigned)get(word, base + NWL_EXT_BIT, 9),
            (unsigned)get(word, base + NWL_EXT_WIDTH, 5) + 1u,
            (unsigned)get(word, base + NWL_EXT_LOOK, 1), (unsigned)get(word, base + NWL_EXT_EN, 1));
    if (get(word, NWL_UC_STRIDE, 2) != 0 && get(word, NWL_UC_STRIDE_FIELD, 3) == k)
      fprintf(out, " stride %u", 1u << get(word, NWL_UC_STRIDE, 2));
    fprintf(out, "\n");
  }
  for (k = 0; k < NWL_PIPES; k++) {
    unsigned base = NWL_UC_PIPE(k);
    fprintf(out, "  pipe %u %s", k, nwl_operand_names[get(word, base + NWL_PIPE_OPND(0), 4)]);
    for (i = 1; i <= 4; i++)
      fprintf(out, " %s %s", nwl_operation_names[get(word, base + NWL_PIPE_OP(i), 4)],
              nwl_operand_names[get(word, base + NWL_PIPE_OPND(i), 4)]);
    fprintf(out, "\n");
  }
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned source = (unsigned)get(word, base + NWL_KW_SRC, 6);
    if (!get(word, base + NWL_KW_EN, 1))
      continue;
    if (get(word, base + NWL_KW_COPY, 1))
      fprintf(out, "  key %u copy %u", k, source);
    else if (source < 15)
      fprintf(out, "  key %u value %s", k, nwl_value_names[source]);
    else
      fprintf(out, "  key %u value %u", k, source);
    fprintf(out, " at %u bytes %u\n", (unsigned)get(word, base + NWL_KW_KEY_OFF, 6),
            (unsigned)get(word, base + NWL_KW_COUNT, 4) + 1u);
  }
}

static void write_program(FILE *out, const struct nwl_image *image, unsigned long seed)
{
  unsigned step;
  unsigned i;

  fprintf(out, "# Generated by nwl_randprog, seed %lu%s%s%s%s%s\n\n", seed, deep ? ", deep" : "",
          checked ? ", checked" : "", room ? ", stamp room" : "", csum ? ", checksums" : "",
          stride ? ", strided fields" : "");
  for (i = 0; i < NWL_PORTS; i++)
    fprintf(out, "port %u index %u offset %u valid %u\n", i,
            (unsigned)get(image->port[i], NWL_PORT_INDEX, 4),
            (unsigned)get(image->port[i], NWL_PORT_OFFSET, 8),
            (unsigned)get(image->port[i], NWL_PORT_VALID, 1));

  for (step = 0; step < NWL_STEPS; step++) {
    fprintf(out, "\n# Step %u\n", step);
    for (i = 0; i < NWL_UCODE_WORDS; i++)
      write_word(out, image->ucode[step][i], step, i);
    for (i = 0; i < NWL_TCAM_ENTRIES; i++) {
      const uint32_t *entry = image->tcam[step][i];
      uint64_t value = get(entry, NWL_TC_VALUE, 40);
      uint64_t mask = get(entry, NWL_TC_MASK, 40);
      if (entry[0] == 0 && entry[1] == 0 && entry[2] == 0)
        continue;
      fprintf(out, "tran %u %u action %s valid %u type 0x%02x tmask 0x%02x", step, i,
              nwl_action_names[get(entry, NWL_TC_ACTION, 2)], (unsigned)get(entry, NWL_TC_VALID, 1),
              (unsigned)(value >> 32), (unsigned)(mask >> 32));
      fprintf(out, " select 0x%08x smask 0x%08x next %u\n", (unsigned)(value & 0xFFFFFFFFu),
              (unsigned)(mask & 0xFFFFFFFFu), (unsigned)get(entry, NWL_TC_NEXT, 4));
    }
  }
}

/* ==========================================================================
 * Statistics on random packets
 * ========================================================================== */
/* Size source of the word is a pipeline with a CTZ operation */
static int ctz_size(const uint32_t *word)
{
  unsigned size = (unsigned)get(word, NWL_UC_SIZE, 3);
  unsigned i;

  for (i = 1; size < NWL_PIPES && i <= 4; i++)
    if (get(word, NWL_UC_PIPE(size) + NWL_PIPE_OP(i), 4) == OP_CTZ)
      return 1;
  return 0;
}

/* Reachable words by stride code, those whose last gathered bit is 511 and
 * those whose size is a CTZ pipeline, then the CTZ operations of the parses */
static void stride_stats(const struct nwl_image *image, unsigned long no_progress)
{
  unsigned long codes[4] = { 0 };
  unsigned long last = 0;
  unsigned long counted = 0;
  unsigned long free_counts = 0;
  uint16_t set = 0;
  unsigned step;
  unsigned index;

  for (index = 0; index < NWL_PORTS; index++)
    if (get(image->port[index], NWL_PORT_VALID, 1))
      set |= (uint16_t)(1u << get(image->port[index], NWL_PORT_INDEX, 4));
  for (step = 0; step < NWL_STEPS; step++) {
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      const uint32_t *word = image->ucode[step][index];
      unsigned code = (unsigned)get(word, NWL_UC_STRIDE, 2);
      unsigned base = NWL_UC_EXT(get(word, NWL_UC_STRIDE_FIELD, 3));

      if (!(set >> index & 1u) || !get(word, NWL_UC_VALID, 1))
        continue;
      codes[code]++;
      if (code != 0 && stride_last_bit((unsigned)get(word, base + NWL_EXT_BIT, 9),
                                       (unsigned)get(word, base + NWL_EXT_WIDTH, 5) + 1u,
                                       code) == REGION_LAST_BIT)
        last++;
      if (ctz_size(word)) {
        counted++;
        free_counts += word_reach(word) == 0;
      }
    }
    if (step + 1u < NWL_STEPS)
      set = next_set(image, step, set);
  }
  fprintf(stderr, "strides: 2:%lu 4:%lu 8:%lu last_511:%lu ctz_size:%lu ctz_size_no_reach:%lu\n",
          codes[1], codes[2], codes[3], last, counted, free_counts);
  fprintf(stderr, "ctz: zero:%lu bit31:%lu 0:%lu 1-14:%lu 15-31:%lu 32:%lu no_progress:%lu\n",
          nwl_model_ctz.zero, nwl_model_ctz.bit31, nwl_model_ctz.results[0],
          nwl_model_ctz.results[1], nwl_model_ctz.results[2], nwl_model_ctz.results[3],
          no_progress);
}

static void run_stats(const struct nwl_image *image, unsigned packets)
{
  static struct nwl_image mapped;
  unsigned long kinds[16] = { 0 };
  unsigned long depths[NWL_STEPS + 1] = { 0 };
  unsigned long ctz_no_progress = 0;
  unsigned step;
  unsigned i;
  unsigned n;

  /* Every word records its header, so map_count counts the steps passed */
  mapped = *image;
  for (step = 0; step < NWL_STEPS; step++)
    for (i = 0; i < NWL_UCODE_WORDS; i++)
      nwl_bits_set(mapped.ucode[step][i], NWL_UC_MAP, 1, 1);

  for (n = 0; n < packets; n++) {
    struct nwl_packet packet;
    struct nwl_outcome outcome;
    unsigned len = between(STATS_LEN_MIN, STATS_LEN_MAX);
    unsigned depth;

    for (i = 0; i < NWL_WIN_BYTES; i++)
      packet.window[i] = i < len ? (uint8_t)rng_next() : 0;
    packet.win_len = len < NWL_WIN_BYTES ? len : NWL_WIN_BYTES;
    packet.long_pkt = len > NWL_WIN_BYTES;
    packet.port = below(NWL_PORTS);
    packet.prog_ok = 1;
    packet.rx_error = 0;
    nwl_model_run(&mapped, &packet, &outcome);
    depth = outcome.exc_kind == NWL_EXC_NONE ? outcome.map_count
            : outcome.exc_step == NWL_STEP_NONE ? 0 : outcome.exc_step + 1u;
    kinds[outcome.exc_kind & 15u]++;
    depths[depth]++;
    if (outcome.exc_kind == NWL_EXC_NO_PROGRESS &&
        ctz_size(image->ucode[outcome.exc_step][outcome.read_index[outcome.exc_step]]))
      ctz_no_progress++;
  }
  fprintf(stderr, "exceptions:");
  for (i = 0; i < 16; i++)
    if (kinds[i] != 0)
      fprintf(stderr, " %s %lu", nwl_exc_name(i), kinds[i]);
  fprintf(stderr, "\ndepths:");
  for (i = 0; i <= NWL_STEPS; i++)
    fprintf(stderr, " %u:%lu", i, depths[i]);
  fprintf(stderr, "\n");
  if (stride)
    stride_stats(image, ctz_no_progress);
}

/* ==========================================================================
 * Main
 * ========================================================================== */
int main(int argc, char **argv)
{
  static struct nwl_image image;
  static struct nwl_image check;
  unsigned long seed;
  char *text;
  FILE *out;

  while (argc > 1 && strncmp(argv[1], "--", 2) == 0) {
    if (strcmp(argv[1], "--deep") == 0)
      deep = 1;
    else if (strcmp(argv[1], "--checked") == 0)
      checked = 1;
    else if (strcmp(argv[1], "--room") == 0)
      room = 1;
    else if (strcmp(argv[1], "--csum") == 0)
      csum = 1;
    else if (strcmp(argv[1], "--stride") == 0)
      stride = 1;
    else
      argc = 0;
    argv++;
    argc--;
  }
  if (argc < 3 || argc > 4) {
    fprintf(stderr,
            "usage: nwl_randprog [--deep] [--checked] [--room] [--csum] [--stride] SEED OUT.nwl "
            "[PACKETS]\n");
    return 2;
  }
  seed = strtoul(argv[1], NULL, 0);
  rng_seed(seed);
  make_program(&image);
  if (csum)
    add_csum(&image);
  if (stride)
    add_stride(&image);
  if (room)
    make_room(&image);
  if (checked)
    make_checked(&image);
  if (check_program(&image) != 0)
    return 1;

  out = fopen(argv[2], "w");
  if (out == NULL) {
    perror(argv[2]);
    return 1;
  }
  write_program(out, &image, seed);
  if (fclose(out) != 0) {
    perror(argv[2]);
    return 1;
  }

  /* The text must read back to the same image */
  text = nwl_file_text(argv[2]);
  if (text == NULL || nwl_prog_parse(text, argv[2], &check) != 0) {
    free(text);
    fprintf(stderr, "nwl_randprog: %s does not read back\n", argv[2]);
    return 1;
  }
  free(text);
  if (memcmp(&image, &check, sizeof image) != 0) {
    fprintf(stderr, "nwl_randprog: %s reads back to a different image\n", argv[2]);
    return 1;
  }

  if (argc == 4)
    run_stats(&image, (unsigned)strtoul(argv[3], NULL, 0));
  return 0;
}
