/* Strided, indexed and masked vector memory accesses */

#include <riscv_vector.h>
#include <stddef.h>
#include <stdint.h>
#include "grt_cases.h"

#define ROWS 16
#define COLUMNS 12
#define COUNT 128
#define ROUNDS 12

/* Checksums from grt_expected_vector.py */
#define EXPECTED_MATRIX 0x0000238bd1365a8aULL
#define EXPECTED_TABLE 0x0000424647773037ULL
#define EXPECTED_TRANSPOSED 0x000022e2bb3f9a92ULL
#define EXPECTED_GATHERED 0x0000438749fdc46bULL
#define EXPECTED_SELECTED 0x00000413000392acULL
#define EXPECTED_BLENDED 0x000000000060a5bcULL

static int32_t matrix[ROWS][COLUMNS], transposed[COLUMNS][ROWS], restored[ROWS][COLUMNS];
static int64_t table[COUNT], gathered[COUNT], scattered[COUNT];
static uint64_t offsets[COUNT];
static int32_t keys[COUNT], values[COUNT], selected[COUNT], blended[COUNT];
static int16_t flags[COUNT];

/* Transpose through strided loads on groups of two registers, and back through strided stores */
static void transpose(void)
{
  const ptrdiff_t stride = COLUMNS * sizeof(int32_t);
  for (int column = 0; column < COLUMNS; column++) {
    const int32_t *source = &matrix[0][column];
    int32_t *target = transposed[column];
    for (size_t left = ROWS, vl; left > 0; left -= vl, source += vl * COLUMNS, target += vl) {
      vl = __riscv_vsetvl_e32m2(left);
      __riscv_vse32_v_i32m2(target, __riscv_vlse32_v_i32m2(source, stride, vl), vl);
    }
  }
  for (int column = 0; column < COLUMNS; column++) {
    const int32_t *source = transposed[column];
    int32_t *target = &restored[0][column];
    for (size_t left = ROWS, vl; left > 0; left -= vl, source += vl, target += vl * COLUMNS) {
      vl = __riscv_vsetvl_e32m2(left);
      __riscv_vsse32_v_i32m2(target, stride, __riscv_vle32_v_i32m2(source, vl), vl);
    }
  }
}

/* Gather by byte offsets with unordered indexed loads and scatter back with ordered indexed stores */
static void permute(void)
{
  for (size_t index = 0, vl; index < COUNT; index += vl) {
    vl = __riscv_vsetvl_e64m4(COUNT - index);
    vuint64m4_t offset = __riscv_vle64_v_u64m4(&offsets[index], vl);
    vint64m4_t v = __riscv_vluxei64_v_i64m4(table, offset, vl);
    __riscv_vse64_v_i64m4(&gathered[index], v, vl);
  }
  for (size_t index = 0, vl; index < COUNT; index += vl) {
    vl = __riscv_vsetvl_e64m4(COUNT - index);
    vuint64m4_t offset = __riscv_vle64_v_u64m4(&offsets[index], vl);
    vint64m4_t v = __riscv_vle64_v_i64m4(&gathered[index], vl);
    __riscv_vsoxei64_v_i64m4(scattered, offset, v, vl);
  }
}

/* Copy values whose key is below the limit, with masked loads and stores on single registers */
static void select_below(int32_t limit)
{
  for (size_t index = 0, vl; index < COUNT; index += vl) {
    vl = __riscv_vsetvl_e32m1(COUNT - index);
    vbool32_t below = __riscv_vmslt_vx_i32m1_b32(__riscv_vle32_v_i32m1(&keys[index], vl), limit, vl);
    vint32m1_t v = __riscv_vle32_v_i32m1_m(below, &values[index], vl);
    __riscv_vse32_v_i32m1_m(below, &selected[index], v, vl);
  }
}

/* Blend values and keys under a mask of 16-bit flags, on groups of two registers */
static void blend(void)
{
  for (size_t index = 0, vl; index < COUNT; index += vl) {
    vl = __riscv_vsetvl_e32m2(COUNT - index);
    vbool16_t set = __riscv_vmsgt_vx_i16m1_b16(__riscv_vle16_v_i16m1(&flags[index], vl), 0, vl);
    vint32m2_t fallback = __riscv_vle32_v_i32m2(&keys[index], vl);
    vint32m2_t v = __riscv_vle32_v_i32m2_mu(set, fallback, &values[index], vl);
    v = __riscv_vadd_vx_i32m2_mu(set, v, v, 0x100, vl);
    __riscv_vse32_v_i32m2(&blended[index], v, vl);
    __riscv_vse32_v_i32m2_m(set, &keys[index], v, vl);
  }
}

/* Weight every word by its position */
static uint64_t weigh(const void *data, size_t bytes)
{
  const uint32_t *words = data;
  uint64_t sum = 0;
  for (size_t index = 0; index < bytes / 4; index++)
    sum += (index + 1) * (uint64_t)words[index];
  return sum;
}

int main(void)
{
  uint64_t state = 0xa54ff53a5f1d36f1ULL;

  /* Fill the inputs and draw a permutation by Fisher-Yates */
  for (int row = 0; row < ROWS; row++)
    for (int column = 0; column < COLUMNS; column++)
      matrix[row][column] = (int32_t)grt_random(&state);
  int order[COUNT];
  for (int index = 0; index < COUNT; index++) {
    table[index] = (int64_t)grt_random(&state);
    keys[index] = (int32_t)(grt_random(&state) & 0x3ff);
    values[index] = index * 3 - 200;
    flags[index] = (int16_t)((index * 7) % 5 - 2);
    order[index] = index;
  }
  for (int index = COUNT - 1; index > 0; index--) {
    int other = grt_random(&state) % (index + 1);
    int swap = order[index];
    order[index] = order[other];
    order[other] = swap;
  }
  for (int index = 0; index < COUNT; index++)
    offsets[index] = order[index] * sizeof(int64_t);

  /* Repeat the idempotent passes to weigh the trace towards vector memory accesses */
  for (int round = 0; round < ROUNDS; round++) {
    transpose();
    permute();
  }
  select_below(0x180);
  blend();

  if (weigh(transposed, sizeof transposed) != EXPECTED_TRANSPOSED)
    return 1;
  if (weigh(restored, sizeof restored) != EXPECTED_MATRIX)
    return 2;
  if (weigh(gathered, sizeof gathered) != EXPECTED_GATHERED)
    return 3;
  if (weigh(scattered, sizeof scattered) != EXPECTED_TABLE)
    return 4;
  if (weigh(selected, sizeof selected) != EXPECTED_SELECTED)
    return 5;
  if (weigh(blended, sizeof blended) + weigh(keys, sizeof keys) != EXPECTED_BLENDED)
    return 6;
  return 0;
}
