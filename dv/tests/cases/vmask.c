/* Masked vector arithmetic */

#include <riscv_vector.h>
#include <stddef.h>
#include <stdint.h>
#include "grt_cases.h"

#define COUNT 200
#define ROUNDS 5
#define LIMIT 3000

/* Checksums and counts from grt_expected_vector.py */
#define EXPECTED_DATA 0x000025720056c091ULL
#define EXPECTED_NEGATIVES 480
#define EXPECTED_CLIPPED 3
#define EXPECTED_WEIGHTS 281038.0078125

static int32_t data[COUNT], bonus[COUNT];
static int16_t marks[COUNT];
static double weights[COUNT];

/* Clamp to the limit and round odd values towards zero, on single registers */
static void clamp(int32_t *x, size_t count, int32_t limit, long *negatives, long *first_clipped)
{
  for (size_t index = 0, vl; index < count; index += vl) {
    vl = __riscv_vsetvl_e32m1(count - index);
    vint32m1_t v = __riscv_vle32_v_i32m1(&x[index], vl);
    vbool32_t negative = __riscv_vmslt_vx_i32m1_b32(v, 0, vl);
    vbool32_t high = __riscv_vmsgt_vx_i32m1_b32(v, limit, vl);
    vbool32_t low = __riscv_vmslt_vx_i32m1_b32(v, -limit, vl);
    *negatives += __riscv_vcpop_m_b32(negative, vl);
    long first = __riscv_vfirst_m_b32(__riscv_vmor_mm_b32(high, low, vl), vl);
    if (first >= 0 && *first_clipped < 0)
      *first_clipped = index + first;

    v = __riscv_vmerge_vxm_i32m1(v, limit, high, vl);
    v = __riscv_vmerge_vxm_i32m1(v, -limit, low, vl);
    vbool32_t odd = __riscv_vmsne_vx_i32m1_b32(__riscv_vand_vx_i32m1(v, 1, vl), 0, vl);
    v = __riscv_vadd_vx_i32m1_mu(__riscv_vmand_mm_b32(odd, negative, vl), v, v, 1, vl);
    v = __riscv_vsub_vx_i32m1_mu(__riscv_vmandn_mm_b32(odd, negative, vl), v, v, 1, vl);
    __riscv_vse32_v_i32m1(&x[index], v, vl);
  }
}

/* Add the bonus where the mark is positive and subtract three times it where negative, on groups of two */
static void adjust(int32_t *x, const int32_t *b, const int16_t *mark, size_t count)
{
  for (size_t vl; count > 0; count -= vl, x += vl, b += vl, mark += vl) {
    vl = __riscv_vsetvl_e32m2(count);
    vint16m1_t m = __riscv_vle16_v_i16m1(mark, vl);
    vbool16_t up = __riscv_vmsgt_vx_i16m1_b16(m, 0, vl);
    vbool16_t down = __riscv_vmslt_vx_i16m1_b16(m, 0, vl);
    vint32m2_t v = __riscv_vle32_v_i32m2(x, vl);
    vint32m2_t vb = __riscv_vle32_v_i32m2(b, vl);
    v = __riscv_vadd_vv_i32m2_mu(up, v, v, vb, vl);
    v = __riscv_vmacc_vx_i32m2_mu(down, v, -3, vb, vl);
    __riscv_vse32_v_i32m2_m(__riscv_vmor_mm_b16(up, down, vl), x, v, vl);
  }
}

/* Halve weights under a positive mark and triple those under a negative one, on groups of four */
static void reweigh(double *w, const int16_t *mark, size_t count)
{
  for (size_t vl; count > 0; count -= vl, w += vl, mark += vl) {
    vl = __riscv_vsetvl_e64m4(count);
    vint16m1_t m = __riscv_vle16_v_i16m1(mark, vl);
    vbool16_t up = __riscv_vmsgt_vx_i16m1_b16(m, 0, vl);
    vbool16_t down = __riscv_vmslt_vx_i16m1_b16(m, 0, vl);
    vfloat64m4_t v = __riscv_vle64_v_f64m4(w, vl);
    v = __riscv_vfmul_vf_f64m4_mu(up, v, v, 0.5, vl);
    v = __riscv_vfmacc_vf_f64m4_mu(down, v, 2.0, v, vl);
    __riscv_vse64_v_f64m4(w, v, vl);
  }
}

/* Flip the sign of negative weights and subtract one from the others, on single registers */
static void fold(double *w, size_t count)
{
  for (size_t vl; count > 0; count -= vl, w += vl) {
    vl = __riscv_vsetvl_e64m1(count);
    vfloat64m1_t v = __riscv_vle64_v_f64m1(w, vl);
    vbool64_t negative = __riscv_vmflt_vf_f64m1_b64(v, 0.0, vl);
    v = __riscv_vfsgnjn_vv_f64m1_mu(negative, v, v, v, vl);
    v = __riscv_vfsub_vf_f64m1_mu(__riscv_vmnot_m_b64(negative, vl), v, v, 1.0, vl);
    __riscv_vse64_v_f64m1(w, v, vl);
  }
}

int main(void)
{
  uint64_t state = 0x510e527fade682d1ULL;

  /* Fill the inputs, weights on quarter steps */
  for (int index = 0; index < COUNT; index++) {
    uint64_t draw = grt_random(&state);
    data[index] = (int32_t)(draw & 0x3fff) - 0x2000;
    bonus[index] = (int32_t)(draw >> 20 & 0x7ff) - 0x400;
    marks[index] = (int16_t)(draw >> 40 & 3) - 1;
    weights[index] = (int32_t)(draw >> 50 & 0xff) * 0.25 - 24.0;
  }

  long negatives = 0;
  long first_clipped = -1;
  for (int round = 0; round < ROUNDS; round++) {
    clamp(data, COUNT, LIMIT - 200 * round, &negatives, &first_clipped);
    adjust(data, bonus, marks, COUNT);
    reweigh(weights, marks, COUNT);
    fold(weights, COUNT);
  }

  uint64_t sum = 0;
  for (int index = 0; index < COUNT; index++)
    sum += (index + 1) * (uint64_t)(uint32_t)data[index];
  double total = 0.0;
  for (int index = 0; index < COUNT; index++)
    total += weights[index];

  if (sum != EXPECTED_DATA)
    return 1;
  if (negatives != EXPECTED_NEGATIVES)
    return 2;
  if (first_clipped != EXPECTED_CLIPPED)
    return 3;
  if (total != EXPECTED_WEIGHTS)
    return 4;
  return 0;
}
