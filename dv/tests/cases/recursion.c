/* Recursion deeper than the return stack */
#include "case_support.h"

#define ROUNDS 8

static const uint64_t depths[] = {48, 100, 33, 64};

__attribute__((noipa)) static uint64_t descend(uint64_t depth, uint64_t value)
{
  if (depth == 0) {
    return value;
  }
  uint64_t below = descend(depth - 1, value * 3 + depth);

  /* Store after the call so that the compiler cannot turn the recursion into a loop */
  result_sink = below;
  return below ^ depth;
}

int main(void)
{
  uint64_t total = 0;

  for (int round = 0; round < ROUNDS; round++) {
    total += descend(depths[round & 3], total);
  }

  result_sink = total;
  return 0;
}
