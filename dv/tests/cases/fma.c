/* Fused multiply-add bursts */

#include <stdint.h>

#define POINTS 64
#define ROUNDS 12

/* Polynomial sum times 2^21 and the four mixed results, from grt_expected.py */
#define EXPECTED_POLYNOMIAL -1335500032LL
#define EXPECTED_MIXED {26.0, -24.0, -170.0, 172.0}

static double inputs[POINTS];

/* Eight independent fmadd.d back to back, 24 FP sources in one burst */
static void burst(double *sums, double x, const double *weights)
{
  double s0 = sums[0], s1 = sums[1], s2 = sums[2], s3 = sums[3];
  double s4 = sums[4], s5 = sums[5], s6 = sums[6], s7 = sums[7];
  __asm__ volatile(
      "fmadd.d %0, %8, %9, %0\n\t"
      "fmadd.d %1, %8, %10, %1\n\t"
      "fmadd.d %2, %8, %11, %2\n\t"
      "fmadd.d %3, %8, %12, %3\n\t"
      "fmadd.d %4, %8, %13, %4\n\t"
      "fmadd.d %5, %8, %14, %5\n\t"
      "fmadd.d %6, %8, %15, %6\n\t"
      "fmadd.d %7, %8, %16, %7"
      : "+f"(s0), "+f"(s1), "+f"(s2), "+f"(s3), "+f"(s4), "+f"(s5), "+f"(s6), "+f"(s7)
      : "f"(x), "f"(weights[0]), "f"(weights[1]), "f"(weights[2]), "f"(weights[3]),
        "f"(weights[4]), "f"(weights[5]), "f"(weights[6]), "f"(weights[7]));
  sums[0] = s0, sums[1] = s1, sums[2] = s2, sums[3] = s3;
  sums[4] = s4, sums[5] = s5, sums[6] = s6, sums[7] = s7;
}

/* Horner evaluation, one dependent fmadd.d per coefficient */
static double horner(double x)
{
  static const double coefficients[] = {3.0, -2.0, 5.0, 1.0, -4.0, 7.0, -1.0, 2.0};
  double value = coefficients[0];
  for (int index = 1; index < 8; index++)
    __asm__("fmadd.d %0, %0, %1, %2" : "+f"(value) : "f"(x), "f"(coefficients[index]));
  return value;
}

/* Four independent subtracting and negating forms */
static void mixed_forms(double *values, double a, double b)
{
  __asm__ volatile(
      "fmsub.d  %0, %4, %5, %0\n\t"
      "fnmadd.d %1, %4, %5, %1\n\t"
      "fnmsub.d %2, %4, %5, %2\n\t"
      "fmadd.d  %3, %4, %5, %3"
      : "+f"(values[0]), "+f"(values[1]), "+f"(values[2]), "+f"(values[3])
      : "f"(a), "f"(b));
}

int main(void)
{
  static const double weights[8] = {1.0, 2.0, 3.0, 4.0, 5.0, 6.0, 7.0, 8.0};
  double sums[8] = {0.0};

  /* Quarter steps keep every sum exact */
  for (int index = 0; index < POINTS; index++)
    inputs[index] = index * 0.25;

  for (int round = 0; round < ROUNDS; round++)
    for (int index = 0; index < POINTS; index++)
      burst(sums, inputs[index], weights);
  for (int lane = 0; lane < 8; lane++)
    if (sums[lane] != ROUNDS * 504.0 * weights[lane])
      return 1;

  /* Points at eighths keep the polynomial exact below 2^53 */
  double polynomial = 0.0;
  for (int index = 0; index < 32; index++)
    polynomial += horner(index * 0.125 - 2.0);
  if ((int64_t)(polynomial * 2097152.0) != EXPECTED_POLYNOMIAL)
    return 2;

  static const double expected[4] = EXPECTED_MIXED;
  double values[4] = {1.0, 1.0, 1.0, 1.0};
  for (int index = 0; index < 100; index++)
    mixed_forms(values, 0.5, (double)(index & 7));
  for (int lane = 0; lane < 4; lane++)
    if (values[lane] != expected[lane])
      return 3;
  return 0;
}
