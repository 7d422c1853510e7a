/* Calls and returns */

#include <stdint.h>

#define NOINLINE __attribute__((noinline, noipa))

/* Results of the call table loop and the wide calls, from grt_expected.py */
#define EXPECTED_TABLE 0xd7d1f2f898473361ULL
#define EXPECTED_WIDE 3530250ULL

NOINLINE static uint32_t fibonacci(uint32_t n)
{
  if (n < 2)
    return n;
  return fibonacci(n - 1) + fibonacci(n - 2);
}

NOINLINE static uint32_t ackermann(uint32_t m, uint32_t n)
{
  if (m == 0)
    return n + 1;
  if (n == 0)
    return ackermann(m - 1, 1);
  return ackermann(m - 1, ackermann(m, n - 1));
}

NOINLINE static int is_odd(uint32_t n);

NOINLINE static int is_even(uint32_t n)
{
  return n == 0 ? 1 : is_odd(n - 1);
}

NOINLINE static int is_odd(uint32_t n)
{
  return n == 0 ? 0 : is_even(n - 1);
}

NOINLINE static uint64_t add_step(uint64_t value, uint64_t step)
{
  return value + step;
}

NOINLINE static uint64_t multiply_step(uint64_t value, uint64_t step)
{
  return value * (step | 1);
}

NOINLINE static uint64_t xor_step(uint64_t value, uint64_t step)
{
  return value ^ (step << 7);
}

NOINLINE static uint64_t rotate_step(uint64_t value, uint64_t step)
{
  unsigned shift = (unsigned)(step & 63);
  return shift == 0 ? value : (value << shift) | (value >> (64 - shift));
}

/* Ten arguments, so that two are passed on the stack */
NOINLINE static uint64_t wide(uint64_t a, uint64_t b, uint64_t c, uint64_t d, uint64_t e,
                              uint64_t f, uint64_t g, uint64_t h, uint64_t i, uint64_t j)
{
  return a + 2 * b + 3 * c + 4 * d + 5 * e + 6 * f + 7 * g + 8 * h + 9 * i + 10 * j;
}

static uint64_t (*const steps[])(uint64_t, uint64_t) = {add_step, multiply_step, xor_step, rotate_step};

int main(void)
{
  if (fibonacci(13) != 233)
    return 1;
  if (ackermann(2, 3) != 9)
    return 2;
  if (!is_even(60) || !is_odd(41) || is_odd(30))
    return 3;

  /* Indirect calls through a table */
  uint64_t value = 1;
  for (uint64_t step = 0; step < 200; step++)
    value = steps[step & 3](value, step);
  if (value != EXPECTED_TABLE)
    return 4;

  /* Calls with stack arguments */
  uint64_t total = 0;
  for (uint64_t index = 0; index < 100; index++)
    total += wide(index, index + 1, index + 2, index + 3, index + 4, index + 5, index + 6,
                  index + 7, index + 8, index * index);
  if (total != EXPECTED_WIDE)
    return 5;
  return 0;
}
