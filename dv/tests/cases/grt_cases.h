/* Shared helpers of the C cases */

#ifndef GRT_CASES_H
#define GRT_CASES_H

#include <stdint.h>

/* Draw the next value of a 64-bit xorshift generator */
static inline uint64_t grt_random(uint64_t *state)
{
  uint64_t x = *state;
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  *state = x;
  return x;
}

#endif
