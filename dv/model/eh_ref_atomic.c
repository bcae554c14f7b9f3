#include <stdint.h>

#include "eh_ref.h"

enum { OP_ADD, OP_SWAP, OP_CAS, OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX };

/*
 * Signed order is taken as unsigned order after flipping the sign bit, so no value is ever converted
 * to a signed type.
 */
uint64_t eh_ref_atomic(int op, int size, uint64_t old, uint64_t operand, uint64_t swap) {
  uint64_t mask = size ? UINT64_MAX : UINT32_MAX;
  uint64_t sign = size ? 1ull << 63 : 1ull << 31;
  uint64_t biased_old, biased_operand;

  old &= mask;
  operand &= mask;
  swap &= mask;
  biased_old = old ^ sign;
  biased_operand = operand ^ sign;

  switch (op) {
    case OP_ADD: return (old + operand) & mask;
    case OP_SWAP: return operand;
    case OP_CAS: return old == operand ? swap : old;
    case OP_SMIN: return biased_operand < biased_old ? operand : old;
    case OP_SMAX: return biased_operand > biased_old ? operand : old;
    case OP_UMIN: return operand < old ? operand : old;
    case OP_UMAX: return operand > old ? operand : old;
    default: return old;
  }
}
