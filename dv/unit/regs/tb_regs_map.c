#include <stdint.h>

#include "../../../sw/eh_regs.h"

/* some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

struct reg_entry {
  const char *name;
  uint32_t offset;
  uint32_t access;
  uint32_t reset;
  uint32_t mask;
};

#define REG_ENTRY(NAME) {#NAME, EH_##NAME##_OFFSET, EH_##NAME##_ACCESS, EH_##NAME##_RESET, EH_##NAME##_MASK},

static const struct reg_entry regs[] = {EH_REG_LIST(REG_ENTRY)};

static const struct reg_entry *entry(int index) {
  static const struct reg_entry none = {"", 0u, 0u, 0u, 0u};
  if (index < 0 || index >= (int)(sizeof(regs) / sizeof(regs[0]))) {
    return &none;
  }
  return &regs[index];
}

int eh_reg_count(void) { return (int)(sizeof(regs) / sizeof(regs[0])); }
const char *eh_reg_name(int index) { return entry(index)->name; }
int eh_reg_offset(int index) { return (int)entry(index)->offset; }
int eh_reg_access(int index) { return (int)entry(index)->access; }
int eh_reg_mask(int index) { return (int)entry(index)->mask; }

/* BUILD is the one register whose reset value differs between the builds */
int eh_reg_reset(int index, int datahandling) {
  if (entry(index)->offset == EH_BUILD_OFFSET && entry(index)->name[0] != '\0') {
    return (int)(datahandling ? EH_BUILD_RESET_DATAHANDLING : EH_BUILD_RESET_PAYLOAD);
  }
  return (int)entry(index)->reset;
}

/* fields the testbench drives or decodes, looked up by macro name */
#define DEFINE(NAME) {#NAME, NAME},

static const struct {
  const char *name;
  uint32_t value;
} defines[] = {
    DEFINE(EH_ACCESS_RO)
    DEFINE(EH_ACCESS_RW)
    DEFINE(EH_ACCESS_W1C)
    DEFINE(EH_ACCESS_WO)
    DEFINE(EH_STATUS_INIT_DONE_MASK)
    DEFINE(EH_IRQ_STATUS_CE_MASK)
    DEFINE(EH_IRQ_STATUS_UE_MASK)
    DEFINE(EH_IRQ_STATUS_FENCE_MASK)
    DEFINE(EH_IRQ_ENABLE_CE_MASK)
    DEFINE(EH_IRQ_ENABLE_UE_MASK)
    DEFINE(EH_IRQ_ENABLE_FENCE_MASK)
    DEFINE(EH_ERR_CLEAR_FILT_CE_MASK)
    DEFINE(EH_ERR_CLEAR_FILT_UE_MASK)
    DEFINE(EH_ERR_CLEAR_PLRU_MASK)
    DEFINE(EH_ERR_CLEAR_LB_UE_MASK)
    DEFINE(EH_ERR_CLEAR_POISON_MASK)
    DEFINE(EH_ERR_FILT_CE_COUNT_COUNT_MASK)
    DEFINE(EH_ERR_FILT_CE_COUNT_COUNT_SHIFT)
    DEFINE(EH_ERR_FILT_CE_FIRST_SET_SHIFT)
    DEFINE(EH_ERR_FILT_CE_FIRST_WAY_SHIFT)
    DEFINE(EH_ERR_FILT_CE_FIRST_OVERFLOW_MASK)
    DEFINE(EH_ERR_FILT_CE_FIRST_VALID_MASK)
    DEFINE(EH_ERR_FILT_UE_COUNT_COUNT_MASK)
    DEFINE(EH_ERR_FILT_UE_COUNT_COUNT_SHIFT)
    DEFINE(EH_ERR_FILT_UE_FIRST_SET_SHIFT)
    DEFINE(EH_ERR_FILT_UE_FIRST_WAY_SHIFT)
    DEFINE(EH_ERR_FILT_UE_FIRST_OVERFLOW_MASK)
    DEFINE(EH_ERR_FILT_UE_FIRST_VALID_MASK)
    DEFINE(EH_ERR_PLRU_COUNT_COUNT_MASK)
    DEFINE(EH_ERR_PLRU_COUNT_COUNT_SHIFT)
    DEFINE(EH_ERR_PLRU_FIRST_SET_SHIFT)
    DEFINE(EH_ERR_PLRU_FIRST_OVERFLOW_MASK)
    DEFINE(EH_ERR_PLRU_FIRST_VALID_MASK)
    DEFINE(EH_ERR_LB_UE_COUNT_COUNT_MASK)
    DEFINE(EH_ERR_LB_UE_COUNT_COUNT_SHIFT)
    DEFINE(EH_ERR_LB_UE_FIRST_TRK_SHIFT)
    DEFINE(EH_ERR_LB_UE_FIRST_OVERFLOW_MASK)
    DEFINE(EH_ERR_LB_UE_FIRST_VALID_MASK)
    DEFINE(EH_ERR_POISON_COUNT_COUNT_MASK)
    DEFINE(EH_ERR_POISON_COUNT_COUNT_SHIFT)
    DEFINE(EH_ERR_POISON_FIRST_TRK_SHIFT)
    DEFINE(EH_ERR_POISON_FIRST_OVERFLOW_MASK)
    DEFINE(EH_ERR_POISON_FIRST_VALID_MASK)
};

int eh_define(const char *name, int *value) {
  for (unsigned i = 0; i < sizeof(defines) / sizeof(defines[0]); i++) {
    const char *a = defines[i].name;
    const char *b = name;
    while (*a != '\0' && *a == *b) {
      a++;
      b++;
    }
    if (*a == '\0' && *b == '\0') {
      *value = (int)defines[i].value;
      return 1;
    }
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
