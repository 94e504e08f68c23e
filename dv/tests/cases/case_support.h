/* Shared helpers for the test programs */
#ifndef CASE_SUPPORT_H
#define CASE_SUPPORT_H

#include <stdint.h>

/* Defined in crt0.S. Programs store their results here so that -O2 keeps the work. */
extern volatile uint64_t result_sink;

/* Advance a 64-bit LCG and return its upper bits */
static inline uint32_t lcg_next(uint64_t *state)
{
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return (uint32_t)(*state >> 33);
}

#endif
