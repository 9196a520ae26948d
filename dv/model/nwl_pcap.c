/* ==========================================================================
 * nwl_pcap.c : Pcap stimulus and Scapy header offsets over DPI
 * ========================================================================== */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "nwl_dpi.h"
#include "nwl_prog.h"

#ifdef __cplusplus
extern "C" {
#endif

#define PCAP_GLOBAL_BYTES   24u
#define PCAP_RECORD_BYTES   16u
#define PCAP_LINK_ETHERNET  1u
#define PCAP_MAX_BYTES      65535u
#define PCAP_MAP_ENTRIES    12
#define PCAP_PORTS          8
#define PCAP_VERDICTS       4
#define PCAP_EXC_CHECKSUM   9

/* What Scapy says of each packet */
struct pcap_expect {
  int     map_count;
  uint8_t map_type[PCAP_MAP_ENTRIES];
  uint8_t map_offset[PCAP_MAP_ENTRIES];
  int     verdicts;
  uint8_t csum_offset[PCAP_VERDICTS];
  uint8_t csum_passed[PCAP_VERDICTS];
};

static struct nwl_stim_list pcap_packets = { "packet", NULL, 0, 0 };
static struct pcap_expect  *pcap_expects;

static void pcap_clear(void)
{
  nwl_stim_clear(&pcap_packets);
  free(pcap_expects);
  pcap_expects = NULL;
}

/* ==========================================================================
 * Pcap file
 * ========================================================================== */
static uint32_t pcap_word(const uint8_t *at, int big)
{
  if (big)
    return (uint32_t)at[0] << 24 | (uint32_t)at[1] << 16 | (uint32_t)at[2] << 8 | at[3];
  return (uint32_t)at[3] << 24 | (uint32_t)at[2] << 16 | (uint32_t)at[1] << 8 | at[0];
}

static int pcap_read(const char *path)
{
  size_t size = 0;
  uint8_t *data = nwl_file_bytes(path, &size);
  size_t at = PCAP_GLOBAL_BYTES;
  uint32_t magic;
  uint32_t link;
  int big;

  if (data == NULL) {
    fprintf(stderr, "nwl_pcap_load: %s: cannot read the file\n", path);
    return 1;
  }
  if (size < PCAP_GLOBAL_BYTES) {
    fprintf(stderr, "nwl_pcap_load: %s: shorter than a pcap header\n", path);
    free(data);
    return 1;
  }

  /* Microsecond or nanosecond magic, either byte order */
  magic = pcap_word(data, 0);
  if (magic == 0xA1B2C3D4u || magic == 0xA1B23C4Du) {
    big = 0;
  } else if (magic == 0xD4C3B2A1u || magic == 0x4D3CB2A1u) {
    big = 1;
  } else {
    fprintf(stderr, "nwl_pcap_load: %s: magic 0x%08x is not classic pcap\n", path,
            (unsigned)magic);
    free(data);
    return 1;
  }
  link = pcap_word(data + 20, big);
  if (link != PCAP_LINK_ETHERNET) {
    fprintf(stderr, "nwl_pcap_load: %s: link type %u is not Ethernet\n", path, (unsigned)link);
    free(data);
    return 1;
  }

  /* Records */
  while (at < size) {
    uint8_t *bytes;
    uint32_t captured;
    uint32_t original;

    if (size - at < PCAP_RECORD_BYTES) {
      fprintf(stderr, "nwl_pcap_load: %s: record %d header is cut short\n", path,
              pcap_packets.count);
      free(data);
      return 1;
    }
    captured = pcap_word(data + at + 8u, big);
    original = pcap_word(data + at + 12u, big);
    at += PCAP_RECORD_BYTES;
    if (captured == 0 || captured > PCAP_MAX_BYTES || captured > size - at) {
      fprintf(stderr, "nwl_pcap_load: %s: record %d length %u is 0, too large or past the end\n",
              path, pcap_packets.count, (unsigned)captured);
      free(data);
      return 1;
    }
    if (captured != original) {
      fprintf(stderr, "nwl_pcap_load: %s: record %d holds %u of %u bytes\n", path,
              pcap_packets.count, (unsigned)captured, (unsigned)original);
      free(data);
      return 1;
    }
    bytes = nwl_stim_add(&pcap_packets, 0, (int)captured);
    if (bytes == NULL) {
      fprintf(stderr, "nwl_pcap_load: %s: out of memory\n", path);
      free(data);
      return 1;
    }
    memcpy(bytes, data + at, captured);
    at += captured;
  }
  free(data);
  pcap_expects = (struct pcap_expect *)calloc((size_t)pcap_packets.count + 1u,
                                              sizeof *pcap_expects);
  if (pcap_expects == NULL) {
    fprintf(stderr, "nwl_pcap_load: %s: out of memory\n", path);
    return 1;
  }
  return 0;
}

/* ==========================================================================
 * Offsets file
 * ========================================================================== */
/* Decimal digits only, value at most limit. Returns the character after the number. */
static const char *pcap_number(const char *text, long limit, long *value)
{
  long result = 0;

  if (*text < '0' || *text > '9')
    return NULL;
  while (*text >= '0' && *text <= '9') {
    result = result * 10 + (*text - '0');
    if (result > limit)
      return NULL;
    text++;
  }
  *value = result;
  return text;
}

static int pcap_offsets_line(const char *path, int line_number, char *line, int packet_index)
{
  struct pcap_expect *expect = &pcap_expects[packet_index];
  const char *end;
  char *token;
  long value;
  long type;
  int i;

  token = strtok(line, " \t\r");
  end = token ? pcap_number(token, PCAP_PORTS - 1, &value) : NULL;
  if (end == NULL || *end != '\0') {
    fprintf(stderr, "nwl_pcap_load: %s:%d: port is not 0 to 7\n", path, line_number);
    return 1;
  }
  pcap_packets.packets[packet_index].port = (int)value;

  token = strtok(NULL, " \t\r");
  end = token ? pcap_number(token, PCAP_MAP_ENTRIES, &value) : NULL;
  if (end == NULL || *end != '\0') {
    fprintf(stderr, "nwl_pcap_load: %s:%d: count is not 0 to 12\n", path, line_number);
    return 1;
  }
  expect->map_count = (int)value;

  for (i = 0; i < expect->map_count; i++) {
    token = strtok(NULL, " \t\r");
    end = token ? pcap_number(token, 255, &type) : NULL;
    if (end != NULL && *end == ':')
      end = pcap_number(end + 1, 255, &value);
    else
      end = NULL;
    if (end == NULL || *end != '\0') {
      fprintf(stderr, "nwl_pcap_load: %s:%d: entry %d is not <type>:<offset>, 0 to 255\n",
              path, line_number, i);
      return 1;
    }
    expect->map_type[i] = (uint8_t)type;
    expect->map_offset[i] = (uint8_t)value;
  }

  /* Scapy's checksum verdicts, csum:<offset>:ok or csum:<offset>:bad */
  while ((token = strtok(NULL, " \t\r")) != NULL) {
    if (strncmp(token, "csum:", 5) != 0) {
      fprintf(stderr, "nwl_pcap_load: %s:%d: more entries than the count %d\n", path,
              line_number, expect->map_count);
      return 1;
    }
    end = pcap_number(token + 5, 255, &value);
    if (end == NULL || *end != ':' || (strcmp(end + 1, "ok") != 0 && strcmp(end + 1, "bad") != 0) ||
        expect->verdicts == PCAP_VERDICTS) {
      fprintf(stderr, "nwl_pcap_load: %s:%d: verdict '%s' is not csum:<offset>:ok|bad, or one "
              "too many\n", path, line_number, token);
      return 1;
    }
    expect->csum_offset[expect->verdicts] = (uint8_t)value;
    expect->csum_passed[expect->verdicts] = strcmp(end + 1, "ok") == 0;
    expect->verdicts++;
  }
  return 0;
}

/* Blank lines are skipped, every other line is the next packet. */
static int pcap_read_offsets(const char *path, const char *pcap_path)
{
  size_t size = 0;
  char *text = (char *)nwl_file_bytes(path, &size);
  char *rest = text;
  char *line;
  int line_number = 0;
  int lines = 0;

  if (text == NULL) {
    fprintf(stderr, "nwl_pcap_load: %s: cannot read the file\n", path);
    return 1;
  }
  if (strlen(text) != size) {
    fprintf(stderr, "nwl_pcap_load: %s: holds a NUL byte\n", path);
    free(text);
    return 1;
  }
  while ((line = nwl_text_line(&rest)) != NULL) {
    line_number++;
    if (line[strspn(line, " \t\r")] != '\0') {
      if (lines < pcap_packets.count &&
          pcap_offsets_line(path, line_number, line, lines) != 0) {
        free(text);
        return 1;
      }
      lines++;
    }
  }
  free(text);
  if (lines != pcap_packets.count) {
    fprintf(stderr, "nwl_pcap_load: %s has %d packets but %s has %d lines\n", pcap_path,
            pcap_packets.count, path, lines);
    return 1;
  }
  return 0;
}

/* ==========================================================================
 * DPI functions
 * ========================================================================== */
int nwl_pcap_load(const char *pcap_path, const char *offsets_path)
{
  pcap_clear();
  if (pcap_read(pcap_path) != 0 || pcap_read_offsets(offsets_path, pcap_path) != 0) {
    pcap_clear();
    return 1;
  }
  if (pcap_packets.count == 0) {
    fprintf(stderr, "nwl_pcap_load: %s: no packets\n", pcap_path);
    return 1;
  }
  return 0;
}

int nwl_pcap_count(void)
{
  return pcap_packets.count;
}

int nwl_pcap_len(int idx)
{
  return nwl_stim_len(&pcap_packets, "nwl_pcap_len", idx);
}

int nwl_pcap_port(int idx)
{
  return nwl_stim_port(&pcap_packets, "nwl_pcap_port", idx);
}

int nwl_pcap_byte(int idx, int pos)
{
  return nwl_stim_byte(&pcap_packets, "nwl_pcap_byte", idx, pos);
}

static int pcap_exists(const char *caller, int idx)
{
  if (idx >= 0 && idx < pcap_packets.count)
    return 1;
  fprintf(stderr, "%s: packet %d does not exist\n", caller, idx);
  return 0;
}

static int pcap_format_map(char *text, size_t room, int count, const uint8_t *type,
                           const uint8_t *offset)
{
  int used = snprintf(text, room, "%d", count);
  int i;

  for (i = 0; i < count && i < PCAP_MAP_ENTRIES; i++)
    used += snprintf(text + used, room - (size_t)used, " %u:%u", type[i], offset[i]);
  return used;
}

int nwl_pcap_check_map(int idx, const svBitVecVal *map, int map_count)
{
  const struct nwl_stim_packet *packet;
  const struct pcap_expect *expect;
  uint8_t type[PCAP_MAP_ENTRIES];
  uint8_t offset[PCAP_MAP_ENTRIES];
  char expected[128];
  char seen[128];
  int same;
  int i;

  if (!pcap_exists("nwl_pcap_check_map", idx))
    return 1;
  packet = &pcap_packets.packets[idx];
  expect = &pcap_expects[idx];
  for (i = 0; i < PCAP_MAP_ENTRIES; i++) {
    uint32_t entry = (map[i / 2] >> (16 * (i % 2))) & 0xFFFFu;
    type[i] = (uint8_t)(entry >> 8);
    offset[i] = (uint8_t)entry;
  }

  same = map_count == expect->map_count;
  for (i = 0; same && i < map_count; i++)
    same = type[i] == expect->map_type[i] && offset[i] == expect->map_offset[i];
  if (same)
    return 0;

  pcap_format_map(expected, sizeof expected, expect->map_count, expect->map_type,
                  expect->map_offset);
  pcap_format_map(seen, sizeof seen, map_count, type, offset);
  printf("nwl_pcap_check_map: packet %d port %d length %d expected %s seen %s\n", idx,
         packet->port, packet->length, expected, seen);
  return 1;
}

/* Scores an exception record against Scapy's checksum verdicts: CHECKSUM at
 * the first header Scapy calls wrong, else no CHECKSUM. Returns -1 when the
 * packet has no verdict, 0 when the record agrees and 1 when it does not. */
int nwl_pcap_check_csum(int idx, int exc_kind, int exc_offset)
{
  const struct nwl_stim_packet *packet;
  const struct pcap_expect *expect;
  int expected = -1;
  int agree;
  int i;

  if (!pcap_exists("nwl_pcap_check_csum", idx))
    return 1;
  packet = &pcap_packets.packets[idx];
  expect = &pcap_expects[idx];
  if (expect->verdicts == 0)
    return -1;
  for (i = 0; i < expect->verdicts && expected < 0; i++)
    if (!expect->csum_passed[i])
      expected = expect->csum_offset[i];
  if (expected >= 0)
    agree = exc_kind == PCAP_EXC_CHECKSUM && exc_offset == expected;
  else
    agree = exc_kind != PCAP_EXC_CHECKSUM;
  if (agree)
    return 0;
  if (expected >= 0)
    printf("nwl_pcap_check_csum: packet %d port %d length %d: Scapy finds the checksum at %d "
           "wrong, exception %d at offset %d\n", idx, packet->port, packet->length, expected,
           exc_kind, exc_offset);
  else
    printf("nwl_pcap_check_csum: packet %d port %d length %d: Scapy finds every checksum "
           "valid, exception %d at offset %d\n", idx, packet->port, packet->length, exc_kind,
           exc_offset);
  return 1;
}

#ifdef __cplusplus
}
#endif
