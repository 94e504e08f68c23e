/* Switch lowered to a jump table */
#include "case_support.h"

#define ITERATIONS 1500

__attribute__((noipa)) static uint64_t apply(unsigned operation, uint64_t accumulator, uint64_t argument)
{
  switch (operation) {
    case 0:
      return accumulator + argument;
    case 1:
      return accumulator - argument;
    case 2:
      return accumulator ^ (argument << 3);
    case 3:
      return accumulator * 3 + argument;
    case 4:
      return (accumulator >> 2) | argument;
    case 5:
      return accumulator & ~argument;
    case 6:
      return accumulator + (argument >> 1) + 7;
    case 7:
      return (accumulator << 1) ^ argument;
    case 8:
      return accumulator - (argument << 2);
    case 9:
      return accumulator | (argument * 5);
    default:
      return accumulator;
  }
}

int main(void)
{
  uint64_t seed = 2024;
  uint64_t accumulator = 1;

  for (uint64_t iteration = 0; iteration < ITERATIONS; iteration++) {
    unsigned operation = lcg_next(&seed) % 10;
    accumulator = apply(operation, accumulator, iteration);
  }

  result_sink = accumulator;
  return 0;
}
