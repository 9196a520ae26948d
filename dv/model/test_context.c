/* ==========================================================================
 * test_context.c : Model context self-test
 * ========================================================================== */
#include <stdio.h>

#include "nwl_dpi.h"
#include "test_dpi.h"
#include "test_model.h"

void test_contexts(void)
{
  unsigned int crc_simple;
  unsigned int crc_other;
  int          addr;
  int          data;

  printf("DPI contexts (the error lines below are expected):\n");
  check(nwl_model_context(-1) != 0 && nwl_model_context((int)NWL_CONTEXTS) != 0,
        "contexts -1 and %u refused", NWL_CONTEXTS);

  /* Context 1 and 2 with their own programs and lists */
  check(nwl_model_context(1) == 0 && nwl_model_load_bank(0, CASES "simple.nwl") == 0,
        "simple.nwl in context 1");
  crc_simple = nwl_model_crc(0);
  check(nwl_model_context(2) == 0 && nwl_model_load_bank(0, CASES "tunnel12.nwl") == 0,
        "tunnel12.nwl in context 2");
  crc_other = nwl_model_crc(0);
  check(crc_simple != crc_other, "two programs, two CRCs");
  check(nwl_model_version(0, 5) == 0 && nwl_model_apb_len() < (int)NWL_LOADER_WRITES,
        "stamp in context 2 lists only its changes");

  /* Back to context 1: its bank and its full list are untouched */
  check(nwl_model_context(1) == 0 && nwl_model_crc(0) == crc_simple,
        "context 1 keeps its bank");
  check(nwl_model_apb_len() == (int)NWL_LOADER_WRITES, "context 1 keeps its list of %d writes",
        nwl_model_apb_len());
  nwl_model_apb_op(12, &addr, &data);
  check(addr == 0x070 && data == 0x008, "context 1 list writes bank 0, CMD 0x%03x", data);

  /* Context 0 is the one that calls without a context use */
  check(nwl_model_context(0) == 0, "context 0 selected again");
}
