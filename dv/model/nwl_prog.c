/* ==========================================================================
 * nwl_prog.c : Text program reader
 * ========================================================================== */
#include "nwl_prog.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_TOKENS 40

/* ==========================================================================
 * Bit fields
 * ========================================================================== */
uint64_t nwl_bits_get(const uint32_t *words, unsigned lsb, unsigned width)
{
  uint64_t value = 0;
  unsigned i;

  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (uint64_t)((words[bit / 32u] >> (bit % 32u)) & 1u) << i;
  }
  return value;
}

void nwl_bits_set(uint32_t *words, unsigned lsb, unsigned width, uint64_t value)
{
  unsigned i;

  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32u);
    if ((value >> i) & 1u)
      words[bit / 32u] |= mask;
    else
      words[bit / 32u] &= ~mask;
  }
}

/* ==========================================================================
 * Text files
 * ========================================================================== */
/* The buffer gets one extra NUL so that text files can be scanned as strings. */
uint8_t *nwl_file_bytes(const char *path, size_t *size)
{
  FILE *file = fopen(path, "rb");
  uint8_t *data = NULL;
  size_t used = 0;
  size_t room = 0;
  size_t got;

  if (file == NULL)
    return NULL;
  do {
    if (room - used < 4096u) {
      size_t grown = room ? room * 2 : 65536u;
      uint8_t *bigger = (uint8_t *)realloc(data, grown + 1u);
      if (bigger == NULL) {
        free(data);
        fclose(file);
        return NULL;
      }
      data = bigger;
      room = grown;
    }
    got = fread(data + used, 1, room - used, file);
    used += got;
  } while (got != 0);
  if (ferror(file)) {
    free(data);
    fclose(file);
    return NULL;
  }
  fclose(file);
  data[used] = 0;
  *size = used;
  return data;
}

char *nwl_file_text(const char *path)
{
  size_t size;

  return (char *)nwl_file_bytes(path, &size);
}

char *nwl_text_line(char **rest)
{
  char *line = *rest;
  char *end;

  if (line == NULL)
    return NULL;
  end = strchr(line, '\n');
  if (end != NULL)
    *end++ = '\0';
  *rest = end;
  return line;
}

int nwl_hex_digit(char c)
{
  if (c >= '0' && c <= '9')
    return c - '0';
  if (c >= 'a' && c <= 'f')
    return c - 'a' + 10;
  if (c >= 'A' && c <= 'F')
    return c - 'A' + 10;
  return -1;
}

/* ==========================================================================
 * Symbol names
 * ========================================================================== */
const char *const nwl_operand_names[NWL_OPERAND_CODES] = {
  "F0", "F1", "F2", "F3", "F4", "F5", "F6", "F7",
  "C0", "C1", "C2", "C01", "ZERO", "OFFSET", "WINLEN", "PORT"
};
const char *const nwl_operation_names[NWL_OPERATION_CODES] = {
  "PASS", "ADD", "SUB", "AND", "OR", "XOR", "SHL", "SHR", "EQ", "NE", "LT", "GE", "CTZ"
};
const char *const nwl_result_names[NWL_RESULT_CODES] = { "P0", "P1", "P2", "CONST", "ITE" };
const char *const nwl_value_names[NWL_VALUE_CODES] = {
  "F0", "F1", "F2", "F3", "F4", "F5", "F6", "F7",
  "P0", "P1", "P2", "C0", "C1", "C2", "C01"
};
const char *const nwl_action_names[NWL_ACTION_CODES] = { "CONTINUE", "DONE", "REJECT" };

/* ==========================================================================
 * Reader state
 * ========================================================================== */
struct reader {
  struct nwl_image *image;
  const char       *name;
  int               line;
  uint8_t           word_seen[NWL_STEPS * NWL_UCODE_WORDS];
  uint8_t           tran_seen[NWL_STEPS * NWL_TCAM_ENTRIES];
  uint8_t           port_seen[NWL_PORTS];
  int               open;
  unsigned          open_first;
  unsigned          open_last;
  unsigned          open_index;
  uint32_t          open_word[NWL_UC_WORDS32];
  unsigned          field_seen;
  unsigned          pipe_seen;
  unsigned          key_seen;
  int               stride_seen;
};

static int fail(const struct reader *r, const char *format, ...)
{
  va_list args;

  fprintf(stderr, "%s:%d: ", r->name, r->line);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
  return -1;
}

/* ==========================================================================
 * Numbers and names
 * ========================================================================== */
static int is_hex_prefix(const char *token)
{
  return token[0] == '0' && (token[1] == 'x' || token[1] == 'X');
}

/* Hex digits after 0x may be grouped with underscores. */
static int parse_number(const char *token, uint64_t *value)
{
  uint64_t result = 0;
  int digits = 0;
  const char *c;

  if (is_hex_prefix(token)) {
    for (c = token + 2; *c != '\0'; c++) {
      if (*c == '_' && digits > 0 && c[1] != '\0')
        continue;
      if (nwl_hex_digit(*c) < 0 || (result >> 60) != 0)
        return 0;
      result = (result << 4) | (uint64_t)nwl_hex_digit(*c);
      digits++;
    }
  } else {
    for (c = token; *c != '\0'; c++) {
      if (*c < '0' || *c > '9' || result > (UINT64_MAX - 9u) / 10u)
        return 0;
      result = result * 10u + (uint64_t)(*c - '0');
      digits++;
    }
  }
  *value = result;
  return digits > 0;
}

static int number(const struct reader *r, const char *token, const char *what,
                  uint64_t low, uint64_t high, uint64_t *value)
{
  if (!parse_number(token, value))
    return fail(r, "%s '%s' is not a decimal or 0x hex number", what, token);
  if (*value < low || *value > high)
    return fail(r, "%s %s is outside %llu to %llu", what, token,
                (unsigned long long)low, (unsigned long long)high);
  return 0;
}

/* A symbol is one of the names, or its code as a number up to high. */
static int symbol(const struct reader *r, const char *token, const char *what,
                  const char *const *names, unsigned count, uint64_t high, uint64_t *value)
{
  unsigned i;

  for (i = 0; i < count; i++) {
    if (strcmp(token, names[i]) == 0) {
      *value = i;
      return 0;
    }
  }
  if (!parse_number(token, value))
    return fail(r, "unknown %s '%s'", what, token);
  if (*value > high)
    return fail(r, "%s code %s is above %llu", what, token, (unsigned long long)high);
  return 0;
}

/* N or N-M, decimal */
static int range(const struct reader *r, const char *token, const char *what,
                 unsigned high, unsigned *first, unsigned *last)
{
  char head[24];
  const char *dash = strchr(token, '-');
  uint64_t low_value;
  uint64_t high_value;
  size_t length;

  if (dash == NULL) {
    if (number(r, token, what, 0, high, &low_value))
      return -1;
    *first = *last = (unsigned)low_value;
    return 0;
  }
  length = (size_t)(dash - token);
  if (length == 0 || length >= sizeof head)
    return fail(r, "%s range '%s' is malformed", what, token);
  memcpy(head, token, length);
  head[length] = '\0';
  if (number(r, head, what, 0, high, &low_value) ||
      number(r, dash + 1, what, 0, high, &high_value))
    return -1;
  if (high_value < low_value)
    return fail(r, "%s range '%s' runs backwards", what, token);
  *first = (unsigned)low_value;
  *last = (unsigned)high_value;
  return 0;
}

/* Raw entry in hex, most significant digit first, must fit width bits */
static int raw_hex(const struct reader *r, const char *token, unsigned width, uint32_t *words,
                   unsigned word_count)
{
  const char *c;
  unsigned digits = 0;
  unsigned i;

  if (!is_hex_prefix(token))
    return fail(r, "raw value '%s' must start with 0x", token);
  for (i = 0; i < word_count; i++)
    words[i] = 0;
  for (c = token + 2; *c != '\0'; c++) {
    if (*c == '_' && digits > 0 && c[1] != '\0')
      continue;
    if (nwl_hex_digit(*c) < 0)
      return fail(r, "raw value '%s' has a bad hex digit", token);
    if (words[word_count - 1] >> 28)
      return fail(r, "raw value '%s' is wider than %u bits", token, width);
    for (i = word_count - 1; i > 0; i--)
      words[i] = (words[i] << 4) | (words[i - 1] >> 28);
    words[0] = (words[0] << 4) | (uint32_t)nwl_hex_digit(*c);
    digits++;
  }
  if (digits == 0)
    return fail(r, "raw value '%s' has no digits", token);
  for (i = width; i < 32u * word_count; i++) {
    if ((words[i / 32u] >> (i % 32u)) & 1u)
      return fail(r, "raw value '%s' is wider than %u bits", token, width);
  }
  return 0;
}

/* Each keyword of a line may be given once. */
static int once(const struct reader *r, unsigned *seen, unsigned bit, const char *keyword)
{
  if (*seen & (1u << bit))
    return fail(r, "'%s' given twice", keyword);
  *seen |= 1u << bit;
  return 0;
}

/* Marks entry index of steps first to last as defined. The entries of one
 * step lie stride apart in seen. */
static int claim_steps(struct reader *r, uint8_t *seen, unsigned stride, const char *what,
                       unsigned first, unsigned last, unsigned index)
{
  unsigned step;

  for (step = first; step <= last; step++) {
    if (seen[step * stride + index])
      return fail(r, "%s %u of step %u is defined twice", what, index, step);
  }
  for (step = first; step <= last; step++)
    seen[step * stride + index] = 1;
  return 0;
}

/* One keyword of a line and the range of its value, a symbol when names
 * is given, else a number */
struct keyword {
  const char        *name;
  const char        *what;
  uint64_t           low;
  uint64_t           high;
  const char *const *names;
  unsigned           name_count;
};

/* Reads the keyword and value pairs from tokens[at] on. Keyword i of the
 * table sets bit i of seen and its value goes to values[i]. */
static int keywords(const struct reader *r, char **tokens, int count, int at,
                    const char *line_kind, const struct keyword *table, unsigned size,
                    unsigned *seen, uint64_t *values)
{
  for (; at < count; at += 2) {
    const char *keyword = tokens[at];
    const char *text;
    unsigned i;

    if (at + 1 >= count)
      return fail(r, "'%s' has no value", keyword);
    text = tokens[at + 1];
    for (i = 0; i < size && strcmp(keyword, table[i].name) != 0; i++)
      continue;
    if (i == size)
      return fail(r, "unknown %s keyword '%s'", line_kind, keyword);
    if (once(r, seen, i, keyword))
      return -1;
    if (table[i].names != NULL) {
      if (symbol(r, text, table[i].what, table[i].names, table[i].name_count, table[i].high,
                 &values[i]))
        return -1;
    } else if (number(r, text, table[i].what, table[i].low, table[i].high, &values[i])) {
      return -1;
    }
  }
  return 0;
}

/* ==========================================================================
 * Microcode words
 * ========================================================================== */
static void close_word(struct reader *r)
{
  unsigned step;

  if (!r->open)
    return;
  for (step = r->open_first; step <= r->open_last; step++)
    memcpy(r->image->ucode[step][r->open_index], r->open_word, sizeof r->open_word);
  r->open = 0;
}

enum word_keyword {
  WORD_VALID,
  WORD_TYPE,
  WORD_REGION,
  WORD_MAP,
  WORD_CSUM,
  WORD_SEL,
  WORD_SIZE,
  WORD_C0,
  WORD_KEYWORDS = WORD_C0 + 3
};

static const struct keyword word_keywords[WORD_KEYWORDS] = {
  { "valid",  "valid",         0, 1,      NULL,             0                },
  { "type",   "type",          0, 255,    NULL,             0                },
  { "region", "region offset", 0, 63,     NULL,             0                },
  { "map",    "map",           0, 1,      NULL,             0                },
  { "csum",   "csum",          0, 1,      NULL,             0                },
  { "sel",    "select source", 0, 7,      nwl_result_names, NWL_RESULT_CODES },
  { "size",   "size source",   0, 7,      nwl_result_names, NWL_RESULT_CODES },
  { "c0",     "c0",            0, 0xFFFF, NULL,             0                },
  { "c1",     "c1",            0, 0xFFFF, NULL,             0                },
  { "c2",     "c2",            0, 0xFFFF, NULL,             0                },
};

static int word_line(struct reader *r, char **tokens, int count)
{
  uint64_t value[WORD_KEYWORDS] = { 1 };
  uint32_t *word = r->open_word;
  unsigned first;
  unsigned last;
  unsigned seen = 0;
  unsigned which;
  uint64_t index;

  if (count < 3)
    return fail(r, "word needs a step and an index");
  if (range(r, tokens[1], "step", NWL_STEPS - 1u, &first, &last) ||
      number(r, tokens[2], "word index", 0, NWL_UCODE_WORDS - 1u, &index) ||
      claim_steps(r, r->word_seen, NWL_UCODE_WORDS, "word", first, last, (unsigned)index) ||
      keywords(r, tokens, count, 3, "word", word_keywords, WORD_KEYWORDS, &seen, value))
    return -1;

  memset(word, 0, sizeof r->open_word);
  nwl_bits_set(word, NWL_UC_VALID, 1, value[WORD_VALID]);
  nwl_bits_set(word, NWL_UC_TYPE, 8, value[WORD_TYPE]);
  nwl_bits_set(word, NWL_UC_REGION, 6, value[WORD_REGION]);
  nwl_bits_set(word, NWL_UC_MAP, 1, value[WORD_MAP]);
  nwl_bits_set(word, NWL_UC_CSUM, 1, value[WORD_CSUM]);
  nwl_bits_set(word, NWL_UC_SEL, 3, value[WORD_SEL]);
  nwl_bits_set(word, NWL_UC_SIZE, 3, value[WORD_SIZE]);
  for (which = 0; which < 3u; which++)
    nwl_bits_set(word, NWL_UC_CONST(which), 16, value[WORD_C0 + which]);

  r->open = 1;
  r->open_first = first;
  r->open_last = last;
  r->open_index = (unsigned)index;
  r->field_seen = 0;
  r->pipe_seen = 0;
  r->key_seen = 0;
  r->stride_seen = 0;
  return 0;
}

static int part_number(struct reader *r, char **tokens, int count, const char *what,
                       unsigned high, unsigned *seen, uint64_t *part)
{
  if (!r->open)
    return fail(r, "%s line outside a word", what);
  if (count < 2)
    return fail(r, "%s needs a number", what);
  if (number(r, tokens[1], what, 0, high, part))
    return -1;
  if (*seen & (1u << *part))
    return fail(r, "%s %s given twice in this word", what, tokens[1]);
  *seen |= 1u << *part;
  return 0;
}

enum field_keyword {
  FIELD_BIT,
  FIELD_WIDTH,
  FIELD_LOOK,
  FIELD_EN,
  FIELD_STRIDE,
  FIELD_KEYWORDS
};

static const struct keyword field_keywords[FIELD_KEYWORDS] = {
  { "bit",    "bit offset",   0, 511, NULL, 0 },
  { "width",  "width",        1, 32,  NULL, 0 },
  { "look",   "look",         0, 1,   NULL, 0 },
  { "en",     "en",           0, 1,   NULL, 0 },
  { "stride", "element size", 2, 8,   NULL, 0 },
};

/* Element size in bytes to the stride code, 0 when it is not 2, 4 or 8 */
static unsigned stride_code(uint64_t bytes)
{
  switch (bytes) {
  case 2:
    return 1;
  case 4:
    return 2;
  case 8:
    return 3;
  default:
    return 0;
  }
}

static int field_line(struct reader *r, char **tokens, int count)
{
  uint64_t value[FIELD_KEYWORDS] = { 0, 0, 0, 1, 0 };
  uint64_t field;
  unsigned seen = 0;
  unsigned base;

  if (part_number(r, tokens, count, "field", 7, &r->field_seen, &field) ||
      keywords(r, tokens, count, 2, "field", field_keywords, FIELD_KEYWORDS, &seen, value))
    return -1;
  if ((seen & 3u) != 3u)
    return fail(r, "field needs both bit and width");
  if (seen & (1u << FIELD_STRIDE)) {
    if (stride_code(value[FIELD_STRIDE]) == 0)
      return fail(r, "stride %llu is not 2, 4 or 8", (unsigned long long)value[FIELD_STRIDE]);
    if (r->stride_seen)
      return fail(r, "a second strided field in this word");
    r->stride_seen = 1;
    nwl_bits_set(r->open_word, NWL_UC_STRIDE_FIELD, 3, field);
    nwl_bits_set(r->open_word, NWL_UC_STRIDE, 2, stride_code(value[FIELD_STRIDE]));
  }

  base = NWL_UC_EXT(field);
  nwl_bits_set(r->open_word, base + NWL_EXT_EN, 1, value[FIELD_EN]);
  nwl_bits_set(r->open_word, base + NWL_EXT_LOOK, 1, value[FIELD_LOOK]);
  nwl_bits_set(r->open_word, base + NWL_EXT_BIT, 9, value[FIELD_BIT]);
  nwl_bits_set(r->open_word, base + NWL_EXT_WIDTH, 5, value[FIELD_WIDTH] - 1u);
  return 0;
}

/* pipe P a0 [op1 a1 [op2 a2 [op3 a3 [op4 a4]]]] */
static int pipe_line(struct reader *r, char **tokens, int count)
{
  uint64_t pipe;
  uint64_t value;
  unsigned base;
  int terms = count - 2;
  int i;

  if (part_number(r, tokens, count, "pipe", 2, &r->pipe_seen, &pipe))
    return -1;
  if (terms < 1 || terms > 9 || (terms % 2) == 0)
    return fail(r, "pipe needs an operand, then up to four operation and operand pairs");

  base = NWL_UC_PIPE(pipe);
  for (i = 0; i < terms; i++) {
    const char *text = tokens[2 + i];
    if ((i % 2) == 0) {
      if (symbol(r, text, "operand", nwl_operand_names, NWL_OPERAND_CODES, 15, &value))
        return -1;
      nwl_bits_set(r->open_word, base + NWL_PIPE_OPND(i / 2), 4, value);
    } else {
      if (symbol(r, text, "operation", nwl_operation_names, NWL_OPERATION_CODES, 15, &value))
        return -1;
      nwl_bits_set(r->open_word, base + NWL_PIPE_OP((i + 1) / 2), 4, value);
    }
  }
  return 0;
}

/* key W value SRC at OFF bytes N, or key W copy FIRST at OFF bytes N */
enum key_keyword {
  KEY_AT,
  KEY_BYTES,
  KEY_KEYWORDS
};

static int key_line(struct reader *r, char **tokens, int count)
{
  struct keyword table[KEY_KEYWORDS] = {
    { "at",    "key offset", 0, 63, NULL, 0 },
    { "bytes", "byte count", 1, 4,  NULL, 0 },
  };
  uint64_t value[KEY_KEYWORDS] = { 0, 0 };
  uint64_t write;
  uint64_t source;
  unsigned seen = 0;
  unsigned base;
  int copy;

  if (part_number(r, tokens, count, "key", 3, &r->key_seen, &write))
    return -1;
  if (count < 4)
    return fail(r, "key needs 'value SOURCE' or 'copy BYTE'");
  if (strcmp(tokens[2], "value") == 0) {
    copy = 0;
    if (symbol(r, tokens[3], "value source", nwl_value_names, NWL_VALUE_CODES, 63, &source))
      return -1;
  } else if (strcmp(tokens[2], "copy") == 0) {
    copy = 1;
    if (number(r, tokens[3], "copy start", 0, 63, &source))
      return -1;
  } else {
    return fail(r, "key write kind '%s' is neither value nor copy", tokens[2]);
  }

  table[KEY_BYTES].high = copy ? 16 : 4;
  if (keywords(r, tokens, count, 4, "key", table, KEY_KEYWORDS, &seen, value))
    return -1;
  if ((seen & 3u) != 3u)
    return fail(r, "key needs both at and bytes");

  base = NWL_UC_KW(write);
  nwl_bits_set(r->open_word, base + NWL_KW_EN, 1, 1);
  nwl_bits_set(r->open_word, base + NWL_KW_COPY, 1, (uint64_t)copy);
  nwl_bits_set(r->open_word, base + NWL_KW_SRC, 6, source);
  nwl_bits_set(r->open_word, base + NWL_KW_KEY_OFF, 6, value[KEY_AT]);
  nwl_bits_set(r->open_word, base + NWL_KW_COUNT, 4, value[KEY_BYTES] - 1u);
  return 0;
}

/* ==========================================================================
 * Transition and port entries
 * ========================================================================== */
static int claim_ports(struct reader *r, unsigned first, unsigned last)
{
  unsigned port;

  for (port = first; port <= last; port++) {
    if (r->port_seen[port])
      return fail(r, "port %u is defined twice", port);
  }
  for (port = first; port <= last; port++)
    r->port_seen[port] = 1;
  return 0;
}

enum tran_keyword {
  TRAN_VALID,
  TRAN_TYPE,
  TRAN_TMASK,
  TRAN_SELECT,
  TRAN_SMASK,
  TRAN_ACTION,
  TRAN_NEXT,
  TRAN_KEYWORDS
};

static const struct keyword tran_keywords[TRAN_KEYWORDS] = {
  { "valid",  "valid",       0, 1,                    NULL,             0                },
  { "type",   "type",        0, 0xFF,                 NULL,             0                },
  { "tmask",  "type mask",   0, 0xFF,                 NULL,             0                },
  { "select", "select",      0, 0xFFFFFFFFu,          NULL,             0                },
  { "smask",  "select mask", 0, 0xFFFFFFFFu,          NULL,             0                },
  { "action", "action",      0, 3,                    nwl_action_names, NWL_ACTION_CODES },
  { "next",   "next index",  0, NWL_UCODE_WORDS - 1u, NULL,             0                },
};

/* A given type or select is matched exactly unless its mask is given. */
static int tran_line(struct reader *r, char **tokens, int count)
{
  uint32_t entry[NWL_TC_WORDS32] = { 0, 0, 0 };
  uint64_t value[TRAN_KEYWORDS] = { 1 };
  unsigned first;
  unsigned last;
  unsigned seen = 0;
  unsigned step;
  uint64_t index;

  if (count < 3)
    return fail(r, "tran needs a step and an entry");
  if (range(r, tokens[1], "step", NWL_STEPS - 1u, &first, &last) ||
      number(r, tokens[2], "transition entry", 0, NWL_TCAM_ENTRIES - 1u, &index) ||
      keywords(r, tokens, count, 3, "tran", tran_keywords, TRAN_KEYWORDS, &seen, value))
    return -1;
  if ((seen & (1u << TRAN_ACTION)) == 0)
    return fail(r, "tran needs an action");
  if ((seen & (1u << TRAN_TYPE)) && !(seen & (1u << TRAN_TMASK)))
    value[TRAN_TMASK] = 0xFF;
  if ((seen & (1u << TRAN_SELECT)) && !(seen & (1u << TRAN_SMASK)))
    value[TRAN_SMASK] = 0xFFFFFFFFu;
  if (claim_steps(r, r->tran_seen, NWL_TCAM_ENTRIES, "transition", first, last,
                  (unsigned)index))
    return -1;

  nwl_bits_set(entry, NWL_TC_VALID, 1, value[TRAN_VALID]);
  nwl_bits_set(entry, NWL_TC_ACTION, 2, value[TRAN_ACTION]);
  nwl_bits_set(entry, NWL_TC_NEXT, 4, value[TRAN_NEXT]);
  nwl_bits_set(entry, NWL_TC_VALUE, 40, (value[TRAN_TYPE] << 32) | value[TRAN_SELECT]);
  nwl_bits_set(entry, NWL_TC_MASK, 40, (value[TRAN_TMASK] << 32) | value[TRAN_SMASK]);
  for (step = first; step <= last; step++)
    memcpy(r->image->tcam[step][index], entry, sizeof entry);
  return 0;
}

enum port_keyword {
  PORT_VALID,
  PORT_INDEX,
  PORT_OFFSET,
  PORT_KEYWORDS
};

static const struct keyword port_keywords[PORT_KEYWORDS] = {
  { "valid",  "valid",        0, 1,                    NULL, 0 },
  { "index",  "start index",  0, NWL_UCODE_WORDS - 1u, NULL, 0 },
  { "offset", "start offset", 0, 255,                  NULL, 0 },
};

static int port_line(struct reader *r, char **tokens, int count)
{
  uint64_t value[PORT_KEYWORDS] = { 1, 0, 0 };
  uint32_t entry = 0;
  unsigned first;
  unsigned last;
  unsigned seen = 0;
  unsigned port;

  if (count < 2)
    return fail(r, "port needs a port number");
  if (range(r, tokens[1], "port", NWL_PORTS - 1u, &first, &last) ||
      keywords(r, tokens, count, 2, "port", port_keywords, PORT_KEYWORDS, &seen, value) ||
      claim_ports(r, first, last))
    return -1;

  nwl_bits_set(&entry, NWL_PORT_VALID, 1, value[PORT_VALID]);
  nwl_bits_set(&entry, NWL_PORT_INDEX, 4, value[PORT_INDEX]);
  nwl_bits_set(&entry, NWL_PORT_OFFSET, 8, value[PORT_OFFSET]);
  for (port = first; port <= last; port++)
    r->image->port[port][0] = entry;
  return 0;
}

/* raw word STEPS INDEX HEX, raw tran STEPS ENTRY HEX, raw port PORTS HEX */
static int raw_line(struct reader *r, char **tokens, int count)
{
  uint32_t bits[NWL_UC_WORDS32];
  unsigned first;
  unsigned last;
  unsigned item;
  uint64_t index;

  if (count < 2)
    return fail(r, "raw needs word, tran or port");
  if (strcmp(tokens[1], "word") == 0) {
    if (count != 5)
      return fail(r, "raw word needs a step, an index and a hex value");
    if (range(r, tokens[2], "step", NWL_STEPS - 1u, &first, &last) ||
        number(r, tokens[3], "word index", 0, NWL_UCODE_WORDS - 1u, &index) ||
        raw_hex(r, tokens[4], NWL_UCODE_BITS, bits, NWL_UC_WORDS32) ||
        claim_steps(r, r->word_seen, NWL_UCODE_WORDS, "word", first, last, (unsigned)index))
      return -1;
    for (item = first; item <= last; item++)
      memcpy(r->image->ucode[item][index], bits, NWL_UC_WORDS32 * sizeof bits[0]);
  } else if (strcmp(tokens[1], "tran") == 0) {
    if (count != 5)
      return fail(r, "raw tran needs a step, an entry and a hex value");
    if (range(r, tokens[2], "step", NWL_STEPS - 1u, &first, &last) ||
        number(r, tokens[3], "transition entry", 0, NWL_TCAM_ENTRIES - 1u, &index) ||
        raw_hex(r, tokens[4], NWL_TCAM_BITS, bits, NWL_TC_WORDS32) ||
        claim_steps(r, r->tran_seen, NWL_TCAM_ENTRIES, "transition", first, last,
                    (unsigned)index))
      return -1;
    for (item = first; item <= last; item++)
      memcpy(r->image->tcam[item][index], bits, NWL_TC_WORDS32 * sizeof bits[0]);
  } else if (strcmp(tokens[1], "port") == 0) {
    if (count != 4)
      return fail(r, "raw port needs a port and a hex value");
    if (range(r, tokens[2], "port", NWL_PORTS - 1u, &first, &last) ||
        raw_hex(r, tokens[3], NWL_PORT_BITS, bits, NWL_PORT_WORDS32) ||
        claim_ports(r, first, last))
      return -1;
    for (item = first; item <= last; item++)
      r->image->port[item][0] = bits[0];
  } else {
    return fail(r, "raw kind '%s' is not word, tran or port", tokens[1]);
  }
  return 0;
}

/* ==========================================================================
 * Lines
 * ========================================================================== */
static int split(char *line, char **tokens, int limit)
{
  int count = 0;
  char *c = line;

  for (;;) {
    while (*c == ' ' || *c == '\t' || *c == '\r')
      c++;
    if (*c == '\0')
      return count;
    if (count == limit)
      return -1;
    tokens[count++] = c;
    while (*c != '\0' && *c != ' ' && *c != '\t' && *c != '\r')
      c++;
    if (*c != '\0')
      *c++ = '\0';
  }
}

static int one_line(struct reader *r, char *line)
{
  char *tokens[MAX_TOKENS];
  char *hash = strchr(line, '#');
  int count;

  if (hash != NULL)
    *hash = '\0';
  count = split(line, tokens, MAX_TOKENS);
  if (count < 0)
    return fail(r, "more than %d words on the line", MAX_TOKENS);
  if (count == 0)
    return 0;

  if (strcmp(tokens[0], "field") == 0)
    return field_line(r, tokens, count);
  if (strcmp(tokens[0], "pipe") == 0)
    return pipe_line(r, tokens, count);
  if (strcmp(tokens[0], "key") == 0)
    return key_line(r, tokens, count);

  close_word(r);
  if (strcmp(tokens[0], "word") == 0)
    return word_line(r, tokens, count);
  if (strcmp(tokens[0], "tran") == 0)
    return tran_line(r, tokens, count);
  if (strcmp(tokens[0], "port") == 0)
    return port_line(r, tokens, count);
  if (strcmp(tokens[0], "raw") == 0)
    return raw_line(r, tokens, count);
  return fail(r, "unknown line kind '%s'", tokens[0]);
}

int nwl_prog_parse(const char *text, const char *name, struct nwl_image *image)
{
  struct reader *r = (struct reader *)calloc(1, sizeof(struct reader));
  char *copy = (char *)malloc(strlen(text) + 1);
  char *rest;
  char *line;
  int result = 0;

  memset(image, 0, sizeof *image);
  if (r == NULL || copy == NULL) {
    fprintf(stderr, "%s: out of memory\n", name);
    free(r);
    free(copy);
    return -1;
  }
  strcpy(copy, text);
  r->image = image;
  r->name = name;

  rest = copy;
  while (result == 0 && (line = nwl_text_line(&rest)) != NULL) {
    r->line++;
    if (one_line(r, line))
      result = r->line;
  }
  close_word(r);

  if (result != 0)
    memset(image, 0, sizeof *image);
  free(copy);
  free(r);
  return result;
}

int nwl_prog_read(const char *path, struct nwl_image *image)
{
  char *text = nwl_file_text(path);
  int result;

  if (text == NULL) {
    memset(image, 0, sizeof *image);
    fprintf(stderr, "%s: cannot read the program\n", path);
    return -1;
  }
  result = nwl_prog_parse(text, path, image);
  free(text);
  return result;
}
