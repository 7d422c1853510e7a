/* Conversions and moves between integer and FP registers */

#include <stdint.h>

/* Sums over the loop, from grt_expected.py */
#define EXPECTED_DOUBLE_BITS 0x2bac800000000000ULL
#define EXPECTED_SINGLE_BITS 0x0000009887e40000ULL
#define EXPECTED_TRUNCATED -267LL

static inline uint64_t bits_of_double(double value)
{
  uint64_t bits;
  __asm__("fmv.x.d %0, %1" : "=r"(bits) : "f"(value));
  return bits;
}

static inline double double_of_bits(uint64_t bits)
{
  double value;
  __asm__("fmv.d.x %0, %1" : "=f"(value) : "r"(bits));
  return value;
}

static inline uint32_t bits_of_single(float value)
{
  int64_t bits;
  __asm__("fmv.x.w %0, %1" : "=r"(bits) : "f"(value));
  return (uint32_t)bits;
}

static inline float single_of_bits(uint32_t bits)
{
  float value;
  __asm__("fmv.w.x %0, %1" : "=f"(value) : "r"((uint64_t)bits));
  return value;
}

int main(void)
{
  uint64_t double_bits = 0;
  uint64_t single_bits = 0;
  int64_t truncated = 0;

  for (int64_t number = -300; number < 300; number += 2) {
    /* Integer to double and back */
    double value = (double)number;
    if ((int64_t)value != number || (int32_t)value != number)
      return 1;

    /* Raw bits both ways */
    uint64_t bits = bits_of_double(value);
    double_bits += bits;
    if (double_of_bits(bits) != value)
      return 2;

    /* Double to single and back, and single bits both ways */
    float half = (float)(value * 0.5);
    if ((double)half != value * 0.5)
      return 3;
    uint32_t raw = bits_of_single(half);
    single_bits += raw;
    if (single_of_bits(raw) != half)
      return 4;

    /* Truncation toward zero and unsigned forms */
    truncated += (int64_t)(value * 0.75) + (int32_t)(value / 7.0);
    uint64_t magnitude = (uint64_t)(number < 0 ? -number : number);
    if ((uint64_t)(double)magnitude != magnitude)
      return 5;
  }

  if (double_bits != EXPECTED_DOUBLE_BITS || single_bits != EXPECTED_SINGLE_BITS)
    return 6;
  if (truncated != EXPECTED_TRUNCATED)
    return 7;
  return 0;
}
