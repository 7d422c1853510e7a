/* Tight loops with frequent branches */

#include <stdint.h>

#include "grt_cases.h"

#define ZERO_POSITION 900

/* Loop results, from grt_expected.py */
#define EXPECTED_BITS 2035
#define EXPECTED_GCD 157
#define EXPECTED_COLLATZ 709
#define EXPECTED_MIXED 1112620ULL

static uint64_t words[64];
static uint8_t bytes[1024];

static int count_bits(uint64_t value)
{
  int count = 0;
  while (value != 0) {
    value &= value - 1;
    count++;
  }
  return count;
}

static uint32_t gcd(uint32_t a, uint32_t b)
{
  while (b != 0) {
    uint32_t rest = a % b;
    a = b;
    b = rest;
  }
  return a;
}

static int collatz_steps(uint32_t n)
{
  int steps = 0;
  while (n != 1) {
    n = (n & 1) ? 3 * n + 1 : n >> 1;
    steps++;
  }
  return steps;
}

int main(void)
{
  uint64_t state = 0xbb67ae8584caa73bULL;

  /* Clear lowest set bits */
  int bits = 0;
  for (int index = 0; index < 64; index++) {
    words[index] = grt_random(&state);
    bits += count_bits(words[index]);
  }
  if (bits != EXPECTED_BITS)
    return 1;

  /* Euclid on word pairs */
  uint32_t gcd_sum = 0;
  for (int index = 0; index < 63; index++)
    gcd_sum += gcd((uint32_t)words[index] | 1, (uint32_t)(words[index + 1] >> 40) | 1);
  if (gcd_sum != EXPECTED_GCD)
    return 2;

  /* Collatz walks */
  int collatz = 0;
  for (uint32_t n = 1; n <= 40; n++)
    collatz += collatz_steps(n);
  if (collatz != EXPECTED_COLLATZ)
    return 3;

  /* A branch on the low bits of every count */
  uint64_t mixed = 0;
  for (uint64_t index = 0; index < 1500; index++) {
    if (index & 3)
      mixed ^= index;
    else
      mixed += index << 2;
  }
  if (mixed != EXPECTED_MIXED)
    return 4;

  /* Scan for the first zero byte */
  for (int index = 0; index < 1024; index++)
    bytes[index] = (uint8_t)(2 * index + 1);
  bytes[ZERO_POSITION] = 0;
  int position = 0;
  while (position < 1024 && bytes[position] != 0)
    position++;
  if (position != ZERO_POSITION)
    return 5;
  return 0;
}
