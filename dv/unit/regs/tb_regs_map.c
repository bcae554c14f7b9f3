#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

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

/* any numeric macro of the header, read from its text so that every field is at hand */
int eh_define(const char *name, int *value) {
  char line[256];
  char key[128];
  char text[128];
  char *end;
  int found = 0;
  FILE *header = fopen("sw/eh_regs.h", "r");
  if (header == NULL) {
    return 0;
  }
  while (!found && fgets(line, sizeof(line), header) != NULL) {
    if (sscanf(line, "#define %127s %127s", key, text) == 2 && strcmp(key, name) == 0) {
      unsigned long number = strtoul(text, &end, 0);
      if (end != text && *end == 'u') {
        *value = (int)number;
        found = 1;
      }
    }
  }
  fclose(header);
  return found;
}

#ifdef __cplusplus
}
#endif
