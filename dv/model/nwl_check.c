/* ==========================================================================
 * nwl_check.c : Bank image CRC and consistency rules
 * ========================================================================== */
#include "nwl_check.h"
#include "nwl_model.h"

#include <string.h>

#define REGION_BITS    512u
#define REGION_BYTES   64u
#define KEY_BYTES      64u
#define VALUE_SRC_MAX  14u
#define RESULT_SRC_MAX 4u
#define OPCODE_MAX     12u
#define ACTION_ILLEGAL 3u
#define LAST_STEP      (NWL_STEPS - 1u)

const char *nwl_rule_name(unsigned rule)
{
  static const char *const names[] = {
    "NONE", "REACH", "EXTRACT", "COPY", "KEY", "OPCODE", "SOURCE", "ACTION", "ECC", "STRIDE"
  };

  return rule < sizeof names / sizeof names[0] ? names[rule] : "ILLEGAL";
}

/* ==========================================================================
 * Image bytes and CRC
 * ========================================================================== */
static uint8_t *put_entry(uint8_t *at, const uint32_t *entry, unsigned words, unsigned bits)
{
  unsigned i;

  memset(at, 0, NWL_ENTRY_BYTES);
  for (i = 0; i < words; i++) {
    uint32_t value = entry[i];
    unsigned low = 32u * i;
    unsigned b;

    if (bits < low + 32u)
      value &= (1u << (bits - low)) - 1u;
    for (b = 0; b < 4u; b++)
      at[4u * i + b] = (uint8_t)(value >> (8u * b));
  }
  return at + NWL_ENTRY_BYTES;
}

void nwl_image_bytes(const struct nwl_image *image, uint8_t *bytes)
{
  uint8_t *at = bytes;
  unsigned step;
  unsigned index;

  for (index = 0; index < NWL_PORTS; index++)
    at = put_entry(at, image->port[index], NWL_PORT_WORDS32, NWL_PORT_BITS);
  for (step = 0; step < NWL_STEPS; step++) {
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      at = put_entry(at, image->ucode[step][index], NWL_UC_WORDS32, NWL_UCODE_BITS);
    for (index = 0; index < NWL_TCAM_ENTRIES; index++)
      at = put_entry(at, image->tcam[step][index], NWL_TC_WORDS32, NWL_TCAM_BITS);
  }
}

/* CRC-32 of IEEE 802.3, reflected, bit by bit */
uint32_t nwl_crc32(uint32_t crc, const uint8_t *bytes, unsigned length)
{
  unsigned i;
  unsigned b;

  crc = ~crc;
  for (i = 0; i < length; i++) {
    crc ^= bytes[i];
    for (b = 0; b < 8u; b++)
      crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

uint32_t nwl_image_crc(const struct nwl_image *image)
{
  static uint8_t bytes[NWL_IMAGE_BYTES];

  nwl_image_bytes(image, bytes);
  return nwl_crc32(0, bytes, NWL_IMAGE_BYTES);
}

/* ==========================================================================
 * Reachability
 * ========================================================================== */
void nwl_reach_sets(const struct nwl_image *image, uint16_t *sets)
{
  nwl_reach_sets_ecc(image, NULL, sets);
}

/* A word with an uncorrectable error counts as not valid */
void nwl_reach_sets_ecc(const struct nwl_image *image, const uint16_t *uncorr, uint16_t *sets)
{
  unsigned step;
  unsigned index;
  unsigned entry;

  memset(sets, 0, NWL_STEPS * sizeof sets[0]);
  for (index = 0; index < NWL_PORTS; index++)
    if (nwl_bits_get(image->port[index], NWL_PORT_VALID, 1))
      sets[0] |= (uint16_t)(1u << nwl_bits_get(image->port[index], NWL_PORT_INDEX, 4));

  for (step = 0; step < LAST_STEP; step++) {
    for (entry = 0; entry < NWL_TCAM_ENTRIES; entry++) {
      const uint32_t *tran = image->tcam[step][entry];
      unsigned type_value = (unsigned)nwl_bits_get(tran, NWL_TC_VALUE + 32u, 8);
      unsigned type_mask = (unsigned)nwl_bits_get(tran, NWL_TC_MASK + 32u, 8);

      if (!nwl_bits_get(tran, NWL_TC_VALID, 1) || nwl_bits_get(tran, NWL_TC_ACTION, 2) != 0)
        continue;
      for (index = 0; index < NWL_UCODE_WORDS; index++) {
        const uint32_t *word = image->ucode[step][index];
        unsigned type = (unsigned)nwl_bits_get(word, NWL_UC_TYPE, 8);

        if ((sets[step] >> index & 1u) && nwl_bits_get(word, NWL_UC_VALID, 1) &&
            !(uncorr != NULL && (uncorr[step] >> index & 1u)) &&
            ((type ^ type_value) & type_mask) == 0) {
          sets[step + 1u] |= (uint16_t)(1u << nwl_bits_get(tran, NWL_TC_NEXT, 4));
          break;
        }
      }
    }
  }
}

/* ==========================================================================
 * Rules of one valid word
 * ========================================================================== */
unsigned nwl_word_rule(const uint32_t *word)
{
  unsigned k;
  unsigned i;
  unsigned sel = (unsigned)nwl_bits_get(word, NWL_UC_SEL, 3);
  unsigned size = (unsigned)nwl_bits_get(word, NWL_UC_SIZE, 3);
  unsigned stride = (unsigned)nwl_bits_get(word, NWL_UC_STRIDE, 2);

  /* EXTRACT */
  for (k = 0; k < NWL_FIELDS; k++) {
    unsigned base = NWL_UC_EXT(k);
    unsigned bit = (unsigned)nwl_bits_get(word, base + NWL_EXT_BIT, 9);
    unsigned width = (unsigned)nwl_bits_get(word, base + NWL_EXT_WIDTH, 5) + 1u;

    if (nwl_bits_get(word, base + NWL_EXT_EN, 1) && bit + width > REGION_BITS)
      return NWL_RULE_EXTRACT;
  }

  /* COPY */
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned source = (unsigned)nwl_bits_get(word, base + NWL_KW_SRC, 6);
    unsigned count = (unsigned)nwl_bits_get(word, base + NWL_KW_COUNT, 4) + 1u;

    if (nwl_bits_get(word, base + NWL_KW_EN, 1) && nwl_bits_get(word, base + NWL_KW_COPY, 1) &&
        source + count > REGION_BYTES)
      return NWL_RULE_COPY;
  }

  /* KEY */
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);
    unsigned key_off = (unsigned)nwl_bits_get(word, base + NWL_KW_KEY_OFF, 6);
    unsigned count = (unsigned)nwl_bits_get(word, base + NWL_KW_COUNT, 4);

    if (!nwl_bits_get(word, base + NWL_KW_EN, 1))
      continue;
    if (!nwl_bits_get(word, base + NWL_KW_COPY, 1))
      count &= 3u;
    if (key_off + count + 1u > KEY_BYTES)
      return NWL_RULE_KEY;
  }

  /* OPCODE */
  for (k = 0; k < NWL_PIPES; k++)
    for (i = 1; i <= 4u; i++)
      if (nwl_bits_get(word, NWL_UC_PIPE(k) + NWL_PIPE_OP(i), 4) > OPCODE_MAX)
        return NWL_RULE_OPCODE;

  /* SOURCE */
  if (sel > RESULT_SRC_MAX || size > RESULT_SRC_MAX)
    return NWL_RULE_SOURCE;
  for (k = 0; k < NWL_KEY_WRITES; k++) {
    unsigned base = NWL_UC_KW(k);

    if (nwl_bits_get(word, base + NWL_KW_EN, 1) && !nwl_bits_get(word, base + NWL_KW_COPY, 1) &&
        nwl_bits_get(word, base + NWL_KW_SRC, 6) > VALUE_SRC_MAX)
      return NWL_RULE_SOURCE;
  }

  /* STRIDE */
  if (stride != 0) {
    unsigned base = NWL_UC_EXT(nwl_bits_get(word, NWL_UC_STRIDE_FIELD, 3));
    unsigned bit = (unsigned)nwl_bits_get(word, base + NWL_EXT_BIT, 9);
    unsigned width_m1 = (unsigned)nwl_bits_get(word, base + NWL_EXT_WIDTH, 5);

    if (!nwl_bits_get(word, base + NWL_EXT_EN, 1) ||
        bit + 8u * (1u << stride) * width_m1 > REGION_BITS - 1u)
      return NWL_RULE_STRIDE;
  }
  return NWL_RULE_NONE;
}

/* ==========================================================================
 * Whole bank, first failure in image order
 * ========================================================================== */
int nwl_image_check(const struct nwl_image *image, struct nwl_check_result *result)
{
  return nwl_image_check_ecc(image, NULL, result);
}

/* ECC is the only rule of a word with an uncorrectable error */
int nwl_image_check_ecc(const struct nwl_image *image, const uint16_t *uncorr,
                        struct nwl_check_result *result)
{
  uint16_t sets[NWL_STEPS];
  unsigned step;
  unsigned index;

  nwl_reach_sets_ecc(image, uncorr, sets);
  memset(result, 0, sizeof *result);
  for (step = 0; step < NWL_STEPS; step++) {
    for (index = 0; index < NWL_UCODE_WORDS; index++) {
      const uint32_t *word = image->ucode[step][index];
      unsigned rule;

      if (uncorr != NULL && (uncorr[step] >> index & 1u))
        rule = NWL_RULE_ECC;
      else if (nwl_bits_get(word, NWL_UC_VALID, 1))
        rule = nwl_word_rule(word);
      else
        rule = (sets[step] >> index & 1u) ? NWL_RULE_REACH : NWL_RULE_NONE;
      if (rule != NWL_RULE_NONE) {
        result->rule = rule;
        result->step = step;
        result->index = index;
        return 0;
      }
    }
    for (index = 0; index < NWL_TCAM_ENTRIES; index++) {
      const uint32_t *tran = image->tcam[step][index];

      if (nwl_bits_get(tran, NWL_TC_VALID, 1) &&
          nwl_bits_get(tran, NWL_TC_ACTION, 2) == ACTION_ILLEGAL) {
        result->rule = NWL_RULE_ACTION;
        result->step = step;
        result->index = index;
        return 0;
      }
    }
  }
  return 1;
}
