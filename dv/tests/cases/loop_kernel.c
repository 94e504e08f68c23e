/* Taken-branch loop kernel */
#include "case_support.h"

#define ITERATIONS 4000

int main(void)
{
  uint64_t count = ITERATIONS;
  uint64_t sum = 0;

  /* Keep the whole body in one 32-byte window that ends in the taken branch */
  __asm__ volatile(
      "  .balign 32\n"
      "1:\n"
      "  add %1, %1, %0\n"
      "  xori %1, %1, 0x55\n"
      "  addi %0, %0, -1\n"
      "  bnez %0, 1b\n"
      : "+r"(count), "+r"(sum));

  result_sink = sum;
  return 0;
}
