/* Three nested loops with data-dependent branches and exits */
#include "case_support.h"

#define OUTER_COUNT 20
#define MIDDLE_COUNT 7
#define TABLE_SIZE 64

static uint32_t table[TABLE_SIZE];

int main(void)
{
  uint64_t seed = 12345;
  uint64_t total = 0;

  /* Fill the table at run time so that nothing folds */
  for (int index = 0; index < TABLE_SIZE; index++) {
    table[index] = lcg_next(&seed);
  }

  for (int outer = 0; outer < OUTER_COUNT; outer++) {
    for (int middle = 0; middle < MIDDLE_COUNT; middle++) {
      int inner_count = 3 + (outer & 3) + (middle & 1);
      for (int inner = 0; inner < inner_count; inner++) {
        uint32_t value = table[(outer * MIDDLE_COUNT + middle + inner) & (TABLE_SIZE - 1)];
        if (value % 11 == 0) {
          break;
        }
        if (value & 1) {
          total += value;
        } else {
          total ^= (uint64_t)value << 1;
        }
      }
    }
  }

  result_sink = total;
  return 0;
}
