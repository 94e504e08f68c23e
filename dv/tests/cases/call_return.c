/* Small calls and returns back to back */
#include "case_support.h"

#define ITERATIONS 600

__attribute__((noipa)) uint64_t leaf_add(uint64_t value)
{
  return value + 3;
}

__attribute__((noipa)) uint64_t leaf_xor(uint64_t value)
{
  return value ^ 0x5a5a;
}

__attribute__((noipa)) uint64_t leaf_shift(uint64_t value)
{
  return (value << 1) | (value >> 63);
}

__attribute__((noipa)) uint64_t leaf_mix(uint64_t value, uint64_t salt)
{
  return value * 5 + salt;
}

/* Call, call, then return right after the inner return */
__attribute__((noipa)) uint64_t middle(uint64_t value)
{
  return leaf_add(leaf_xor(value)) + 1;
}

__attribute__((noipa)) uint64_t outer(uint64_t value)
{
  uint64_t left = middle(value);
  return left ^ leaf_shift(value);
}

int main(void)
{
  uint64_t value = 7;

  for (uint64_t iteration = 0; iteration < ITERATIONS; iteration++) {
    value = leaf_add(value);
    value = leaf_xor(value);
    value = outer(value);
    value = leaf_mix(value, iteration);
  }

  result_sink = value;
  return 0;
}
