/* ==========================================================================
 * test_check.c : Check counting of the C self-tests
 * ========================================================================== */
#include <stdarg.h>
#include <stdio.h>

#include "test_check.h"

static int checks;
static int failures;

void check(int ok, const char *format, ...)
{
  va_list args;

  checks++;
  if (ok)
    return;
  failures++;
  printf("FAIL: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

int check_summary(void)
{
  printf("%d checks, %d failed\n", checks, failures);
  if (failures != 0) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
