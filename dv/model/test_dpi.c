/* ==========================================================================
 * test_dpi.c : DPI parse call of the C self-tests
 * ========================================================================== */
#include "test_dpi.h"

void parse_dpi(int bank, const svBitVecVal *window, int win_len, int long_pkt, int port,
               int prog_ok, int rx_error, struct dpi_parse *result)
{
  nwl_model_parse(bank, window, win_len, long_pkt, port, prog_ok, rx_error, result->key,
                  result->map, &result->map_count, &result->end_offset, &result->kind,
                  &result->step, &result->type, &result->offset);
}
