#ifndef FK_MIX_H
#define FK_MIX_H

#include <stdint.h>

#define FK_MIX64_GAMMA 0x9e3779b97f4a7c15ULL

/* splitmix64 hash, the value that a stream at state x gives */
static inline uint64_t fk_mix64(uint64_t x) {
  x += FK_MIX64_GAMMA;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

/* next value of a splitmix64 stream */
static inline uint64_t fk_mix64_next(uint64_t *state) {
  uint64_t x = fk_mix64(*state);
  *state += FK_MIX64_GAMMA;
  return x;
}

#endif
