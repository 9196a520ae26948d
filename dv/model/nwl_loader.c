/* ==========================================================================
 * nwl_loader.c : APB write sequence for a table image
 * ========================================================================== */
#include "nwl_prog.h"

/* Stage the entry in DATA, then write CMD. */
static unsigned put_entry(struct nwl_apb_write *writes, unsigned at, const uint32_t *entry,
                          unsigned words, unsigned command)
{
  unsigned i;

  for (i = 0; i < words; i++) {
    writes[at].addr = NWL_REG_DATA(i);
    writes[at].data = entry[i];
    at++;
  }
  writes[at].addr = NWL_REG_CMD;
  writes[at].data = command;
  return at + 1;
}

unsigned nwl_loader_entry(const struct nwl_image *image, unsigned bank, unsigned table,
                          unsigned step, unsigned index, struct nwl_apb_write *writes)
{
  switch (table) {
  case NWL_TABLE_UCODE:
    return put_entry(writes, 0, image->ucode[step][index], NWL_UC_WORDS32,
                     NWL_CMD(NWL_TABLE_UCODE, bank, 1, step, index));
  case NWL_TABLE_TCAM:
    return put_entry(writes, 0, image->tcam[step][index], NWL_TC_WORDS32,
                     NWL_CMD(NWL_TABLE_TCAM, bank, 1, step, index));
  default:
    return put_entry(writes, 0, image->port[index], NWL_PORT_WORDS32,
                     NWL_CMD(NWL_TABLE_PORT, bank, 1, 0, index));
  }
}

unsigned nwl_loader_fill_bank(const struct nwl_image *image, unsigned bank,
                              struct nwl_apb_write *writes)
{
  unsigned at = 0;
  unsigned step;
  unsigned index;

  /* Microcode */
  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      at += nwl_loader_entry(image, bank, NWL_TABLE_UCODE, step, index, writes + at);

  /* Transitions */
  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_TCAM_ENTRIES; index++)
      at += nwl_loader_entry(image, bank, NWL_TABLE_TCAM, step, index, writes + at);

  /* Port start entries */
  for (index = 0; index < NWL_PORTS; index++)
    at += nwl_loader_entry(image, bank, NWL_TABLE_PORT, 0, index, writes + at);

  return at;
}

unsigned nwl_loader_fill(const struct nwl_image *image, struct nwl_apb_write *writes)
{
  return nwl_loader_fill_bank(image, 0, writes);
}
