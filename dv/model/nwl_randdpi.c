/* ==========================================================================
 * nwl_randdpi.c : Parse depth of a packet for the random test
 * ========================================================================== */
#include <stdio.h>

#include "svdpi.h"

#include "nwl_dpi.h"
#include "nwl_model.h"
#include "nwl_prog.h"

#ifdef __cplusplus
extern "C" {
#endif

static struct nwl_image depth_image;
static int              depth_loaded;

/* Every word records its header, so map_count counts the steps passed. The
 * parse itself does not depend on map_en. */
int nwl_rand_depth_load(const char *path)
{
  unsigned step;
  unsigned index;

  depth_loaded = 0;
  if (nwl_prog_read(path, &depth_image) != 0)
    return 1;
  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      nwl_bits_set(depth_image.ucode[step][index], NWL_UC_MAP, 1, 1);
  depth_loaded = 1;
  return 0;
}

/* Steps entered, 0 before step 0 to 12; -1 without a program */
int nwl_rand_depth(const svBitVecVal *window, int win_len, int long_pkt, int port)
{
  struct nwl_packet packet;
  struct nwl_outcome outcome;

  if (!depth_loaded || win_len < 1 || win_len > (int)NWL_WIN_BYTES || port < 0 ||
      port >= (int)NWL_PORTS) {
    fprintf(stderr, "nwl_rand_depth: no program, or win_len %d or port %d out of range\n",
            win_len, port);
    return -1;
  }
  nwl_dpi_packet(window, win_len, long_pkt, port, 1, 0, &packet);
  nwl_model_run(&depth_image, &packet, &outcome);
  if (outcome.exc_kind == NWL_EXC_NONE)
    return (int)outcome.map_count;
  return outcome.exc_step == NWL_STEP_NONE ? 0 : (int)outcome.exc_step + 1;
}

/* Last checksum range of the last parse by nwl_rand_depth: 0 none, 1 odd
 * size and passing, 2 odd and failing, 3 even and passing, 4 even and
 * failing, 5 size above 64 */
int nwl_rand_csum_kind(void)
{
  const struct nwl_csum_range *range = &nwl_model_csum_last;

  if (!range->valid)
    return 0;
  if (range->size > NWL_REGION_BYTES)
    return 5;
  return (range->size % 2u ? 1 : 3) + (range->sum != 0xFFFFu);
}

/* Rewrites one word of the checksum range of the step that raises CHECKSUM
 * so that its sum becomes 0xFFFF, and repeats while the parse still ends in
 * CHECKSUM, since the word may feed the size or a later step may check too.
 * The last whole word of the range is taken, as fields mostly lie ahead of
 * it. Returns the number of words rewritten. */
#define CSUM_FIX_TRIES 4u

int nwl_rand_csum_fix(svBitVecVal *window, int win_len, int long_pkt, int port)
{
  struct nwl_packet packet;
  struct nwl_outcome outcome;
  unsigned tries;
  int fixed = 0;
  unsigned i;

  if (!depth_loaded || win_len < 1 || win_len > (int)NWL_WIN_BYTES || port < 0 ||
      port >= (int)NWL_PORTS)
    return 0;
  nwl_dpi_packet(window, win_len, long_pkt, port, 1, 0, &packet);

  for (tries = 0; tries < CSUM_FIX_TRIES; tries++) {
    const struct nwl_csum_range *range = &nwl_model_csum_last;
    unsigned at;
    unsigned sum;

    nwl_model_run(&depth_image, &packet, &outcome);
    if (outcome.exc_kind != NWL_EXC_CHECKSUM || range->size > NWL_REGION_BYTES ||
        range->length < 2u)
      break;
    at = range->start + (range->length / 2u - 1u) * 2u;
    packet.window[at] = 0;
    packet.window[at + 1u] = 0;
    sum = nwl_csum_sum(packet.window + range->start, range->length);
    packet.window[at] = (uint8_t)((0xFFFFu ^ sum) >> 8);
    packet.window[at + 1u] = (uint8_t)(0xFFFFu ^ sum);
    fixed++;
  }

  for (i = 0; i < NWL_WIN_BYTES / 4u; i++)
    window[i] = 0;
  for (i = 0; i < NWL_WIN_BYTES; i++)
    window[i / 4u] |= (svBitVecVal)packet.window[i] << (8u * (i % 4u));
  return fixed;
}

#ifdef __cplusplus
}
#endif
