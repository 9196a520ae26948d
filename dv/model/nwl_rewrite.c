/* ==========================================================================
 * nwl_rewrite.c : Version stamps and random rewrites of a bank image
 * ========================================================================== */
#include "nwl_rewrite.h"

#include <string.h>

#include "nwl_model.h"

#define KEY_BYTES        64u
#define REGION_BITS      512u
#define REGION_BYTES     64u
#define SOURCE_CONST     3u
#define SOURCE_ITE       4u
#define VALUE_SRC_C0     11u
#define VALUE_SRC_C01    14u
#define OPERAND_C0       8u
#define OPERAND_C01      11u
#define TRIM_ROUNDS      64u
#define ATTEMPTS         400u
#define OPERATION_MAX    12u
#define LAST_STEP        (NWL_STEPS - 1u)

/* ==========================================================================
 * Word helpers
 * ========================================================================== */
static unsigned get(const uint32_t *word, unsigned lsb, unsigned width)
{
  return (unsigned)nwl_bits_get(word, lsb, width);
}

static void set(uint32_t *word, unsigned lsb, unsigned width, unsigned value)
{
  nwl_bits_set(word, lsb, width, value);
}

static int word_valid(const uint32_t *word)
{
  return get(word, NWL_UC_VALID, 1) != 0;
}

static int write_enabled(const uint32_t *word, unsigned slot)
{
  return get(word, NWL_UC_KW(slot) + NWL_KW_EN, 1) != 0;
}

static int write_is_copy(const uint32_t *word, unsigned slot)
{
  return get(word, NWL_UC_KW(slot) + NWL_KW_COPY, 1) != 0;
}

static unsigned write_bytes(const uint32_t *word, unsigned slot)
{
  unsigned count = get(word, NWL_UC_KW(slot) + NWL_KW_COUNT, 4);

  return (write_is_copy(word, slot) ? count : count & 3u) + 1u;
}

static uint64_t write_mask(const uint32_t *word, unsigned slot)
{
  unsigned key_off = get(word, NWL_UC_KW(slot) + NWL_KW_KEY_OFF, 6);
  unsigned end = key_off + write_bytes(word, slot);
  uint64_t mask = 0;
  unsigned b;

  if (!write_enabled(word, slot))
    return 0;
  for (b = key_off; b < end && b < KEY_BYTES; b++)
    mask |= 1ull << b;
  return mask;
}

/* ==========================================================================
 * Constant use
 * ========================================================================== */
/* Uses through operands and value writes can be moved to an equal constant;
 * CONST sources and C01 cannot. */
static void constant_uses(const uint32_t *word, unsigned *movable, unsigned *fixed)
{
  unsigned sel = get(word, NWL_UC_SEL, 3);
  unsigned size = get(word, NWL_UC_SIZE, 3);
  unsigned pipes = 0;
  unsigned p;
  unsigned i;
  unsigned k;

  *movable = 0;
  *fixed = 0;
  if (sel == SOURCE_CONST)
    *fixed |= 1u;
  if (size == SOURCE_CONST)
    *fixed |= 2u;
  if (sel < SOURCE_CONST)
    pipes |= 1u << sel;
  if (size < SOURCE_CONST)
    pipes |= 1u << size;
  if (sel == SOURCE_ITE || size == SOURCE_ITE)
    pipes |= 7u;

  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned code = get(word, NWL_UC_KW(k) + NWL_KW_SRC, 6) & 15u;

    if (!write_enabled(word, k) || write_is_copy(word, k))
      continue;
    if (code >= 8u && code <= 10u)
      pipes |= 1u << (code - 8u);
    else if (code >= VALUE_SRC_C0 && code < VALUE_SRC_C01)
      *movable |= 1u << (code - VALUE_SRC_C0);
    else if (code == VALUE_SRC_C01)
      *fixed |= 3u;
  }

  /* An operand after PASS or an illegal operation is never read */
  for (p = 0; p < NWL_PIPES; p++) {
    if (!(pipes >> p & 1u))
      continue;
    for (i = 0; i < 5u; i++) {
      unsigned code = get(word, NWL_UC_PIPE(p) + NWL_PIPE_OPND(i), 4);
      unsigned op = i == 0 ? 1u : get(word, NWL_UC_PIPE(p) + NWL_PIPE_OP(i), 4);

      if (op == 0 || op > OPERATION_MAX)
        continue;
      if (code >= OPERAND_C0 && code < OPERAND_C01)
        *movable |= 1u << (code - OPERAND_C0);
      else if (code == OPERAND_C01)
        *fixed |= 3u;
    }
  }
}

static void move_constant(uint32_t *word, unsigned from, unsigned to)
{
  unsigned p;
  unsigned i;
  unsigned k;

  for (p = 0; p < NWL_PIPES; p++)
    for (i = 0; i < 5u; i++)
      if (get(word, NWL_UC_PIPE(p) + NWL_PIPE_OPND(i), 4) == OPERAND_C0 + from)
        set(word, NWL_UC_PIPE(p) + NWL_PIPE_OPND(i), 4, OPERAND_C0 + to);
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned source = get(word, base + NWL_KW_SRC, 6);

    if (write_enabled(word, k) && !write_is_copy(word, k) &&
        (source & 15u) == VALUE_SRC_C0 + from)
      set(word, base + NWL_KW_SRC, 6, (source & 0x30u) | (VALUE_SRC_C0 + to));
  }
}

/* A constant that nothing reads, or one freed by moving its uses to an
 * equal constant; -1 when there is none. */
static int free_constant(uint32_t *word, int apply)
{
  static const unsigned order[3] = { 2, 0, 1 };
  unsigned movable;
  unsigned fixed;
  unsigned i;
  unsigned j;

  constant_uses(word, &movable, &fixed);
  for (i = 0; i < 3u; i++)
    if (!((movable | fixed) >> order[i] & 1u))
      return (int)order[i];
  for (i = 0; i < 3u; i++) {
    unsigned from = order[i];

    if (fixed >> from & 1u)
      continue;
    for (j = 0; j < 3u; j++) {
      if (j == from ||
          get(word, NWL_UC_CONST(j), 16) != get(word, NWL_UC_CONST(from), 16))
        continue;
      if (apply)
        move_constant(word, from, j);
      return (int)from;
    }
  }
  return -1;
}

static int free_slot(const uint32_t *word)
{
  int k;

  for (k = (int)NWL_KEY_WRITES - 1; k >= 0; k--)
    if (!write_enabled(word, (unsigned)k))
      return k;
  return -1;
}

/* ==========================================================================
 * Stamp layout
 * ========================================================================== */
struct matching {
  uint64_t candidates[NWL_STEPS];
  int      byte_step[KEY_BYTES];
  int      visited[KEY_BYTES];
};

static int augment(struct matching *m, unsigned step)
{
  unsigned b;

  for (b = 0; b < KEY_BYTES; b++) {
    if (!(m->candidates[step] >> b & 1u) || m->visited[b])
      continue;
    m->visited[b] = 1;
    if (m->byte_step[b] < 0 || augment(m, (unsigned)m->byte_step[b])) {
      m->byte_step[b] = (int)step;
      return 1;
    }
  }
  return 0;
}

/* A stamp byte of step s is written by no data write after step s, and by
 * no write of step s that follows the stamp, so it holds the stamp of step s
 * in every parse that completes step s. */
static int plan_stamp(const struct nwl_image *image, struct nwl_stamp *plan)
{
  struct matching m;
  uint64_t written[NWL_STEPS];
  uint64_t later = 0;
  unsigned stamped_steps = 0;
  unsigned step;
  unsigned index;
  unsigned k;
  int b;

  memset(plan, 0, sizeof *plan);
  memset(plan->byte, NWL_STAMP_NONE, sizeof plan->byte);
  memset(plan->slot, NWL_STAMP_NONE, sizeof plan->slot);
  memset(plan->constant, NWL_STAMP_NONE, sizeof plan->constant);
  memset(&m, 0, sizeof m);

  /* Slot and constant of every valid word */
  for (step = 0; step < NWL_STEPS; step++) {
    written[step] = 0;
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      uint32_t word[NWL_UC_WORDS32];
      int slot;
      int constant;

      memcpy(word, image->ucode[step][index], sizeof word);
      if (!word_valid(word))
        continue;
      for (k = 0; k < NWL_KEY_WRITES; k++)
        written[step] |= write_mask(word, k);

      /* A word without a free slot or constant runs without the stamp */
      slot = free_slot(word);
      constant = free_constant(word, 0);
      if (slot < 0 || constant < 0)
        continue;
      plan->slot[step][index] = (uint8_t)slot;
      plan->constant[step][index] = (uint8_t)constant;
    }
  }

  /* Candidate bytes */
  for (step = NWL_STEPS; step-- > 0;) {
    uint64_t after = 0;

    for (index = 0; index < NWL_UCODE_WORDS; index++)
      if (plan->slot[step][index] != NWL_STAMP_NONE)
        for (k = plan->slot[step][index] + 1u; k < NWL_KEY_WRITES; k++)
          after |= write_mask(image->ucode[step][index], k);
    m.candidates[step] = ~(later | after);
    later |= written[step];
  }

  /* Distinct bytes for the steps that hold a stamped word */
  for (b = 0; b < (int)KEY_BYTES; b++)
    m.byte_step[b] = -1;
  for (step = 0; step < NWL_STEPS; step++) {
    int any = 0;

    for (index = 0; index < NWL_UCODE_WORDS; index++)
      any |= plan->slot[step][index] != NWL_STAMP_NONE;
    if (!any)
      continue;
    stamped_steps++;
    memset(m.visited, 0, sizeof m.visited);
    if (!augment(&m, step))
      return -1;
  }
  for (b = 0; b < (int)KEY_BYTES; b++)
    if (m.byte_step[b] >= 0)
      plan->byte[m.byte_step[b]] = (uint8_t)b;
  return stamped_steps > 0 ? 0 : -1;
}

/* ==========================================================================
 * Room from the program's own key bytes
 * ========================================================================== */
/* A byte can be taken when every write that covers it starts there. The
 * write then starts one byte later, which keeps the content of its other
 * bytes, its reach and its last touched byte. A one-byte value write is
 * disabled instead. Writes that break a rule are left alone, so that taking
 * bytes never changes the result of the check. */
static int take_byte(struct nwl_image *image, uint8_t trims[][NWL_UCODE_WORDS][4])
{
  unsigned covered[KEY_BYTES];
  unsigned blocked[KEY_BYTES];
  unsigned worst[KEY_BYTES];
  unsigned remain[KEY_BYTES];
  unsigned best = KEY_BYTES;
  unsigned best_rank = 0;
  unsigned byte;
  unsigned step;
  unsigned index;
  unsigned k;

  memset(covered, 0, sizeof covered);
  memset(blocked, 0, sizeof blocked);
  memset(worst, 0, sizeof worst);
  for (byte = 0; byte < KEY_BYTES; byte++)
    remain[byte] = 16;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      const uint32_t *word = image->ucode[step][index];

      if (!word_valid(word))
        continue;
      for (k = 0; k < NWL_KEY_WRITES; k++) {
        unsigned base = NWL_UC_KW(k);
        unsigned key_off = get(word, base + NWL_KW_KEY_OFF, 6);
        unsigned source = get(word, base + NWL_KW_SRC, 6);
        unsigned n = write_bytes(word, k);
        int copy = write_is_copy(word, k);
        uint64_t mask = write_mask(word, k);
        int trimmable = key_off + n <= KEY_BYTES &&
                        (copy ? n >= 2u && source + n <= REGION_BYTES
                              : n >= 2u || source <= VALUE_SRC_C01);

        for (byte = 0; byte < KEY_BYTES; byte++) {
          if (!(mask >> byte & 1u))
            continue;
          covered[byte] = 1;
          if (byte != key_off || !trimmable) {
            blocked[byte] = 1;
            continue;
          }
          if (trims[step][index][k] > worst[byte])
            worst[byte] = trims[step][index][k];
          if (n - 1u < remain[byte])
            remain[byte] = n - 1u;
        }
      }
    }

  /* Fewest disables, then writes trimmed least, then the longest write left */
  for (byte = 0; byte < KEY_BYTES; byte++) {
    unsigned rank;

    if (!covered[byte] || blocked[byte])
      continue;
    rank = ((remain[byte] == 0 ? 0u : 1u) << 16) | ((255u - worst[byte]) << 8) | remain[byte];
    if (best == KEY_BYTES || rank > best_rank) {
      best = byte;
      best_rank = rank;
    }
  }
  if (best == KEY_BYTES)
    return 0;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      uint32_t *word = image->ucode[step][index];

      if (!word_valid(word))
        continue;
      for (k = 0; k < NWL_KEY_WRITES; k++) {
        unsigned base = NWL_UC_KW(k);

        if (!(write_mask(word, k) >> best & 1u))
          continue;
        trims[step][index][k]++;
        if (write_bytes(word, k) == 1u) {
          set(word, base + NWL_KW_EN, 1, 0);
          continue;
        }
        set(word, base + NWL_KW_KEY_OFF, 6, best + 1u);
        set(word, base + NWL_KW_COUNT, 4, get(word, base + NWL_KW_COUNT, 4) - 1u);
        if (write_is_copy(word, k))
          set(word, base + NWL_KW_SRC, 6, get(word, base + NWL_KW_SRC, 6) + 1u);
      }
    }
  return 1;
}

/* ==========================================================================
 * Version stamp
 * ========================================================================== */
static void apply_stamp(struct nwl_image *image, const struct nwl_stamp *stamp)
{
  unsigned step;
  unsigned index;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      uint32_t *word = image->ucode[step][index];
      unsigned slot = stamp->slot[step][index];
      unsigned base = NWL_UC_KW(slot);

      if (slot == NWL_STAMP_NONE)
        continue;
      set(word, NWL_UC_CONST(stamp->constant[step][index]), 16, stamp->version);
      set(word, base + NWL_KW_EN, 1, 1);
      set(word, base + NWL_KW_COPY, 1, 0);
      set(word, base + NWL_KW_SRC, 6, VALUE_SRC_C0 + stamp->constant[step][index]);
      set(word, base + NWL_KW_KEY_OFF, 6, stamp->byte[step]);
      set(word, base + NWL_KW_COUNT, 4, 0);
    }
}

/* The stamp that a bank without one would take, into plan and work */
static int stamp_plan_room(struct nwl_image *work, struct nwl_stamp *plan)
{
  static uint8_t trims[NWL_STEPS][NWL_UCODE_WORDS][4];
  unsigned round;

  memset(trims, 0, sizeof trims);
  for (round = 0; plan_stamp(work, plan) != 0; round++)
    if (round == TRIM_ROUNDS || !take_byte(work, trims))
      return -1;
  plan->taken = round;
  return 0;
}

static int stamp_fits(const struct nwl_image *image)
{
  static struct nwl_image work;
  struct nwl_stamp plan;

  work = *image;
  return stamp_plan_room(&work, &plan) == 0;
}

int nwl_stamp_version(struct nwl_image *image, struct nwl_stamp *stamp, unsigned version)
{
  static struct nwl_image work;
  struct nwl_stamp plan;
  unsigned step;
  unsigned index;

  if (version > NWL_VERSION_MAX)
    return -1;
  if (stamp->valid) {
    stamp->version = version;
    apply_stamp(image, stamp);
    return 0;
  }

  work = *image;
  if (stamp_plan_room(&work, &plan) != 0)
    return -1;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      if (plan.slot[step][index] != NWL_STAMP_NONE)
        free_constant(work.ucode[step][index], 1);
  plan.valid = 1;
  plan.version = version;
  apply_stamp(&work, &plan);
  *image = work;
  *stamp = plan;
  return 0;
}

/* ==========================================================================
 * Random numbers
 * ========================================================================== */
static uint64_t rng_state;

static uint64_t rng_next(void)
{
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);

  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static unsigned below(unsigned limit)
{
  return limit ? (unsigned)(rng_next() % limit) : 0;
}

static unsigned between(unsigned low, unsigned high)
{
  return low + below(high - low + 1u);
}

static int pick_valid_word(const struct nwl_image *image, unsigned *step, unsigned *index)
{
  unsigned tries;

  for (tries = 0; tries < 256u; tries++) {
    *step = below(NWL_STEPS);
    *index = below(NWL_UCODE_WORDS);
    if (word_valid(image->ucode[*step][*index]))
      return 1;
  }
  return 0;
}

static int pick_valid_tran(const struct nwl_image *image, unsigned *step, unsigned *entry)
{
  unsigned tries;

  for (tries = 0; tries < 512u; tries++) {
    *step = below(NWL_STEPS);
    *entry = below(NWL_TCAM_ENTRIES);
    if (get(image->tcam[*step][*entry], NWL_TC_VALID, 1))
      return 1;
  }
  return 0;
}

/* ==========================================================================
 * Legal rewrites
 * ========================================================================== */
enum legal_kind {
  LEGAL_CONSTANT, LEGAL_TRAN, LEGAL_KEY_OFF, LEGAL_FIELD, LEGAL_SWAP_WORDS,
  LEGAL_SWAP_TRAN, LEGAL_PORT, LEGAL_KINDS
};

static unsigned word_reach(const uint32_t *word)
{
  unsigned region_off = get(word, NWL_UC_REGION, 6);
  unsigned reach = 0;
  unsigned k;

  for (k = 0; k < NWL_FIELDS; k++) {
    unsigned base = NWL_UC_EXT(k);
    unsigned end = get(word, base + NWL_EXT_BIT, 9) + get(word, base + NWL_EXT_WIDTH, 5) + 1u;

    if (get(word, base + NWL_EXT_EN, 1) && !get(word, base + NWL_EXT_LOOK, 1) &&
        region_off + (end + 7u) / 8u > reach)
      reach = region_off + (end + 7u) / 8u;
  }
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned end = region_off + get(word, NWL_UC_KW(k) + NWL_KW_SRC, 6) + write_bytes(word, k);

    if (write_enabled(word, k) && write_is_copy(word, k) && end > reach)
      reach = end;
  }
  return reach;
}

static uint64_t stamp_bytes(const struct nwl_stamp *stamp)
{
  uint64_t mask = 0;
  unsigned step;

  if (!stamp->valid)
    return 0;
  for (step = 0; step < NWL_STEPS; step++)
    if (stamp->byte[step] != NWL_STAMP_NONE)
      mask |= 1ull << stamp->byte[step];
  return mask;
}

static void legal_constant(struct nwl_image *image, const struct nwl_stamp *stamp)
{
  unsigned step;
  unsigned index;
  unsigned constant;
  uint32_t *word;
  unsigned value;

  if (!pick_valid_word(image, &step, &index))
    return;
  word = image->ucode[step][index];
  constant = below(3);
  if (stamp->valid && stamp->constant[step][index] == constant)
    return;
  if (constant == 1u && get(word, NWL_UC_SIZE, 3) == SOURCE_CONST) {
    unsigned low = word_reach(word) ? word_reach(word) : 1u;
    value = between(low, low + 15u);
  } else {
    value = below(2) ? below(16) : below(0x10000u);
  }
  set(word, NWL_UC_CONST(constant), 16, value);
}

/* A select bit under the mask, the next index, or a type bit under the mask */
static void legal_tran(struct nwl_image *image)
{
  unsigned step;
  unsigned entry;
  uint32_t *tran;
  unsigned choice = below(3);

  if (!pick_valid_tran(image, &step, &entry))
    return;
  tran = image->tcam[step][entry];
  if (choice == 0) {
    uint64_t mask = nwl_bits_get(tran, NWL_TC_MASK, 32);
    unsigned bit = below(32);

    if (mask >> bit & 1u)
      set(tran, NWL_TC_VALUE + bit, 1, get(tran, NWL_TC_VALUE + bit, 1) ^ 1u);
  } else if (choice == 1) {
    unsigned next = below(NWL_UCODE_WORDS);

    if (step < LAST_STEP && word_valid(image->ucode[step + 1u][next]))
      set(tran, NWL_TC_NEXT, 4, next);
  } else {
    unsigned bit = below(8);

    if (get(tran, NWL_TC_MASK + 32u + bit, 1))
      set(tran, NWL_TC_VALUE + 32u + bit, 1, get(tran, NWL_TC_VALUE + 32u + bit, 1) ^ 1u);
  }
}

static void legal_key_off(struct nwl_image *image, const struct nwl_stamp *stamp)
{
  unsigned step;
  unsigned index;
  unsigned slot = below(NWL_KEY_WRITES);
  uint32_t *word;
  unsigned n;
  unsigned key_off;
  uint64_t span;

  if (!pick_valid_word(image, &step, &index))
    return;
  word = image->ucode[step][index];
  if (!write_enabled(word, slot) || (stamp->valid && stamp->slot[step][index] == slot))
    return;
  n = write_bytes(word, slot);
  key_off = below(KEY_BYTES - n + 1u);
  span = (n >= KEY_BYTES ? ~0ull : ((1ull << n) - 1u)) << key_off;
  if (span & stamp_bytes(stamp))
    return;
  set(word, NWL_UC_KW(slot) + NWL_KW_KEY_OFF, 6, key_off);
}

static void legal_field(struct nwl_image *image)
{
  unsigned step;
  unsigned index;
  unsigned field = below(NWL_FIELDS);
  uint32_t *word;
  unsigned width;

  if (!pick_valid_word(image, &step, &index))
    return;
  word = image->ucode[step][index];
  if (!get(word, NWL_UC_EXT(field) + NWL_EXT_EN, 1))
    return;
  width = get(word, NWL_UC_EXT(field) + NWL_EXT_WIDTH, 5) + 1u;
  set(word, NWL_UC_EXT(field) + NWL_EXT_BIT, 9, below(REGION_BITS - width + 1u));
}

/* Words outside the reachable set of their step, with their stamps */
static void legal_swap_words(struct nwl_image *image, struct nwl_stamp *stamp)
{
  uint16_t sets[NWL_STEPS];
  uint32_t held[NWL_UC_WORDS32];
  unsigned step = below(NWL_STEPS);
  unsigned first = below(NWL_UCODE_WORDS);
  unsigned second = below(NWL_UCODE_WORDS);
  uint8_t byte;

  nwl_reach_sets(image, sets);
  if (first == second || (sets[step] >> first & 1u) || (sets[step] >> second & 1u))
    return;
  memcpy(held, image->ucode[step][first], sizeof held);
  memcpy(image->ucode[step][first], image->ucode[step][second], sizeof held);
  memcpy(image->ucode[step][second], held, sizeof held);
  byte = stamp->slot[step][first];
  stamp->slot[step][first] = stamp->slot[step][second];
  stamp->slot[step][second] = byte;
  byte = stamp->constant[step][first];
  stamp->constant[step][first] = stamp->constant[step][second];
  stamp->constant[step][second] = byte;
}

static void legal_swap_tran(struct nwl_image *image)
{
  uint32_t held[NWL_TC_WORDS32];
  unsigned step = below(NWL_STEPS);
  unsigned first = below(NWL_TCAM_ENTRIES);
  unsigned second = below(NWL_TCAM_ENTRIES);

  memcpy(held, image->tcam[step][first], sizeof held);
  memcpy(image->tcam[step][first], image->tcam[step][second], sizeof held);
  memcpy(image->tcam[step][second], held, sizeof held);
}

static void legal_port(struct nwl_image *image)
{
  uint32_t *port = image->port[below(NWL_PORTS)];

  if (!get(port, NWL_PORT_VALID, 1))
    return;
  if (below(2)) {
    set(port, NWL_PORT_OFFSET, 8, below(2) ? below(32) : below(256));
  } else {
    unsigned index = below(NWL_UCODE_WORDS);
    if (word_valid(image->ucode[0][index]))
      set(port, NWL_PORT_INDEX, 4, index);
  }
}

static void legal_rewrite(struct nwl_image *image, struct nwl_stamp *stamp)
{
  switch (below(LEGAL_KINDS)) {
  case LEGAL_CONSTANT:   legal_constant(image, stamp); break;
  case LEGAL_TRAN:       legal_tran(image); break;
  case LEGAL_KEY_OFF:    legal_key_off(image, stamp); break;
  case LEGAL_FIELD:      legal_field(image); break;
  case LEGAL_SWAP_WORDS: legal_swap_words(image, stamp); break;
  case LEGAL_SWAP_TRAN:  legal_swap_tran(image); break;
  default:               legal_port(image); break;
  }
}

/* ==========================================================================
 * Illegal rewrites, one rule each
 * ========================================================================== */
/* An enabled key write that is not the stamp, so that a disabled slot stays
 * free for a later stamp; -1 when there is none */
static int pick_data_write(const uint32_t *word, const struct nwl_stamp *stamp, unsigned step,
                           unsigned index)
{
  unsigned first = below(NWL_KEY_WRITES);
  unsigned i;

  for (i = 0; i < NWL_KEY_WRITES; i++) {
    unsigned slot = (first + i) % NWL_KEY_WRITES;

    if (write_enabled(word, slot) && !(stamp->valid && stamp->slot[step][index] == slot))
      return (int)slot;
  }
  return -1;
}

static void illegal_rewrite(struct nwl_image *image, const struct nwl_stamp *stamp)
{
  unsigned rule = between(NWL_RULE_REACH, NWL_RULE_ACTION);
  unsigned step;
  unsigned index;
  uint32_t *word;
  uint32_t saved[NWL_UC_WORDS32];
  int slot;
  unsigned base;

  if (rule == NWL_RULE_ACTION) {
    if (pick_valid_tran(image, &step, &index))
      set(image->tcam[step][index], NWL_TC_ACTION, 2, 3);
    return;
  }
  if (rule == NWL_RULE_REACH) {
    uint16_t sets[NWL_STEPS];

    nwl_reach_sets(image, sets);
    step = below(NWL_STEPS);
    index = below(NWL_UCODE_WORDS);
    if (sets[step] >> index & 1u)
      set(image->ucode[step][index], NWL_UC_VALID, 1, 0);
    return;
  }
  if (!pick_valid_word(image, &step, &index))
    return;
  word = image->ucode[step][index];
  memcpy(saved, word, sizeof saved);
  slot = pick_data_write(word, stamp, step, index);
  base = NWL_UC_KW(slot < 0 ? 0u : (unsigned)slot);
  if (slot < 0 && (rule == NWL_RULE_COPY || rule == NWL_RULE_KEY))
    return;
  switch (rule) {
  case NWL_RULE_EXTRACT: {
    unsigned field = NWL_UC_EXT(below(NWL_FIELDS));
    unsigned width = between(2, 32);
    set(word, field + NWL_EXT_EN, 1, 1);
    set(word, field + NWL_EXT_WIDTH, 5, width - 1u);
    set(word, field + NWL_EXT_BIT, 9, between(REGION_BITS - width + 1u, REGION_BITS - 1u));
    break;
  }
  case NWL_RULE_COPY: {
    unsigned count = between(2, 16);
    set(word, base + NWL_KW_EN, 1, 1);
    set(word, base + NWL_KW_COPY, 1, 1);
    set(word, base + NWL_KW_COUNT, 4, count - 1u);
    set(word, base + NWL_KW_SRC, 6, between(REGION_BYTES - count + 1u, REGION_BYTES - 1u));
    break;
  }
  case NWL_RULE_KEY: {
    unsigned count = between(2, 4);
    set(word, base + NWL_KW_EN, 1, 1);
    set(word, base + NWL_KW_COPY, 1, 0);
    set(word, base + NWL_KW_SRC, 6, below(VALUE_SRC_C01 + 1u));
    set(word, base + NWL_KW_COUNT, 4, count - 1u);
    set(word, base + NWL_KW_KEY_OFF, 6, between(KEY_BYTES - count + 1u, KEY_BYTES - 1u));
    break;
  }
  case NWL_RULE_OPCODE:
    set(word, NWL_UC_PIPE(below(NWL_PIPES)) + NWL_PIPE_OP(between(1, 4)), 4, between(13, 15));
    break;
  default:
    if (slot < 0 || below(2)) {
      set(word, below(2) ? NWL_UC_SEL : NWL_UC_SIZE, 3, between(5, 7));
    } else {
      set(word, base + NWL_KW_EN, 1, 1);
      set(word, base + NWL_KW_COPY, 1, 0);
      set(word, base + NWL_KW_COUNT, 4, 0);
      set(word, base + NWL_KW_KEY_OFF, 6, below(KEY_BYTES));
      set(word, base + NWL_KW_SRC, 6, between(VALUE_SRC_C01 + 1u, 63));
    }
    break;
  }

  /* A stamp byte keeps its stamp, so undo a write that now covers one */
  if (slot >= 0 && (write_mask(word, (unsigned)slot) & stamp_bytes(stamp)))
    memcpy(word, saved, sizeof saved);
}

/* ==========================================================================
 * Rewrites
 * ========================================================================== */
int nwl_rewrite_image(struct nwl_image *image, struct nwl_stamp *stamp, unsigned seed,
                      unsigned count, int legal)
{
  static struct nwl_image work;
  struct nwl_stamp work_stamp;
  struct nwl_check_result result;
  unsigned done;
  int room;

  /* A bank without a stamp keeps its room for one */
  room = !stamp->valid && stamp_fits(image);
  rng_state = 0x6E776C5F72657772ull ^ ((uint64_t)seed << 17) ^ seed;
  for (done = 0; done < count; done++) {
    unsigned attempt;

    for (attempt = 0; attempt < ATTEMPTS; attempt++) {
      work = *image;
      work_stamp = *stamp;
      if (legal)
        legal_rewrite(&work, &work_stamp);
      else
        illegal_rewrite(&work, &work_stamp);
      if (memcmp(&work, image, sizeof work) == 0)
        continue;
      if (nwl_image_check(&work, &result) == legal && (!room || stamp_fits(&work)))
        break;
    }
    if (attempt == ATTEMPTS)
      return -1;
    *image = work;
    *stamp = work_stamp;
  }
  return 0;
}

static unsigned add_ref(struct nwl_entry_ref *refs, unsigned count, unsigned table,
                        unsigned step, unsigned index)
{
  refs[count].table = table;
  refs[count].step = step;
  refs[count].index = index;
  return count + 1u;
}

unsigned nwl_image_diff(const struct nwl_image *before, const struct nwl_image *after,
                        struct nwl_entry_ref *refs)
{
  unsigned count = 0;
  unsigned step;
  unsigned index;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      if (before == NULL || memcmp(before->ucode[step][index], after->ucode[step][index],
                                   sizeof before->ucode[step][index]) != 0)
        count = add_ref(refs, count, NWL_TABLE_UCODE, step, index);
  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_TCAM_ENTRIES; index++)
      if (before == NULL || memcmp(before->tcam[step][index], after->tcam[step][index],
                                   sizeof before->tcam[step][index]) != 0)
        count = add_ref(refs, count, NWL_TABLE_TCAM, step, index);
  for (index = 0; index < NWL_PORTS; index++)
    if (before == NULL || before->port[index][0] != after->port[index][0])
      count = add_ref(refs, count, NWL_TABLE_PORT, 0, index);
  return count;
}
