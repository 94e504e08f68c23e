/* Dispatch over a list whose object types are drawn again in every round */
#include "case_support.h"
#include "vcall.h"

int main(void)
{
  result_sink = vcall_run(VCALL_LIST, VCALL_SHUFFLED);
  return 0;
}
