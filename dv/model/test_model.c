/* ==========================================================================
 * test_model.c : Reader, model, loader and case self-test
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "nwl_model.h"
#include "nwl_prog.h"
#include "test_dpi.h"
#include "test_model.h"

/* ==========================================================================
 * Helpers
 * ========================================================================== */
int program(const char *text, struct nwl_image *image)
{
  int result = nwl_prog_parse(text, "inline", image);
  check(result == 0, "inline program rejected at line %d", result);
  return result;
}

/* Image of an inline program, NULL when it is rejected */
static struct nwl_image *program_image(const char *text)
{
  struct nwl_image *image = (struct nwl_image *)calloc(1, sizeof(struct nwl_image));

  if (image != NULL && program(text, image) != 0) {
    free(image);
    return NULL;
  }
  return image;
}

void run(const struct nwl_image *image, const uint8_t *bytes, unsigned length, unsigned port,
         struct nwl_outcome *out)
{
  struct nwl_packet packet;
  unsigned i;

  memset(&packet, 0, sizeof packet);
  for (i = 0; i < length && i < NWL_WIN_BYTES; i++)
    packet.window[i] = bytes[i];
  packet.win_len = length < NWL_WIN_BYTES ? length : NWL_WIN_BYTES;
  packet.long_pkt = length > NWL_WIN_BYTES;
  packet.port = port;
  packet.prog_ok = 1;
  nwl_model_run(image, &packet, out);
}

static uint32_t key_word(const struct nwl_outcome *out, unsigned at)
{
  return ((uint32_t)out->key[at] << 24) | ((uint32_t)out->key[at + 1] << 16) |
         ((uint32_t)out->key[at + 2] << 8) | out->key[at + 3];
}

static int key_zero_from(const struct nwl_outcome *out, unsigned at)
{
  for (; at < NWL_KEY_BYTES; at++)
    if (out->key[at] != 0)
      return 0;
  return 1;
}

static void expect_exc(const char *label, const struct nwl_outcome *out, unsigned kind,
                       unsigned step, unsigned type, unsigned offset, unsigned end)
{
  check(out->exc_kind == kind && out->exc_step == step && out->exc_type == type &&
          out->exc_offset == offset && out->end_offset == end,
        "%s: got %s step %u type 0x%02x offset %u end %u, expected %s step %u type 0x%02x "
        "offset %u end %u",
        label, nwl_exc_name(out->exc_kind), out->exc_step, out->exc_type, out->exc_offset,
        out->end_offset, nwl_exc_name(kind), step, type, offset, end);
}

/* ==========================================================================
 * Reader encoding
 * ========================================================================== */
static void test_reader_encoding(void)
{
  static const char text[] =
    "# encoding\n"
    "word 3 5 type 0xA5 region 17 map 1 csum 1 sel ITE size CONST c0 0x1234 c1 0xBEEF c2 7\n"
    "  field 2 bit 300 width 17 look 1\n"
    "  pipe 1 WINLEN SUB C01 GE PORT XOR 12 14 OFFSET\n"
    "  key 3 copy 9 at 40 bytes 16\n"
    "  key 1 value C01 at 63 bytes 3\n"
    "tran 4 31 type 0x5A tmask 0xF0 select 0xDEADBEEF action DONE next 9\n"
    "port 6 index 11 offset 200\n"
    "raw word 11 15 0x8000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000"
    "_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0001\n"
    "raw tran 0-1 2 0x40_0000_0000_0000_0000_0003\n"
    "raw port 7 0x1FFF\n";
  static const uint32_t word[NWL_UC_WORDS32] = {
    0x0039A34Bu, 0x59800000u, 0x00000042u, 0, 0, 0xF0000000u,
    0x72D96E7Du, 0, 0xE7200000u, 0x4E000017u, 0x7891A7D0u, 0x00003DF7u
  };
  static const uint32_t entry[NWL_TC_WORDS32] = { 0x56DF77CBu, 0xFFFFAD6Fu, 0x00787FFFu };
  struct nwl_image *image = program_image(text);
  unsigned i;

  if (image == NULL)
    return;
  for (i = 0; i < NWL_UC_WORDS32; i++)
    check(image->ucode[3][5][i] == word[i], "encoding: word bits [%u:%u] 0x%08x, expected 0x%08x",
          32 * i + 31, 32 * i, image->ucode[3][5][i], word[i]);
  for (i = 0; i < NWL_TC_WORDS32; i++)
    check(image->tcam[4][31][i] == entry[i], "encoding: tran bits [%u:%u] 0x%08x, expected 0x%08x",
          32 * i + 31, 32 * i, image->tcam[4][31][i], entry[i]);
  check(image->port[6][0] == 0x1917u, "encoding: port 0x%04x, expected 0x1917", image->port[6][0]);
  check(image->ucode[11][15][0] == 1u && image->ucode[11][15][11] == 0x80000000u,
        "encoding: raw word ends");
  check(image->tcam[0][2][0] == 3u && image->tcam[1][2][2] == 0x00400000u &&
          image->tcam[2][2][0] == 0,
        "encoding: raw tran over steps 0-1 only");
  check(image->port[7][0] == 0x1FFFu, "encoding: raw port");
  check(image->ucode[3][4][0] == 0 && image->tcam[4][30][0] == 0 && image->port[5][0] == 0,
        "encoding: neighbouring entries stay zero");
  free(image);
}

/* Bits 383:379 of word 2 5 hold stride code 3 (8 bytes) over stride_field 6,
 * 0x1E, so bits 383:352 are 0xF0000000 with c2 0x0777 at bits 378:363. */
static void test_reader_stride(void)
{
  static const char text[] =
    "word 2 5 c2 0x0777\n"
    "  field 0 bit 4 width 3\n"
    "  field 6 bit 511 width 1 en 0 look 1 stride 8\n"
    "  pipe 2 F6 CTZ C0 CTZ 15 OR F0\n"
    "word 2 6\n"
    "  field 1 bit 55 width 15 stride 4\n"
    "word 2 7\n"
    "  field 7 bit 0 width 32 stride 2\n"
    "word 2 8\n"
    "  field 0 bit 0 width 32\n"
    "raw word 3 0 0xF800_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000"
    "_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0001\n";
  struct nwl_image *image = program_image(text);
  const uint32_t *word;

  if (image == NULL)
    return;
  word = image->ucode[2][5];
  check(word[11] == (0xF0000000u | (0x0777u << (363 - 352))), "stride: word 5 top bits 0x%08x",
        word[11]);
  check(nwl_bits_get(word, NWL_UC_EXT(6), 16) == 0x07FEu, "stride: field 6 bits 0x%04x",
        (unsigned)nwl_bits_get(word, NWL_UC_EXT(6), 16));
  check(nwl_bits_get(word, NWL_UC_PIPE(2), 36) == 0x04CC00F86ull,
        "stride: pipe 2 bits 0x%09llx",
        (unsigned long long)nwl_bits_get(word, NWL_UC_PIPE(2), 36));
  check(nwl_bits_get(image->ucode[2][6], NWL_UC_STRIDE_FIELD, 5) == 0x11u,
        "stride: word 6 stride 4 on field 1");
  check(nwl_bits_get(image->ucode[2][7], NWL_UC_STRIDE_FIELD, 5) == 0x0Fu,
        "stride: word 7 stride 2 on field 7");
  check(nwl_bits_get(image->ucode[2][8], NWL_UC_STRIDE_FIELD, 5) == 0,
        "stride: word 8 without stride");
  check(nwl_bits_get(image->ucode[3][0], NWL_UC_STRIDE_FIELD, 5) == 0x1Fu &&
          image->ucode[3][0][0] == 1u,
        "stride: raw word carries bits 383:379");
  free(image);
}

/* ==========================================================================
 * Reader rejects
 * ========================================================================== */
struct reject {
  const char *text;
  int         line;
};

static void test_reader_rejects(void)
{
  static const struct reject rejects[] = {
    { "word 0 0 typo 5\n", 1 },
    { "port 0\nword 12 0\n", 2 },
    { "word 0 0\n  field 0 bit 512 width 1\n", 2 },
    { "word 0 0\n  field 0 bit 5\n", 2 },
    { "word 0 0\n  field 0 bit 0 width 33\n", 2 },
    { "word 0 0\n  field 0 bit 0 width 0\n", 2 },
    { "field 0 bit 0 width 8\n", 1 },
    { "word 0 0\nword 0 0\n", 2 },
    { "word 0-3 1\nword 2 1\n", 2 },
    { "word 5-3 0\n", 1 },
    { "tran 0 0 select 5\n", 1 },
    { "tran 0 0 action MAYBE\n", 1 },
    { "tran 0 0 action DONE next 16\n", 1 },
    { "tran 0 0 action DONE\ntran 0 0 action DONE\n", 2 },
    { "word 0 0\n pipe 0 F0 ADD\n", 2 },
    { "word 0 0\n pipe 0 F0 ADD F9\n", 2 },
    { "word 0 0\n pipe 0 F0 ADD F1 ADD F1 ADD F1 ADD F1 ADD F1\n", 2 },
    { "word 0 0\n pipe 3 F0\n", 2 },
    { "word 0 0\n key 0 value F0 at 0 bytes 5\n", 2 },
    { "word 0 0\n key 0 copy 0 at 0 bytes 17\n", 2 },
    { "word 0 0\n key 0 copy 64 at 0 bytes 1\n", 2 },
    { "word 0 0\n key 0 value F0 at 64 bytes 1\n", 2 },
    { "word 0 0\n key 0 value F0 bytes 1\n", 2 },
    { "word 0 0\n key 0 move F0 at 0 bytes 1\n", 2 },
    { "word 0 0\n key 4 value F0 at 0 bytes 1\n", 2 },
    { "word 0 0\n field 0 bit 0 width 8\n field 0 bit 8 width 8\n", 3 },
    { "word 0 0\ntran 0 0 action DONE\n key 0 value F0 at 0 bytes 1\n", 3 },
    { "raw word 0 0 0x1000000000000000000000000000000000000000000000000"
      "000000000000000000000000000000000000000000000000\n", 1 },
    { "raw tran 0 0 0x8000000000000000000000\n", 1 },
    { "raw tran 0 0 0x4000000000000000000000\n", 0 },
    { "raw port 0 0x2000\n", 1 },
    { "raw port 0 1FFF\n", 1 },
    { "raw word 0 0\n", 1 },
    { "raw table 0 0 0x1\n", 1 },
    { "port 8\n", 1 },
    { "port 0 offset 256\n", 1 },
    { "port 0-7\nport 3\n", 2 },
    { "word 0 0 type 256\n", 1 },
    { "word 0 0 c0 0x10000\n", 1 },
    { "word 0 0 type 0x1G\n", 1 },
    { "word 0 0 type\n", 1 },
    { "word 0 0 region 64\n", 1 },
    { "word 0 0 sel 8\n", 1 },
    { "word 0 0 sel p0\n", 1 },
    { "word 0 0 valid 2\n", 1 },
    { "word 0 0 type -1\n", 1 },
    { "# comment\n\nword 0 0 type 1 type 2\n", 3 },
    { "frobnicate\n", 1 },
    { "tran 0 0 type 1 select 99999999999 action DONE\n", 1 },
    { "word 0 0\n field 0 bit 0 width 8 stride 3\n", 2 },
    { "word 0 0\n field 0 bit 0 width 8 stride 16\n", 2 },
    { "word 0 0\n field 0 bit 0 width 8 stride 1\n", 2 },
    { "word 0 0\n field 0 bit 0 width 8 stride 0\n", 2 },
    { "word 0 0\n field 0 bit 0 width 8 stride\n", 2 },
    { "word 0 0\n field 0 bit 0 width 8 stride 2 stride 2\n", 2 },
    { "word 0 0\n field 0 bit 0 width 8 stride 2\n field 1 bit 0 width 8 stride 2\n", 3 },
    { "word 0 0\n field 3 bit 0 width 8 stride 8\n field 5 bit 8 width 8\n"
      " field 1 bit 0 width 8 stride 4\n", 4 },
    { "word 0 0\n field 0 bit 0 width 8 stride 2\nword 0 1\n field 0 bit 0 width 8 stride 2\n", 0 },
    { "word 0 0\n pipe 0 F0 CTZ F1 ctz F2\n", 2 },
    { "word 0 0\n pipe 0 F0 CTZ F1 CTZZ F2\n", 2 },
    { "word 0 0\n pipe 0 F0 CTZ F1 12 F2 15 F3\n", 0 },
    { "word 0 0\n pipe 0 F0 16 F1\n", 2 },
  };
  struct nwl_image *image = (struct nwl_image *)calloc(1, sizeof(struct nwl_image));
  unsigned i;

  if (image == NULL)
    return;
  printf("Reader rejects (the error lines below are expected):\n");
  for (i = 0; i < sizeof rejects / sizeof rejects[0]; i++) {
    int line = nwl_prog_parse(rejects[i].text, "reject", image);
    check(line == rejects[i].line, "reject %u: line %d, expected %d", i, line, rejects[i].line);
  }
  check(nwl_prog_read("no/such/file.nwl", image) == -1, "missing program file is an error");
  free(image);
}

/* ==========================================================================
 * Operators, operands and sources
 * ========================================================================== */
static uint32_t pipe_result(const char *pipe, const uint8_t *bytes, unsigned length,
                            unsigned port)
{
  char text[512];
  struct nwl_image *image = (struct nwl_image *)calloc(1, sizeof(struct nwl_image));
  struct nwl_outcome out;

  if (image == NULL)
    return 0;
  snprintf(text, sizeof text,
           "port 0-7 offset 5\n"
           "word 0 0 sel CONST size P2 c0 0x1111 c1 0x2222 c2 4\n"
           "  field 1 bit 0 width 32 look 1\n"
           "  field 2 bit 32 width 32 look 1\n"
           "  pipe 0 %s\n"
           "  pipe 2 ZERO\n"
           "  key 0 value P0 at 0 bytes 4\n"
           "tran 0 0 action DONE\n",
           pipe);
  memset(&out, 0, sizeof out);
  if (program(text, image) == 0)
    run(image, bytes, length, port, &out);
  free(image);
  check(out.exc_kind == NWL_EXC_NONE, "pipe '%s': exception %s", pipe, nwl_exc_name(out.exc_kind));
  return key_word(&out, 0);
}

struct pipe_case {
  const char *pipe;
  uint32_t    expected;
};

static void test_operators(void)
{
  /* Region starts at offset 5: F1 = 0x80000005, F2 = 0x00000023 */
  static const uint8_t bytes[64] = {
    0xEE, 0xEE, 0xEE, 0xEE, 0xEE, 0x80, 0x00, 0x00, 0x05, 0x00, 0x00, 0x00, 0x23
  };
  static const struct pipe_case cases[] = {
    { "F1",                            0x80000005u },
    { "F1 PASS F2",                    0x80000005u },
    { "F1 ADD F2",                     0x80000028u },
    { "F1 SUB F2",                     0x7FFFFFE2u },
    { "F2 SUB F1",                     0x8000001Eu },
    { "F1 AND F2",                     0x00000001u },
    { "F1 OR F2",                      0x80000027u },
    { "F1 XOR F2",                     0x80000026u },
    { "F1 SHL F2",                     0x00000028u },
    { "F1 SHR F2",                     0x10000000u },
    { "F1 EQ F2",                      0 },
    { "F1 EQ F1",                      1 },
    { "F1 NE F2",                      1 },
    { "F1 LT F2",                      0 },
    { "F2 LT F1",                      1 },
    { "F1 GE F2",                      1 },
    { "F2 GE F1",                      0 },
    { "F1 GE F1",                      1 },
    { "F1 12 F2",                      0 },
    { "F1 CTZ F2",                     0 },
    { "ZERO CTZ ZERO",                 32 },
    { "ZERO CTZ ZERO CTZ ZERO",        5 },
    { "C2 CTZ ZERO",                   2 },
    { "ZERO CTZ C2",                   2 },
    { "C0 SHL C2 CTZ ZERO",            4 },
    { "F1 SHR C2 SHL C2 CTZ ZERO",     31 },
    { "F1 SHR C2 SHL C2 CTZ C2",       2 },
    { "F1 SHL F2 SHL F2 CTZ ZERO",     6 },
    { "F1 13 F2",                      0x80000005u },
    { "F1 14 F2",                      0x80000005u },
    { "F1 15 F2",                      0x80000005u },
    { "C0",                            0x00001111u },
    { "C1",                            0x00002222u },
    { "C2",                            0x00000004u },
    { "C01",                           0x22221111u },
    { "ZERO",                          0 },
    { "OFFSET",                        5 },
    { "WINLEN",                        64 },
    { "PORT",                          6 },
    { "F1 ADD C0 SHL C2 SUB C1 XOR C01", 0x2222FE2Fu },
    { "ZERO SUB C2 SHR 12",            0xFFFFFFFCu },
  };
  uint8_t long_bytes[200];
  unsigned i;

  for (i = 0; i < sizeof cases / sizeof cases[0]; i++) {
    uint32_t value = pipe_result(cases[i].pipe, bytes, sizeof bytes, 6);
    check(value == cases[i].expected, "pipe '%s' gave 0x%08x, expected 0x%08x", cases[i].pipe,
          value, cases[i].expected);
  }
  memset(long_bytes, 0, sizeof long_bytes);
  check(pipe_result("WINLEN", long_bytes, sizeof long_bytes, 0) == 128,
        "WINLEN of a long packet is 128");
  check(pipe_result("WINLEN", long_bytes, 77, 0) == 77, "WINLEN of a 77-byte packet");
}

/* Select and size sources, ITE and the illegal codes */
static void test_sources(void)
{
  static const char text[] =
    "port 0 index 0\n"
    "port 1 index 1\n"
    "port 2 index 2\n"
    "port 3 index 3\n"
    "word 0 0 sel ITE size ITE c0 0x10 c1 0x20\n"
    "  field 0 bit 0 width 8 look 1\n"
    "  pipe 0 F0\n"
    "  pipe 1 C0\n"
    "  pipe 2 C1\n"
    "word 0 1 sel CONST size CONST c0 0x10 c1 7\n"
    "word 0 2 sel 5 size 6 c0 0x10 c1 7\n"
    "  pipe 0 C0\n"
    "word 0 3 sel 7 size 3 c1 9\n"
    "tran 0 0 type 0 select 0x10 action DONE\n"
    "tran 0 1 type 0 select 0x20 action CONTINUE next 9\n"
    "tran 0 2 type 0 select 0 action DONE\n";
  struct nwl_image *image = program_image(text);
  uint8_t bytes[64];
  struct nwl_outcome out;

  if (image == NULL)
    return;
  memset(bytes, 0, sizeof bytes);
  bytes[0] = 3;
  run(image, bytes, sizeof bytes, 0, &out);
  expect_exc("ITE with P0 not zero", &out, NWL_EXC_NONE, 0, 0, 0, 0x10);
  bytes[0] = 0;
  run(image, bytes, sizeof bytes, 0, &out);
  expect_exc("ITE with P0 zero", &out, NWL_EXC_UNKNOWN, 1, 0, 0x20, 0x20);
  run(image, bytes, sizeof bytes, 1, &out);
  expect_exc("CONST select and size", &out, NWL_EXC_NONE, 0, 0, 0, 7);
  run(image, bytes, sizeof bytes, 2, &out);
  expect_exc("illegal sources read 0", &out, NWL_EXC_NONE, 0, 0, 0, 0);
  run(image, bytes, sizeof bytes, 3, &out);
  expect_exc("illegal select, CONST size", &out, NWL_EXC_NONE, 0, 0, 0, 9);
  free(image);
}

/* ==========================================================================
 * Fields, reach and key writes
 * ========================================================================== */
static void test_fields_and_keys(void)
{
  static const char text[] =
    "port 0 index 0\n"
    "port 1 index 1\n"
    "port 2 index 2\n"
    "port 3 index 3\n"
    "port 4 index 4 offset 2\n"
    "word 0 0 sel CONST size CONST c1 2\n"
    "  field 0 bit 3 width 11\n"
    "  field 7 bit 9 width 1\n"
    "  key 0 value F0 at 0 bytes 4\n"
    "  key 1 value F7 at 4 bytes 1\n"
    "word 0 1 sel CONST size CONST c1 66\n"
    "  field 0 bit 500 width 32\n"
    "  key 0 value F0 at 0 bytes 4\n"
    "word 0 2 sel CONST size CONST c1 68 c0 0xABCD\n"
    "  field 1 bit 488 width 24\n"
    "  key 0 copy 0 at 56 bytes 16\n"
    "  key 1 copy 60 at 0 bytes 8\n"
    "  key 2 value F1 at 62 bytes 3\n"
    "  key 3 value C0 at 1 bytes 1\n"
    "word 0 3 sel CONST size CONST c1 66\n"
    "  field 0 bit 500 width 32 look 1\n"
    "  key 0 value F0 at 0 bytes 4\n"
    "  key 1 value 31 at 1 bytes 1\n"
    "word 0 4 region 63 sel CONST size CONST c1 64\n"
    "  field 0 bit 0 width 8\n"
    "  key 0 value F0 at 8 bytes 1\n"
    "tran 0 0 action DONE\n";
  struct nwl_image *image = program_image(text);
  uint8_t bytes[200];
  struct nwl_outcome out;
  unsigned i;

  if (image == NULL)
    return;
  for (i = 0; i < sizeof bytes; i++)
    bytes[i] = (uint8_t)(0x40 + i);
  bytes[0] = 0xA5;
  bytes[1] = 0x3C;
  bytes[62] = 0xAB;
  bytes[63] = 0xCD;

  run(image, bytes, 64, 0, &out);
  expect_exc("field at bit 3 width 11", &out, NWL_EXC_NONE, 0, 0, 0, 2);
  check(key_word(&out, 0) == 0x14Fu, "field bit 3 width 11 gave 0x%x", key_word(&out, 0));
  check(out.key[4] == 0, "field bit 9 width 1 gave %u", out.key[4]);

  run(image, bytes, 70, 1, &out);
  expect_exc("reach past region byte 63 counts", &out, NWL_EXC_MALFORMED, 0, 0, 0, 0);
  check(key_zero_from(&out, 0), "MALFORMED step writes no key");

  run(image, bytes, 70, 2, &out);
  expect_exc("copies and value writes", &out, NWL_EXC_NONE, 0, 0, 0, 68);
  check(out.key[56] == 0xA5 && out.key[57] == 0x3C && out.key[61] == 0x45,
        "copy of 16 bytes clipped at key byte 63 (56:%02x 57:%02x 61:%02x)", out.key[56],
        out.key[57], out.key[61]);
  check(out.key[62] == 0x7D && out.key[63] == 0xAB, "3-byte value write clipped at key byte 63");
  check(key_word(&out, 0) == 0x7CCDABCDu && key_word(&out, 4) == 0,
        "copy past region byte 63 reads zero, C0 byte overrides key byte 1 (0x%08x)",
        key_word(&out, 0));

  run(image, bytes, 70, 3, &out);
  expect_exc("look-ahead field has no reach", &out, NWL_EXC_NONE, 0, 0, 0, 66);
  check(key_word(&out, 0) == 0xBC000000u && key_zero_from(&out, 4),
        "field past region bit 511 reads zero, value source 31 reads zero (0x%08x)",
        key_word(&out, 0));

  run(image, bytes, 62, 2, &out);
  expect_exc("packet end inside a region copy", &out, NWL_EXC_TRUNCATED, 0, 0, 0, 0);

  run(image, bytes, 64, 4, &out);
  expect_exc("region offset 63 past the packet end", &out, NWL_EXC_TRUNCATED, 0, 0, 2, 2);
  run(image, bytes, 66, 4, &out);
  expect_exc("region offset 63 inside the packet", &out, NWL_EXC_NONE, 0, 0, 0, 66);
  check(out.key[8] == 0x81, "region offset 63 from offset 2 reads byte 65");
  free(image);
}

/* ==========================================================================
 * Steps, map and the state before step 0
 * ========================================================================== */
static void test_steps(void)
{
  static const char text[] =
    "port 0 index 0\n"
    "port 2 index 0 offset 3 valid 0\n"
    "word 0-11 0 type 0x33 map 1 sel P0 size CONST c1 1\n"
    "  field 0 bit 0 width 8\n"
    "  pipe 0 F0\n"
    "  key 0 value F0 at 0 bytes 1\n"
    "word 1 1 type 0x44 map 0 sel P0 size CONST c1 1\n"
    "  field 0 bit 0 width 8\n"
    "  pipe 0 F0\n"
    "  key 0 value F0 at 1 bytes 1\n"
    "tran 0-11 0 select 1 action CONTINUE next 0\n"
    "tran 0-11 1 select 2 action CONTINUE next 1\n"
    "tran 0-11 2 select 3 action DONE\n";
  struct nwl_image *image = program_image(text);
  struct nwl_packet packet;
  uint8_t bytes[64];
  struct nwl_outcome out;
  unsigned i;

  if (image == NULL)
    return;

  memset(bytes, 0xEE, sizeof bytes);
  bytes[0] = 2;
  bytes[1] = 3;
  bytes[2] = 3;
  run(image, bytes, sizeof bytes, 0, &out);
  expect_exc("map disabled on step 1", &out, NWL_EXC_NONE, 0, 0, 0, 2);
  check(out.map_count == 1 && out.map_type[0] == 0x33 && out.map_offset[0] == 0,
        "map holds only the mapped step");
  check(out.key[0] == 2 && out.key[1] == 3, "key bytes from both steps");

  memset(bytes, 1, 12);
  bytes[11] = 3;
  run(image, bytes, sizeof bytes, 0, &out);
  expect_exc("twelve steps ending in DONE", &out, NWL_EXC_NONE, 0, 0, 0, 12);
  check(out.map_count == 12 && out.map_offset[11] == 11 && out.key[0] == 3,
        "twelve map entries, later step overrides the key");
  for (i = 0; i < 12; i++)
    check(out.map_type[i] == 0x33 && out.map_offset[i] == i, "map entry %u", i);

  bytes[11] = 1;
  run(image, bytes, sizeof bytes, 0, &out);
  expect_exc("CONTINUE at step 11", &out, NWL_EXC_DEPTH, 11, 0x33, 11, 11);
  check(out.map_count == 11 && out.key[0] == 1, "DEPTH keeps earlier steps only");

  memset(&packet, 0, sizeof packet);
  packet.win_len = 64;
  packet.prog_ok = 0;
  packet.rx_error = 1;
  nwl_model_run(image, &packet, &out);
  expect_exc("RX_ERROR ahead of NO_PROGRAM", &out, NWL_EXC_RX_ERROR, 15, 0, 0, 0);
  packet.rx_error = 0;
  nwl_model_run(image, &packet, &out);
  expect_exc("parse disabled", &out, NWL_EXC_NO_PROGRAM, 15, 0, 0, 0);
  packet.prog_ok = 1;
  packet.port = 2;
  nwl_model_run(image, &packet, &out);
  expect_exc("port entry not valid", &out, NWL_EXC_NO_PROGRAM, 15, 0, 0, 0);
  packet.port = 1;
  nwl_model_run(image, &packet, &out);
  expect_exc("port never written", &out, NWL_EXC_NO_PROGRAM, 15, 0, 0, 0);
  check(out.map_count == 0 && key_zero_from(&out, 0), "NO_PROGRAM result is empty");
  free(image);
}

/* ==========================================================================
 * Case files
 * ========================================================================== */
struct expect {
  const char *label;
  unsigned    kind;
  unsigned    step;
  unsigned    type;
  unsigned    offset;
  unsigned    end;
  unsigned    map_count;
};

static struct nwl_image case_image;
static struct nwl_outcome case_outcome[64];

/* Runs every packet of a case file with a program and checks the record
 * against its row of the table. Returns 1 when every packet ran. */
static int run_cases(const char *prog, const char *pkts, const struct expect *expect,
                     size_t table_bytes)
{
  int count = (int)(table_bytes / sizeof *expect);
  int i;

  if (nwl_prog_read(prog, &case_image) != 0) {
    check(0, "%s: program rejected", prog);
    return 0;
  }
  if (nwl_case_load(pkts) != 0) {
    check(0, "%s: case file rejected", pkts);
    return 0;
  }
  check(nwl_case_count() == count, "%s: %d packets, expected %d", pkts, nwl_case_count(), count);
  if (nwl_case_count() != count || count > 64)
    return 0;
  for (i = 0; i < count; i++) {
    uint8_t bytes[CASE_BYTES_MAX];
    char label[96];
    int length = nwl_case_len(i);
    int j;

    for (j = 0; j < length && j < CASE_BYTES_MAX; j++)
      bytes[j] = (uint8_t)nwl_case_byte(i, j);
    run(&case_image, bytes, (unsigned)length, (unsigned)nwl_case_port(i), &case_outcome[i]);
    snprintf(label, sizeof label, "%s %s", pkts + strlen(CASES), expect[i].label);
    expect_exc(label, &case_outcome[i], expect[i].kind, expect[i].step, expect[i].type,
               expect[i].offset, expect[i].end);
    check(case_outcome[i].map_count == expect[i].map_count, "%s: map count %u, expected %u",
          label, case_outcome[i].map_count, expect[i].map_count);
  }
  return 1;
}

static void expect_map(const char *label, const struct nwl_outcome *out, unsigned count,
                       const uint8_t *types, const uint8_t *offsets)
{
  unsigned i;

  for (i = 0; i < count; i++)
    check(out->map_type[i] == types[i] && out->map_offset[i] == offsets[i],
          "%s: map entry %u {0x%02x, %u}, expected {0x%02x, %u}", label, i, out->map_type[i],
          out->map_offset[i], types[i], offsets[i]);
  for (; i < NWL_MAP_ENTRIES; i++)
    check(out->map_type[i] == 0 && out->map_offset[i] == 0, "%s: map entry %u not zero", label, i);
}

static void expect_key(const char *label, const struct nwl_outcome *out, const uint8_t *key)
{
  unsigned i;

  for (i = 0; i < NWL_KEY_BYTES; i++)
    check(out->key[i] == key[i], "%s: key byte %u 0x%02x, expected 0x%02x", label, i, out->key[i],
          key[i]);
}

/* ==========================================================================
 * simple.nwl
 * ========================================================================== */
static const struct expect simple_expect[] = {
  { "S1",  NWL_EXC_NONE,      0, 0,    0,  54, 3 },
  { "S2",  NWL_EXC_NONE,      0, 0,    0,  50, 4 },
  { "S3",  NWL_EXC_NONE,      0, 0,    0,  86, 3 },
  { "S4",  NWL_EXC_NONE,      0, 0,    0,  62, 3 },
  { "S5",  NWL_EXC_NONE,      0, 0,    0,  42, 2 },
  { "S6",  NWL_EXC_NONE,      0, 0,    0,  42, 3 },
  { "S7",  NWL_EXC_NONE,      0, 0,    0,  66, 4 },
  { "S8",  NWL_EXC_UNKNOWN,   0, 0x01, 0,  0,  0 },
  { "S9",  NWL_EXC_NONE,      0, 0,    0,  34, 2 },
  { "S10", NWL_EXC_UNKNOWN,   1, 0x03, 14, 14, 1 },
  { "S11", NWL_EXC_NONE,      0, 0,    0,  134, 3 },
  { "S12", NWL_EXC_TRUNCATED, 2, 0x05, 34, 34, 2 },
  { "S13", NWL_EXC_MALFORMED, 1, 0x03, 14, 14, 1 },
  { "S14", NWL_EXC_UNKNOWN,   1, 0x02, 14, 14, 1 },
};

static void test_simple(void)
{
  static const uint8_t ipv6_a[16] = { 0x20, 0x01, 0x0d, 0xb8, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1 };
  static const uint8_t ipv6_b[16] = { 0x20, 0x01, 0x0d, 0xb8, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2 };
  uint8_t key[NWL_KEY_BYTES];
  const struct nwl_outcome *out = case_outcome;

  if (!run_cases(CASES "simple.nwl", CASES "simple.pkts", simple_expect, sizeof simple_expect))
    return;

  {
    static const uint8_t types[] = { 0x01, 0x03, 0x05 };
    static const uint8_t offsets[] = { 0, 14, 34 };
    static const uint8_t head[] = { 0x08, 0x00, 0x06, 0, 10, 0, 0, 1, 10, 0, 0, 2 };
    expect_map("S1", &out[0], 3, types, offsets);
    memset(key, 0, sizeof key);
    memcpy(key, head, sizeof head);
    key[36] = 0x12;
    key[37] = 0x34;
    key[39] = 0x50;
    expect_key("S1", &out[0], key);
  }
  {
    static const uint8_t types[] = { 0x01, 0x02, 0x03, 0x06 };
    static const uint8_t offsets[] = { 0, 14, 18, 42 };
    static const uint8_t head[] = { 0x08, 0x00, 0x11, 0, 192, 168, 1, 1, 192, 168, 1, 2 };
    expect_map("S2", &out[1], 4, types, offsets);
    memset(key, 0, sizeof key);
    memcpy(key, head, sizeof head);
    key[36] = key[37] = 0x11;
    key[38] = key[39] = 0x22;
    expect_key("S2", &out[1], key);
  }
  {
    static const uint8_t types[] = { 0x01, 0x04, 0x05 };
    static const uint8_t offsets[] = { 0, 14, 54 };
    expect_map("S3", &out[2], 3, types, offsets);
    memset(key, 0, sizeof key);
    key[0] = 0x86;
    key[1] = 0xdd;
    key[2] = 6;
    memcpy(key + 4, ipv6_a, 16);
    memcpy(key + 20, ipv6_b, 16);
    key[36] = 0xab;
    key[37] = 0xcd;
    key[38] = 0x01;
    key[39] = 0xbb;
    expect_key("S3", &out[2], key);
  }
  {
    static const uint8_t types[] = { 0x01, 0x04, 0x06 };
    static const uint8_t offsets[] = { 0, 14, 54 };
    expect_map("S4", &out[3], 3, types, offsets);
    key[2] = 17;
    key[36] = 0x00;
    key[37] = 0x35;
    key[38] = 0xc0;
    key[39] = 0x00;
    expect_key("S4", &out[3], key);
  }
  {
    static const uint8_t types[] = { 0x01, 0x07 };
    static const uint8_t offsets[] = { 0, 14 };
    static const uint8_t head[] = { 0x08, 0x06, 0, 0, 10, 1, 1, 1, 10, 1, 1, 2 };
    expect_map("S5", &out[4], 2, types, offsets);
    memset(key, 0, sizeof key);
    memcpy(key, head, sizeof head);
    expect_key("S5", &out[4], key);
  }
  {
    static const uint8_t types[] = { 0x01, 0x03, 0x08 };
    static const uint8_t offsets[] = { 0, 14, 34 };
    static const uint8_t head[] = { 0x08, 0x00, 0x01, 0, 10, 0, 0, 1, 10, 0, 0, 2 };
    expect_map("S6", &out[5], 3, types, offsets);
    memset(key, 0, sizeof key);
    memcpy(key, head, sizeof head);
    key[36] = 8;
    expect_key("S6", &out[5], key);
  }
  {
    static const uint8_t types[] = { 0x01, 0x02, 0x04, 0x08 };
    static const uint8_t offsets[] = { 0, 14, 18, 58 };
    expect_map("S7", &out[6], 4, types, offsets);
    memset(key, 0, sizeof key);
    key[0] = 0x86;
    key[1] = 0xdd;
    key[2] = 58;
    memcpy(key + 4, ipv6_a, 16);
    memcpy(key + 20, ipv6_b, 16);
    key[36] = 128;
    expect_key("S7", &out[6], key);
  }
  memset(key, 0, sizeof key);
  expect_key("S8", &out[7], key);
  key[0] = 0x08;
  expect_key("S10", &out[9], key);
  expect_key("S13", &out[12], key);
  key[0] = 0x81;
  expect_key("S14", &out[13], key);
  {
    static const uint8_t types[] = { 0x01, 0x03, 0x05 };
    static const uint8_t offsets[] = { 0, 14, 74 };
    expect_map("S11", &out[10], 3, types, offsets);
    check(key_word(&out[10], 36) == 0x04000800u, "S11: ports");
  }
  check(key_word(&out[11], 0) == 0x08000600u && key_word(&out[11], 36) == 0,
        "S12: key holds steps 0 and 1 only");
  check(out[8].key[2] == 0x2f, "S9: protocol 47 in the key");
}

/* ==========================================================================
 * tunnel12.nwl
 * ========================================================================== */
static const struct expect tunnel_expect[] = {
  { "T1", NWL_EXC_NONE,      0,  0,    0,   112, 12 },
  { "T2", NWL_EXC_NONE,      0,  0,    0,   124, 12 },
  { "T3", NWL_EXC_NONE,      0,  0,    0,   128, 12 },
  { "T4", NWL_EXC_NONE,      0,  0,    0,   136, 12 },
  { "T5", NWL_EXC_UNKNOWN,   4,  0x09, 26,  26,  4 },
  { "T6", NWL_EXC_UNKNOWN,   5,  0x09, 30,  30,  5 },
  { "T7", NWL_EXC_MALFORMED, 11, 0x05, 104, 104, 11 },
  { "T8", NWL_EXC_UNKNOWN,   7,  0x06, 54,  54,  7 },
  { "T9", NWL_EXC_TRUNCATED, 11, 0x05, 104, 104, 11 },
};

static void test_tunnel(void)
{
  static const uint8_t types[] = { 0x01, 0x02, 0x02, 0x09, 0x09, 0x09,
                                   0x03, 0x06, 0x0A, 0x01, 0x03, 0x06 };
  static const uint8_t tcp_types[] = { 0x01, 0x02, 0x02, 0x09, 0x09, 0x09,
                                       0x03, 0x06, 0x0A, 0x01, 0x03, 0x05 };
  static const uint8_t offsets[] = { 0, 14, 18, 22, 26, 30, 34, 54, 62, 70, 84, 104 };
  static const uint8_t key_t1[56] = {
    0x01, 0x23, 0x04, 0x56, 0x01, 0x23, 0x45, 0x06, 0x78, 0x9A, 0x0B, 0xCD, 0xEF, 0x00,
    10,   0,    0,    1,    10,   0,    0,    2,    0x12, 0xB5, 0xAB, 0xCD, 0xEF, 0x00,
    0x02, 0x11, 0x22, 0x33, 0x44, 0x55, 0x02, 0x66, 0x77, 0x88, 0x99, 0xAA, 0x08, 0x00,
    0x11, 0x00, 192,  168,  0,    1,    192,  168,  0,    2,    0x10, 0x00, 0x20, 0x00
  };
  uint8_t key[NWL_KEY_BYTES];
  const struct nwl_outcome *out = case_outcome;

  if (!run_cases(CASES "tunnel12.nwl", CASES "tunnel12.pkts", tunnel_expect,
                 sizeof tunnel_expect))
    return;
  expect_map("T1", &out[0], 12, types, offsets);
  expect_map("T2", &out[1], 12, tcp_types, offsets);
  expect_map("T4", &out[3], 12, tcp_types, offsets);
  memset(key, 0, sizeof key);
  memcpy(key, key_t1, sizeof key_t1);
  expect_key("T1", &out[0], key);
  key[42] = 6;
  expect_key("T2", &out[1], key);
  expect_map("T8", &out[7], 7, types, offsets);
  memset(key, 0, sizeof key);
  memcpy(key, key_t1, 7);
  key[4] = 0x01;
  key[5] = 0x11;
  key[6] = 0x11;
  expect_key("T5", &out[4], key);
}

/* ==========================================================================
 * exc.nwl
 * ========================================================================== */
static const struct expect basic_expect[] = {
  { "B1",  NWL_EXC_NONE,        0,  0,    0,   2,   1 },
  { "B2",  NWL_EXC_NONE,        0,  0,    0,   7,   2 },
  { "B3",  NWL_EXC_UNKNOWN,     0,  0x10, 0,   0,   0 },
  { "B4",  NWL_EXC_UNKNOWN,     1,  0x10, 2,   2,   1 },
  { "B5",  NWL_EXC_UNKNOWN,     0,  0x10, 0,   0,   0 },
  { "B6",  NWL_EXC_UNKNOWN,     1,  0x20, 2,   2,   1 },
  { "B7",  NWL_EXC_UNKNOWN,     0,  0x10, 0,   0,   0 },
  { "B8",  NWL_EXC_UNKNOWN,     0,  0x10, 0,   0,   0 },
  { "B9",  NWL_EXC_NO_PROGRAM,  15, 0,    0,   0,   0 },
  { "B10", NWL_EXC_NONE,        0,  0,    0,   2,   1 },
  { "B11", NWL_EXC_NONE,        0,  0,    0,   2,   1 },
  { "B12", NWL_EXC_UNKNOWN,     0,  0x10, 0,   0,   0 },
  { "B13", NWL_EXC_NO_PROGRESS, 1,  0x12, 2,   2,   1 },
  { "B14", NWL_EXC_NONE,        0,  0,    0,   2,   2 },
  { "B15", NWL_EXC_MALFORMED,   0,  0x10, 0,   0,   0 },
  { "B16", NWL_EXC_MALFORMED,   0,  0x10, 0,   0,   0 },
  { "B17", NWL_EXC_MALFORMED,   0,  0x13, 0,   0,   0 },
  { "B18", NWL_EXC_NONE,        0,  0,    0,   16,  1 },
  { "B19", NWL_EXC_NONE,        0,  0,    0,   3,   2 },
  { "B20", NWL_EXC_NONE,        0,  0,    0,   1,   1 },
  { "B21", NWL_EXC_NONE,        0,  0,    0,   15,  1 },
  { "B22", NWL_EXC_MALFORMED,   0,  0x14, 5,   5,   0 },
  { "B23", NWL_EXC_NONE,        0,  0,    0,   16,  1 },
  { "B24", NWL_EXC_DEPTH,       11, 0x10, 22,  22,  11 },
  { "B25", NWL_EXC_NONE,        0,  0,    0,   24,  12 },
  { "B26", NWL_EXC_NO_PROGRESS, 11, 0x12, 22,  22,  11 },
  { "B27", NWL_EXC_MALFORMED,   11, 0x10, 22,  22,  11 },
  { "B28", NWL_EXC_NONE,        0,  0,    0,   18,  2 },
  { "B29", NWL_EXC_UNKNOWN,     0,  0x10, 0,   0,   0 },
  { "B30", NWL_EXC_NONE,        0,  0,    0,   8,   2 },
  { "B31", NWL_EXC_TRUNCATED,   1,  0x16, 2,   2,   1 },
  { "B32", NWL_EXC_TRUNCATED,   1,  0x16, 2,   2,   1 },
  { "B33", NWL_EXC_NO_PROGRAM,  15, 0,    0,   0,   0 },
  { "B34", NWL_EXC_TRUNCATED,   0,  0x10, 200, 200, 0 },
  { "B35", NWL_EXC_NO_PROGRESS, 0,  0x12, 0,   0,   0 },
};

static const struct expect trunc_expect[] = {
  { "C1",  NWL_EXC_TRUNCATED,   1,  0x10, 60,  60,  1 },
  { "C2",  NWL_EXC_TRUNCATED,   1,  0x10, 63,  63,  1 },
  { "C3",  NWL_EXC_TRUNCATED,   1,  0x10, 64,  64,  1 },
  { "C4",  NWL_EXC_NONE,        0,  0,    0,   64,  2 },
  { "C5",  NWL_EXC_TRUNCATED,   1,  0x10, 60,  60,  1 },
  { "C6",  NWL_EXC_UNKNOWN,     1,  0x10, 62,  62,  1 },
  { "C7",  NWL_EXC_TRUNCATED,   2,  0x12, 64,  64,  2 },
  { "C8",  NWL_EXC_TRUNCATED,   1,  0x13, 52,  52,  1 },
  { "C9",  NWL_EXC_TRUNCATED,   2,  0x10, 128, 128, 2 },
  { "C10", NWL_EXC_NONE,        0,  0,    0,   128, 2 },
  { "C11", NWL_EXC_NONE,        0,  0,    0,   100, 2 },
  { "C12", NWL_EXC_TRUNCATED,   1,  0x14, 55,  55,  1 },
};

static const struct expect window_expect[] = {
  { "W1",  NWL_EXC_NONE,        0,  0,    0,   136,   2 },
  { "W2",  NWL_EXC_WINDOW,      2,  0x10, 136, 136,   2 },
  { "W3",  NWL_EXC_WINDOW,      1,  0x10, 127, 127,   1 },
  { "W4",  NWL_EXC_WINDOW,      1,  0x10, 127, 127,   1 },
  { "W5",  NWL_EXC_NONE,        0,  0,    0,   128,   2 },
  { "W6",  NWL_EXC_WINDOW,      2,  0x10, 128, 128,   2 },
  { "W7",  NWL_EXC_WINDOW,      2,  0x10, 128, 128,   2 },
  { "W8",  NWL_EXC_WINDOW,      1,  0x13, 120, 120,   1 },
  { "W9",  NWL_EXC_WINDOW,      0,  0x10, 200, 200,   0 },
  { "W10", NWL_EXC_UNKNOWN,     1,  0x10, 126, 126,   1 },
  { "W11", NWL_EXC_WINDOW,      2,  0x10, 255, 300,   2 },
  { "W12", NWL_EXC_NONE,        0,  0,    0,   65535, 2 },
  { "W13", NWL_EXC_WINDOW,      2,  0x10, 255, 65535, 2 },
  { "W14", NWL_EXC_NONE,        0,  0,    0,   18,    2 },
  { "W15", NWL_EXC_NONE,        0,  0,    0,   136,   2 },
  { "W16", NWL_EXC_WINDOW,      1,  0x12, 127, 127,   1 },
  { "W17", NWL_EXC_MALFORMED,   1,  0x10, 100, 100,   1 },
  { "W18", NWL_EXC_WINDOW,      1,  0x14, 120, 120,   1 },
  { "W19", NWL_EXC_NONE,        0,  0,    0,   2,     1 },
  { "W20", NWL_EXC_WINDOW,      2,  0x19, 128, 128,   2 },
};

static void expect_key_head(const char *label, const struct nwl_outcome *out,
                            const uint8_t *head, unsigned length, unsigned at)
{
  uint8_t key[NWL_KEY_BYTES];

  memset(key, 0, sizeof key);
  memcpy(key + at, head, length);
  expect_key(label, out, key);
}

static void test_exc(void)
{
  const struct nwl_outcome *out = case_outcome;

  if (run_cases(CASES "exc.nwl", CASES "exc_basic.pkts", basic_expect, sizeof basic_expect)) {
    static const uint8_t b2[] = { 0x02, 0x03 };
    static const uint8_t b4[] = { 0x01, 0x02 };
    static const uint8_t b13[] = { 0x06, 0x02 };
    static const uint8_t b18[] = { 0x02, 0x10, 0xEE, 0xEE, 0xEE, 0xEE, 0xEE, 0xEE,
                                   0xEE, 0xEE, 0xEE, 0xEE, 0xEE, 0xEE, 0xEE, 0xEE };
    static const uint8_t b28[] = { 0x0B, 0x02, 0x00, 0x10, 0x40, 0x01 };
    static const uint8_t b30[] = { 0x0E, 0x02, 0, 0, 0, 0, 0, 0, 0x00, 0x06 };
    static const uint8_t b28_types[] = { 0x10, 0x17 };
    static const uint8_t b28_offsets[] = { 14, 16 };
    static const uint8_t b21_types[] = { 0x14 };
    static const uint8_t b21_offsets[] = { 5 };

    expect_key_head("B2", &out[1], b2, 2, 0);
    expect_key_head("B4", &out[3], b4, 2, 0);
    expect_key_head("B13", &out[12], b13, 2, 0);
    expect_key_head("B18", &out[17], b18, 16, 16);
    expect_key_head("B24", &out[23], b4, 2, 0);
    expect_key_head("B28", &out[27], b28, 6, 0);
    expect_key_head("B29", &out[28], b28, 0, 0);
    expect_key_head("B30", &out[29], b30, 10, 0);
    expect_key_head("B33", &out[32], b28, 0, 0);
    expect_map("B29", &out[28], 0, b21_types, b21_offsets);
    expect_map("B28", &out[27], 2, b28_types, b28_offsets);
    expect_map("B21", &out[20], 1, b21_types, b21_offsets);
  }

  if (run_cases(CASES "exc.nwl", CASES "exc_trunc.pkts", trunc_expect, sizeof trunc_expect)) {
    static const uint8_t c6[] = { 0x01, 0x3E };
    static const uint8_t c6_types[] = { 0x10 };
    static const uint8_t c6_offsets[] = { 0 };
    expect_key_head("C6", &out[5], c6, 2, 0);
    expect_map("C6", &out[5], 1, c6_types, c6_offsets);
  }

  if (run_cases(CASES "exc.nwl", CASES "exc_window.pkts", window_expect, sizeof window_expect)) {
    static const uint8_t w12[] = { 0x02, 0xFF };
    static const uint8_t w14[] = { 0x0B, 0x02, 0x00, 0x10, 0x80, 0x01 };
    static const uint8_t w11_types[] = { 0x10, 0x10 };
    static const uint8_t w11_offsets[] = { 0, 100 };
    static const uint8_t w12_types[] = { 0x10, 0x16 };
    static const uint8_t w12_offsets[] = { 0, 2 };
    expect_key_head("W12", &out[11], w12, 2, 0);
    expect_key_head("W14", &out[13], w14, 6, 0);
    expect_map("W11", &out[10], 2, w11_types, w11_offsets);
    expect_map("W12", &out[11], 2, w12_types, w12_offsets);
  }
}

/* ==========================================================================
 * APB loader and DPI
 * ========================================================================== */
static void test_loader(void)
{
  static const char text[] =
    "word 3 5 type 0xA5\n"
    "tran 4 31 type 0x5A action DONE\n"
    "port 6 index 11 offset 200\n";
  struct nwl_image *image = program_image(text);
  struct nwl_apb_write *writes =
    (struct nwl_apb_write *)calloc(NWL_LOADER_WRITES, sizeof(struct nwl_apb_write));
  unsigned i;

  if (image == NULL || writes == NULL) {
    free(image);
    free(writes);
    return;
  }
  check(NWL_LOADER_WRITES == 4048u, "loader length %u, expected 4048", NWL_LOADER_WRITES);
  check(nwl_loader_fill(image, writes) == 4048u, "loader fill count");
  check(writes[0].addr == 0x040 && writes[0].data == 0, "loader write 0");
  check(writes[11].addr == 0x06C && writes[12].addr == 0x070 && writes[12].data == 0x008,
        "loader write 12 is CMD of step 0 word 0");
  check(writes[701].addr == 0x070 && writes[701].data == 0x538, "loader CMD of step 3 word 5");
  check(writes[689].addr == 0x040 && writes[689].data == 0x14B, "loader DATA0 of step 3 word 5");
  check(writes[3132].addr == 0x040 && writes[3135].addr == 0x070 && writes[3135].data == 0x1F49,
        "loader CMD of step 4 transition 31");
  check(writes[3132].data == 0x3u && writes[3133].data == 0x2D00u && writes[3134].data == 0x7F8000u,
        "loader DATA of step 4 transition 31 (0x%08x 0x%08x)", writes[3133].data,
        writes[3134].data);
  check(writes[4044].addr == 0x040 && writes[4044].data == 0x1917 &&
          writes[4045].addr == 0x070 && writes[4045].data == 0x60A,
        "loader port 6");
  check(writes[4047].addr == 0x070 && writes[4047].data == 0x70A, "loader last write");
  for (i = 0; i < 4048u; i++)
    if (writes[i].addr != 0x070 && (writes[i].addr < 0x040 || writes[i].addr > 0x06C))
      break;
  check(i == 4048u, "loader writes only DATA and CMD");
  free(image);
  free(writes);
}

static void test_dpi(void)
{
  svBitVecVal window[32];
  struct dpi_parse p;
  int addr;
  int data;
  int i;

  memset(window, 0, sizeof window);
  printf("DPI misuse (the error lines below are expected):\n");
  parse_dpi(0, window, 64, 0, 0, 1, 0, &p);
  check(p.kind == -1, "parse without a program gives kind -1");
  check(nwl_model_load("no/such/file.nwl") != 0 && nwl_model_apb_len() == 0,
        "missing program refused");
  check(nwl_case_load("no/such/file.pkts") != 0 && nwl_case_count() == 0,
        "missing case file refused");
  check(nwl_model_load(CASES "simple.nwl") == 0, "simple.nwl loads over DPI");
  check(nwl_model_apb_len() == 4048, "DPI APB length");
  nwl_model_apb_op(4047, &addr, &data);
  check(addr == 0x070 && data == 0x70A, "DPI last APB write");
  nwl_model_apb_op(4048, &addr, &data);
  check(addr == -1, "DPI APB index past the end");
  parse_dpi(0, window, 0, 0, 0, 1, 0, &p);
  check(p.kind == -1, "win_len 0 refused");
  parse_dpi(0, window, 64, 0, 8, 1, 0, &p);
  check(p.kind == -1, "port 8 refused");

  check(nwl_case_load(CASES "simple.pkts") == 0, "simple.pkts loads over DPI");
  check(nwl_case_len(0) == 64 && nwl_case_port(0) == 0 && nwl_case_byte(0, 12) == 0x08 &&
          nwl_case_byte(0, 63) == 0xee,
        "DPI case bytes");
  check(nwl_case_byte(0, 64) == -1 && nwl_case_len(99) == -1 && nwl_case_port(-1) == -1,
        "DPI case range checks");
  for (i = 0; i < 64; i++)
    window[i / 4] |= (svBitVecVal)nwl_case_byte(0, i) << (8 * (i % 4));
  memset(p.key, 0xA5, sizeof p.key);
  memset(p.map, 0xA5, sizeof p.map);
  parse_dpi(0, window, 64, 0, 0, 1, 0, &p);
  check(p.kind == 0 && p.step == 0 && p.type == 0 && p.offset == 0 && p.end_offset == 54 &&
          p.map_count == 3,
        "DPI parse of S1");
  check(p.map[0] == 0x030E0100u && p.map[1] == 0x00000522u && p.map[2] == 0 && p.map[5] == 0,
        "DPI map packing 0x%08x 0x%08x", p.map[0], p.map[1]);
  check(p.key[0] == 0x00060008u && p.key[1] == 0x0100000Au && p.key[2] == 0x0200000Au &&
          p.key[9] == 0x50003412u && p.key[15] == 0,
        "DPI key packing 0x%08x 0x%08x 0x%08x 0x%08x", p.key[0], p.key[1], p.key[2], p.key[9]);
  parse_dpi(0, window, 64, 0, 0, 1, 1, &p);
  check(p.kind == NWL_EXC_RX_ERROR && p.step == 15 && p.key[0] == 0 && p.map[0] == 0,
        "DPI RX_ERROR");
}

/* ==========================================================================
 * map.nwl
 * ========================================================================== */
static const struct expect map_expect[] = {
  { "M1", NWL_EXC_NONE, 0, 0, 0, 10, 3 },
  { "M2", NWL_EXC_NONE, 0, 0, 0, 6,  2 },
  { "M3", NWL_EXC_NONE, 0, 0, 0, 4,  1 },
  { "M4", NWL_EXC_NONE, 0, 0, 0, 24, 1 },
  { "M5", NWL_EXC_NONE, 0, 0, 0, 17, 3 },
};

static void test_map(void)
{
  static const uint8_t rec3[] = { 0x30, 0x30, 0x30 };
  static const uint8_t m1_offsets[] = { 0, 4, 8 };
  static const uint8_t m2_offsets[] = { 0, 4 };
  static const uint8_t m3_offsets[] = { 0 };
  static const uint8_t m5_offsets[] = { 0, 3, 13 };

  if (!run_cases(CASES "map.nwl", CASES "map.pkts", map_expect, sizeof map_expect))
    return;
  expect_map("map M1", &case_outcome[0], 3, rec3, m1_offsets);
  expect_map("map M2", &case_outcome[1], 2, rec3, m2_offsets);
  expect_map("map M3", &case_outcome[2], 1, rec3, m3_offsets);
  expect_map("map M4", &case_outcome[3], 1, rec3, m3_offsets);
  expect_map("map M5", &case_outcome[4], 3, rec3, m5_offsets);
}

/* ==========================================================================
 * std.nwl
 * ========================================================================== */
static const struct expect std_l2_expect[] = {
  { "E1",  NWL_EXC_NONE,      0,  0x00, 0,  54, 3 },
  { "E2",  NWL_EXC_NONE,      0,  0x00, 0,  14, 1 },
  { "E3",  NWL_EXC_NONE,      0,  0x00, 0,  46, 4 },
  { "E4",  NWL_EXC_NONE,      0,  0x00, 0,  82, 5 },
  { "E5",  NWL_EXC_NONE,      0,  0x00, 0,  78, 12 },
  { "E6",  NWL_EXC_DEPTH,     11, 0x11, 54, 54, 11 },
  { "E7",  NWL_EXC_NONE,      0,  0x00, 0,  18, 2 },
  { "E8",  NWL_EXC_NONE,      0,  0x00, 0,  42, 2 },
  { "E9",  NWL_EXC_NONE,      0,  0x00, 0,  26, 3 },
  { "E10", NWL_EXC_TRUNCATED, 1,  0x13, 14, 14, 1 },
  { "E11", NWL_EXC_TRUNCATED, 0,  0x10, 0,  0,  0 },
  { "E12", NWL_EXC_NONE,      0,  0x00, 0,  14, 1 },
  { "E13", NWL_EXC_TRUNCATED, 1,  0x20, 14, 14, 1 },
  { "M1",  NWL_EXC_NONE,      0,  0x00, 0,  46, 4 },
  { "M2",  NWL_EXC_NONE,      0,  0x00, 0,  86, 5 },
  { "M3",  NWL_EXC_NONE,      0,  0x00, 0,  22, 3 },
  { "M4",  NWL_EXC_NONE,      0,  0x00, 0,  18, 2 },
  { "M5",  NWL_EXC_DEPTH,     11, 0x12, 110, 110, 11 },
  { "M6",  NWL_EXC_DEPTH,     11, 0x12, 54, 54, 11 },
  { "M7",  NWL_EXC_NONE,      0,  0x00, 0,  58, 12 },
  { "M8",  NWL_EXC_TRUNCATED, 2,  0x12, 18, 18, 2 },
  { "M9",  NWL_EXC_NONE,      0,  0x00, 0,  58, 7 },
};

static const struct expect std_l3_expect[] = {
  { "I1",  NWL_EXC_NONE,      0, 0x00, 0,   58,  3 },
  { "I2",  NWL_EXC_NONE,      0, 0x00, 0,   82,  3 },
  { "I3",  NWL_EXC_MALFORMED, 1, 0x20, 14,  14,  1 },
  { "I4",  NWL_EXC_MALFORMED, 1, 0x20, 14,  14,  1 },
  { "I5",  NWL_EXC_NONE,      0, 0x00, 0,   34,  2 },
  { "I6",  NWL_EXC_NONE,      0, 0x00, 0,   54,  3 },
  { "I7",  NWL_EXC_MALFORMED, 1, 0x20, 14,  14,  1 },
  { "I8",  NWL_EXC_NONE,      0, 0x00, 0,   42,  3 },
  { "I9",  NWL_EXC_NONE,      0, 0x00, 0,   78,  4 },
  { "I10", NWL_EXC_NONE,      0, 0x00, 0,   46,  3 },
  { "I11", NWL_EXC_NONE,      0, 0x00, 0,   34,  2 },
  { "I12", NWL_EXC_TRUNCATED, 1, 0x20, 14,  14,  1 },
  { "V1",  NWL_EXC_NONE,      0, 0x00, 0,   62,  3 },
  { "V2",  NWL_EXC_NONE,      0, 0x00, 0,   82,  4 },
  { "V3",  NWL_EXC_NONE,      0, 0x00, 0,   86,  4 },
  { "V4",  NWL_EXC_NONE,      0, 0x00, 0,   78,  4 },
  { "V5",  NWL_EXC_NONE,      0, 0x00, 0,   70,  4 },
  { "V6",  NWL_EXC_NONE,      0, 0x00, 0,   62,  3 },
  { "V7",  NWL_EXC_NONE,      0, 0x00, 0,   98,  4 },
  { "V8",  NWL_EXC_NONE,      0, 0x00, 0,   118, 8 },
  { "V9",  NWL_EXC_NONE,      0, 0x00, 0,   54,  2 },
  { "V10", NWL_EXC_NONE,      0, 0x00, 0,   62,  3 },
  { "V11", NWL_EXC_TRUNCATED, 2, 0x2b, 54,  54,  2 },
  { "V12", NWL_EXC_WINDOW,    3, 0x30, 182, 182, 3 },
  { "V13", NWL_EXC_NONE,      0, 0x00, 0,   82,  6 },
  { "V14", NWL_EXC_TRUNCATED, 2, 0x2a, 54,  54,  2 },
};

static const struct expect std_l4_expect[] = {
  { "T1", NWL_EXC_NONE,      0,  0x00, 0,   94,  3 },
  { "T2", NWL_EXC_MALFORMED, 2,  0x30, 34,  34,  2 },
  { "T3", NWL_EXC_MALFORMED, 2,  0x30, 54,  54,  2 },
  { "T4", NWL_EXC_NONE,      0,  0x00, 0,   54,  3 },
  { "T5", NWL_EXC_TRUNCATED, 2,  0x30, 34,  34,  2 },
  { "T6", NWL_EXC_TRUNCATED, 2,  0x31, 34,  34,  2 },
  { "R1", NWL_EXC_NONE,      0,  0x00, 0,   54,  4 },
  { "R2", NWL_EXC_NONE,      0,  0x00, 0,   66,  4 },
  { "R3", NWL_EXC_NONE,      0,  0x00, 0,   42,  3 },
  { "R4", NWL_EXC_NONE,      0,  0x00, 0,   42,  3 },
  { "R5", NWL_EXC_UNKNOWN,   3,  0x33, 42,  42,  3 },
  { "R6", NWL_EXC_UNKNOWN,   3,  0x33, 42,  42,  3 },
  { "R7", NWL_EXC_NONE,      0,  0x00, 0,   134, 4 },
  { "R8", NWL_EXC_TRUNCATED, 3,  0x33, 42,  42,  3 },
  { "R9", NWL_EXC_TRUNCATED, 3,  0x33, 42,  42,  3 },
  { "X1", NWL_EXC_NONE,      0,  0x00, 0,   108, 8 },
  { "X2", NWL_EXC_NONE,      0,  0x00, 0,   132, 7 },
  { "X3", NWL_EXC_NONE,      0,  0x00, 0,   92,  6 },
  { "X4", NWL_EXC_NONE,      0,  0x00, 0,   126, 12 },
  { "X5", NWL_EXC_DEPTH,     11, 0x2d, 108, 108, 11 },
  { "X6", NWL_EXC_NONE,      0,  0x00, 0,   128, 12 },
  { "X7", NWL_EXC_NONE,      0,  0x00, 0,   112, 9 },
};

static const struct expect std_edge_expect[] = {
  { "W1",  NWL_EXC_WINDOW,    3,  0x30, 118, 118,  3 },
  { "W2",  NWL_EXC_TRUNCATED, 3,  0x30, 118, 118,  3 },
  { "W3",  NWL_EXC_WINDOW,    3,  0x30, 118, 118,  3 },
  { "W4",  NWL_EXC_WINDOW,    7,  0x30, 128, 128,  7 },
  { "W5",  NWL_EXC_NONE,      0,  0x00, 0,   128,  8 },
  { "W6",  NWL_EXC_WINDOW,    4,  0x30, 118, 118,  4 },
  { "W7",  NWL_EXC_WINDOW,    7,  0x20, 112, 112,  7 },
  { "W8",  NWL_EXC_NONE,      0,  0x00, 0,   154,  4 },
  { "W9",  NWL_EXC_NONE,      0,  0x00, 0,   1102, 3 },
  { "W10", NWL_EXC_WINDOW,    6,  0x12, 124, 124,  6 },
  { "W11", NWL_EXC_TRUNCATED, 6,  0x12, 124, 124,  6 },
};

static void test_std(void)
{
  static const uint8_t e4_types[] = { 0x10, 0x11, 0x11, 0x28, 0x30 };
  static const uint8_t e4_offsets[] = { 0, 14, 18, 22, 62 };
  static const uint8_t m9_types[] = { 0x10, 0x11, 0x11, 0x12, 0x12, 0x20, 0x32 };
  static const uint8_t m9_offsets[] = { 0, 14, 18, 22, 26, 30, 50 };
  static const uint8_t v8_types[] = { 0x10, 0x28, 0x29, 0x2A, 0x2B, 0x2C, 0x2D, 0x30 };
  static const uint8_t v8_offsets[] = { 0, 14, 54, 62, 70, 78, 86, 98 };
  static const uint8_t x1_types[] = { 0x10, 0x20, 0x31, 0x34, 0x10, 0x11, 0x20, 0x30 };
  static const uint8_t x1_offsets[] = { 0, 14, 34, 42, 50, 64, 68, 88 };
  static const uint8_t w10_types[] = { 0x10, 0x20, 0x31, 0x34, 0x10, 0x12 };
  static const uint8_t w10_offsets[] = { 0, 14, 74, 82, 90, 104 };
  static const uint8_t mac_a[6] = { 0x02, 0, 0, 0, 0, 0x01 };
  static const uint8_t mac_b[6] = { 0x02, 0, 0, 0, 0, 0x02 };
  uint8_t key[NWL_KEY_BYTES];
  const struct nwl_outcome *out = case_outcome;

  /* Ethernet, VLAN, MPLS and ARP */
  if (run_cases(CASES "std.nwl", CASES "std_l2.pkts", std_l2_expect, sizeof std_l2_expect)) {
    expect_map("std E4", &out[3], 5, e4_types, e4_offsets);
    expect_map("std M9", &out[21], 7, m9_types, m9_offsets);
    memset(key, 0, sizeof key);
    memcpy(key, mac_a, 6);
    memcpy(key + 6, mac_b, 6);
    key[12] = 0x88;
    key[13] = 0x47;
    key[15] = 2;
    key[16] = 0x01;
    key[18] = 0x01;
    key[19] = 1;
    key[20] = 10;
    key[23] = 1;
    key[36] = 10;
    key[39] = 2;
    key[52] = 8;
    expect_key("std M9", &out[21], key);
  }

  /* IPv4, IPv6 and extension headers */
  if (run_cases(CASES "std.nwl", CASES "std_l3.pkts", std_l3_expect, sizeof std_l3_expect))
    expect_map("std V8", &out[19], 8, v8_types, v8_offsets);

  /* Inner headers replace the outer ones slot by slot, the VNI stays */
  if (run_cases(CASES "std.nwl", CASES "std_l4.pkts", std_l4_expect, sizeof std_l4_expect)) {
    static const uint8_t head[] = { 0x02, 0x11, 0x22, 0x33, 0x44, 0x55, 0x02, 0x66,
                                    0x77, 0x88, 0x99, 0x00, 0x08, 0x00, 0x00, 0x2a,
                                    0x00, 0x00, 0x00, 0x06, 192,  168,  0,    1 };
    static const uint8_t tail[] = { 0x30, 0x00, 0x01, 0xbb, 0x18, 0xab, 0xcd, 0xef };
    expect_map("std X1", &out[15], 8, x1_types, x1_offsets);
    memset(key, 0, sizeof key);
    memcpy(key, head, sizeof head);
    key[36] = 192;
    key[37] = 168;
    key[39] = 2;
    memcpy(key + 52, tail, sizeof tail);
    expect_key("std X1", &out[15], key);
    check(out[7].key[56] == 0xe0 && key_word(&out[7], 60) == 0x11223344u &&
            key_word(&out[7], 52) == 0x20007fffu,
          "std R2: RTP payload type, SSRC and ports in the key");
  }

  /* Window end and packet end */
  if (run_cases(CASES "std.nwl", CASES "std_edge.pkts", std_edge_expect, sizeof std_edge_expect))
    expect_map("std W10", &out[9], 6, w10_types, w10_offsets);
}

/* ==========================================================================
 * Header checksum
 * ========================================================================== */
static const struct expect csum_expect[] = {
  { "O1", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "O2", NWL_EXC_CHECKSUM, 0, 0x40, 0, 0, 0 },
  { "O3", NWL_EXC_NONE, 0, 0x00, 0, 3, 1 },
  { "O4", NWL_EXC_CHECKSUM, 0, 0x40, 0, 0, 0 },
  { "O5", NWL_EXC_CHECKSUM, 0, 0x40, 0, 0, 0 },
  { "O6", NWL_EXC_CHECKSUM, 0, 0x40, 0, 0, 0 },
  { "O7", NWL_EXC_NONE, 0, 0x00, 0, 63, 1 },
  { "O8", NWL_EXC_NONE, 0, 0x00, 0, 64, 1 },
  { "O9", NWL_EXC_CHECKSUM, 0, 0x40, 0, 0, 0 },
  { "O10", NWL_EXC_CHECKSUM, 0, 0x40, 0, 0, 0 },
  { "O11", NWL_EXC_CHECKSUM, 0, 0x40, 0, 0, 0 },
  { "O12", NWL_EXC_TRUNCATED, 0, 0x40, 0, 0, 0 },
  { "P1", NWL_EXC_NONE, 0, 0x00, 0, 128, 1 },
  { "P2", NWL_EXC_WINDOW, 0, 0x40, 70, 70, 0 },
  { "P3", NWL_EXC_WINDOW, 0, 0x40, 70, 70, 0 },
  { "P4", NWL_EXC_NONE, 0, 0x00, 0, 128, 1 },
  { "P5", NWL_EXC_CHECKSUM, 0, 0x40, 70, 70, 0 },
  { "R1", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "R2", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "R3", NWL_EXC_TRUNCATED, 0, 0x41, 0, 0, 0 },
  { "R4", NWL_EXC_WINDOW, 0, 0x41, 104, 104, 0 },
  { "R5", NWL_EXC_TRUNCATED, 0, 0x41, 104, 104, 0 },
  { "R6", NWL_EXC_TRUNCATED, 0, 0x41, 104, 104, 0 },
  { "Q1", NWL_EXC_UNKNOWN, 0, 0x42, 0, 0, 0 },
  { "Q2", NWL_EXC_UNKNOWN, 0, 0x42, 0, 0, 0 },
  { "Q3", NWL_EXC_NO_PROGRESS, 0, 0x42, 0, 0, 0 },
  { "Q4", NWL_EXC_CHECKSUM, 0, 0x42, 0, 0, 0 },
  { "Q5", NWL_EXC_UNKNOWN, 0, 0x42, 0, 0, 0 },
  { "Q6", NWL_EXC_NONE, 0, 0x00, 0, 48, 12 },
  { "Q7", NWL_EXC_DEPTH, 11, 0x42, 44, 44, 11 },
  { "Q8", NWL_EXC_CHECKSUM, 11, 0x42, 44, 44, 11 },
  { "Q9", NWL_EXC_CHECKSUM, 5, 0x42, 20, 20, 5 },
  { "Q10", NWL_EXC_CHECKSUM, 11, 0x42, 44, 44, 11 },
  { "N1", NWL_EXC_MALFORMED, 0, 0x43, 0, 0, 0 },
  { "N2", NWL_EXC_MALFORMED, 0, 0x43, 0, 0, 0 },
  { "N3", NWL_EXC_CHECKSUM, 0, 0x43, 0, 0, 0 },
  { "N4", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "Z1", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "Z2", NWL_EXC_NONE, 0, 0x00, 0, 200, 1 },
  { "A1", NWL_EXC_CHECKSUM, 0, 0x44, 0, 0, 0 },
  { "A2", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "A3", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "A4", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "A5", NWL_EXC_CHECKSUM, 0, 0x44, 0, 0, 0 },
  { "A6", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "A7", NWL_EXC_NONE, 0, 0x00, 0, 20, 1 },
  { "A8", NWL_EXC_CHECKSUM, 0, 0x44, 0, 0, 0 },
};

static const struct expect std_csum_expect[] = {
  { "K1", NWL_EXC_NONE, 0, 0x00, 0, 54, 3 },
  { "K2", NWL_EXC_CHECKSUM, 1, 0x20, 14, 14, 1 },
  { "K3", NWL_EXC_CHECKSUM, 1, 0x20, 14, 14, 1 },
  { "K4", NWL_EXC_CHECKSUM, 1, 0x20, 14, 14, 1 },
  { "K5", NWL_EXC_NONE, 0, 0x00, 0, 82, 3 },
  { "K6", NWL_EXC_CHECKSUM, 1, 0x20, 14, 14, 1 },
  { "K7", NWL_EXC_NONE, 0, 0x00, 0, 104, 7 },
  { "K8", NWL_EXC_CHECKSUM, 5, 0x20, 64, 64, 5 },
  { "K9", NWL_EXC_CHECKSUM, 1, 0x20, 14, 14, 1 },
  { "K10", NWL_EXC_NONE, 0, 0x00, 0, 54, 3 },
  { "K11", NWL_EXC_NONE, 0, 0x00, 0, 54, 3 },
  { "K12", NWL_EXC_MALFORMED, 1, 0x20, 14, 14, 1 },
  { "K13", NWL_EXC_MALFORMED, 1, 0x20, 14, 14, 1 },
  { "K14", NWL_EXC_CHECKSUM, 1, 0x20, 14, 14, 1 },
  { "K15", NWL_EXC_WINDOW, 5, 0x20, 104, 104, 5 },
  { "K16", NWL_EXC_TRUNCATED, 5, 0x20, 104, 104, 5 },
  { "K17", NWL_EXC_WINDOW, 6, 0x31, 128, 128, 6 },
  { "K18", NWL_EXC_TRUNCATED, 1, 0x20, 14, 14, 1 },
};

static void test_csum(void)
{
  static const uint8_t ipv4[20] = { 0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
                                    0xb8, 0x61, 0xc0, 0xa8, 0x00, 0x01, 0xc0, 0xa8, 0x00, 0xc7 };
  static const uint8_t carry[4] = { 0xff, 0xff, 0x00, 0x02 };
  static const uint8_t odd[3] = { 0x12, 0x34, 0x56 };
  uint8_t ones[NWL_REGION_BYTES];
  const struct nwl_outcome *out = case_outcome;

  /* Sum */
  memset(ones, 0xFF, sizeof ones);
  check(nwl_csum_sum(ipv4, 20) == 0xFFFFu, "sum of a valid IPv4 header 0x%04x",
        nwl_csum_sum(ipv4, 20));
  check(nwl_csum_sum(ipv4, 0) == 0, "empty range sums to 0");
  check(nwl_csum_sum(carry, 4) == 0x0002u, "end-around carry 0x%04x", nwl_csum_sum(carry, 4));
  check(nwl_csum_sum(odd, 3) == 0x6834u, "odd size padded with zero 0x%04x",
        nwl_csum_sum(odd, 3));
  check(nwl_csum_sum(odd, 1) == 0x1200u, "size 1 0x%04x", nwl_csum_sum(odd, 1));
  check(nwl_csum_sum(ones, NWL_REGION_BYTES) == 0xFFFFu, "64 bytes of 0xFF 0x%04x",
        nwl_csum_sum(ones, NWL_REGION_BYTES));

  /* Directed program */
  if (run_cases(CASES "csum.nwl", CASES "csum.pkts", csum_expect, sizeof csum_expect)) {
    check(out[23].key[0] == 0 && out[28].key[0] == 2 && out[29].key[0] == 1 &&
            out[30].key[0] == 1,
          "csum Q: key holds the select of the last header passed");
    check(key_zero_from(&out[39], 0), "csum A1: key writes of a CHECKSUM step discarded");
    check(out[40].key[16] == 0x45 && out[40].key[26] == 0xb8 && out[40].key[31] == 0x01,
          "csum A2: region copy of a passing step");
  }

  /* Standard program */
  run_cases(CASES "std.nwl", CASES "std_csum.pkts", std_csum_expect, sizeof std_csum_expect);
}

/* ==========================================================================
 * spec.nwl
 * ========================================================================== */
static const struct expect spec_expect[] = {
  { "A1",  NWL_EXC_NONE,        0,  0,    0,   65535, 1 },
  { "A2",  NWL_EXC_WINDOW,      1,  0x50, 255, 65535, 1 },
  { "A3",  NWL_EXC_WINDOW,      1,  0x50, 255, 256,   1 },
  { "A4",  NWL_EXC_NONE,        0,  0,    0,   256,   1 },
  { "A5",  NWL_EXC_NONE,        0,  0,    0,   65535, 1 },
  { "A6",  NWL_EXC_NONE,        0,  0,    0,   65535, 1 },
  { "A7",  NWL_EXC_TRUNCATED,   0,  0x50, 0,   0,     0 },
  { "A8",  NWL_EXC_WINDOW,      1,  0x50, 255, 4096,  1 },
  { "E1",  NWL_EXC_UNKNOWN,     0,  0x50, 0,   0,     0 },
  { "E2",  NWL_EXC_UNKNOWN,     0,  0x50, 0,   0,     0 },
  { "E3",  NWL_EXC_MALFORMED,   0,  0x50, 0,   0,     0 },
  { "E4",  NWL_EXC_WINDOW,      0,  0x50, 125, 125,   0 },
  { "E5",  NWL_EXC_TRUNCATED,   0,  0x50, 125, 125,   0 },
  { "B1",  NWL_EXC_CHECKSUM,    0,  0x51, 0,   0,     0 },
  { "B2",  NWL_EXC_CHECKSUM,    0,  0x51, 0,   0,     0 },
  { "B3",  NWL_EXC_NONE,        0,  0,    0,   20,    1 },
  { "B4",  NWL_EXC_NONE,        0,  0,    0,   64,    1 },
  { "B5",  NWL_EXC_TRUNCATED,   0,  0x51, 0,   0,     0 },
  { "C1",  NWL_EXC_NONE,        0,  0,    0,   1,     1 },
  { "C2",  NWL_EXC_NONE,        0,  0,    0,   1,     1 },
  { "C3",  NWL_EXC_NONE,        0,  0,    0,   1,     1 },
  { "D1",  NWL_EXC_NONE,        0,  0,    0,   16,    1 },
  { "F1",  NWL_EXC_NONE,        0,  0,    0,   128,   2 },
  { "F2",  NWL_EXC_WINDOW,      1,  0x54, 128, 128,   1 },
  { "F3",  NWL_EXC_NONE,        0,  0,    0,   64,    2 },
  { "F4",  NWL_EXC_TRUNCATED,   1,  0x54, 64,  64,    1 },
  { "G1",  NWL_EXC_NONE,        0,  0,    0,   65,    2 },
  { "G2",  NWL_EXC_WINDOW,      1,  0x55, 65,  65,    1 },
  { "G3",  NWL_EXC_NONE,        0,  0,    0,   37,    2 },
  { "G4",  NWL_EXC_TRUNCATED,   1,  0x55, 37,  37,    1 },
  { "H1",  NWL_EXC_NONE,        0,  0,    0,   2,     1 },
  { "H2",  NWL_EXC_NONE,        0,  0,    0,   2,     1 },
  { "H3",  NWL_EXC_UNKNOWN,     0,  0x56, 0,   0,     0 },
  { "L1",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L2",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L3",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L4",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L5",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L6",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L7",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L8",  NWL_EXC_NONE,        0,  0,    0,   0,     1 },
  { "L9",  NWL_EXC_NONE,        0,  0,    0,   128,   1 },
  { "L10", NWL_EXC_WINDOW,      0,  0x57, 128, 128,   0 },
};

static void test_spec(void)
{
  static const uint8_t a1[] = { 0x00, 0x01, 0x00, 0x00 };
  static const uint8_t f1[] = { 0x00, 0x00, 0x00, 0x7F };
  static const uint8_t f1_types[] = { 0x50, 0x54 };
  static const uint8_t f1_offsets[] = { 0, 127 };
  static const uint8_t c1_types[] = { 0x52 };
  static const uint8_t c1_offsets[] = { 0 };
  const struct nwl_outcome *out = case_outcome;
  uint8_t key[NWL_KEY_BYTES];
  unsigned i;

  if (!run_cases(CASES "spec.nwl", CASES "spec.pkts", spec_expect, sizeof spec_expect))
    return;

  /* Size in key bytes 0 to 3, map of a two-step parse */
  expect_key_head("spec A1", &out[0], a1, 4, 0);
  expect_key_head("spec F1", &out[22], f1, 4, 0);
  expect_map("spec F1", &out[22], 2, f1_types, f1_offsets);

  /* Disabled parts write nothing, and a disabled field reads 0 */
  for (i = 18; i <= 20; i++) {
    memset(key, 0, sizeof key);
    expect_key("spec C", &out[i], key);
    expect_map("spec C", &out[i], 1, c1_types, c1_offsets);
  }

  /* Value writes use count_m1[1:0] only */
  memset(key, 0, sizeof key);
  key[8] = 0xEF;
  key[22] = 0xBE;
  key[23] = 0xEF;
  for (i = 0; i < 16; i++)
    key[30 + i] = (uint8_t)(0x10 + i);
  key[62] = 0xBE;
  key[63] = 0xEF;
  expect_key("spec D1", &out[21], key);

  /* Look-ahead byte at window byte offset + 63 */
  check(out[26].key[4] == (uint8_t)(0x80 + 4 + 127 - 4),
        "spec G1: key byte 4 0x%02x, expected window byte 127", out[26].key[4]);
  check(out[28].key[4] == (uint8_t)(0x80 + 4 + 99 - 4),
        "spec G3: key byte 4 0x%02x, expected window byte 99", out[28].key[4]);

  /* Window length, port and offset as operands */
  for (i = 0; i < 9u; i++) {
    static const uint8_t lengths[9] = { 1, 32, 33, 96, 97, 127, 128, 128, 128 };
    memset(key, 0, sizeof key);
    key[8] = lengths[i];
    key[9] = i < 8u ? 5 : 6;
    key[11] = i < 8u ? 0 : 128;
    expect_key("spec L", &out[33 + i], key);
  }
}

/* ==========================================================================
 * Main
 * ========================================================================== */
int main(int argc, char **argv)
{
  setvbuf(stdout, NULL, _IONBF, 0);
  test_reader_encoding();
  test_reader_stride();
  test_reader_rejects();
  test_operators();
  test_sources();
  test_fields_and_keys();
  test_stride();
  test_steps();
  test_loader();
  test_simple();
  test_tunnel();
  test_exc();
  test_map();
  test_std();
  test_csum();
  test_spec();
  test_dpi();
  test_banks(argc > 1 ? argv[1] : NULL);
  test_stride_rules();
  test_ecc();
  test_contexts();
  if (argc > 2)
    test_programs(argc - 2, argv + 2);

  return check_summary();
}
