/* ==========================================================================
 * nwl_model.c : Transaction-level reference parse
 * ========================================================================== */
#include "nwl_model.h"

#include <stdio.h>
#include <string.h>

int nwl_model_trace = 0;
struct nwl_csum_range nwl_model_csum_last;
struct nwl_ctz_counts nwl_model_ctz;

#define OFFSET_MAX    65535u
#define RECORD_MAX    255u
#define LAST_STEP     (NWL_STEPS - 1u)
#define CSUM_PASS     0xFFFFu

enum action { ACT_CONTINUE = 0, ACT_DONE = 1, ACT_REJECT = 2 };

const char *nwl_exc_name(unsigned kind)
{
  static const char *const names[] = {
    "NONE", "RX_ERROR", "NO_PROGRAM", "ECC", "UNKNOWN", "TRUNCATED",
    "WINDOW", "MALFORMED", "NO_PROGRESS", "CHECKSUM", "DEPTH"
  };

  return kind < sizeof names / sizeof names[0] ? names[kind] : "ILLEGAL";
}

/* ==========================================================================
 * Operators
 * ========================================================================== */
static uint32_t trailing_zeros(uint32_t x, uint32_t y)
{
  uint32_t value = x | y;
  uint32_t count = 0;

  if (value == 0)
    count = 32u;
  while (value != 0 && (value & 1u) == 0) {
    value >>= 1;
    count++;
  }
  nwl_model_ctz.zero += (x | y) == 0;
  nwl_model_ctz.bit31 += ((x | y) >> 31) != 0;
  nwl_model_ctz.results[count == 0 ? 0 : count < 15u ? 1 : count < 32u ? 2 : 3]++;
  return count;
}

static uint32_t operate(unsigned op, uint32_t x, uint32_t y)
{
  switch (op) {
  case 1:  return x + y;
  case 2:  return x - y;
  case 3:  return x & y;
  case 4:  return x | y;
  case 5:  return x ^ y;
  case 6:  return x << (y & 31u);
  case 7:  return x >> (y & 31u);
  case 8:  return x == y;
  case 9:  return x != y;
  case 10: return x < y;
  case 11: return x >= y;
  case 12: return trailing_zeros(x, y);
  default: return x;
  }
}

static uint32_t result_source(unsigned source, const uint32_t *pipes, uint32_t constant)
{
  switch (source) {
  case 0:  return pipes[0];
  case 1:  return pipes[1];
  case 2:  return pipes[2];
  case 3:  return constant;
  case 4:  return pipes[0] != 0 ? pipes[1] : pipes[2];
  default: return 0;
  }
}

/* ==========================================================================
 * Header checksum
 * ========================================================================== */
/* Ones' complement sum of region bytes 0 to size - 1, an odd size padded
 * with one zero byte. The caller limits size to the region. */
unsigned nwl_csum_sum(const uint8_t *region, unsigned size)
{
  uint32_t sum = 0;
  unsigned j;

  for (j = 0; j < size; j += 2u) {
    uint32_t low = j + 1u < size ? region[j + 1u] : 0u;
    sum += ((uint32_t)region[j] << 8) | low;
    sum = (sum & 0xFFFFu) + (sum >> 16);
  }
  return (unsigned)sum;
}

/* ==========================================================================
 * One step
 * ========================================================================== */
struct step_state {
  unsigned index;
  unsigned offset;
  int      done;
};

static unsigned step_exception(unsigned kind, unsigned step, unsigned type, unsigned offset,
                               struct nwl_outcome *out)
{
  out->exc_kind = kind;
  out->exc_step = step;
  out->exc_type = type;
  out->exc_offset = offset > RECORD_MAX ? RECORD_MAX : offset;
  return kind;
}

static unsigned run_step(const struct nwl_image *image, const struct nwl_packet *packet,
                         unsigned step, struct step_state *state, struct nwl_outcome *out)
{
  const uint32_t *word = image->ucode[step][state->index];
  unsigned offset = state->offset;
  unsigned type;
  unsigned region_off;
  unsigned map_en;
  unsigned csum_en;
  unsigned csum_sum = 0;
  uint8_t region[NWL_REGION_BYTES];
  uint8_t present[NWL_REGION_BYTES];
  uint32_t field[NWL_FIELDS];
  uint32_t pipes[NWL_PIPES];
  uint32_t constant[3];
  uint32_t select;
  uint32_t size;
  uint64_t next_offset;
  unsigned stride_bytes;
  unsigned stride_field;
  unsigned reach = 0;
  int missing = 0;
  int matched = 0;
  unsigned action = ACT_REJECT;
  unsigned next_index = 0;
  unsigned kind = NWL_EXC_NONE;
  unsigned j;
  unsigned k;

  /* Word */
  if (!nwl_bits_get(word, NWL_UC_VALID, 1)) {
    if (nwl_model_trace)
      printf("nwl_model: step %2u index %2u offset %3u invalid word\n", step, state->index,
             offset);
    return step_exception(NWL_EXC_UNKNOWN, step, 0, offset, out);
  }
  type = (unsigned)nwl_bits_get(word, NWL_UC_TYPE, 8);
  region_off = (unsigned)nwl_bits_get(word, NWL_UC_REGION, 6);
  map_en = (unsigned)nwl_bits_get(word, NWL_UC_MAP, 1);
  csum_en = (unsigned)nwl_bits_get(word, NWL_UC_CSUM, 1);
  for (k = 0; k < 3; k++)
    constant[k] = (uint32_t)nwl_bits_get(word, NWL_UC_CONST(k), 16);
  stride_bytes = 1u << (unsigned)nwl_bits_get(word, NWL_UC_STRIDE, 2);
  stride_field = (unsigned)nwl_bits_get(word, NWL_UC_STRIDE_FIELD, 3);
  if (stride_bytes == 1u)
    stride_field = NWL_FIELDS;

  /* Region */
  for (j = 0; j < NWL_REGION_BYTES; j++) {
    unsigned position = offset + region_off + j;
    present[j] = position < packet->win_len;
    region[j] = present[j] ? packet->window[position] : 0;
  }

  /* Fields */
  for (k = 0; k < NWL_FIELDS; k++) {
    unsigned base = NWL_UC_EXT(k);
    unsigned bit = (unsigned)nwl_bits_get(word, base + NWL_EXT_BIT, 9);
    unsigned width = (unsigned)nwl_bits_get(word, base + NWL_EXT_WIDTH, 5) + 1u;
    unsigned last_byte = (bit + width - 1u) / 8u;
    uint32_t value = 0;
    unsigned i;

    field[k] = 0;
    if (!nwl_bits_get(word, base + NWL_EXT_EN, 1))
      continue;

    /* Strided field, bit i from element i, no touch and no reach */
    if (k == stride_field) {
      for (i = 0; i < width; i++) {
        unsigned position = bit + 8u * stride_bytes * i;
        if (position < NWL_REGION_BYTES * 8u)
          value |= (uint32_t)((region[position / 8u] >> (7u - position % 8u)) & 1u) << i;
      }
      field[k] = value;
      continue;
    }

    for (i = 0; i < width; i++) {
      unsigned position = bit + i;
      unsigned value_bit = 0;
      if (position < NWL_REGION_BYTES * 8u)
        value_bit = (region[position / 8u] >> (7u - position % 8u)) & 1u;
      value = (value << 1) | value_bit;
    }
    field[k] = value;
    if (last_byte > NWL_REGION_BYTES - 1u)
      last_byte = NWL_REGION_BYTES - 1u;
    for (j = bit / 8u; j <= last_byte; j++)
      if (!present[j])
        missing = 1;
    if (!nwl_bits_get(word, base + NWL_EXT_LOOK, 1)) {
      unsigned field_reach = region_off + (bit + width + 7u) / 8u;
      if (field_reach > reach)
        reach = field_reach;
    }
  }

  /* Region copies */
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned source = (unsigned)nwl_bits_get(word, base + NWL_KW_SRC, 6);
    unsigned count = (unsigned)nwl_bits_get(word, base + NWL_KW_COUNT, 4) + 1u;
    unsigned copy_reach = region_off + source + count;

    if (!nwl_bits_get(word, base + NWL_KW_EN, 1) || !nwl_bits_get(word, base + NWL_KW_COPY, 1))
      continue;
    for (j = source; j < source + count && j < NWL_REGION_BYTES; j++)
      if (!present[j])
        missing = 1;
    if (copy_reach > reach)
      reach = copy_reach;
  }

  /* Pipelines */
  for (k = 0; k < NWL_PIPES; k++) {
    unsigned base = NWL_UC_PIPE(k);
    uint32_t operand[5];
    uint32_t value;
    unsigned i;

    for (i = 0; i < 5; i++) {
      unsigned code = (unsigned)nwl_bits_get(word, base + NWL_PIPE_OPND(i), 4);
      switch (code) {
      case 8:  operand[i] = constant[0]; break;
      case 9:  operand[i] = constant[1]; break;
      case 10: operand[i] = constant[2]; break;
      case 11: operand[i] = (constant[1] << 16) | constant[0]; break;
      case 12: operand[i] = 0; break;
      case 13: operand[i] = offset; break;
      case 14: operand[i] = packet->win_len; break;
      case 15: operand[i] = packet->port; break;
      default: operand[i] = field[code]; break;
      }
    }
    value = operand[0];
    for (i = 1; i < 5; i++)
      value = operate((unsigned)nwl_bits_get(word, base + NWL_PIPE_OP(i), 4), value, operand[i]);
    pipes[k] = value;
  }

  /* Select, size and transition */
  select = result_source((unsigned)nwl_bits_get(word, NWL_UC_SEL, 3), pipes, constant[0]);
  size = result_source((unsigned)nwl_bits_get(word, NWL_UC_SIZE, 3), pipes, constant[1]);
  for (k = 0; k < NWL_TCAM_ENTRIES && !matched; k++) {
    const uint32_t *entry = image->tcam[step][k];
    uint64_t key = ((uint64_t)type << 32) | select;
    uint64_t value = nwl_bits_get(entry, NWL_TC_VALUE, 40);
    uint64_t mask = nwl_bits_get(entry, NWL_TC_MASK, 40);

    if (nwl_bits_get(entry, NWL_TC_VALID, 1) && ((key ^ value) & mask) == 0) {
      matched = 1;
      action = (unsigned)nwl_bits_get(entry, NWL_TC_ACTION, 2);
      next_index = (unsigned)nwl_bits_get(entry, NWL_TC_NEXT, 4);
    }
  }
  if (action > ACT_REJECT)
    action = ACT_REJECT;
  next_offset = (uint64_t)offset + size;

  /* Checksum range, region bytes 0 to size - 1 up to byte 63 */
  if (csum_en) {
    unsigned range = size < NWL_REGION_BYTES ? (unsigned)size : NWL_REGION_BYTES;
    for (j = 0; j < range; j++)
      if (!present[j])
        missing = 1;
    csum_sum = nwl_csum_sum(region, range);
    nwl_model_csum_last.valid = 1;
    nwl_model_csum_last.step = step;
    nwl_model_csum_last.start = offset + region_off;
    nwl_model_csum_last.length = range;
    nwl_model_csum_last.size = size;
    nwl_model_csum_last.sum = csum_sum;
  }

  /* Exceptions, first that applies */
  if (!packet->long_pkt && (missing || next_offset > packet->win_len))
    kind = NWL_EXC_TRUNCATED;
  else if (packet->long_pkt && (offset > 127u || missing))
    kind = NWL_EXC_WINDOW;
  else if (action == ACT_REJECT)
    kind = NWL_EXC_UNKNOWN;
  else if (size < reach)
    kind = NWL_EXC_MALFORMED;
  else if (size == 0 && action == ACT_CONTINUE)
    kind = NWL_EXC_NO_PROGRESS;
  else if (csum_en && (size > NWL_REGION_BYTES || csum_sum != CSUM_PASS))
    kind = NWL_EXC_CHECKSUM;
  else if (action == ACT_CONTINUE && step == LAST_STEP)
    kind = NWL_EXC_DEPTH;

  if (nwl_model_trace)
    printf("nwl_model: step %2u index %2u offset %3u type 0x%02x select 0x%08x size %u "
           "reach %u missing %d action %u next %u csum %u 0x%04x %s\n",
           step, state->index, offset, type, (unsigned)select, (unsigned)size, reach, missing,
           action, next_index, csum_en, csum_sum, nwl_exc_name(kind));
  if (kind != NWL_EXC_NONE)
    return step_exception(kind, step, type, offset, out);

  /* Key writes */
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned source = (unsigned)nwl_bits_get(word, base + NWL_KW_SRC, 6);
    unsigned key_off = (unsigned)nwl_bits_get(word, base + NWL_KW_KEY_OFF, 6);
    unsigned count = (unsigned)nwl_bits_get(word, base + NWL_KW_COUNT, 4) + 1u;
    unsigned i;

    if (!nwl_bits_get(word, base + NWL_KW_EN, 1))
      continue;
    if (nwl_bits_get(word, base + NWL_KW_COPY, 1)) {
      for (i = 0; i < count; i++) {
        unsigned from = source + i;
        if (key_off + i < NWL_KEY_BYTES)
          out->key[key_off + i] = from < NWL_REGION_BYTES ? region[from] : 0;
      }
    } else {
      unsigned code = source & 15u;
      uint32_t value;

      count = (count - 1u) % 4u + 1u;
      if (code < 8u)
        value = field[code];
      else if (code < 11u)
        value = pipes[code - 8u];
      else if (code < 14u)
        value = constant[code - 11u];
      else if (code == 14u)
        value = (constant[1] << 16) | constant[0];
      else
        value = 0;
      for (i = 0; i < count; i++)
        if (key_off + i < NWL_KEY_BYTES)
          out->key[key_off + i] = (uint8_t)(value >> (8u * (count - 1u - i)));
    }
  }

  /* Map, offset and action */
  if (map_en && out->map_count < NWL_MAP_ENTRIES) {
    out->map_type[out->map_count] = (uint8_t)type;
    out->map_offset[out->map_count] = (uint8_t)offset;
    out->map_count++;
  }
  state->offset = next_offset > OFFSET_MAX ? OFFSET_MAX : (unsigned)next_offset;
  out->steps_done++;
  if (action == ACT_CONTINUE)
    state->index = next_index;
  else
    state->done = 1;
  return NWL_EXC_NONE;
}

/* ==========================================================================
 * Whole parse
 * ========================================================================== */
static void parse(const struct nwl_image *first, const struct nwl_image *second, unsigned split,
                  const uint16_t *uncorr, const struct nwl_packet *packet,
                  struct nwl_outcome *out);

void nwl_model_run(const struct nwl_image *image, const struct nwl_packet *packet,
                   struct nwl_outcome *out)
{
  nwl_model_run_split(image, image, NWL_STEPS, packet, out);
}

void nwl_model_run_split(const struct nwl_image *first, const struct nwl_image *second,
                         unsigned split, const struct nwl_packet *packet,
                         struct nwl_outcome *out)
{
  parse(first, second, split, NULL, packet, out);
}

void nwl_model_run_ecc(const struct nwl_image *image, const uint16_t *uncorr,
                       const struct nwl_packet *packet, struct nwl_outcome *out)
{
  parse(image, image, NWL_STEPS, uncorr, packet, out);
}

static void parse(const struct nwl_image *first, const struct nwl_image *second, unsigned split,
                  const uint16_t *uncorr, const struct nwl_packet *packet,
                  struct nwl_outcome *out)
{
  const uint32_t *port = first->port[packet->port & (NWL_PORTS - 1u)];
  struct step_state state;
  unsigned step;

  memset(out, 0, sizeof *out);
  nwl_model_csum_last.valid = 0;

  /* Before step 0 */
  if (packet->rx_error || !packet->prog_ok || !nwl_bits_get(port, NWL_PORT_VALID, 1)) {
    out->exc_kind = packet->rx_error ? NWL_EXC_RX_ERROR : NWL_EXC_NO_PROGRAM;
    out->exc_step = NWL_STEP_NONE;
    return;
  }
  state.index = (unsigned)nwl_bits_get(port, NWL_PORT_INDEX, 4);
  state.offset = (unsigned)nwl_bits_get(port, NWL_PORT_OFFSET, 8);
  state.done = 0;

  /* Steps 0 to 11, nothing of an uncorrectable word used */
  for (step = 0; step < NWL_STEPS && !state.done; step++) {
    out->read_index[step] = (uint8_t)state.index;
    out->steps_read++;
    if (uncorr != NULL && (uncorr[step] >> state.index & 1u)) {
      step_exception(NWL_EXC_ECC, step, 0, state.offset, out);
      break;
    }
    if (run_step(step < split ? first : second, packet, step, &state, out) != NWL_EXC_NONE)
      break;
  }
  out->end_offset = state.offset;
}
