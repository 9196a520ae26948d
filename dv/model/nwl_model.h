/* ==========================================================================
 * nwl_model.h : Transaction-level reference parse
 * ========================================================================== */
#ifndef NWL_MODEL_H
#define NWL_MODEL_H

#include <stdint.h>

#include "nwl_prog.h"

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Sizes
 * -------------------------------------------------------------------------- */
#define NWL_WIN_BYTES          128u
#define NWL_REGION_BYTES       64u
#define NWL_KEY_BYTES          64u
#define NWL_MAP_ENTRIES        12u
#define NWL_FIELDS             8u
#define NWL_PIPES              3u
#define NWL_KEY_WRITES         4u
#define NWL_STEP_NONE          15u

/* --------------------------------------------------------------------------
 * Exception kinds
 * -------------------------------------------------------------------------- */
enum nwl_exc_kind {
  NWL_EXC_NONE        = 0,
  NWL_EXC_RX_ERROR    = 1,
  NWL_EXC_NO_PROGRAM  = 2,
  NWL_EXC_ECC         = 3,
  NWL_EXC_UNKNOWN     = 4,
  NWL_EXC_TRUNCATED   = 5,
  NWL_EXC_WINDOW      = 6,
  NWL_EXC_MALFORMED   = 7,
  NWL_EXC_NO_PROGRESS = 8,
  NWL_EXC_CHECKSUM    = 9,
  NWL_EXC_DEPTH       = 10
};

/* --------------------------------------------------------------------------
 * Packet and result
 * -------------------------------------------------------------------------- */
struct nwl_packet {
  uint8_t  window[NWL_WIN_BYTES];
  unsigned win_len;
  int      long_pkt;
  unsigned port;
  int      prog_ok;
  int      rx_error;
};

struct nwl_outcome {
  uint8_t  key[NWL_KEY_BYTES];
  uint8_t  map_type[NWL_MAP_ENTRIES];
  uint8_t  map_offset[NWL_MAP_ENTRIES];
  unsigned map_count;
  unsigned end_offset;
  unsigned exc_kind;
  unsigned exc_step;
  unsigned exc_type;
  unsigned exc_offset;
  unsigned steps_done;
  unsigned steps_read;
  uint8_t  read_index[NWL_STEPS];
};

/* Nonzero prints one line per step to stdout. */
extern int nwl_model_trace;

/* Checksum range of the last step run with csum_en set, in the last parse */
struct nwl_csum_range {
  int      valid;
  unsigned step;
  unsigned start;   /* window byte of region byte 0 */
  unsigned length;  /* bytes summed, size limited to 64 */
  uint32_t size;
  unsigned sum;
};
extern struct nwl_csum_range nwl_model_csum_last;

/* CTZ operations computed since the counts were last cleared: both operands
 * zero, an operand with bit 31 set, and results 0, 1 to 14, 15 to 31 and 32 */
struct nwl_ctz_counts {
  unsigned long zero;
  unsigned long bit31;
  unsigned long results[4];
};
extern struct nwl_ctz_counts nwl_model_ctz;

void        nwl_model_run(const struct nwl_image *image, const struct nwl_packet *packet,
                          struct nwl_outcome *outcome);
const char *nwl_exc_name(unsigned kind);

/* Ones' complement sum of the first size bytes, size at most 64 */
unsigned    nwl_csum_sum(const uint8_t *region, unsigned size);

/* Port entry and steps below split from first, the other steps from second */
void        nwl_model_run_split(const struct nwl_image *first, const struct nwl_image *second,
                                unsigned split, const struct nwl_packet *packet,
                                struct nwl_outcome *out);

/* Words with an uncorrectable error, one 16-bit index mask per step, raise
 * ECC when read. NULL marks nothing. */
void        nwl_model_run_ecc(const struct nwl_image *image, const uint16_t *uncorr,
                              const struct nwl_packet *packet, struct nwl_outcome *out);

#ifdef __cplusplus
}
#endif

#endif
