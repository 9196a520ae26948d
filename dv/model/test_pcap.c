/* ==========================================================================
 * test_pcap.c : Model header maps against Scapy offsets
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "nwl_model.h"
#include "test_check.h"
#include "test_dpi.h"

#define PATH_BYTES 512

static const char *join(char *path, const char *dir, const char *name)
{
  snprintf(path, PATH_BYTES, "%s/%s", dir, name);
  return path;
}

/* ==========================================================================
 * Pcap variants
 * ========================================================================== */
static void swap_bytes(unsigned char *at, int count)
{
  int i;

  for (i = 0; i < count / 2; i++) {
    unsigned char byte = at[i];
    at[i] = at[count - 1 - i];
    at[count - 1 - i] = byte;
  }
}

static long little_word(const unsigned char *at)
{
  return (long)at[0] | (long)at[1] << 8 | (long)at[2] << 16 | (long)at[3] << 24;
}

/* Copies a little-endian pcap, optionally in big-endian order, with the
 * nanosecond magic or with another link type. Returns 0 on success. */
static int pcap_variant(const char *from, const char *to, int big, int nano, unsigned link)
{
  FILE *file = fopen(from, "rb");
  unsigned char *data;
  long size;
  long at;
  int ok;

  if (file == NULL || fseek(file, 0, SEEK_END) != 0 || (size = ftell(file)) < 24) {
    if (file != NULL)
      fclose(file);
    return 1;
  }
  rewind(file);
  data = (unsigned char *)malloc((size_t)size);
  ok = data != NULL && fread(data, 1, (size_t)size, file) == (size_t)size;
  fclose(file);
  if (!ok || memcmp(data, "\xd4\xc3\xb2\xa1", 4) != 0) {
    free(data);
    return 1;
  }

  /* Global header, then each record header */
  if (nano) {
    data[0] = 0x4D;
    data[1] = 0x3C;
  }
  data[20] = (unsigned char)link;
  data[21] = (unsigned char)(link >> 8);
  if (big) {
    swap_bytes(data, 4);
    swap_bytes(data + 4, 2);
    swap_bytes(data + 6, 2);
    for (at = 8; at < 24; at += 4)
      swap_bytes(data + at, 4);
    at = 24;
    while (at + 16 <= size) {
      long captured = little_word(data + at + 8);
      swap_bytes(data + at, 4);
      swap_bytes(data + at + 4, 4);
      swap_bytes(data + at + 8, 4);
      swap_bytes(data + at + 12, 4);
      at += 16 + captured;
    }
  }

  file = fopen(to, "wb");
  ok = file != NULL && fwrite(data, 1, (size_t)size, file) == (size_t)size;
  if (file != NULL && fclose(file) != 0)
    ok = 0;
  free(data);
  return !ok;
}

/* ==========================================================================
 * Reader
 * ========================================================================== */
static void test_reader(const char *scapy)
{
  char pcap[PATH_BYTES];
  char offsets[PATH_BYTES];
  char other[PATH_BYTES];
  char variant[PATH_BYTES];
  unsigned char *bytes;
  int *lengths;
  int count;
  int total = 0;
  int at;
  int i;
  int j;
  svBitVecVal map[6];

  join(pcap, scapy, "simple.pcap");
  join(offsets, scapy, "simple.offsets");
  join(other, scapy, "tunnel12.offsets");
  join(variant, scapy, "variant.pcap");

  /* Native order */
  check(nwl_pcap_load(pcap, offsets) == 0, "%s loads", pcap);
  count = nwl_pcap_count();
  check(count > 0, "simple.pcap holds packets");
  lengths = (int *)calloc((size_t)count + 1u, sizeof *lengths);
  for (i = 0; lengths != NULL && i < count; i++) {
    lengths[i] = nwl_pcap_len(i);
    total += lengths[i];
  }
  bytes = (unsigned char *)malloc((size_t)total + 1u);
  if (lengths == NULL || bytes == NULL) {
    check(0, "out of memory");
    free(lengths);
    free(bytes);
    return;
  }
  for (i = 0, at = 0; i < count; i++)
    for (j = 0; j < lengths[i]; j++)
      bytes[at++] = (unsigned char)nwl_pcap_byte(i, j);
  check(lengths[0] >= 64 && nwl_pcap_byte(0, 0) >= 0, "first packet readable");
  check(nwl_pcap_port(0) >= 0 && nwl_pcap_port(0) <= 7, "first packet port");

  /* Map check must be able to fail */
  memset(map, 0, sizeof map);
  printf("Reader misuse (the error lines below are expected):\n");
  check(nwl_pcap_check_map(0, map, 0) != 0, "empty map refused for packet 0");
  check(nwl_pcap_check_map(count, map, 0) != 0, "map check past the last packet");
  check(nwl_pcap_len(count) == -1 && nwl_pcap_port(-1) == -1 &&
          nwl_pcap_byte(0, lengths[0]) == -1,
        "range checks");

  /* Big-endian and nanosecond copies read the same bytes */
  check(pcap_variant(pcap, variant, 1, 0, 1) == 0, "big-endian copy written");
  check(nwl_pcap_load(variant, offsets) == 0, "big-endian copy loads");
  check(nwl_pcap_count() == count, "big-endian packet count");
  for (i = 0, at = 0; i < count && i < nwl_pcap_count(); at += lengths[i++]) {
    int same = nwl_pcap_len(i) == lengths[i];
    for (j = 0; same && j < lengths[i]; j++)
      same = nwl_pcap_byte(i, j) == bytes[at + j];
    check(same, "big-endian packet %d matches the native read", i);
  }
  check(pcap_variant(pcap, variant, 0, 1, 1) == 0, "nanosecond copy written");
  check(nwl_pcap_load(variant, offsets) == 0 && nwl_pcap_count() == count,
        "nanosecond copy loads");
  check(pcap_variant(pcap, variant, 1, 1, 1) == 0, "big-endian nanosecond copy written");
  check(nwl_pcap_load(variant, offsets) == 0 && nwl_pcap_count() == count,
        "big-endian nanosecond copy loads");

  /* Refusals */
  check(pcap_variant(pcap, variant, 0, 0, 101) == 0, "raw IP copy written");
  check(nwl_pcap_load(variant, offsets) != 0 && nwl_pcap_count() == 0, "raw IP link refused");
  check(nwl_pcap_load(pcap, other) != 0 && nwl_pcap_count() == 0,
        "packet count mismatch refused");
  check(nwl_pcap_load(offsets, offsets) != 0, "text file refused as pcap");
  check(nwl_pcap_load(pcap, pcap) != 0, "pcap refused as offsets");
  remove(variant);
  printf("reader: %d packets, %d bytes\n", count, total);
  free(lengths);
  free(bytes);
}

/* ==========================================================================
 * Model against Scapy
 * ========================================================================== */
/* One exception name per packet, or NULL when the set has no endings file */
static char (*read_endings(const char *path, int count))[16]
{
  char (*names)[16];
  FILE *file = fopen(path, "r");
  char line[64];
  int lines = 0;

  if (file == NULL)
    return NULL;
  names = calloc((size_t)count + 1u, sizeof *names);
  while (names != NULL && fgets(line, sizeof line, file) != NULL) {
    line[strcspn(line, " \r\n")] = '\0';
    if (lines < count)
      snprintf(names[lines], sizeof names[lines], "%.15s", line);
    lines++;
  }
  fclose(file);
  check(names != NULL && lines == count, "%s holds %d lines for %d packets", path, lines, count);
  return names;
}

static void test_set(const char *cases, const char *scapy, const char *name, const char *prog,
                     int endings)
{
  char path[PATH_BYTES];
  char pcap[PATH_BYTES];
  char offsets[PATH_BYTES];
  char (*expected)[16] = NULL;
  int disagree = 0;
  int excepted = 0;
  int kinds = 0;
  int verdicts = 0;
  int csum_differ = 0;
  int checksums = 0;
  int count;
  int i;

  snprintf(path, sizeof path, "%s/%s.nwl", cases, prog);
  snprintf(pcap, sizeof pcap, "%s/%s.pcap", scapy, name);
  snprintf(offsets, sizeof offsets, "%s/%s.offsets", scapy, name);
  check(nwl_model_load(path) == 0, "%s loads", path);
  check(nwl_pcap_load(pcap, offsets) == 0, "%s and %s load", pcap, offsets);
  count = nwl_pcap_count();
  check(count > 0, "%s holds packets", pcap);
  if (endings) {
    snprintf(path, sizeof path, "%s/%s.endings", scapy, name);
    expected = read_endings(path, count);
    check(expected != NULL, "%s loads", path);
  }

  for (i = 0; i < count; i++) {
    svBitVecVal window[NWL_WIN_BYTES / 4u];
    struct dpi_parse p;
    int length = nwl_pcap_len(i);
    int win_len = length < (int)NWL_WIN_BYTES ? length : (int)NWL_WIN_BYTES;
    int j;

    memset(window, 0, sizeof window);
    for (j = 0; j < win_len; j++)
      window[j / 4] |= (svBitVecVal)nwl_pcap_byte(i, j) << (8 * (j % 4));
    parse_dpi(0, window, win_len, length > (int)NWL_WIN_BYTES, nwl_pcap_port(i), 1, 0, &p);
    check(p.kind >= 0, "%s packet %d parsed", name, i);
    if (p.kind > 0)
      excepted++;
    if (nwl_pcap_check_map(i, p.map, p.map_count) != 0) {
      disagree++;
      check(0, "%s packet %d map, model exception %s at step %d, end offset %d", name, i,
            p.kind >= 0 ? nwl_exc_name((unsigned)p.kind) : "none (parse refused)", p.step,
            p.end_offset);
    }
    if (p.kind == 9)
      checksums++;
    switch (nwl_pcap_check_csum(i, p.kind, p.offset)) {
    case -1:
      break;
    case 0:
      verdicts++;
      break;
    default:
      verdicts++;
      csum_differ++;
      check(0, "%s packet %d checksum verdict, model exception %s at step %d offset %d", name, i,
            p.kind >= 0 ? nwl_exc_name((unsigned)p.kind) : "none", p.step, p.offset);
    }
    if (expected != NULL && p.kind >= 0 &&
        strcmp(expected[i], nwl_exc_name((unsigned)p.kind)) != 0) {
      kinds++;
      check(0, "%s packet %d ends in %s, model exception %s at step %d type 0x%02x offset %d",
            name, i, expected[i], nwl_exc_name((unsigned)p.kind), p.step, p.type, p.offset);
    }
  }
  printf("%s: %d packets, %d disagreements, %d model exceptions", name, count, disagree,
         excepted);
  if (endings)
    printf(", %d exception kinds differ", kinds);
  printf(", %d checksum verdicts of which %d differ, %d CHECKSUM\n", verdicts, csum_differ,
         checksums);
  if (strcmp(name, "csum") == 0)
    check(verdicts > count - count / 10 && checksums > count / 4 && checksums < count - count / 4,
          "csum: a verdict for nine packets in ten, and a mix of valid and wrong checksums");
  free(expected);
}

/* ==========================================================================
 * Main
 * ========================================================================== */
int main(int argc, char **argv)
{
  setvbuf(stdout, NULL, _IONBF, 0);
  if (argc != 3) {
    printf("usage: test_pcap CASES_DIR SCAPY_DIR\nTEST FAILED\n");
    return 2;
  }
  test_reader(argv[2]);
  test_set(argv[1], argv[2], "simple", "simple", 0);
  test_set(argv[1], argv[2], "tunnel12", "tunnel12", 0);
  test_set(argv[1], argv[2], "std", "std", 1);
  test_set(argv[1], argv[2], "csum", "std", 1);

  return check_summary();
}
