/* Dispatch over a list in random type order, long enough to wrap the FSN counter */
#include "case_support.h"
#include "vcall.h"

int main(void)
{
  result_sink = vcall_run_rounds(VCALL_LIST, VCALL_RANDOM, 110);
  return 0;
}
