/* ==========================================================================
 * nwl_ecc.c : Hsiao (72, 64) code of the stored microcode word
 * ========================================================================== */
#include "nwl_ecc.h"

#include <string.h>

#define WEIGHT_LOW   3u
#define WEIGHT_HIGH  5u
#define LOW_COLUMNS  56u

static unsigned weight(unsigned value)
{
  unsigned count = 0;

  for (; value != 0; value &= value - 1u)
    count++;
  return count;
}

/* Data bits 0 to 55 take the weight-three values in increasing order, data
 * bits 56 to 63 the first eight weight-five values, code bit j 1 << j. */
uint8_t nwl_ecc_column(unsigned bit)
{
  unsigned seen = 0;
  unsigned value;

  if (bit >= NWL_UC_CHUNK_BITS)
    return (uint8_t)(1u << (bit - NWL_UC_CHUNK_BITS));
  for (value = 1; value < 256u; value++) {
    unsigned wanted = bit < LOW_COLUMNS ? WEIGHT_LOW : WEIGHT_HIGH;
    unsigned rank = bit < LOW_COLUMNS ? bit : bit - LOW_COLUMNS;

    if (weight(value) != wanted)
      continue;
    if (seen == rank)
      return (uint8_t)value;
    seen++;
  }
  return 0;
}

uint8_t nwl_ecc_code(uint64_t data)
{
  static uint8_t columns[NWL_UC_CHUNK_BITS];
  static int filled;
  uint8_t code = 0;
  unsigned i;

  if (!filled) {
    for (i = 0; i < NWL_UC_CHUNK_BITS; i++)
      columns[i] = nwl_ecc_column(i);
    filled = 1;
  }
  for (i = 0; i < NWL_UC_CHUNK_BITS; i++)
    if (data >> i & 1u)
      code ^= columns[i];
  return code;
}

/* ==========================================================================
 * Stored word
 * ========================================================================== */
void nwl_ecc_store(const uint32_t *word, uint32_t *stored)
{
  unsigned c;

  memset(stored, 0, NWL_UC_STORE_WORDS32 * sizeof stored[0]);
  for (c = 0; c < NWL_UC_CHUNKS; c++) {
    uint64_t data = nwl_bits_get(word, NWL_UC_CHUNK_BITS * c, NWL_UC_CHUNK_BITS);

    nwl_bits_set(stored, NWL_UC_CW_BITS * c, NWL_UC_CHUNK_BITS, data);
    nwl_bits_set(stored, NWL_UC_CW_BITS * c + NWL_UC_CHUNK_BITS, NWL_UC_CODE_BITS,
                 nwl_ecc_code(data));
  }
}

unsigned nwl_ecc_decode(const uint32_t *stored, uint32_t *word, unsigned *chunk)
{
  unsigned worst = NWL_ECC_CLEAN;
  int first_corrected = -1;
  int first_uncorr = -1;
  unsigned c;

  memset(word, 0, NWL_UC_WORDS32 * sizeof word[0]);
  for (c = 0; c < NWL_UC_CHUNKS; c++) {
    uint64_t data = nwl_bits_get(stored, NWL_UC_CW_BITS * c, NWL_UC_CHUNK_BITS);
    unsigned code = (unsigned)nwl_bits_get(stored, NWL_UC_CW_BITS * c + NWL_UC_CHUNK_BITS,
                                           NWL_UC_CODE_BITS);
    unsigned syndrome = code ^ nwl_ecc_code(data);
    int bad_bit = -1;
    unsigned i;

    if (syndrome != 0) {
      for (i = 0; i < NWL_UC_CW_BITS && bad_bit < 0; i++)
        if (nwl_ecc_column(i) == syndrome)
          bad_bit = (int)i;
      if (bad_bit < 0) {
        if (first_uncorr < 0)
          first_uncorr = (int)c;
      } else {
        if (bad_bit < (int)NWL_UC_CHUNK_BITS)
          data ^= (uint64_t)1u << bad_bit;
        if (first_corrected < 0)
          first_corrected = (int)c;
      }
    }
    nwl_bits_set(word, NWL_UC_CHUNK_BITS * c, NWL_UC_CHUNK_BITS, data);
  }

  /* Stored data bits, uncorrected, when any chunk is uncorrectable */
  if (first_uncorr >= 0) {
    for (c = 0; c < NWL_UC_CHUNKS; c++)
      nwl_bits_set(word, NWL_UC_CHUNK_BITS * c, NWL_UC_CHUNK_BITS,
                   nwl_bits_get(stored, NWL_UC_CW_BITS * c, NWL_UC_CHUNK_BITS));
    worst = NWL_ECC_UNCORR;
    *chunk = (unsigned)first_uncorr;
  } else if (first_corrected >= 0) {
    worst = NWL_ECC_CORRECTED;
    *chunk = (unsigned)first_corrected;
  } else {
    *chunk = 0;
  }
  return worst;
}
