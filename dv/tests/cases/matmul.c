/* Integer matrix product */

#include <stdint.h>

#include "grt_cases.h"

#define SIZE 12

/* Position-weighted sum of the product, from grt_expected.py */
#define EXPECTED_SUM -2799568LL

static int64_t left[SIZE][SIZE];
static int64_t right[SIZE][SIZE];
static int64_t product[SIZE][SIZE];
static int64_t product_by_rows[SIZE][SIZE];

/* Dot products, one output element at a time */
static void multiply_inner(void)
{
  for (int row = 0; row < SIZE; row++)
    for (int column = 0; column < SIZE; column++) {
      int64_t sum = 0;
      for (int k = 0; k < SIZE; k++)
        sum += left[row][k] * right[k][column];
      product[row][column] = sum;
    }
}

/* Scaled row updates, one left element at a time */
static void multiply_rows(void)
{
  for (int row = 0; row < SIZE; row++)
    for (int k = 0; k < SIZE; k++) {
      int64_t scale = left[row][k];
      for (int column = 0; column < SIZE; column++)
        product_by_rows[row][column] += scale * right[k][column];
    }
}

int main(void)
{
  uint64_t state = 0x6a09e667f3bcc909ULL;

  /* Fill both matrices with values from -64 to 63 */
  for (int row = 0; row < SIZE; row++)
    for (int column = 0; column < SIZE; column++) {
      left[row][column] = (int64_t)(grt_random(&state) & 127) - 64;
      right[row][column] = (int64_t)(grt_random(&state) & 127) - 64;
    }

  multiply_inner();
  multiply_rows();

  /* Compare both orders and the reference sum */
  int64_t sum = 0;
  for (int row = 0; row < SIZE; row++)
    for (int column = 0; column < SIZE; column++) {
      if (product[row][column] != product_by_rows[row][column])
        return 1;
      sum += (row * SIZE + column + 1) * product[row][column];
    }
  if (sum != EXPECTED_SUM)
    return 2;
  return 0;
}
