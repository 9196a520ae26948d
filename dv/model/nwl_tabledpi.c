/* ==========================================================================
 * nwl_tabledpi.c : DPI functions for bank check, rewrite and version
 * ========================================================================== */
#include <stdio.h>

#include "svdpi.h"

#include "nwl_check.h"
#include "nwl_dpi.h"
#include "nwl_rewrite.h"

#ifdef __cplusplus
extern "C" {
#endif

static struct nwl_entry_ref table_refs[NWL_IMAGE_ENTRIES];

unsigned int nwl_model_crc(int bank)
{
  if (!nwl_dpi_bank_ready("nwl_model_crc", bank))
    return 0;
  return nwl_image_crc(&nwl_dpi_banks[bank].image);
}

/* No program gives 0 with rule -1, which never matches CHECK_STATUS. */
int nwl_model_check(int bank, int *rule, int *step, int *index)
{
  struct nwl_check_result result;
  int pass;

  *rule = -1;
  *step = 0;
  *index = 0;
  if (!nwl_dpi_bank_ready("nwl_model_check", bank))
    return 0;
  pass = nwl_image_check(&nwl_dpi_banks[bank].image, &result);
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

#ifdef __cplusplus
}
#endif
