// Check and group reporting shared by the model self-tests

#ifndef KAP_SELFTEST_H
#define KAP_SELFTEST_H

#include <stdio.h>

static int failures;
static int group_start;

#define CHECK(cond, ...)   \
  do {                     \
    if (!(cond)) {         \
      printf("  FAIL: ");  \
      printf(__VA_ARGS__); \
      printf("\n");        \
      failures++;          \
    }                      \
  } while (0)

static void begin(const char *name) {
  printf("%s\n", name);
  group_start = failures;
}

static void end(const char *name) {
  printf("%s %s\n", failures == group_start ? "PASS" : "FAIL", name);
}

#endif
