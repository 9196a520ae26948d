/* ==========================================================================
 * test_dpi.h : DPI functions called by the C self-tests
 * ========================================================================== */
#ifndef TEST_DPI_H
#define TEST_DPI_H

#include "svdpi.h"

#include "nwl_model.h"

/* --------------------------------------------------------------------------
 * nwl_dpi.c
 * -------------------------------------------------------------------------- */
int          nwl_model_context(int context);
int          nwl_model_load(const char *path);
int          nwl_model_load_bank(int bank, const char *path);
int          nwl_model_copy_bank(int dst, int src);
int          nwl_model_apb_len(void);
void         nwl_model_apb_op(int idx, int *addr, int *data);
void         nwl_model_parse(int bank, const svBitVecVal *window, int win_len, int long_pkt,
                             int port, int prog_ok, int rx_error, svBitVecVal *key,
                             svBitVecVal *map, int *map_count, int *end_offset, int *exc_kind,
                             int *exc_step, int *exc_type, int *exc_offset);
int          nwl_case_load(const char *path);
int          nwl_case_count(void);
int          nwl_case_len(int idx);
int          nwl_case_port(int idx);
int          nwl_case_byte(int idx, int pos);

/* --------------------------------------------------------------------------
 * nwl_tabledpi.c
 * -------------------------------------------------------------------------- */
unsigned int nwl_model_crc(int bank);
int          nwl_model_check(int bank, int *rule, int *step, int *index);
int          nwl_model_rewrite(int bank, int seed, int count, int legal);
int          nwl_model_version(int bank, int version);

/* --------------------------------------------------------------------------
 * nwl_eccdpi.c
 * -------------------------------------------------------------------------- */
void         nwl_model_ecc_clear(void);
int          nwl_model_ecc_flip(int bank, int step, int engine, int index, int bit_index,
                                long long edge);
int          nwl_model_ecc_word(int bank, int step, int engine, int index, long long edge,
                                int *chunk, svBitVecVal *data);
void         nwl_model_parse_ecc(int bank, int engine, long long edge0, int step_cycles,
                                 const svBitVecVal *window, int win_len, int long_pkt, int port,
                                 int prog_ok, int rx_error, svBitVecVal *key, svBitVecVal *map,
                                 int *map_count, int *end_offset, int *exc_kind, int *exc_step,
                                 int *exc_type, int *exc_offset, int *steps_read,
                                 svBitVecVal *reads, int *corr_steps, int *uncorr_steps);

/* --------------------------------------------------------------------------
 * nwl_pcap.c
 * -------------------------------------------------------------------------- */
int          nwl_pcap_load(const char *pcap_path, const char *offsets_path);
int          nwl_pcap_count(void);
int          nwl_pcap_len(int idx);
int          nwl_pcap_port(int idx);
int          nwl_pcap_byte(int idx, int pos);
int          nwl_pcap_check_map(int idx, const svBitVecVal *map, int map_count);
int          nwl_pcap_check_csum(int idx, int exc_kind, int exc_offset);

/* --------------------------------------------------------------------------
 * Parse result as nwl_model_parse returns it
 * -------------------------------------------------------------------------- */
struct dpi_parse {
  svBitVecVal key[NWL_KEY_BYTES / 4u];
  svBitVecVal map[NWL_MAP_ENTRIES / 2u];
  int         map_count;
  int         end_offset;
  int         kind;
  int         step;
  int         type;
  int         offset;
};

void parse_dpi(int bank, const svBitVecVal *window, int win_len, int long_pkt, int port,
               int prog_ok, int rx_error, struct dpi_parse *result);

#endif
