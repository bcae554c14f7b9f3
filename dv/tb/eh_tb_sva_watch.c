/* Verilator links no VPI without --vpi, and stops at the first failed assertion itself. */
#if defined(VM_SC) || defined(VERILATOR)

/* the coverage build compiles this file as C++, and the DPI imports need C names */
#ifdef __cplusplus
extern "C" {
#endif
int eh_tb_sva_count(void) { return -1; }
void eh_tb_watch_errors(void) {}
int eh_tb_sim_errors(void) { return 0; }
#ifdef __cplusplus
}
#endif

#else

#include <stddef.h>

#include "sv_vpi_user.h"

static int watching;
static int reported;

static PLI_INT32 on_error(p_cb_data data) {
  (void)data;
  reported++;
  return 0;
}

/* ASSERTIONS OF THE WHOLE DESIGN */
/* A cover property is skipped, because every attempt of it that does not match counts as failed. */
int eh_tb_sva_count(void) {
  vpiHandle list = vpi_iterate(vpiAssertion, NULL);
  vpiHandle assertion;
  int total = 0;
  if (!list) return 0;
  while ((assertion = vpi_scan(list)) != NULL)
    if (vpi_get(vpiType, assertion) != vpiCover) total++;
  return total;
}

/* ERRORS REPORTED BY THE SIMULATOR */
/* Failed assertions are counted as the simulator reports them. Reading every assertion's failure
   count at the end instead took the simulator over 20 minutes after a 3-minute run. */
void eh_tb_watch_errors(void) {
  s_cb_data request = {0};
  request.reason = cbError;
  request.cb_rtn = on_error;
  watching = vpi_register_cb(&request) != NULL;
}

/* errors so far, failed assertions and $error alike, -1 when the simulator does not report them */
int eh_tb_sim_errors(void) { return watching ? reported : -1; }

#endif
