#include <stdint.h>
#include <string.h>

/* some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

enum { OP_ADD, OP_SWAP, OP_CAS, OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX };

static void to_bytes(uint64_t lo, uint64_t hi, uint8_t *out) {
  int i;
  for (i = 0; i < 8; i++) {
    out[i] = (uint8_t)(lo >> (8 * i));
    out[8 + i] = (uint8_t)(hi >> (8 * i));
  }
}

static uint64_t from_bytes(const uint8_t *in, int count) {
  uint64_t value = 0;
  int i;
  for (i = count - 1; i >= 0; i--) value = (value << 8) | in[i];
  return value;
}

static int signed_less(uint64_t a, uint64_t b, int bytes) {
  if (bytes == 4) return (int32_t)(uint32_t)a < (int32_t)(uint32_t)b;
  return (int64_t)a < (int64_t)b;
}

/*
 * One far atomic on a 16-byte beat. The operand beat holds the operand (or the CAS compare value) in its
 * low bytes and the CAS swap value from byte 8. The old value comes back zero-extended.
 */
void atomic_ref(int op, int bytes, int offset, uint64_t beat_lo, uint64_t beat_hi, uint64_t operand_lo,
                uint64_t operand_hi, uint64_t *old_value, uint64_t *new_lo, uint64_t *new_hi) {
  uint8_t beat[16];
  uint8_t operand[16];
  uint64_t old, arg, swap, result;
  int i;

  to_bytes(beat_lo, beat_hi, beat);
  to_bytes(operand_lo, operand_hi, operand);
  old = from_bytes(&beat[offset], bytes);
  arg = from_bytes(&operand[0], bytes);
  swap = from_bytes(&operand[8], bytes);

  switch (op) {
    case OP_ADD: result = old + arg; break;
    case OP_SWAP: result = arg; break;
    case OP_CAS: result = (old == arg) ? swap : old; break;
    case OP_SMIN: result = signed_less(arg, old, bytes) ? arg : old; break;
    case OP_SMAX: result = signed_less(old, arg, bytes) ? arg : old; break;
    case OP_UMIN: result = (arg < old) ? arg : old; break;
    case OP_UMAX: result = (arg > old) ? arg : old; break;
    default: result = old; break;
  }

  for (i = 0; i < bytes; i++) beat[offset + i] = (uint8_t)(result >> (8 * i));
  *old_value = old;
  *new_lo = from_bytes(&beat[0], 8);
  *new_hi = from_bytes(&beat[8], 8);
}

#ifdef __cplusplus
}
#endif
