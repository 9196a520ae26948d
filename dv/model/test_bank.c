/* ==========================================================================
 * test_bank.c : Bank image, check, stamp and rewrite self-test
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "nwl_check.h"
#include "nwl_dpi.h"
#include "nwl_rewrite.h"
#include "test_dpi.h"
#include "test_model.h"

/* zlib.crc32 of the zero image and of the image with every entry bit set */
#define CRC_ZERO_IMAGE 0x48B1A3C7u
#define CRC_ONES_IMAGE 0x760C9D36u
#define CRC_CHECK_TEXT 0xCBF43926u

#define REWRITE_SEEDS  200
#define CASE_PACKETS   256

static struct nwl_image scratch;
static struct nwl_image other;

/* ==========================================================================
 * Helpers
 * ========================================================================== */
static struct nwl_image *new_image(void)
{
  struct nwl_image *image = (struct nwl_image *)calloc(1, sizeof(struct nwl_image));

  if (image == NULL) {
    printf("out of memory\n");
    exit(1);
  }
  return image;
}

/* Replays the prepared APB list on an image as the staging registers would,
 * keeping DATA between commands and taking only the entry's bits. */
static int apb_replay(struct nwl_image *image, unsigned bank)
{
  uint32_t data[NWL_DATA_WORDS];
  int count = nwl_model_apb_len();
  int ok = 1;
  int i;

  memset(data, 0, sizeof data);
  for (i = 0; i < count; i++) {
    int addr;
    int value;
    unsigned command;
    unsigned step;
    unsigned index;

    nwl_model_apb_op(i, &addr, &value);
    if (addr >= (int)NWL_REG_DATA(0) && addr <= (int)NWL_REG_DATA(NWL_DATA_WORDS - 1u)) {
      data[((unsigned)addr - NWL_REG_DATA(0)) / 4u] = (uint32_t)value;
      continue;
    }
    command = (unsigned)value;
    if (addr != (int)NWL_REG_CMD || (command >> 2 & 1u) != bank || !(command >> 3 & 1u)) {
      ok = 0;
      continue;
    }
    step = command >> 4 & 15u;
    index = command >> 8 & 31u;
    switch (command & 3u) {
    case NWL_TABLE_UCODE:
      memcpy(image->ucode[step][index], data, sizeof image->ucode[step][index]);
      break;
    case NWL_TABLE_TCAM:
      memcpy(image->tcam[step][index], data, sizeof image->tcam[step][index]);
      image->tcam[step][index][2] &= 0x7FFFFFu;
      break;
    default:
      image->port[index][0] = data[0] & 0x1FFFu;
      break;
    }
  }
  return ok;
}

/* Replays the list on scratch, which holds the image before the list */
static int replay_matches(unsigned bank)
{
  return apb_replay(&scratch, bank) &&
         memcmp(&scratch, &nwl_dpi_banks[bank].image, sizeof scratch) == 0;
}

static void fill_garbage(struct nwl_image *image)
{
  memset(image, 0xA5, sizeof *image);
}

static void expect_check(const char *label, const struct nwl_image *image, unsigned rule,
                         unsigned step, unsigned index)
{
  struct nwl_check_result result;
  int pass = nwl_image_check(image, &result);

  check(pass == (rule == NWL_RULE_NONE) && result.rule == rule && result.step == step &&
          result.index == index,
        "%s: check %d %s step %u index %u, expected %s step %u index %u", label, pass,
        nwl_rule_name(result.rule), result.step, result.index, nwl_rule_name(rule), step, index);
}

static int outcome_equal(const struct nwl_outcome *a, const struct nwl_outcome *b)
{
  return memcmp(a, b, sizeof *a) == 0;
}

/* ==========================================================================
 * Packets of the case files
 * ========================================================================== */
struct case_set {
  int     count;
  int     length[CASE_PACKETS];
  int     port[CASE_PACKETS];
  uint8_t bytes[CASE_PACKETS][NWL_WIN_BYTES];
};

static struct case_set case_set;

/* Packets of the case files of a NULL-ended list */
static void cases_load(const char *const *paths)
{
  int i;

  case_set.count = 0;
  for (; *paths != NULL; paths++) {
    if (nwl_case_load(*paths) != 0) {
      check(0, "%s: case file rejected", *paths);
      continue;
    }
    for (i = 0; i < nwl_case_count() && case_set.count < CASE_PACKETS; i++) {
      int j;

      case_set.length[case_set.count] = nwl_case_len(i);
      case_set.port[case_set.count] = nwl_case_port(i);
      for (j = 0; j < (int)NWL_WIN_BYTES && j < nwl_case_len(i); j++)
        case_set.bytes[case_set.count][j] = (uint8_t)nwl_case_byte(i, j);
      case_set.count++;
    }
  }
}

static void packet_of(int i, struct nwl_packet *packet)
{
  memset(packet, 0, sizeof *packet);
  memcpy(packet->window, case_set.bytes[i], NWL_WIN_BYTES);
  packet->win_len = case_set.length[i] < (int)NWL_WIN_BYTES ? (unsigned)case_set.length[i]
                                                             : NWL_WIN_BYTES;
  packet->long_pkt = case_set.length[i] > (int)NWL_WIN_BYTES;
  packet->port = (unsigned)case_set.port[i];
  packet->prog_ok = 1;
}

/* ==========================================================================
 * CRC
 * ========================================================================== */
static FILE *crc_list;

static void dump_image(const char *dir, const char *name, const struct nwl_image *image)
{
  static uint8_t bytes[NWL_IMAGE_BYTES];
  char path[512];
  FILE *file;

  if (dir == NULL || crc_list == NULL)
    return;
  nwl_image_bytes(image, bytes);
  snprintf(path, sizeof path, "%s/%s.bin", dir, name);
  file = fopen(path, "wb");
  check(file != NULL && fwrite(bytes, 1, sizeof bytes, file) == sizeof bytes,
        "CRC: cannot write %s", path);
  if (file != NULL)
    fclose(file);
  fprintf(crc_list, "%s.bin %08x\n", name, nwl_image_crc(image));
}

static void test_crc(const char *dir)
{
  static uint8_t bytes[NWL_IMAGE_BYTES];
  struct nwl_image *image = new_image();
  char path[512];
  unsigned i;

  check(NWL_IMAGE_BYTES == 28032u && NWL_IMAGE_ENTRIES == 584u, "image is %u bytes, %u entries",
        NWL_IMAGE_BYTES, NWL_IMAGE_ENTRIES);
  check(nwl_crc32(0, (const uint8_t *)"123456789", 9) == CRC_CHECK_TEXT,
        "CRC-32 check value 0x%08x", nwl_crc32(0, (const uint8_t *)"123456789", 9));
  check(nwl_image_crc(image) == CRC_ZERO_IMAGE, "CRC of the zero image 0x%08x",
        nwl_image_crc(image));

  /* Bits above each entry are not part of the image */
  memset(image, 0xFF, sizeof *image);
  check(nwl_image_crc(image) == CRC_ONES_IMAGE, "CRC of the all-ones image 0x%08x",
        nwl_image_crc(image));
  nwl_image_bytes(image, bytes);
  check(bytes[0] == 0xFF && bytes[1] == 0x1F && bytes[2] == 0 && bytes[47] == 0,
        "port entry bytes");
  check(bytes[8 * 48 + 47] == 0xFF && bytes[8 * 48 + 48] == 0xFF, "microcode entry bytes");
  check(bytes[24 * 48 + 10] == 0x7F && bytes[24 * 48 + 11] == 0 && bytes[24 * 48 + 9] == 0xFF,
        "transition entry bytes");
  check(bytes[(8 + 48) * 48] == 0xFF && bytes[(8 + 48) * 48 + 10] == 0xFF,
        "step 1 starts with its words");

  /* Entry bit b is bit b mod 8 of byte b/8 */
  memset(image, 0, sizeof *image);
  nwl_bits_set(image->ucode[1][2], 379, 1, 1);
  nwl_bits_set(image->tcam[11][31], 86, 1, 1);
  nwl_bits_set(image->port[7], 12, 1, 1);
  nwl_image_bytes(image, bytes);
  for (i = 0; i < NWL_IMAGE_BYTES; i++)
    if (bytes[i] != 0 && i != (8 + 48 + 2) * 48 + 47 && i != 28032u - 48u + 10u &&
        i != 7 * 48 + 1)
      break;
  check(i == NWL_IMAGE_BYTES && bytes[(8 + 48 + 2) * 48 + 47] == 0x08 &&
          bytes[28032u - 48u + 10u] == 0x40 && bytes[7 * 48 + 1] == 0x10,
        "single bits land in their bytes");

  /* Images for the independent CRC in the make rule */
  if (dir != NULL) {
    snprintf(path, sizeof path, "%s/crc.list", dir);
    crc_list = fopen(path, "w");
    check(crc_list != NULL, "CRC: cannot write %s", path);
  }
  dump_image(dir, "single_bits", image);
  if (nwl_prog_read(CASES "std.nwl", image) == 0)
    dump_image(dir, "std", image);
  if (nwl_prog_read(CASES "tunnel12.nwl", image) == 0)
    dump_image(dir, "tunnel12", image);
  if (nwl_prog_read(CASES "exc.nwl", image) == 0)
    dump_image(dir, "exc", image);
  free(image);
}

/* ==========================================================================
 * Rules, each alone
 * ========================================================================== */
static const char chain_program[] =
  "port 0 index 0\n"
  "port 5 index 9 valid 0\n"
  "word 0-11 0 type 0x10 sel P0 size CONST c1 14\n"
  "  field 0 bit 96 width 16\n"
  "  pipe 0 F0\n"
  "  key 0 copy 0 at 0 bytes 12\n"
  "  key 1 value F0 at 12 bytes 2\n"
  "word 3 7 type 0x77 sel CONST size CONST c1 4\n"
  "word 5 2 type 0x52 sel CONST size CONST c1 4\n"
  "tran 0-11 0 type 0x10 action CONTINUE next 0\n"
  "tran 0-11 1 action DONE\n";

static void test_rules(void)
{
  struct nwl_image *base = new_image();
  struct nwl_image *image = new_image();
  unsigned kw = NWL_UC_KW(3);

  if (program(chain_program, base) != 0)
    return;
  expect_check("chain program", base, NWL_RULE_NONE, 0, 0);

  /* REACH */
  *image = *base;
  nwl_bits_set(image->ucode[4][0], NWL_UC_VALID, 1, 0);
  expect_check("reachable word invalid", image, NWL_RULE_REACH, 4, 0);

  /* EXTRACT */
  *image = *base;
  nwl_bits_set(image->ucode[3][7], NWL_UC_EXT(5), 16, 1u | (499u << 2) | (12u << 11));
  expect_check("field ends at region bit 511", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[3][7], NWL_UC_EXT(5), 16, 1u | (500u << 2) | (12u << 11));
  expect_check("field ends past region bit 511", image, NWL_RULE_EXTRACT, 3, 7);
  nwl_bits_set(image->ucode[3][7], NWL_UC_EXT(5), 16, 0u | (500u << 2) | (12u << 11));
  expect_check("disabled field past bit 511", image, NWL_RULE_NONE, 0, 0);

  /* COPY */
  *image = *base;
  nwl_bits_set(image->ucode[5][2], kw, 18, 3u | (60u << 2) | (0u << 8) | (3u << 14));
  expect_check("copy ends at region byte 63", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[5][2], kw, 18, 3u | (61u << 2) | (0u << 8) | (3u << 14));
  expect_check("copy ends at region byte 64", image, NWL_RULE_COPY, 5, 2);
  nwl_bits_set(image->ucode[5][2], kw, 18, 2u | (61u << 2) | (0u << 8) | (3u << 14));
  expect_check("disabled copy past byte 63", image, NWL_RULE_NONE, 0, 0);

  /* KEY */
  *image = *base;
  nwl_bits_set(image->ucode[5][2], kw, 18, 1u | (60u << 8) | (3u << 14));
  expect_check("value write ends at key byte 63", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[5][2], kw, 18, 1u | (61u << 8) | (3u << 14));
  expect_check("value write ends at key byte 64", image, NWL_RULE_KEY, 5, 2);
  nwl_bits_set(image->ucode[5][2], kw, 18, 1u | (63u << 8) | (12u << 14));
  expect_check("value write of count_m1 12 is one byte", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[5][2], kw, 18, 3u | (48u << 8) | (15u << 14));
  expect_check("copy of 16 bytes ends at key byte 63", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[5][2], kw, 18, 3u | (49u << 8) | (15u << 14));
  expect_check("copy of 16 bytes ends at key byte 64", image, NWL_RULE_KEY, 5, 2);

  /* OPCODE */
  *image = *base;
  nwl_bits_set(image->ucode[3][7], NWL_UC_PIPE(2) + NWL_PIPE_OP(4), 4, 11);
  expect_check("opcode 11", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[3][7], NWL_UC_PIPE(2) + NWL_PIPE_OP(4), 4, 12);
  expect_check("opcode 12, CTZ", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[3][7], NWL_UC_PIPE(2) + NWL_PIPE_OP(4), 4, 13);
  expect_check("opcode 13 in an unused pipeline", image, NWL_RULE_OPCODE, 3, 7);
  nwl_bits_set(image->ucode[3][7], NWL_UC_PIPE(1) + NWL_PIPE_OP(2), 4, 14);
  expect_check("opcode 14", image, NWL_RULE_OPCODE, 3, 7);
  *image = *base;
  nwl_bits_set(image->ucode[6][0], NWL_UC_PIPE(0) + NWL_PIPE_OP(1), 4, 15);
  expect_check("opcode 15", image, NWL_RULE_OPCODE, 6, 0);

  /* SOURCE */
  *image = *base;
  nwl_bits_set(image->ucode[5][2], NWL_UC_SEL, 3, 4);
  expect_check("select ITE", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[5][2], NWL_UC_SEL, 3, 5);
  expect_check("select source 5", image, NWL_RULE_SOURCE, 5, 2);
  *image = *base;
  nwl_bits_set(image->ucode[5][2], NWL_UC_SIZE, 3, 7);
  expect_check("size source 7", image, NWL_RULE_SOURCE, 5, 2);
  *image = *base;
  nwl_bits_set(image->ucode[5][2], kw, 18, 1u | (14u << 2) | (10u << 8));
  expect_check("value source 14", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[5][2], kw, 18, 1u | (15u << 2) | (10u << 8));
  expect_check("value source 15", image, NWL_RULE_SOURCE, 5, 2);
  nwl_bits_set(image->ucode[5][2], kw, 18, 1u | (16u << 2) | (10u << 8));
  expect_check("value source 16 is above 14", image, NWL_RULE_SOURCE, 5, 2);
  nwl_bits_set(image->ucode[5][2], kw, 18, 0u | (15u << 2) | (10u << 8));
  expect_check("disabled value write of source 15", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[5][2], kw, 18, 3u | (40u << 2) | (10u << 8));
  expect_check("copy from region byte 40", image, NWL_RULE_NONE, 0, 0);

  /* ACTION */
  *image = *base;
  nwl_bits_set(image->tcam[6][9], NWL_TC_ACTION, 2, 3);
  expect_check("invalid entry with action 3", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->tcam[6][9], NWL_TC_VALID, 1, 1);
  expect_check("action 3", image, NWL_RULE_ACTION, 6, 9);

  /* Unused content of invalid entries */
  *image = *base;
  memset(image->ucode[2][9], 0xFF, sizeof image->ucode[2][9]);
  nwl_bits_set(image->ucode[2][9], NWL_UC_VALID, 1, 0);
  memset(image->tcam[2][20], 0xFF, sizeof image->tcam[2][20]);
  nwl_bits_set(image->tcam[2][20], NWL_TC_VALID, 1, 0);
  image->port[3][0] = 0x1FFEu;
  expect_check("invalid entries with every other bit set", image, NWL_RULE_NONE, 0, 0);

  /* First failure in image order, lowest rule within an entry */
  *image = *base;
  nwl_bits_set(image->ucode[3][7], NWL_UC_PIPE(0) + NWL_PIPE_OP(2), 4, 13);
  nwl_bits_set(image->ucode[3][7], NWL_UC_EXT(0), 16, 1u | (511u << 2) | (1u << 11));
  nwl_bits_set(image->tcam[2][31], NWL_TC_VALID, 1, 1);
  nwl_bits_set(image->tcam[2][31], NWL_TC_ACTION, 2, 3);
  nwl_bits_set(image->ucode[3][0], NWL_UC_SIZE, 3, 6);
  expect_check("transitions of step 2 before the words of step 3", image, NWL_RULE_ACTION, 2,
               31);
  nwl_bits_set(image->tcam[2][31], NWL_TC_ACTION, 2, 0);
  expect_check("word 0 before word 7", image, NWL_RULE_SOURCE, 3, 0);
  nwl_bits_set(image->ucode[3][0], NWL_UC_SIZE, 3, 3);
  expect_check("EXTRACT before OPCODE in one word", image, NWL_RULE_EXTRACT, 3, 7);
  *image = *base;
  nwl_bits_set(image->ucode[7][0], NWL_UC_VALID, 1, 0);
  nwl_bits_set(image->ucode[7][1], NWL_UC_VALID, 1, 1);
  nwl_bits_set(image->ucode[7][1], NWL_UC_SEL, 3, 7);
  expect_check("REACH at word 0 before SOURCE at word 1", image, NWL_RULE_REACH, 7, 0);

  free(base);
  free(image);
}

/* ==========================================================================
 * Reachability
 * ========================================================================== */
static void test_reach(void)
{
  static const char text[] =
    "port 0 index 0\n"
    "port 1 index 0\n"
    "port 2 index 2 valid 0\n"
    "port 3 index 4\n"
    "word 0 0 type 0x10 sel CONST size CONST c1 4\n"
    "word 0 1 type 0x2A sel CONST size CONST c1 4\n"
    "word 0 4 type 0x2A valid 0\n"
    "tran 0 0 type 0x10 tmask 0xF0 select 0x800 action CONTINUE next 3\n"
    "tran 0 1 type 0x20 tmask 0xF0 action CONTINUE next 5\n"
    "tran 0 2 type 0x10 action DONE next 6\n"
    "tran 0 3 type 0x10 action REJECT next 7\n"
    "tran 0 4 type 0x10 valid 0 action CONTINUE next 8\n"
    "tran 0 5 type 0x2A action CONTINUE next 10\n"
    "word 1 3 type 0x1A sel CONST size CONST c1 4\n"
    "tran 1 0 type 0x10 tmask 0xF0 action CONTINUE next 0\n"
    "tran 1 1 type 0x1B action CONTINUE next 1\n"
    "tran 1 2 type 0x1B tmask 0xFE action CONTINUE next 2\n"
    "word 2 0 type 0x01 sel CONST size CONST c1 4\n"
    "word 2 2 type 0x01 sel CONST size CONST c1 4\n"
    "word 11 0 type 0x01 sel CONST size CONST c1 4\n"
    "tran 11 0 action CONTINUE next 6\n";
  struct nwl_image *image = new_image();
  uint16_t sets[NWL_STEPS];

  if (program(text, image) != 0)
    return;
  nwl_reach_sets(image, sets);
  check(sets[0] == 0x0011u, "step 0 set 0x%04x: valid ports only", sets[0]);
  check(sets[1] == 0x0008u,
        "step 1 set 0x%04x: masked type, no DONE, REJECT, invalid entry or invalid word",
        sets[1]);
  check(sets[2] == 0x0005u, "step 2 set 0x%04x: type mask 0xF0 and 0xFE, not exact 0x1B",
        sets[2]);
  check(sets[3] == 0 && sets[11] == 0, "steps 3 and 11 unreachable");
  expect_check("invalid word reached from a port", image, NWL_RULE_REACH, 0, 4);

  /* Made valid, the 0x2A word passes its type on, to word 5 as well */
  nwl_bits_set(image->ucode[0][4], NWL_UC_VALID, 1, 1);
  nwl_reach_sets(image, sets);
  check(sets[1] == 0x0428u, "valid 0x2A word at step 0 reaches words 5 and 10: 0x%04x",
        sets[1]);
  expect_check("word 5 of step 1 is reachable through type mask 0xF0", image, NWL_RULE_REACH,
               1, 5);

  /* Ports in index order */
  if (program(text, image) != 0)
    return;
  nwl_bits_set(image->port[2], NWL_PORT_VALID, 1, 1);
  expect_check("invalid port entry made valid", image, NWL_RULE_REACH, 0, 2);

  /* Step 11 continues to nothing, step 10 reaches its set */
  if (program(chain_program, image) != 0)
    return;
  nwl_bits_set(image->tcam[11][2], 0, 87, 0);
  nwl_bits_set(image->tcam[11][2], NWL_TC_VALID, 1, 1);
  nwl_bits_set(image->tcam[11][2], NWL_TC_NEXT, 4, 9);
  expect_check("CONTINUE at step 11 adds nothing", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->tcam[10][2], 0, 87, 0);
  nwl_bits_set(image->tcam[10][2], NWL_TC_VALID, 1, 1);
  nwl_bits_set(image->tcam[10][2], NWL_TC_NEXT, 4, 9);
  nwl_bits_set(image->tcam[10][2], NWL_TC_VALUE, 32, 0x12345678u);
  nwl_bits_set(image->tcam[10][2], NWL_TC_MASK, 32, 0xFFFFFFFFu);
  expect_check("select part not considered", image, NWL_RULE_REACH, 11, 9);
  free(image);
}

/* ==========================================================================
 * Banks over DPI
 * ========================================================================== */
static void test_bank_dpi(void)
{
  svBitVecVal window[32];
  struct dpi_parse p[2];
  int addr;
  int data;
  int rule;
  int step;
  int index;
  int i;
  int bank;
  struct nwl_outcome out;

  printf("DPI bank misuse (the error lines below are expected):\n");
  check(nwl_model_load_bank(2, CASES "std.nwl") != 0, "bank 2 refused");
  check(nwl_model_crc(3) == 0, "CRC of bank 3 is 0");
  check(nwl_model_check(-1, &rule, &step, &index) == 0 && rule == -1, "check of bank -1");
  check(nwl_model_rewrite(7, 1, 1, 1) == -1, "rewrite of bank 7 refused");

  /* Two programs, one per bank */
  check(nwl_model_load_bank(0, CASES "simple.nwl") == 0, "simple.nwl in bank 0");
  check(nwl_model_load_bank(1, CASES "std.nwl") == 0, "std.nwl in bank 1");
  check(nwl_model_apb_len() == 4048, "bank 1 list length %d", nwl_model_apb_len());
  nwl_model_apb_op(12, &addr, &data);
  check(addr == 0x070 && data == 0x00C, "bank 1 CMD of step 0 word 0 is 0x%03x", data);
  nwl_model_apb_op(4047, &addr, &data);
  check(addr == 0x070 && data == 0x70E, "bank 1 last CMD is 0x%03x", data);
  fill_garbage(&scratch);
  check(replay_matches(1), "bank 1 list writes every bit of the image");
  check(nwl_model_crc(1) == nwl_image_crc(&nwl_dpi_banks[1].image) &&
          nwl_model_crc(0) != nwl_model_crc(1),
        "per-bank CRC");
  check(nwl_model_check(1, &rule, &step, &index) == 1 && rule == 0, "std.nwl passes check");

  /* The same packet in both banks: IPv4 with a valid checksum, TCP */
  if (nwl_case_load(CASES "std_l2.pkts") == 0) {
    uint8_t bytes[64];

    memset(window, 0, sizeof window);
    for (i = 0; i < 64; i++) {
      bytes[i] = (uint8_t)nwl_case_byte(0, i);
      window[i / 4] |= (svBitVecVal)bytes[i] << (8 * (i % 4));
    }
    for (bank = 0; bank < 2; bank++)
      parse_dpi(bank, window, 64, 0, 0, 1, 0, &p[bank]);
    check(p[0].kind == 0 && p[1].kind == 0 && p[0].map[0] != p[1].map[0],
          "two banks give two maps: 0x%08x 0x%08x", p[0].map[0], p[1].map[0]);
    run(&nwl_dpi_banks[1].image, bytes, 64, 0, &out);
    check(p[1].map[0] == (((uint32_t)out.map_type[1] << 24) |
                          ((uint32_t)out.map_offset[1] << 16) |
                          ((uint32_t)out.map_type[0] << 8) | out.map_offset[0]) &&
            (int)out.end_offset == p[1].end_offset,
          "bank 1 parse is the std.nwl parse");

    /* Copy leaves the list alone */
    check(nwl_model_copy_bank(0, 1) == 0 && nwl_model_apb_len() == 4048, "copy bank 1 to 0");
    parse_dpi(0, window, 64, 0, 0, 1, 0, &p[0]);
    check(memcmp(p[0].key, p[1].key, sizeof p[0].key) == 0 && p[0].map[0] == p[1].map[0],
          "copied bank parses as its source");
  }
  check(nwl_model_load_bank(0, CASES "no_such.nwl") != 0 && nwl_model_apb_len() == 0,
        "failed load leaves no list");
  memset(window, 0, sizeof window);
  parse_dpi(0, window, 64, 0, 0, 1, 0, &p[0]);
  check(p[0].kind == -1, "bank 0 is empty after a failed load");
}

/* ==========================================================================
 * Version stamps
 * ========================================================================== */
struct stamp_count {
  unsigned splits;
  unsigned detected;
  unsigned same;
  unsigned unstamped;
};

/* A completed step of the mixed parse on each side of the split ran a word
 * that writes the stamp. Split 0 asks for one such step anywhere. */
static int stamped_sides(const struct nwl_stamp *stamp, const struct nwl_outcome *mixed,
                         unsigned split)
{
  int before = 0;
  int after = 0;
  unsigned step;

  for (step = 0; step < mixed->steps_done; step++) {
    if (stamp->slot[step][mixed->read_index[step]] == NWL_STAMP_NONE)
      continue;
    if (step < split)
      before = 1;
    else
      after = 1;
  }
  return (before || split == 0) && after;
}

/* Steps below split from one version and the rest from the other must give
 * a result that neither version gives when a stamped step on each side
 * completes. */
static void stamp_splits(const char *label, const struct nwl_image *first,
                         const struct nwl_image *second, const struct nwl_stamp *stamp,
                         struct stamp_count *count)
{
  int i;
  unsigned split;

  for (i = 0; i < case_set.count; i++) {
    struct nwl_packet packet;
    struct nwl_outcome pure_first;
    struct nwl_outcome pure_second;
    struct nwl_outcome mixed;

    packet_of(i, &packet);
    nwl_model_run(first, &packet, &pure_first);
    nwl_model_run(second, &packet, &pure_second);
    check(!outcome_equal(&pure_first, &pure_second) || !stamped_sides(stamp, &pure_first, 0),
          "%s packet %d: the two versions parse alike", label, i);
    for (split = 1; split < NWL_STEPS; split++) {
      nwl_model_run_split(first, second, split, &packet, &mixed);
      if (pure_first.steps_done <= split) {
        check(outcome_equal(&mixed, &pure_first), "%s packet %d split %u: ends before split",
              label, i, split);
        count->same++;
        continue;
      }
      count->splits++;
      if (!outcome_equal(&mixed, &pure_first) && !outcome_equal(&mixed, &pure_second))
        count->detected++;
      else if (!stamped_sides(stamp, &mixed, split))
        count->unstamped++;
      else
        check(0, "%s packet %d split %u: mixed parse matches one version", label, i, split);
    }
  }
}

static unsigned unstamped_words(const struct nwl_image *image, const struct nwl_stamp *stamp)
{
  unsigned count = 0;
  unsigned step;
  unsigned index;

  for (step = 0; step < NWL_STEPS; step++)
    for (index = 0; index < NWL_UCODE_WORDS; index++)
      count += nwl_bits_get(image->ucode[step][index], NWL_UC_VALID, 1) &&
               stamp->slot[step][index] == NWL_STAMP_NONE;
  return count;
}

/* Both orders of two versions; every mixed parse with a stamped step on
 * each side must be visible */
static void stamp_both_ways(const char *label, const struct nwl_image *first,
                            const struct nwl_image *second, const struct nwl_stamp *stamp,
                            struct stamp_count *count)
{
  stamp_splits(label, first, second, stamp, count);
  stamp_splits(label, second, first, stamp, count);
  check(count->splits > 0 && count->detected + count->unstamped == count->splits,
        "%s: %u of %u mixed parses visible, %u without a stamped step on one side", label,
        count->detected, count->splits, count->unstamped);
}

static void stamp_program(const char *prog, const char *const *pkts, unsigned taken)
{
  struct nwl_image *plain = new_image();
  struct nwl_image *image = new_image();
  struct nwl_stamp stamp;
  struct nwl_stamp copy;
  struct stamp_count count;
  uint64_t stamp_mask = 0;
  unsigned step;
  int i;

  memset(&count, 0, sizeof count);
  memset(&stamp, 0, sizeof stamp);
  cases_load(pkts);
  if (nwl_prog_read(prog, plain) != 0) {
    check(0, "%s rejected", prog);
    return;
  }
  *image = *plain;
  check(nwl_stamp_version(image, &stamp, 1) == 0, "%s: stamp fits", prog);
  check(stamp.taken == taken, "%s: %u key bytes taken from the program, expected %u", prog,
        stamp.taken, taken);
  for (step = 0; step < NWL_STEPS; step++)
    if (stamp.byte[step] != NWL_STAMP_NONE)
      stamp_mask |= 1ull << stamp.byte[step];
  expect_check(prog, image, NWL_RULE_NONE, 0, 0);

  /* Only the stamp bytes of the key change */
  for (i = 0; i < case_set.count; i++) {
    struct nwl_packet packet;
    struct nwl_outcome before;
    struct nwl_outcome after;
    unsigned b;

    packet_of(i, &packet);
    nwl_model_run(plain, &packet, &before);
    nwl_model_run(image, &packet, &after);
    for (b = 0; b < NWL_KEY_BYTES; b++)
      if (stamp_mask >> b & 1u)
        after.key[b] = before.key[b] = 0;
    check(memcmp(before.key, after.key, sizeof before.key) == 0 &&
            before.exc_kind == after.exc_kind && before.exc_step == after.exc_step &&
            before.end_offset == after.end_offset && before.map_count == after.map_count &&
            memcmp(before.map_type, after.map_type, sizeof before.map_type) == 0 &&
            before.steps_done == after.steps_done,
          "%s packet %d: the stamp changes only its key bytes", prog, i);
  }

  /* Second version, and back */
  other = *image;
  copy = stamp;
  check(nwl_stamp_version(&other, &copy, 2) == 0, "%s: restamp", prog);
  stamp_both_ways(prog, image, &other, &stamp, &count);
  printf("%s: stamp bytes", prog);
  for (step = 0; step < NWL_STEPS; step++)
    printf(" %d", stamp.byte[step] == NWL_STAMP_NONE ? -1 : stamp.byte[step]);
  printf(", %u taken, %u mixed parses visible, %u without a stamped step on one side, "
         "%u splits after the parse ended\n",
         stamp.taken, count.detected, count.unstamped, count.same);
  free(plain);
  free(image);
}

/* Every word reads three unequal constants */
static const char no_room_program[] =
  "port 0 index 0\n"
  "word 0-11 0 sel P0 size CONST c0 1 c1 2 c2 3\n"
  "  pipe 0 C0 ADD C1 ADD C2\n"
  "tran 0-11 0 action DONE\n";

static void test_stamps(void)
{
  static const char *const tunnel_pkts[] = { CASES "tunnel12.pkts", NULL };
  static const char *const std_pkts[] = { CASES "std_l2.pkts", CASES "std_l3.pkts",
                                          CASES "std_l4.pkts", CASES "std_edge.pkts", NULL };
  static const char *const simple_pkts[] = { CASES "simple.pkts", NULL };
  struct nwl_image *image = new_image();
  struct nwl_stamp stamp;
  int words;
  int rule;
  int step;
  int index;

  stamp_program(CASES "tunnel12.nwl", tunnel_pkts, 0);
  stamp_program(CASES "std.nwl", std_pkts, 11);
  stamp_program(CASES "simple.nwl", simple_pkts, 0);

  /* exc.nwl reads c0, c1 and c2 in its word 6, which runs without the stamp */
  memset(&stamp, 0, sizeof stamp);
  if (nwl_prog_read(CASES "exc.nwl", image) == 0) {
    unsigned unstamped = 0;
    unsigned changed = 0;

    scratch = *image;
    check(nwl_stamp_version(image, &stamp, 5) == 0, "exc.nwl takes a stamp");
    for (step = 0; step < (int)NWL_STEPS; step++)
      for (index = 0; index < (int)NWL_UCODE_WORDS; index++) {
        if (!nwl_bits_get(scratch.ucode[step][index], NWL_UC_VALID, 1) ||
            stamp.slot[step][index] != NWL_STAMP_NONE)
          continue;
        unstamped++;
        changed += index != 6 ||
                   memcmp(image->ucode[step][index], scratch.ucode[step][index],
                          sizeof scratch.ucode[step][index]) != 0;
      }
    check(unstamped > 0 && changed == 0, "exc.nwl: %u unstamped words, %u of them not word 6 "
          "or changed", unstamped, changed);
  }
  check(nwl_stamp_version(image, &stamp, 256) == -1, "version 256 refused");

  /* No word with room */
  memset(&stamp, 0, sizeof stamp);
  if (program(no_room_program, image) == 0) {
    scratch = *image;
    check(nwl_stamp_version(image, &stamp, 5) == -1 &&
            memcmp(image, &scratch, sizeof scratch) == 0,
          "a program without a word that takes the stamp stays unchanged");
  }

  /* Over DPI: lists of the changed words only */
  printf("DPI version misuse (the error lines below are expected):\n");
  check(nwl_model_load_bank(1, CASES "exc.nwl") == 0, "exc.nwl in bank 1");
  nwl_dpi_banks[1].image = scratch;
  check(nwl_model_version(1, 3) == -1 && nwl_model_apb_len() == 0, "DPI version without room");
  check(nwl_model_load_bank(0, CASES "tunnel12.nwl") == 0, "tunnel12.nwl in bank 0");
  scratch = nwl_dpi_banks[0].image;
  check(nwl_model_version(0, 300) == -1, "DPI version 300 refused");
  check(nwl_model_version(0, 17) == 0, "DPI version 17");
  words = nwl_model_apb_len() / 13;
  check(nwl_model_apb_len() == 13 * 13, "first stamp writes the 13 valid words: %d writes",
        nwl_model_apb_len());
  check(replay_matches(0), "version list brings the old image to the new one");
  check(nwl_model_copy_bank(1, 0) == 0 && nwl_model_version(1, 18) == 0 &&
          nwl_model_apb_len() == words * 13,
        "restamp of the copy writes the same words");
  check(nwl_model_version(1, 18) == 0 && nwl_model_apb_len() == 0, "same version writes nothing");
  check(nwl_model_check(1, &rule, &step, &index) == 1 && nwl_model_crc(1) != nwl_model_crc(0),
        "stamped banks pass and differ in CRC");
  free(image);
}

/* ==========================================================================
 * Rewrites
 * ========================================================================== */
/* Bank 1 back to the plain program, then one rewrite; scratch keeps the
 * plain image for the replay */
static int rewrite_from(const struct nwl_image *plain, const struct nwl_stamp *stamp, int seed,
                        int count, int legal)
{
  nwl_dpi_banks[1].image = *plain;
  nwl_dpi_banks[1].stamp = *stamp;
  scratch = *plain;
  return nwl_model_rewrite(1, seed, count, legal);
}

static void rewrite_program(const char *prog, const char *const *pkts, int stamped)
{
  struct nwl_image *plain = new_image();
  struct nwl_stamp plain_stamp;
  unsigned changed_packets = 0;
  unsigned legal_fail = 0;
  unsigned illegal_fail = 0;
  unsigned replay_fail = 0;
  unsigned stamp_fail = 0;
  unsigned rules[8];
  int rule;
  int step;
  int index;
  int seed;
  int i;

  memset(rules, 0, sizeof rules);
  cases_load(pkts);
  if (nwl_model_load_bank(1, prog) != 0 || (stamped && nwl_model_version(1, 9) != 0)) {
    check(0, "%s: load or stamp", prog);
    return;
  }
  *plain = nwl_dpi_banks[1].image;
  plain_stamp = nwl_dpi_banks[1].stamp;

  for (seed = 0; seed < REWRITE_SEEDS; seed++) {
    int count = 1 + seed % 6;
    int entries;
    int moved = 0;

    /* Legal */
    entries = rewrite_from(plain, &plain_stamp, seed, count, 1);
    if (entries < 1 || nwl_model_check(1, &rule, &step, &index) != 1)
      legal_fail++;
    if (!replay_matches(1) || nwl_model_apb_len() > entries * 13)
      replay_fail++;
    for (i = 0; i < case_set.count; i++) {
      struct nwl_packet packet;
      struct nwl_outcome before;
      struct nwl_outcome after;

      packet_of(i, &packet);
      nwl_model_run(plain, &packet, &before);
      nwl_model_run(&nwl_dpi_banks[1].image, &packet, &after);
      moved |= !outcome_equal(&before, &after);
    }
    changed_packets += (unsigned)moved;
    if (!stamped && (nwl_model_version(1, 10) != 0 ||
                     nwl_model_check(1, &rule, &step, &index) != 1))
      stamp_fail++;
    if (stamped) {
      other = nwl_dpi_banks[1].image;
      if (nwl_model_version(1, 10) != 0 || nwl_model_apb_len() % 13 != 0)
        stamp_fail++;
      else {
        struct stamp_count split_count;

        memset(&split_count, 0, sizeof split_count);
        stamp_splits(prog, &other, &nwl_dpi_banks[1].image, &nwl_dpi_banks[1].stamp, &split_count);
      }
    }

    /* Illegal, then a stamp that keeps it illegal */
    entries = rewrite_from(plain, &plain_stamp, seed, count, 0);
    if (entries < 1 || nwl_model_check(1, &rule, &step, &index) != 0)
      illegal_fail++;
    else
      rules[rule & 7]++;
    if (!replay_matches(1))
      replay_fail++;
    if (nwl_model_version(1, 11) != 0 || nwl_model_check(1, &rule, &step, &index) != 0)
      stamp_fail++;
  }
  check(legal_fail == 0, "%s: %u legal rewrites fail the check", prog, legal_fail);
  check(illegal_fail == 0, "%s: %u illegal rewrites pass the check", prog, illegal_fail);
  check(replay_fail == 0, "%s: %u rewrite lists do not rebuild the image", prog, replay_fail);
  check(stamp_fail == 0, "%s: %u stamps after a rewrite fail or change the check", prog,
        stamp_fail);
  check(changed_packets >= REWRITE_SEEDS / 2u, "%s: %u of %d legal seeds change a case result",
        prog, changed_packets, REWRITE_SEEDS);
  for (i = 1; i < 8; i++)
    check(rules[i] > 0, "%s: no illegal rewrite reports rule %d first", prog, i);
  printf("%s%s: %u of %d legal seeds change a case result, first rules", prog,
         stamped ? " stamped" : "", changed_packets, REWRITE_SEEDS);
  for (i = 1; i < 8; i++)
    printf(" %u", rules[i]);
  printf("\n");
  free(plain);
}

static void test_rewrites(void)
{
  static const char *const tunnel_pkts[] = { CASES "tunnel12.pkts", NULL };
  static const char *const std_pkts[] = { CASES "std_l2.pkts", CASES "std_l3.pkts",
                                          CASES "std_l4.pkts", CASES "std_edge.pkts", NULL };
  static const char *const simple_pkts[] = { CASES "simple.pkts", NULL };

  rewrite_program(CASES "std.nwl", std_pkts, 0);
  rewrite_program(CASES "std.nwl", std_pkts, 1);
  rewrite_program(CASES "tunnel12.nwl", tunnel_pkts, 0);
  rewrite_program(CASES "tunnel12.nwl", tunnel_pkts, 1);
  rewrite_program(CASES "simple.nwl", simple_pkts, 0);
}

/* ==========================================================================
 * Generated programs
 * ========================================================================== */
/* Random packets of 64 to 300 bytes on random ports */
static void random_cases(unsigned seed)
{
  uint64_t state = 0x9E3779B97F4A7C15ull * (seed + 1u);
  int i;

  for (i = 0; i < CASE_PACKETS; i++) {
    int j;

    state = state * 6364136223846793005ull + 1442695040888963407ull;
    case_set.length[i] = 64 + (int)((state >> 33) % 237u);
    case_set.port[i] = (int)((state >> 20) & 7u);
    for (j = 0; j < (int)NWL_WIN_BYTES; j++) {
      state = state * 6364136223846793005ull + 1442695040888963407ull;
      case_set.bytes[i][j] = (uint8_t)(state >> 56);
    }
  }
  case_set.count = CASE_PACKETS;
}

/* Checked programs must pass, and those with room must take a stamp that
 * shows every mixed parse. */
void test_programs(int count, char **paths)
{
  struct nwl_image *image = new_image();
  int i;

  for (i = 0; i < count; i++) {
    char *text = nwl_file_text(paths[i]);
    int room = text != NULL && strstr(text, ", stamp room") != NULL;
    struct nwl_stamp stamp;
    struct stamp_count split_count;

    free(text);
    memset(&stamp, 0, sizeof stamp);
    memset(&split_count, 0, sizeof split_count);
    if (nwl_prog_read(paths[i], image) != 0) {
      check(0, "%s rejected", paths[i]);
      continue;
    }
    expect_check(paths[i], image, NWL_RULE_NONE, 0, 0);
    if (!room)
      continue;
    check(nwl_stamp_version(image, &stamp, 1) == 0 && stamp.taken == 0,
          "%s: stamp fits without taking key bytes", paths[i]);
    other = *image;
    check(nwl_stamp_version(&other, &stamp, 2) == 0, "%s: second stamp", paths[i]);
    random_cases((unsigned)i);
    stamp_both_ways(paths[i], image, &other, &stamp, &split_count);
    check(unstamped_words(image, &stamp) == 0, "%s: every valid word takes the stamp", paths[i]);
    printf("%s: %u mixed parses of random packets visible\n", paths[i], split_count.detected);
  }
  free(image);
}

/* ==========================================================================
 * Entry
 * ========================================================================== */
void test_banks(const char *dump_dir)
{
  test_crc(dump_dir);
  test_rules();
  test_reach();
  test_bank_dpi();
  test_stamps();
  test_rewrites();
  if (crc_list != NULL)
    fclose(crc_list);
}
