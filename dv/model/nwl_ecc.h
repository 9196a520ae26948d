/* ==========================================================================
 * nwl_ecc.h : Stored microcode word and its SECDED code
 * ========================================================================== */
#ifndef NWL_ECC_H
#define NWL_ECC_H

#include <stdint.h>

#include "nwl_prog.h"

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Stored word layout
 * -------------------------------------------------------------------------- */
#define NWL_UC_CHUNKS          6u
#define NWL_UC_CHUNK_BITS      64u
#define NWL_UC_CODE_BITS       8u
#define NWL_UC_CW_BITS         72u
#define NWL_UC_STORE_BITS      432u
#define NWL_UC_STORE_WORDS32   14u

enum nwl_ecc_class {
  NWL_ECC_CLEAN     = 0,
  NWL_ECC_CORRECTED = 1,
  NWL_ECC_UNCORR    = 2
};

/* Column of codeword bit 0 to 71: data bits first, then code bits */
uint8_t  nwl_ecc_column(unsigned bit);
uint8_t  nwl_ecc_code(uint64_t data);

/* Stored word of a 384-bit microcode word */
void     nwl_ecc_store(const uint32_t *word, uint32_t *stored);

/* Decodes a stored word into the corrected word, or into the stored data
 * bits when a chunk is uncorrectable. Returns the class of the worst chunk
 * and sets chunk to the lowest uncorrectable chunk, else the lowest
 * corrected one, else 0. */
unsigned nwl_ecc_decode(const uint32_t *stored, uint32_t *word, unsigned *chunk);

/* --------------------------------------------------------------------------
 * Flipped bits of the DPI banks
 * -------------------------------------------------------------------------- */
/* Image of the bank as the check reads it, engine 0's copy with every flip
 * so far: stored data bits for uncorrectable words, whose index masks go to
 * uncorr when it is not NULL */
const struct nwl_image *nwl_ecc_check_image(int bank, uint16_t *uncorr);

#ifdef __cplusplus
}
#endif

#endif
