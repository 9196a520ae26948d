/* ==========================================================================
 * nwl_check.h : Bank image CRC and consistency rules
 * ========================================================================== */
#ifndef NWL_CHECK_H
#define NWL_CHECK_H

#include <stdint.h>

#include "nwl_prog.h"

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Image order
 * -------------------------------------------------------------------------- */
#define NWL_ENTRY_BYTES        (NWL_DATA_WORDS * 4u)
#define NWL_IMAGE_ENTRIES      (NWL_PORTS + NWL_STEPS * (NWL_UCODE_WORDS + NWL_TCAM_ENTRIES))
#define NWL_IMAGE_BYTES        (NWL_IMAGE_ENTRIES * NWL_ENTRY_BYTES)

/* One entry of a bank, named as in CMD */
struct nwl_entry_ref {
  unsigned table;
  unsigned step;
  unsigned index;
};

/* --------------------------------------------------------------------------
 * Rules
 * -------------------------------------------------------------------------- */
enum nwl_rule {
  NWL_RULE_NONE    = 0,
  NWL_RULE_REACH   = 1,
  NWL_RULE_EXTRACT = 2,
  NWL_RULE_COPY    = 3,
  NWL_RULE_KEY     = 4,
  NWL_RULE_OPCODE  = 5,
  NWL_RULE_SOURCE  = 6,
  NWL_RULE_ACTION  = 7,
  NWL_RULE_ECC     = 8,
  NWL_RULE_STRIDE  = 9
};

struct nwl_check_result {
  unsigned rule;
  unsigned step;
  unsigned index;
};

void        nwl_image_bytes(const struct nwl_image *image, uint8_t *bytes);
uint32_t    nwl_crc32(uint32_t crc, const uint8_t *bytes, unsigned length);
uint32_t    nwl_image_crc(const struct nwl_image *image);
void        nwl_reach_sets(const struct nwl_image *image, uint16_t *sets);
unsigned    nwl_word_rule(const uint32_t *word);
int         nwl_image_check(const struct nwl_image *image, struct nwl_check_result *result);

/* Words with an uncorrectable error as a 16-bit index mask per step. The
 * image holds their stored data bits. */
void        nwl_reach_sets_ecc(const struct nwl_image *image, const uint16_t *uncorr,
                               uint16_t *sets);
int         nwl_image_check_ecc(const struct nwl_image *image, const uint16_t *uncorr,
                                struct nwl_check_result *result);
const char *nwl_rule_name(unsigned rule);

#ifdef __cplusplus
}
#endif

#endif
