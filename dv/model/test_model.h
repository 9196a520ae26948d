/* ==========================================================================
 * test_model.h : Shared helpers of the model self-test
 * ========================================================================== */
#ifndef TEST_MODEL_H
#define TEST_MODEL_H

#include "nwl_model.h"
#include "nwl_prog.h"
#include "test_check.h"

#define CASES          "dv/tests/cases/"
#define CASE_BYTES_MAX 2048

int  program(const char *text, struct nwl_image *image);
void run(const struct nwl_image *image, const uint8_t *bytes, unsigned length, unsigned port,
         struct nwl_outcome *out);

/* Strided field in the parse and rule STRIDE of the check */
void test_stride(void);
void test_stride_rules(void);

/* Bank, check, stamp and rewrite tests; dump_dir receives the CRC images */
void test_banks(const char *dump_dir);

/* SECDED code, ECC marks and bit flips */
void test_ecc(void);
/* Banks and lists of separate model contexts */
void test_contexts(void);

/* Generated programs that must pass the check */
void test_programs(int count, char **paths);

#endif
