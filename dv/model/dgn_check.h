#ifndef DGN_CHECK_H
#define DGN_CHECK_H

#include <stdio.h>

/* Each self-test is one program, so the count lives here. */
static int failures;

#define CHECK(cond, ...)            \
  do {                              \
    if (!(cond)) {                  \
      failures++;                   \
      printf("FAIL: " __VA_ARGS__); \
      printf("\n");                 \
    }                               \
  } while (0)

#endif
