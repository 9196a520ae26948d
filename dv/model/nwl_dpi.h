/* ==========================================================================
 * nwl_dpi.h : Bank images shared by the DPI functions
 * ========================================================================== */
#ifndef NWL_DPI_H
#define NWL_DPI_H

#include "svdpi.h"

#include "nwl_check.h"
#include "nwl_model.h"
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

/* --------------------------------------------------------------------------
 * Packet and result in their DPI form
 * -------------------------------------------------------------------------- */
/* Byte i of the window is bits 8i+7:8i. */
void nwl_dpi_packet(const svBitVecVal *window, int win_len, int long_pkt, int port, int prog_ok,
                    int rx_error, struct nwl_packet *packet);

/* Key, map and record of out; NULL gives the empty result with kind -1 */
void nwl_dpi_result(const struct nwl_outcome *out, svBitVecVal *key, svBitVecVal *map,
                    int *map_count, int *end_offset, int *exc_kind, int *exc_step, int *exc_type,
                    int *exc_offset);

/* --------------------------------------------------------------------------
 * Stimulus packets read from a file
 * -------------------------------------------------------------------------- */
struct nwl_stim_packet {
  int      port;
  int      length;
  uint8_t *bytes;
};

/* noun names a packet in the range messages */
struct nwl_stim_list {
  const char             *noun;
  struct nwl_stim_packet *packets;
  int                     count;
  int                     room;
};

void     nwl_stim_clear(struct nwl_stim_list *list);

/* Appends a packet of length bytes, left unset; NULL when out of memory */
uint8_t *nwl_stim_add(struct nwl_stim_list *list, int port, int length);

/* Out-of-range requests print the caller's name and return -1. */
int      nwl_stim_len(const struct nwl_stim_list *list, const char *caller, int idx);
int      nwl_stim_port(const struct nwl_stim_list *list, const char *caller, int idx);
int      nwl_stim_byte(const struct nwl_stim_list *list, const char *caller, int idx, int pos);

#ifdef __cplusplus
}
#endif

#endif
