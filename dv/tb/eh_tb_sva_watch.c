/* Verilator links no VPI without --vpi, and stops at the first failed assertion itself. */
#if defined(VM_SC) || defined(VERILATOR)

/* the coverage build compiles this file as C++, and the DPI imports need C names */
#ifdef __cplusplus
extern "C" {
#endif
int eh_tb_sva_count(void) { return -1; }
int eh_tb_sva_failures(void) { return 0; }
#ifdef __cplusplus
}
#endif

#else

#include <stddef.h>

#include "sv_vpi_user.h"

/* ASSERTIONS OF THE WHOLE DESIGN */
/* A cover property is skipped, because every attempt of it that does not match counts as failed. */
static int scan(int failures) {
  vpiHandle list = vpi_iterate(vpiAssertion, NULL);
  vpiHandle assertion;
  int total = 0;
  if (!list) return 0;
  while ((assertion = vpi_scan(list)) != NULL) {
    PLI_INT32 count;
    if (vpi_get(vpiType, assertion) == vpiCover) continue;
    if (!failures) {
      total++;
      continue;
    }
    count = vpi_get(vpiAssertFailureCovered, assertion);
    if (count < 0) return -1;
    total += count;
  }
  return total;
}

int eh_tb_sva_count(void) { return scan(0); }

/* failed attempts so far, -1 when the simulator does not count them */
int eh_tb_sva_failures(void) { return scan(1); }

#endif
