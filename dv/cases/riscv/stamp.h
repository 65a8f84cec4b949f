// Stamping of function families

#ifndef STAMP_H
#define STAMP_H

#include <stdint.h>

#define STAMP16(M, p) \
  M(p##0) M(p##1) M(p##2) M(p##3) M(p##4) M(p##5) M(p##6) M(p##7) \
  M(p##8) M(p##9) M(p##a) M(p##b) M(p##c) M(p##d) M(p##e) M(p##f)

#define STAMP64(M) STAMP16(M, 0) STAMP16(M, 1) STAMP16(M, 2) STAMP16(M, 3)
#define STAMP128(M) STAMP64(M) STAMP16(M, 4) STAMP16(M, 5) STAMP16(M, 6) STAMP16(M, 7)
#define STAMP256(M) \
  STAMP128(M) STAMP16(M, 8) STAMP16(M, 9) STAMP16(M, a) STAMP16(M, b) \
  STAMP16(M, c) STAMP16(M, d) STAMP16(M, e) STAMP16(M, f)

#define NOINLINE __attribute__((noinline))

// Pseudo-random numbers that do not depend on a library
static inline uint64_t next_random(uint64_t *state) {
  uint64_t x = *state;
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  *state = x;
  return x;
}

// Rotate, with the amount taken modulo the word
static inline uint64_t rotate(uint64_t value, unsigned amount) {
  amount &= 63;
  return amount == 0 ? value : (value << amount) | (value >> (64 - amount));
}

#endif
