/* Dispatch over a list in random type order */
#include "case_support.h"
#include "vcall.h"

int main(void)
{
  result_sink = vcall_run(VCALL_LIST, VCALL_RANDOM);
  return 0;
}
