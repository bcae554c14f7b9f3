#include <stdint.h>

#include "eh_ref.h"

enum { BURST_FIXED, BURST_INCR, BURST_WRAP };

/* An I/O burst that breaks one of the AXI4 rules the ports check, which answer it SLVERR alone. */
int eh_ref_axi_illegal(uint32_t addr, int len, int size, int burst) {
  uint32_t bytes;
  if (size > 4 || burst > BURST_WRAP) return 1;
  bytes = 1u << size;
  switch (burst) {
    case BURST_FIXED: return len > 15;
    case BURST_WRAP: return (len != 1 && len != 3 && len != 7 && len != 15) || (addr & (bytes - 1)) != 0;
    default: return (addr & 0xfffu) - (addr & (bytes - 1)) + bytes * (uint32_t)(len + 1) > 0x1000u;
  }
}
