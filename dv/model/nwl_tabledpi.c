/* ==========================================================================
 * nwl_tabledpi.c : DPI for bank check, rewrite, stamps and split parses
 * ========================================================================== */
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

#include "nwl_check.h"
#include "nwl_dpi.h"
#include "nwl_ecc.h"
#include "nwl_model.h"
#include "nwl_rewrite.h"

#ifdef __cplusplus
extern "C" {
#endif

static struct nwl_entry_ref table_refs[NWL_IMAGE_ENTRIES];

unsigned int nwl_model_crc(int bank)
{
  if (!nwl_dpi_bank_ready("nwl_model_crc", bank))
    return 0;
  return nwl_image_crc(nwl_ecc_check_image(bank, NULL));
}

/* No program gives 0 with rule -1, which never matches CHECK_STATUS. */
int nwl_model_check(int bank, int *rule, int *step, int *index)
{
  struct nwl_check_result result;
  const struct nwl_image *image;
  uint16_t uncorr[NWL_STEPS];
  int pass;

  *rule = -1;
  *step = 0;
  *index = 0;
  if (!nwl_dpi_bank_ready("nwl_model_check", bank))
    return 0;
  image = nwl_ecc_check_image(bank, uncorr);
  pass = nwl_image_check_ecc(image, uncorr, &result);
  *rule = (int)result.rule;
  *step = (int)result.step;
  *index = (int)result.index;
  return pass;
}

int nwl_model_rewrite(int bank, int seed, int count, int legal)
{
  static struct nwl_image before;
  struct nwl_stamp stamp;
  struct nwl_bank_state *state;
  unsigned changed;

  if (!nwl_dpi_bank_ready("nwl_model_rewrite", bank))
    return -1;
  if (count < 1) {
    fprintf(stderr, "nwl_model_rewrite: count %d is below 1\n", count);
    return -1;
  }
  state = &nwl_dpi_banks[bank];
  before = state->image;
  stamp = state->stamp;
  if (nwl_rewrite_image(&state->image, &state->stamp, (unsigned)seed, (unsigned)count,
                        legal != 0) != 0) {
    fprintf(stderr, "nwl_model_rewrite: bank %d: no %s rewrite found for seed %d\n", bank,
            legal ? "legal" : "illegal", seed);
    state->image = before;
    state->stamp = stamp;
    nwl_dpi_list((unsigned)bank, table_refs, 0);
    return -1;
  }
  changed = nwl_image_diff(&before, &state->image, table_refs);
  nwl_dpi_list((unsigned)bank, table_refs, changed);
  return (int)changed;
}

int nwl_model_version(int bank, int version)
{
  static struct nwl_image before;
  struct nwl_bank_state *state;

  if (!nwl_dpi_bank_ready("nwl_model_version", bank))
    return -1;
  if (version < 0 || version > (int)NWL_VERSION_MAX) {
    fprintf(stderr, "nwl_model_version: version %d is not 0 to 255\n", version);
    return -1;
  }
  state = &nwl_dpi_banks[bank];
  before = state->image;
  if (nwl_stamp_version(&state->image, &state->stamp, (unsigned)version) != 0) {
    fprintf(stderr, "nwl_model_version: bank %d: the program has no room for the stamp\n",
            bank);
    nwl_dpi_list((unsigned)bank, table_refs, 0);
    return -1;
  }
  nwl_dpi_list((unsigned)bank, table_refs, nwl_image_diff(&before, &state->image, table_refs));
  return 0;
}

/* APB writes of every entry of the bank as the image now stands, in loader
 * order; returns the number of entries */
int nwl_model_list_bank(int bank)
{
  unsigned count;

  if (!nwl_dpi_bank_ready("nwl_model_list_bank", bank))
    return -1;
  count = nwl_image_diff(NULL, &nwl_dpi_banks[bank].image, table_refs);
  nwl_dpi_list((unsigned)bank, table_refs, count);
  return (int)count;
}

/* Key byte of the step's version stamp, with the bank's version; -1 when
 * the bank has no stamp or the step none */
int nwl_model_stamp(int bank, int step, int *version)
{
  const struct nwl_stamp *stamp;

  *version = -1;
  if (!nwl_dpi_bank_ready("nwl_model_stamp", bank))
    return -1;
  if (step < 0 || step >= (int)NWL_STEPS) {
    fprintf(stderr, "nwl_model_stamp: step %d does not exist\n", step);
    return -1;
  }
  stamp = &nwl_dpi_banks[bank].stamp;
  if (!stamp->valid || stamp->byte[step] == NWL_STAMP_NONE)
    return -1;
  *version = (int)stamp->version;
  return (int)stamp->byte[step];
}

/* ==========================================================================
 * Parse that takes the late steps from the other bank
 * ========================================================================== */
static int outcome_seen_equal(const struct nwl_outcome *a, const struct nwl_outcome *b)
{
  return memcmp(a->key, b->key, sizeof a->key) == 0 &&
         memcmp(a->map_type, b->map_type, sizeof a->map_type) == 0 &&
         memcmp(a->map_offset, b->map_offset, sizeof a->map_offset) == 0 &&
         a->map_count == b->map_count && a->end_offset == b->end_offset &&
         a->exc_kind == b->exc_kind && a->exc_step == b->exc_step &&
         a->exc_type == b->exc_type && a->exc_offset == b->exc_offset;
}

/* Steps entered by the parse with the bank, 0 to 12, into steps. Returns 1
 * when the result would differ had steps split to 11 read the other bank,
 * 0 when not, and -1 on bad arguments or a bank without a program. */
int nwl_model_late(int bank, const svBitVecVal *window, int win_len, int long_pkt, int port,
                   int split, int *steps)
{
  struct nwl_packet packet;
  struct nwl_outcome pure;
  struct nwl_outcome mixed;

  *steps = -1;
  if (!nwl_dpi_bank_ready("nwl_model_late", bank) ||
      !nwl_dpi_bank_ready("nwl_model_late", 1 - bank))
    return -1;
  if (win_len < 1 || win_len > (int)NWL_WIN_BYTES || port < 0 || port >= (int)NWL_PORTS ||
      split < 0 || split >= (int)NWL_STEPS) {
    fprintf(stderr, "nwl_model_late: win_len %d, port %d or split %d out of range\n", win_len,
            port, split);
    return -1;
  }

  nwl_dpi_packet(window, win_len, long_pkt, port, 1, 0, &packet);
  nwl_model_run(&nwl_dpi_banks[bank].image, &packet, &pure);
  nwl_model_run_split(&nwl_dpi_banks[bank].image, &nwl_dpi_banks[1 - bank].image,
                      (unsigned)split, &packet, &mixed);

  if (pure.exc_kind == NWL_EXC_NONE)
    *steps = (int)pure.steps_done;
  else
    *steps = pure.exc_step == NWL_STEP_NONE ? 0 : (int)pure.exc_step + 1;
  return outcome_seen_equal(&pure, &mixed) ? 0 : 1;
}

/* Steps entered by the packet's parse with the bank, 0 to 12, or -1 on bad
 * arguments or a bank without a program */
int nwl_model_steps(int bank, const svBitVecVal *window, int win_len, int long_pkt, int port,
                    int prog_ok, int rx_error)
{
  struct nwl_packet packet;
  struct nwl_outcome outcome;

  if (!nwl_dpi_bank_ready("nwl_model_steps", bank))
    return -1;
  if (win_len < 1 || win_len > (int)NWL_WIN_BYTES || port < 0 || port >= (int)NWL_PORTS) {
    fprintf(stderr, "nwl_model_steps: win_len %d or port %d out of range\n", win_len, port);
    return -1;
  }
  nwl_dpi_packet(window, win_len, long_pkt, port, prog_ok, rx_error, &packet);
  nwl_model_run(&nwl_dpi_banks[bank].image, &packet, &outcome);
  return (int)outcome.steps_read;
}

#ifdef __cplusplus
}
#endif
