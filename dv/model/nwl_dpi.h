/* ==========================================================================
 * nwl_dpi.h : Bank images shared by the DPI functions
 * ========================================================================== */
#ifndef NWL_DPI_H
#define NWL_DPI_H

#include "nwl_check.h"
#include "nwl_prog.h"
#include "nwl_rewrite.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NWL_BANKS    2u
#define NWL_CONTEXTS 8u

struct nwl_bank_state {
  struct nwl_image image;
  struct nwl_stamp stamp;
  int              loaded;
};

/* Banks of the selected model context, context 0 unless another is chosen */
extern struct nwl_bank_state *nwl_dpi_banks;

/* Nonzero when bank is 0 or 1 and holds a program; prints why not */
int  nwl_dpi_bank_ready(const char *caller, int bank);

/* Prepares the APB writes of the listed entries of bank */
void nwl_dpi_list(unsigned bank, const struct nwl_entry_ref *refs, unsigned count);

#ifdef __cplusplus
}
#endif

#endif
