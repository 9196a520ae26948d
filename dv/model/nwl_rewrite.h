/* ==========================================================================
 * nwl_rewrite.h : Version stamps and random rewrites of a bank image
 * ========================================================================== */
#ifndef NWL_REWRITE_H
#define NWL_REWRITE_H

#include <stdint.h>

#include "nwl_check.h"
#include "nwl_prog.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NWL_STAMP_NONE         0xFFu
#define NWL_VERSION_MAX        255u

/* --------------------------------------------------------------------------
 * Stamp layout of one bank
 * -------------------------------------------------------------------------- */
struct nwl_stamp {
  int      valid;
  unsigned version;
  unsigned taken;
  uint8_t  byte[NWL_STEPS];
  uint8_t  slot[NWL_STEPS][NWL_UCODE_WORDS];
  uint8_t  constant[NWL_STEPS][NWL_UCODE_WORDS];
};

/* 0, or -1 when the program has no room; the image is unchanged then. A
 * word with no disabled key write, or reading three unequal constants, is
 * left without the stamp write and has slot NWL_STAMP_NONE. */
int      nwl_stamp_version(struct nwl_image *image, struct nwl_stamp *stamp, unsigned version);

/* 0, or -1 when the rewrites could not be made */
int      nwl_rewrite_image(struct nwl_image *image, struct nwl_stamp *stamp, unsigned seed,
                           unsigned count, int legal);

/* Entries that differ, in loader order; returns their number. A NULL
 * before lists every entry. */
unsigned nwl_image_diff(const struct nwl_image *before, const struct nwl_image *after,
                        struct nwl_entry_ref *refs);

#ifdef __cplusplus
}
#endif

#endif
