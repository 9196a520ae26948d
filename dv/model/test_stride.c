/* ==========================================================================
 * test_stride.c : Strided field and rule STRIDE self-test
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nwl_check.h"
#include "nwl_model.h"
#include "test_model.h"

/* ==========================================================================
 * Helpers
 * ========================================================================== */
static struct nwl_image *stride_image(const char *text)
{
  struct nwl_image *image = (struct nwl_image *)calloc(1, sizeof(struct nwl_image));

  if (image != NULL && program(text, image) != 0) {
    free(image);
    return NULL;
  }
  return image;
}

static uint32_t key_at(const struct nwl_outcome *out, unsigned at)
{
  return ((uint32_t)out->key[at] << 24) | ((uint32_t)out->key[at + 1] << 16) |
         ((uint32_t)out->key[at + 2] << 8) | out->key[at + 3];
}

static void expect_value(const char *label, const struct nwl_outcome *out, unsigned kind,
                         unsigned end, uint32_t value)
{
  check(out->exc_kind == kind && out->end_offset == end && key_at(out, 0) == value,
        "%s: got %s end %u value 0x%08x, expected %s end %u value 0x%08x", label,
        nwl_exc_name(out->exc_kind), out->end_offset, key_at(out, 0), nwl_exc_name(kind), end,
        value);
}

/* ==========================================================================
 * Gather
 * ========================================================================== */
/* Port p starts word p at offset 0, except port 6, which starts word 0 at
 * offset 100. Every word keys its field 0 at key bytes 0 to 3. */
static const char gather_program[] =
  "port 0 index 0\n"
  "port 1 index 1\n"
  "port 2 index 2\n"
  "port 3 index 3\n"
  "port 4 index 4\n"
  "port 5 index 5\n"
  "port 6 index 0 offset 100\n"
  "port 7 index 7\n";

static const char gather_words[] =
  "word 0 0 sel CONST size CONST c1 4\n"
  "  field 0 bit 23 width 15 stride 4\n"
  "  key 0 value F0 at 0 bytes 4\n"
  "word 0 1 sel CONST size CONST c1 4\n"
  "  field 0 bit 15 width 32 look 1 stride 2\n"
  "  key 0 value F0 at 0 bytes 4\n"
  "word 0 2 sel CONST size CONST c1 4\n"
  "  field 0 bit 63 width 8 stride 8\n"
  "  key 0 value F0 at 0 bytes 4\n"
  "word 0 3 sel CONST size CONST c1 4\n"
  "  field 0 bit 100 width 8 stride 8\n"
  "  key 0 value F0 at 0 bytes 4\n"
  "word 0 4 sel CONST size CONST c1 4\n"
  "  field 0 bit 23 width 15 en 0 stride 4\n"
  "  field 1 bit 0 width 8\n"
  "  key 0 value F0 at 0 bytes 4\n"
  "word 0 5 sel CONST size CONST c1 8\n"
  "  field 0 bit 23 width 15\n"
  "  key 0 value F0 at 0 bytes 4\n"
  "word 0 7 sel P0 size P1 c0 0x4000 c1 1 c2 2\n"
  "  field 0 bit 55 width 15 stride 4\n"
  "  field 3 bit 23 width 1\n"
  "  pipe 0 F0\n"
  "  pipe 1 F0 OR C0 CTZ F3 ADD C1 SHL C2\n"
  "  key 0 value F0 at 0 bytes 4\n"
  "  key 1 value P1 at 4 bytes 1\n"
  "tran 0 0 action DONE\n";

static void test_gather(struct nwl_image *image)
{
  uint8_t bytes[200];
  struct nwl_outcome out;

  /* Stride 4, S bits of elements 0, 2, 5 and 14 set */
  memset(bytes, 0xFE, sizeof bytes);
  bytes[2] = bytes[10] = bytes[22] = bytes[58] = 0xFF;
  run(image, bytes, 64, 0, &out);
  expect_value("stride 4, bits 0, 2, 5 and 14", &out, NWL_EXC_NONE, 4, 0x4025u);
  run(image, bytes, 10, 0, &out);
  expect_value("stride 4, bytes from 10 not received", &out, NWL_EXC_NONE, 4, 0x0001u);
  run(image, bytes, 11, 0, &out);
  expect_value("stride 4, bytes from 11 not received", &out, NWL_EXC_NONE, 4, 0x0005u);
  run(image, bytes, 4, 0, &out);
  expect_value("stride 4, a 4-byte packet has no TRUNCATED", &out, NWL_EXC_NONE, 4, 0x0001u);

  /* Region from window byte 100 of a long packet, elements 7 on past byte 127 */
  memset(bytes, 0xFF, sizeof bytes);
  run(image, bytes, 200, 6, &out);
  expect_value("stride 4 across window byte 127", &out, NWL_EXC_NONE, 104, 0x007Fu);

  /* Last gathered bit at region bit 511, strides 2 and 8 */
  memset(bytes, 0, sizeof bytes);
  bytes[1] = bytes[7] = bytes[33] = bytes[63] = 0x01;
  bytes[62] = 0xFE;
  run(image, bytes, 64, 1, &out);
  expect_value("stride 2, width 32, last bit 511", &out, NWL_EXC_NONE, 4, 0x80010009u);
  run(image, bytes, 64, 2, &out);
  expect_value("stride 8, width 8, last bit 511", &out, NWL_EXC_NONE, 4, 0x81u);
  run(image, bytes, 63, 1, &out);
  expect_value("stride 2, byte 63 not received", &out, NWL_EXC_NONE, 4, 0x00010009u);

  /* Bits past region bit 511 read zero */
  memset(bytes, 0xFF, sizeof bytes);
  run(image, bytes, 64, 3, &out);
  expect_value("stride 8 from bit 100, element 7 past bit 511", &out, NWL_EXC_NONE, 4, 0x7Fu);
  nwl_bits_set(image->ucode[0][1], NWL_UC_EXT(0), 16, 1u | (511u << 2) | (31u << 11));
  run(image, bytes, 64, 1, &out);
  expect_value("stride 2 from bit 511, width 32", &out, NWL_EXC_NONE, 4, 1u);

  /* Disabled strided field, and the same field without stride */
  run(image, bytes, 64, 4, &out);
  expect_value("disabled strided field", &out, NWL_EXC_NONE, 4, 0);
  run(image, bytes, 64, 5, &out);
  expect_value("ordinary field at bit 23 width 15", &out, NWL_EXC_NONE, 8, 0x7FFFu);
  run(image, bytes, 4, 5, &out);
  expect_value("ordinary field touches byte 4", &out, NWL_EXC_TRUNCATED, 0, 0);

  /* Stack count: size 4 x (CTZ((F0 | 1 << 14) | F3) + 1) */
  memset(bytes, 0, sizeof bytes);
  bytes[14] = 0x01;
  run(image, bytes, 64, 7, &out);
  expect_value("first bottom label at label 3", &out, NWL_EXC_NONE, 12, 0x0004u);
  check(out.key[4] == 12u, "size above label 3 gave %u", out.key[4]);
  bytes[2] = 0x01;
  run(image, bytes, 64, 7, &out);
  expect_value("bottom label first", &out, NWL_EXC_NONE, 4, 0x0004u);
  memset(bytes, 0, sizeof bytes);
  bytes[62] = 0x01;
  run(image, bytes, 64, 7, &out);
  expect_value("first bottom label at label 15", &out, NWL_EXC_NONE, 60, 0x4000u);
  bytes[62] = 0;
  run(image, bytes, 64, 7, &out);
  expect_value("no bottom label among 16", &out, NWL_EXC_NONE, 60, 0);
  run(image, bytes, 59, 7, &out);
  expect_value("stack past the packet end", &out, NWL_EXC_TRUNCATED, 0, 0);
  run(image, bytes, 60, 7, &out);
  expect_value("stack to the packet end", &out, NWL_EXC_NONE, 60, 0);

  /* Stride code 0 leaves stride_field without effect */
  memset(bytes, 0xFF, sizeof bytes);
  nwl_bits_set(image->ucode[0][5], NWL_UC_STRIDE_FIELD, 3, 0);
  nwl_bits_set(image->ucode[0][5], NWL_UC_STRIDE, 2, 0);
  run(image, bytes, 8, 5, &out);
  expect_value("stride 0 with stride_field 0", &out, NWL_EXC_NONE, 8, 0x7FFFu);
  nwl_bits_set(image->ucode[0][5], NWL_UC_STRIDE, 2, 2);
  run(image, bytes, 8, 5, &out);
  expect_value("stride code 2 on the same word", &out, NWL_EXC_NONE, 8, 0x3u);
}

/* ==========================================================================
 * Steps of a stack
 * ========================================================================== */
/* The label word continues to itself until the bottom label has been parsed
 * alone, as the standard program does. */
static const char stack_program[] =
  "port 0 index 0\n"
  "word 0-11 0 type 0x12 map 1 sel P0 size P1 c0 0x4000 c1 1 c2 2\n"
  "  field 0 bit 55 width 15 stride 4\n"
  "  field 3 bit 23 width 1\n"
  "  pipe 0 F3\n"
  "  pipe 1 F0 OR C0 CTZ F3 ADD C1 SHL C2\n"
  "  key 0 value F0 at 0 bytes 2\n"
  "tran 0-11 0 type 0x12 select 0 action CONTINUE next 0\n"
  "tran 0-11 1 type 0x12 select 1 action DONE\n";

struct stack_case {
  unsigned depth;
  unsigned steps;
  unsigned kind;
};

static void test_stack(void)
{
  static const struct stack_case cases[] = {
    { 1, 1, NWL_EXC_NONE },  { 2, 2, NWL_EXC_NONE },  { 15, 2, NWL_EXC_NONE },
    { 16, 2, NWL_EXC_NONE }, { 17, 3, NWL_EXC_NONE }, { 31, 3, NWL_EXC_NONE },
    { 32, 4, NWL_EXC_NONE },
  };
  struct nwl_image *image = stride_image(stack_program);
  uint8_t bytes[NWL_WIN_BYTES];
  struct nwl_outcome out;
  unsigned i;

  if (image == NULL)
    return;
  for (i = 0; i < sizeof cases / sizeof cases[0]; i++) {
    unsigned depth = cases[i].depth;

    memset(bytes, 0, sizeof bytes);
    bytes[4u * (depth - 1u) + 2u] = 0x01;
    run(image, bytes, 4u * depth, 0, &out);
    check(out.exc_kind == cases[i].kind && out.steps_done == cases[i].steps &&
            out.map_count == cases[i].steps && out.end_offset == 4u * depth,
          "stack of %u labels: %s after %u steps, %u map entries, end %u; expected %u steps",
          depth, nwl_exc_name(out.exc_kind), out.steps_done, out.map_count, out.end_offset,
          cases[i].steps);
  }

  /* Map entries at the first label of each step: 0, 60 and 120 for 31 labels */
  memset(bytes, 0, sizeof bytes);
  bytes[4u * 30u + 2u] = 0x01;
  run(image, bytes, 124, 0, &out);
  check(out.map_count == 3 && out.map_offset[0] == 0 && out.map_offset[1] == 60 &&
          out.map_offset[2] == 120,
        "stack of 31 labels: map offsets %u %u %u", out.map_offset[0], out.map_offset[1],
        out.map_offset[2]);
  free(image);
}

void test_stride(void)
{
  char text[4096];
  struct nwl_image *image;

  snprintf(text, sizeof text, "%s%s", gather_program, gather_words);
  image = stride_image(text);
  if (image != NULL) {
    test_gather(image);
    free(image);
  }
  test_stack();
}

/* ==========================================================================
 * Rule STRIDE
 * ========================================================================== */
static const char rule_program[] =
  "port 0 index 0\n"
  "word 0-11 0 type 0x10 sel P0 size CONST c1 14\n"
  "  field 0 bit 96 width 16\n"
  "  pipe 0 F0\n"
  "word 3 7 type 0x77 sel CONST size CONST c1 4\n"
  "tran 0-11 0 type 0x10 action CONTINUE next 0\n"
  "tran 0-11 1 action DONE\n";

static void expect_rule(const char *label, const struct nwl_image *image, unsigned rule,
                        unsigned step, unsigned index)
{
  struct nwl_check_result result;
  int pass = nwl_image_check(image, &result);

  check(pass == (rule == NWL_RULE_NONE) && result.rule == rule && result.step == step &&
          result.index == index,
        "%s: check %d %s step %u index %u, expected %s step %u index %u", label, pass,
        nwl_rule_name(result.rule), result.step, result.index, nwl_rule_name(rule), step, index);
}

/* Field 5 of word 3 7 made strided: en, bit offset and width minus one */
static void stride_field(struct nwl_image *image, unsigned stride, unsigned en, unsigned bit,
                         unsigned width_m1)
{
  uint32_t *word = image->ucode[3][7];

  nwl_bits_set(word, NWL_UC_STRIDE_FIELD, 3, 5);
  nwl_bits_set(word, NWL_UC_STRIDE, 2, stride);
  nwl_bits_set(word, NWL_UC_EXT(5), 16, en | (bit << 2) | (width_m1 << 11));
}

void test_stride_rules(void)
{
  struct nwl_image *base = stride_image(rule_program);
  struct nwl_image *image = (struct nwl_image *)calloc(1, sizeof(struct nwl_image));

  if (base == NULL || image == NULL) {
    check(0, "rule STRIDE: no image");
    free(base);
    free(image);
    return;
  }
  expect_rule("rule program", base, NWL_RULE_NONE, 0, 0);

  /* Enable and last gathered bit */
  *image = *base;
  stride_field(image, 0, 0, 511, 31);
  expect_rule("stride 0 ignores stride_field", image, NWL_RULE_NONE, 0, 0);
  stride_field(image, 1, 0, 0, 0);
  expect_rule("strided field not enabled", image, NWL_RULE_STRIDE, 3, 7);
  stride_field(image, 1, 1, 15, 31);
  expect_rule("stride 2, last bit 15 + 16 x 31 = 511", image, NWL_RULE_NONE, 0, 0);
  stride_field(image, 1, 1, 16, 31);
  expect_rule("stride 2, last bit 512", image, NWL_RULE_STRIDE, 3, 7);
  stride_field(image, 2, 1, 63, 14);
  expect_rule("stride 4, last bit 63 + 32 x 14 = 511", image, NWL_RULE_NONE, 0, 0);
  stride_field(image, 2, 1, 64, 14);
  expect_rule("stride 4, last bit 512", image, NWL_RULE_STRIDE, 3, 7);
  stride_field(image, 3, 1, 63, 7);
  expect_rule("stride 8, last bit 63 + 64 x 7 = 511", image, NWL_RULE_NONE, 0, 0);
  stride_field(image, 3, 1, 64, 7);
  expect_rule("stride 8, last bit 512", image, NWL_RULE_STRIDE, 3, 7);
  stride_field(image, 3, 3, 511, 0);
  expect_rule("stride 8, look-ahead, width 1 at bit 511", image, NWL_RULE_NONE, 0, 0);
  stride_field(image, 3, 1, 448, 1);
  expect_rule("stride 8, width 2 from bit 448", image, NWL_RULE_STRIDE, 3, 7);

  /* The stride_field names the field, the other fields do not count */
  *image = *base;
  stride_field(image, 2, 1, 63, 14);
  nwl_bits_set(image->ucode[3][7], NWL_UC_STRIDE_FIELD, 3, 4);
  nwl_bits_set(image->ucode[3][7], NWL_UC_EXT(4), 16, 0);
  expect_rule("stride_field 4 disabled, field 5 legal", image, NWL_RULE_STRIDE, 3, 7);
  nwl_bits_set(image->ucode[3][7], NWL_UC_EXT(4), 16, 1u | (480u << 2) | (31u << 11));
  expect_rule("stride_field 4, last bit 480 + 32 x 31", image, NWL_RULE_STRIDE, 3, 7);
  nwl_bits_set(image->ucode[3][7], NWL_UC_EXT(4), 16, 1u | (31u << 2) | (15u << 11));
  expect_rule("stride_field 4, last bit 31 + 32 x 15", image, NWL_RULE_NONE, 0, 0);

  /* Invalid and unreachable words */
  *image = *base;
  stride_field(image, 1, 0, 0, 0);
  nwl_bits_set(image->ucode[3][7], NWL_UC_VALID, 1, 0);
  expect_rule("invalid word with an illegal stride", image, NWL_RULE_NONE, 0, 0);
  nwl_bits_set(image->ucode[3][7], NWL_UC_VALID, 1, 1);
  expect_rule("unreachable word with an illegal stride", image, NWL_RULE_STRIDE, 3, 7);

  /* First failure: lower rules of the word, earlier words and transitions */
  *image = *base;
  stride_field(image, 1, 1, 500, 12);
  expect_rule("EXTRACT ahead of STRIDE on the strided field", image, NWL_RULE_EXTRACT, 3, 7);
  stride_field(image, 1, 0, 0, 0);
  nwl_bits_set(image->ucode[3][7], NWL_UC_SIZE, 3, 5);
  expect_rule("SOURCE ahead of STRIDE in one word", image, NWL_RULE_SOURCE, 3, 7);
  nwl_bits_set(image->ucode[3][7], NWL_UC_SIZE, 3, 3);
  nwl_bits_set(image->ucode[3][7], NWL_UC_PIPE(1) + NWL_PIPE_OP(3), 4, 14);
  expect_rule("OPCODE ahead of STRIDE in one word", image, NWL_RULE_OPCODE, 3, 7);
  nwl_bits_set(image->ucode[3][7], NWL_UC_PIPE(1) + NWL_PIPE_OP(3), 4, 12);
  expect_rule("CTZ is legal, STRIDE remains", image, NWL_RULE_STRIDE, 3, 7);
  nwl_bits_set(image->ucode[3][0], NWL_UC_SEL, 3, 6);
  expect_rule("SOURCE at word 0 ahead of STRIDE at word 7", image, NWL_RULE_SOURCE, 3, 0);
  nwl_bits_set(image->ucode[3][0], NWL_UC_SEL, 3, 0);
  nwl_bits_set(image->tcam[2][31], NWL_TC_VALID, 1, 1);
  nwl_bits_set(image->tcam[2][31], NWL_TC_ACTION, 2, 3);
  expect_rule("ACTION of step 2 ahead of STRIDE at step 3", image, NWL_RULE_ACTION, 2, 31);
  nwl_bits_set(image->tcam[2][31], NWL_TC_VALID, 1, 0);
  stride_field(image, 2, 1, 0, 3);
  nwl_bits_set(image->ucode[3][0], NWL_UC_STRIDE_FIELD, 3, 2);
  nwl_bits_set(image->ucode[3][0], NWL_UC_STRIDE, 2, 3);
  expect_rule("STRIDE at word 0 ahead of word 7", image, NWL_RULE_STRIDE, 3, 0);
  check(strcmp(nwl_rule_name(NWL_RULE_STRIDE), "STRIDE") == 0, "rule 9 is named STRIDE");

  free(base);
  free(image);
}
