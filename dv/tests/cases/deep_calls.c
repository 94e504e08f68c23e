/* Deep and repeated call chains with mispredicted branches in flight */
#include "case_support.h"

#define ROUNDS 10
#define LEAF_CALLS 40

static const uint64_t depths[] = {20, 40, 36, 70};
static uint64_t seed = 0x2545F4914F6CDD1Dull;

__attribute__((noipa)) static uint64_t leaf(uint64_t value)
{
  return value + 1;
}

__attribute__((noipa)) static uint64_t chain(uint64_t depth, uint64_t value)
{
  if (depth == 0) {
    return leaf(value);
  }

  /* A data-dependent branch that mispredicts about half the time with calls in flight */
  uint32_t draw = lcg_next(&seed);
  if (draw & 0x100) {
    value ^= draw;
  }
  uint64_t below = chain(depth - 1, value);

  /* A leaf call right after each return */
  below += leaf(depth);
  result_sink = below;
  return below;
}

/* A call whose push retires while it is the top, then one leaf called many times, then the return */
__attribute__((noipa)) static uint64_t leaf_loop(uint64_t value)
{
  for (int i = 0; i < LEAF_CALLS; i++) {
    value = leaf(value);
  }
  return value;
}

int main(void)
{
  uint64_t total = 0;

  for (int round = 0; round < ROUNDS; round++) {
    total += chain(depths[round & 3], total);
    total ^= leaf_loop(total);
  }

  result_sink = total;
  return 0;
}
