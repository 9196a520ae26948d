/* ==========================================================================
 * test_check.h : Check counting of the C self-tests
 * ========================================================================== */
#ifndef TEST_CHECK_H
#define TEST_CHECK_H

/* Counts one check and prints FAIL with the message when ok is 0 */
void check(int ok, const char *format, ...);

/* Prints the totals and the verdict line; returns the exit status */
int  check_summary(void);

#endif
