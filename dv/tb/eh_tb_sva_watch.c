/* Verilator links no VPI without --vpi, and stops at the first failed assertion itself. */
#if defined(VM_SC) || defined(VERILATOR)

/* the coverage build compiles this file as C++, and the DPI imports need C names */
#ifdef __cplusplus
extern "C" {
#endif
int eh_tb_sva_count(void) { return -1; }
#ifdef __cplusplus
}
#endif

#else

#include <stddef.h>

#include "sv_vpi_user.h"

/* ASSERTIONS OF THE WHOLE DESIGN */
int eh_tb_sva_count(void) {
  vpiHandle list = vpi_iterate(vpiAssertion, NULL);
  vpiHandle assertion;
  int total = 0;
  if (!list) return 0;
  while ((assertion = vpi_scan(list)) != NULL) {
    if (vpi_get(vpiType, assertion) != vpiCover) total++;
  }
  return total;
}

#endif
