/* Dispatch over an array in sorted type order */
#include "case_support.h"
#include "vcall.h"

int main(void)
{
  result_sink = vcall_run(VCALL_ARRAY, VCALL_SORTED);
  return 0;
}
