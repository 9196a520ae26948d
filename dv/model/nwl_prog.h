/* ==========================================================================
 * nwl_prog.h : Table image, program reader and APB loader
 * ========================================================================== */
#ifndef NWL_PROG_H
#define NWL_PROG_H

#include <stddef.h>
#include <stdint.h>

#include "../../sw/nwl_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Entry sizes in 32-bit words
 * -------------------------------------------------------------------------- */
#define NWL_UC_WORDS32         12u
#define NWL_TC_WORDS32         3u
#define NWL_PORT_WORDS32       1u

/* --------------------------------------------------------------------------
 * Microcode word layout
 * -------------------------------------------------------------------------- */
#define NWL_UC_VALID           0u
#define NWL_UC_TYPE            1u
#define NWL_UC_REGION          9u
#define NWL_UC_MAP             15u
#define NWL_UC_CSUM            16u
#define NWL_UC_SEL             17u
#define NWL_UC_SIZE            20u
#define NWL_UC_EXT(k)          (23u + 16u * (unsigned)(k))
#define NWL_UC_PIPE(p)         (151u + 36u * (unsigned)(p))
#define NWL_UC_KW(w)           (259u + 18u * (unsigned)(w))
#define NWL_UC_CONST(c)        (331u + 16u * (unsigned)(c))
#define NWL_UC_STRIDE_FIELD    379u
#define NWL_UC_STRIDE          382u

#define NWL_EXT_EN             0u
#define NWL_EXT_LOOK           1u
#define NWL_EXT_BIT            2u
#define NWL_EXT_WIDTH          11u

#define NWL_PIPE_OPND(i)       (4u * (unsigned)(i))
#define NWL_PIPE_OP(i)         (20u + 4u * ((unsigned)(i) - 1u))

#define NWL_KW_EN              0u
#define NWL_KW_COPY            1u
#define NWL_KW_SRC             2u
#define NWL_KW_KEY_OFF         8u
#define NWL_KW_COUNT           14u

/* --------------------------------------------------------------------------
 * Transition and port entry layout
 * -------------------------------------------------------------------------- */
#define NWL_TC_VALID           0u
#define NWL_TC_ACTION          1u
#define NWL_TC_NEXT            3u
#define NWL_TC_VALUE           7u
#define NWL_TC_MASK            47u

#define NWL_PORT_VALID         0u
#define NWL_PORT_INDEX         1u
#define NWL_PORT_OFFSET        5u

/* --------------------------------------------------------------------------
 * Table image of one bank
 * -------------------------------------------------------------------------- */
struct nwl_image {
  uint32_t ucode[NWL_STEPS][NWL_UCODE_WORDS][NWL_UC_WORDS32];
  uint32_t tcam[NWL_STEPS][NWL_TCAM_ENTRIES][NWL_TC_WORDS32];
  uint32_t port[NWL_PORTS][NWL_PORT_WORDS32];
};

uint64_t nwl_bits_get(const uint32_t *words, unsigned lsb, unsigned width);
void     nwl_bits_set(uint32_t *words, unsigned lsb, unsigned width, uint64_t value);

/* --------------------------------------------------------------------------
 * Program reader
 * -------------------------------------------------------------------------- */
/* Names of the codes in program text, indexed by code */
#define NWL_OPERAND_CODES      16u
#define NWL_OPERATION_CODES    13u
#define NWL_RESULT_CODES       5u
#define NWL_VALUE_CODES        15u
#define NWL_ACTION_CODES       3u

extern const char *const nwl_operand_names[NWL_OPERAND_CODES];
extern const char *const nwl_operation_names[NWL_OPERATION_CODES];
extern const char *const nwl_result_names[NWL_RESULT_CODES];
extern const char *const nwl_value_names[NWL_VALUE_CODES];
extern const char *const nwl_action_names[NWL_ACTION_CODES];

/* Returns 0, the line number of the first error, or -1 when the file cannot
 * be read. Errors are printed to stderr as name:line: message. */
int   nwl_prog_parse(const char *text, const char *name, struct nwl_image *image);
int   nwl_prog_read(const char *path, struct nwl_image *image);

/* --------------------------------------------------------------------------
 * Text files
 * -------------------------------------------------------------------------- */
/* Whole file plus one NUL after its size bytes; NULL when it cannot be read */
uint8_t *nwl_file_bytes(const char *path, size_t *size);
char    *nwl_file_text(const char *path);

/* Next line of the text, cut off in place; NULL after the last line */
char    *nwl_text_line(char **rest);

/* Value of a hex digit, -1 for any other character */
int      nwl_hex_digit(char c);

/* --------------------------------------------------------------------------
 * APB loader
 * -------------------------------------------------------------------------- */
#define NWL_LOADER_WRITES                                              \
  (NWL_STEPS * NWL_UCODE_WORDS * (NWL_UC_WORDS32 + 1u) +               \
   NWL_STEPS * NWL_TCAM_ENTRIES * (NWL_TC_WORDS32 + 1u) +              \
   NWL_PORTS * (NWL_PORT_WORDS32 + 1u))

struct nwl_apb_write {
  uint32_t addr;
  uint32_t data;
};

/* Bank 0 */
unsigned nwl_loader_fill(const struct nwl_image *image, struct nwl_apb_write *writes);
unsigned nwl_loader_fill_bank(const struct nwl_image *image, unsigned bank,
                              struct nwl_apb_write *writes);
/* One entry, NWL_UC_WORDS32 + 1 writes at most */
unsigned nwl_loader_entry(const struct nwl_image *image, unsigned bank, unsigned table,
                          unsigned step, unsigned index, struct nwl_apb_write *writes);

#ifdef __cplusplus
}
#endif

#endif
