/* ============================================================================
 * tb_brn_regs.c : register header against the specification tables
 * ============================================================================ */

#include <stdio.h>

#include "brn_regs.h"
#include "brn_regs_expected.h"

static int failures;
static int checks;

static void expect(const char *test, const char *name, unsigned long got, unsigned long want) {
  ++checks;
  if (got != want) {
    ++failures;
    printf("  %s: %s is 0x%lx, expected 0x%lx\n", test, name, got, want);
  }
}

static void report(const char *test, int failures_before, int checks_before) {
  if (checks == checks_before)
    printf("FAIL %s: nothing compared\n", test);
  else if (failures == failures_before)
    printf("PASS %s\n", test);
  else
    printf("FAIL %s: %d mismatches\n", test, failures - failures_before);
}

#define COUNT(table) (sizeof(table) / sizeof((table)[0]))

static void run_group(const char *test, int group) {
  size_t index;
  int before = failures;
  int checked = checks;

  for (index = 0; index < COUNT(spec_rows); ++index) {
    if (spec_rows[index].group != group) continue;
    expect(test, spec_rows[index].name, spec_rows[index].header, spec_rows[index].spec);
    if (group == SPEC_OFFSET) expect(test, "word alignment", spec_rows[index].header & 3ul, 0);
  }
  report(test, before, checked);
}

int main(void) {
  size_t index;
  int before;

  run_group("header_offsets", SPEC_OFFSET);
  run_group("header_reset_values", SPEC_RESET);
  run_group("header_fields", SPEC_FIELD);

  before = failures;
  for (index = 0; spec_problems[index]; ++index) {
    ++failures;
    printf("  %s\n", spec_problems[index]);
  }
  if (failures == before)
    printf("PASS header_definitions\n");
  else
    printf("FAIL header_definitions: %d definitions missing or unknown\n", failures - before);

  printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 && checks > 0 ? 0 : 1;
}
