/* Strip-mined vector loops */

#include <riscv_vector.h>
#include <stddef.h>
#include <stdint.h>
#include "grt_cases.h"

#define COUNT 240
#define ROUNDS 16

/* Checksums of ys, zs and the double sums, from grt_expected_vector.py */
#define EXPECTED_YS 0xff0b9393025e95a3ULL
#define EXPECTED_ZS 0xe6695cc9c5e9cd1dULL
#define EXPECTED_DY 117.5
#define EXPECTED_DZ 9599.25

static int32_t xs[COUNT], ys[COUNT], zs[COUNT];
static double dx[COUNT], dy[COUNT], dz[COUNT];

/* Compute y = a * x + y on groups of two registers */
static void saxpy(int32_t *y, const int32_t *x, int32_t a, size_t count)
{
  for (size_t vl; count > 0; count -= vl, x += vl, y += vl) {
    vl = __riscv_vsetvl_e32m2(count);
    vint32m2_t vx = __riscv_vle32_v_i32m2(x, vl);
    vint32m2_t vy = __riscv_vle32_v_i32m2(y, vl);
    __riscv_vse32_v_i32m2(y, __riscv_vmacc_vx_i32m2(vy, a, vx, vl), vl);
  }
}

/* Compute y = a * x + y in double precision on groups of four registers */
static void daxpy(double *y, const double *x, double a, size_t count)
{
  for (size_t vl; count > 0; count -= vl, x += vl, y += vl) {
    vl = __riscv_vsetvl_e64m4(count);
    vfloat64m4_t vx = __riscv_vle64_v_f64m4(x, vl);
    vfloat64m4_t vy = __riscv_vle64_v_f64m4(y, vl);
    __riscv_vse64_v_f64m4(y, __riscv_vfmacc_vf_f64m4(vy, a, vx, vl), vl);
  }
}

/* Compute z = (min((x << shift) + b, limit) ^ flip) * scale - x with vector-scalar forms */
static void shape(int32_t *z, const int32_t *x, int32_t shift, int32_t b, int32_t limit, int32_t flip,
                  int32_t scale, size_t count)
{
  for (size_t vl; count > 0; count -= vl, x += vl, z += vl) {
    vl = __riscv_vsetvl_e32m2(count);
    vint32m2_t vx = __riscv_vle32_v_i32m2(x, vl);
    vint32m2_t value = __riscv_vsll_vx_i32m2(vx, shift, vl);
    value = __riscv_vadd_vx_i32m2(value, b, vl);
    value = __riscv_vmin_vx_i32m2(value, limit, vl);
    value = __riscv_vxor_vx_i32m2(value, flip, vl);
    value = __riscv_vmul_vx_i32m2(value, scale, vl);
    __riscv_vse32_v_i32m2(z, __riscv_vsub_vv_i32m2(value, vx, vl), vl);
  }
}

/* Compute z = max(x * s + t, floor) - y in double precision */
static void dshape(double *z, const double *x, const double *y, double s, double t, double floor,
                   size_t count)
{
  for (size_t vl; count > 0; count -= vl, x += vl, y += vl, z += vl) {
    vl = __riscv_vsetvl_e64m4(count);
    vfloat64m4_t value = __riscv_vfmul_vf_f64m4(__riscv_vle64_v_f64m4(x, vl), s, vl);
    value = __riscv_vfadd_vf_f64m4(value, t, vl);
    value = __riscv_vfmax_vf_f64m4(value, floor, vl);
    __riscv_vse64_v_f64m4(z, __riscv_vfsub_vv_f64m4(value, __riscv_vle64_v_f64m4(y, vl), vl), vl);
  }
}

/* Reduce a word array to its sum (low half) and its XOR (high half) in one register each */
static uint64_t checksum(const int32_t *x, size_t count)
{
  vint32m1_t sum = __riscv_vmv_s_x_i32m1(0, 1);
  vint32m1_t parity = __riscv_vmv_s_x_i32m1(0, 1);
  for (size_t vl; count > 0; count -= vl, x += vl) {
    vl = __riscv_vsetvl_e32m1(count);
    vint32m1_t vx = __riscv_vle32_v_i32m1(x, vl);
    sum = __riscv_vredsum_vs_i32m1_i32m1(vx, sum, vl);
    parity = __riscv_vredxor_vs_i32m1_i32m1(vx, parity, vl);
  }
  uint32_t low = (uint32_t)__riscv_vmv_x_s_i32m1_i32(sum);
  uint32_t high = (uint32_t)__riscv_vmv_x_s_i32m1_i32(parity);
  return (uint64_t)high << 32 | low;
}

/* Sum a double array in order */
static double total(const double *x, size_t count)
{
  vfloat64m1_t sum = __riscv_vfmv_s_f_f64m1(0.0, 1);
  for (size_t vl; count > 0; count -= vl, x += vl) {
    vl = __riscv_vsetvl_e64m1(count);
    sum = __riscv_vfredosum_vs_f64m1_f64m1(__riscv_vle64_v_f64m1(x, vl), sum, vl);
  }
  return __riscv_vfmv_f_s_f64m1_f64(sum);
}

int main(void)
{
  uint64_t state = 0x3c6ef372fe94f82bULL;

  /* Fill the inputs with small values, doubles on quarter steps */
  for (int index = 0; index < COUNT; index++) {
    xs[index] = (int32_t)(grt_random(&state) & 0xffff) - 0x8000;
    ys[index] = (int32_t)(grt_random(&state) & 0xff);
    dx[index] = (index % 17) * 0.25 - 2.0;
    dy[index] = (index % 7) * 0.5;
  }

  for (int round = 0; round < ROUNDS; round++) {
    saxpy(ys, xs, 3 + 2 * round, COUNT);
    daxpy(dy, dx, 0.5 * round + 0.25, COUNT);
  }
  shape(zs, ys, 3, -1000, 0x40000, 0x5a5a, 7, COUNT);
  dshape(dz, dy, dx, 1.5, -4.0, -20.0, COUNT);

  if (checksum(ys, COUNT) != EXPECTED_YS)
    return 1;
  if (checksum(zs, COUNT) != EXPECTED_ZS)
    return 2;
  if (total(dy, COUNT) != EXPECTED_DY)
    return 3;
  if (total(dz, COUNT) != EXPECTED_DZ)
    return 4;
  return 0;
}
