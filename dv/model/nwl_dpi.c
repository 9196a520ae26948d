/* ==========================================================================
 * nwl_dpi.c : DPI functions for the reference model and cases
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "nwl_dpi.h"
#include "nwl_model.h"
#include "nwl_prog.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CASE_MAX_BYTES 2048

/* ==========================================================================
 * Bank images and APB list
 * ========================================================================== */
/* One context per parser instance, each with its banks and APB list */
struct dpi_context {
  struct nwl_bank_state banks[NWL_BANKS];
  struct nwl_apb_write  writes[NWL_LOADER_WRITES];
  unsigned              write_count;
  int                   list_ready;
};

static struct dpi_context  dpi_contexts[NWL_CONTEXTS];
static struct dpi_context *dpi = &dpi_contexts[0];
struct nwl_bank_state     *nwl_dpi_banks = dpi_contexts[0].banks;

/* Later calls use the given context; 1 and no change when it does not exist */
int nwl_model_context(int context)
{
  if (context < 0 || context >= (int)NWL_CONTEXTS) {
    fprintf(stderr, "nwl_model_context: context %d does not exist\n", context);
    return 1;
  }
  dpi = &dpi_contexts[context];
  nwl_dpi_banks = dpi->banks;
  return 0;
}

int nwl_dpi_bank_ready(const char *caller, int bank)
{
  if (bank < 0 || bank >= (int)NWL_BANKS) {
    fprintf(stderr, "%s: bank %d does not exist\n", caller, bank);
    return 0;
  }
  if (!nwl_dpi_banks[bank].loaded) {
    fprintf(stderr, "%s: no program loaded in bank %d\n", caller, bank);
    return 0;
  }
  return 1;
}

void nwl_dpi_list(unsigned bank, const struct nwl_entry_ref *refs, unsigned count)
{
  unsigned i;

  dpi->write_count = 0;
  for (i = 0; i < count; i++)
    dpi->write_count += nwl_loader_entry(&nwl_dpi_banks[bank].image, bank, refs[i].table,
                                        refs[i].step, refs[i].index,
                                        dpi->writes + dpi->write_count);
  dpi->list_ready = 1;
}

static void trace_from_environment(void)
{
  const char *trace = getenv("NWL_MODEL_TRACE");

  nwl_model_trace = trace != NULL && trace[0] != '\0' && strcmp(trace, "0") != 0;
}

/* ==========================================================================
 * Program loading
 * ========================================================================== */
int nwl_model_load_bank(int bank, const char *path)
{
  struct nwl_bank_state *state;

  trace_from_environment();
  dpi->list_ready = 0;
  dpi->write_count = 0;
  if (bank < 0 || bank >= (int)NWL_BANKS) {
    fprintf(stderr, "nwl_model_load_bank: bank %d does not exist\n", bank);
    return 1;
  }
  state = &nwl_dpi_banks[bank];
  state->loaded = 0;
  memset(&state->stamp, 0, sizeof state->stamp);
  if (nwl_prog_read(path, &state->image) != 0)
    return 1;
  if (nwl_loader_fill_bank(&state->image, (unsigned)bank, dpi->writes) != NWL_LOADER_WRITES) {
    fprintf(stderr, "nwl_model_load_bank: %s: APB sequence has the wrong length\n", path);
    return 1;
  }
  state->loaded = 1;
  dpi->write_count = NWL_LOADER_WRITES;
  dpi->list_ready = 1;
  return 0;
}

int nwl_model_load(const char *path)
{
  return nwl_model_load_bank(0, path);
}

int nwl_model_copy_bank(int dst, int src)
{
  if (dst < 0 || dst >= (int)NWL_BANKS || !nwl_dpi_bank_ready("nwl_model_copy_bank", src))
    return 1;
  if (dst != src)
    nwl_dpi_banks[dst] = nwl_dpi_banks[src];
  return 0;
}

int nwl_model_apb_len(void)
{
  if (!dpi->list_ready) {
    fprintf(stderr, "nwl_model_apb_len: no program loaded\n");
    return 0;
  }
  return (int)dpi->write_count;
}

/* An index out of range returns an unmapped address, so the write fails. */
void nwl_model_apb_op(int idx, int *addr, int *data)
{
  if (!dpi->list_ready || idx < 0 || (unsigned)idx >= dpi->write_count) {
    fprintf(stderr, "nwl_model_apb_op: write %d does not exist\n", idx);
    *addr = -1;
    *data = 0;
    return;
  }
  *addr = (int)dpi->writes[idx].addr;
  *data = (int)dpi->writes[idx].data;
}

/* ==========================================================================
 * Reference parse
 * ========================================================================== */
void nwl_dpi_packet(const svBitVecVal *window, int win_len, int long_pkt, int port, int prog_ok,
                    int rx_error, struct nwl_packet *packet)
{
  unsigned i;

  for (i = 0; i < NWL_WIN_BYTES; i++)
    packet->window[i] = (uint8_t)(window[i / 4u] >> (8u * (i % 4u)));
  packet->win_len = (unsigned)win_len;
  packet->long_pkt = long_pkt != 0;
  packet->port = (unsigned)port;
  packet->prog_ok = prog_ok != 0;
  packet->rx_error = rx_error != 0;
}

void nwl_dpi_result(const struct nwl_outcome *out, svBitVecVal *key, svBitVecVal *map,
                    int *map_count, int *end_offset, int *exc_kind, int *exc_step, int *exc_type,
                    int *exc_offset)
{
  unsigned i;

  for (i = 0; i < NWL_KEY_BYTES / 4u; i++)
    key[i] = 0;
  for (i = 0; i < NWL_MAP_ENTRIES / 2u; i++)
    map[i] = 0;
  *map_count = 0;
  *end_offset = 0;
  *exc_step = 0;
  *exc_type = 0;
  *exc_offset = 0;
  *exc_kind = -1;
  if (out == NULL)
    return;

  for (i = 0; i < NWL_KEY_BYTES; i++)
    nwl_bits_set((uint32_t *)key, 8u * i, 8, out->key[i]);
  for (i = 0; i < NWL_MAP_ENTRIES; i++)
    nwl_bits_set((uint32_t *)map, 16u * i, 16,
                 ((uint32_t)out->map_type[i] << 8) | out->map_offset[i]);
  *map_count = (int)out->map_count;
  *end_offset = (int)out->end_offset;
  *exc_kind = (int)out->exc_kind;
  *exc_step = (int)out->exc_step;
  *exc_type = (int)out->exc_type;
  *exc_offset = (int)out->exc_offset;
}

/* Bad arguments, or no program in the bank, give kind -1, which never
 * matches a result. */
void nwl_model_parse(int bank, const svBitVecVal *window, int win_len, int long_pkt, int port,
                     int prog_ok, int rx_error, svBitVecVal *key, svBitVecVal *map,
                     int *map_count, int *end_offset, int *exc_kind, int *exc_step,
                     int *exc_type, int *exc_offset)
{
  struct nwl_packet packet;
  struct nwl_outcome outcome;

  nwl_dpi_result(NULL, key, map, map_count, end_offset, exc_kind, exc_step, exc_type,
                 exc_offset);
  if (!nwl_dpi_bank_ready("nwl_model_parse", bank))
    return;
  if (win_len < 1 || win_len > (int)NWL_WIN_BYTES || port < 0 || port >= (int)NWL_PORTS) {
    fprintf(stderr, "nwl_model_parse: win_len %d or port %d out of range\n", win_len, port);
    return;
  }
  nwl_dpi_packet(window, win_len, long_pkt, port, prog_ok, rx_error, &packet);
  nwl_model_run(&nwl_dpi_banks[bank].image, &packet, &outcome);
  nwl_dpi_result(&outcome, key, map, map_count, end_offset, exc_kind, exc_step, exc_type,
                 exc_offset);
}

/* ==========================================================================
 * Stimulus packets
 * ========================================================================== */
void nwl_stim_clear(struct nwl_stim_list *list)
{
  int i;

  for (i = 0; i < list->count; i++)
    free(list->packets[i].bytes);
  free(list->packets);
  list->packets = NULL;
  list->count = 0;
  list->room = 0;
}

uint8_t *nwl_stim_add(struct nwl_stim_list *list, int port, int length)
{
  struct nwl_stim_packet *packet;

  if (list->count == list->room) {
    int grown = list->room ? list->room * 2 : 256;
    struct nwl_stim_packet *bigger = (struct nwl_stim_packet *)realloc(
      list->packets, (size_t)grown * sizeof *bigger);
    if (bigger == NULL)
      return NULL;
    list->packets = bigger;
    list->room = grown;
  }
  packet = &list->packets[list->count];
  packet->bytes = (uint8_t *)malloc((size_t)length);
  if (packet->bytes == NULL)
    return NULL;
  packet->port = port;
  packet->length = length;
  list->count++;
  return packet->bytes;
}

int nwl_stim_len(const struct nwl_stim_list *list, const char *caller, int idx)
{
  if (idx < 0 || idx >= list->count) {
    fprintf(stderr, "%s: %s %d does not exist\n", caller, list->noun, idx);
    return -1;
  }
  return list->packets[idx].length;
}

int nwl_stim_port(const struct nwl_stim_list *list, const char *caller, int idx)
{
  if (idx < 0 || idx >= list->count) {
    fprintf(stderr, "%s: %s %d does not exist\n", caller, list->noun, idx);
    return -1;
  }
  return list->packets[idx].port;
}

int nwl_stim_byte(const struct nwl_stim_list *list, const char *caller, int idx, int pos)
{
  if (idx < 0 || idx >= list->count || pos < 0 || pos >= list->packets[idx].length) {
    fprintf(stderr, "%s: %s %d byte %d does not exist\n", caller, list->noun, idx, pos);
    return -1;
  }
  return list->packets[idx].bytes[pos];
}

/* ==========================================================================
 * Packet case files
 * ========================================================================== */
static struct nwl_stim_list cases = { "case", NULL, 0, 0 };

static int case_line(const char *path, int line_number, char *line)
{
  char *hash = strchr(line, '#');
  char *port_text;
  char *hex;
  char *extra;
  uint8_t *bytes;
  size_t digits;
  size_t i;

  if (hash != NULL)
    *hash = '\0';
  port_text = strtok(line, " \t\r");
  if (port_text == NULL)
    return 0;
  hex = strtok(NULL, " \t\r");
  extra = strtok(NULL, " \t\r");
  if (hex == NULL || extra != NULL) {
    fprintf(stderr, "%s:%d: expected '<port> <hex bytes>'\n", path, line_number);
    return -1;
  }
  if (strlen(port_text) != 1 || port_text[0] < '0' || port_text[0] > '7') {
    fprintf(stderr, "%s:%d: port '%s' is not 0 to 7\n", path, line_number, port_text);
    return -1;
  }
  digits = strlen(hex);
  if (digits % 2u != 0 || digits / 2u > CASE_MAX_BYTES) {
    fprintf(stderr, "%s:%d: packet needs an even number of hex digits, 2 to %d\n", path,
            line_number, 2 * CASE_MAX_BYTES);
    return -1;
  }

  bytes = nwl_stim_add(&cases, port_text[0] - '0', (int)(digits / 2u));
  if (bytes == NULL) {
    fprintf(stderr, "%s: out of memory\n", path);
    return -1;
  }
  for (i = 0; i < digits / 2u; i++) {
    int high = nwl_hex_digit(hex[2 * i]);
    int low = nwl_hex_digit(hex[2 * i + 1]);
    if (high < 0 || low < 0) {
      fprintf(stderr, "%s:%d: bad hex digit in the packet\n", path, line_number);
      return -1;
    }
    bytes[i] = (uint8_t)(high * 16 + low);
  }
  return 0;
}

/* A failed load leaves no packets. */
int nwl_case_load(const char *path)
{
  char *text = nwl_file_text(path);
  char *rest = text;
  char *line;
  int line_number = 0;

  nwl_stim_clear(&cases);
  if (text == NULL) {
    fprintf(stderr, "%s: cannot read the case file\n", path);
    return 1;
  }
  while ((line = nwl_text_line(&rest)) != NULL) {
    line_number++;
    if (case_line(path, line_number, line) != 0) {
      nwl_stim_clear(&cases);
      free(text);
      return 1;
    }
  }
  free(text);
  if (cases.count == 0) {
    fprintf(stderr, "%s: no packets\n", path);
    return 1;
  }
  return 0;
}

int nwl_case_count(void)
{
  return cases.count;
}

int nwl_case_len(int idx)
{
  return nwl_stim_len(&cases, "nwl_case_len", idx);
}

int nwl_case_port(int idx)
{
  return nwl_stim_port(&cases, "nwl_case_port", idx);
}

int nwl_case_byte(int idx, int pos)
{
  return nwl_stim_byte(&cases, "nwl_case_byte", idx, pos);
}

#ifdef __cplusplus
}
#endif
