# Moves between vector and scalar registers, reductions and multiply-accumulate

	.equ SAMPLES, 300
	.equ RESULTS, 9

	.text
	.globl main
main:
	# Seed the sample generator and clear the scalar totals
	li t6, 0x1f83d9abfb41bd6b
	li a2, 0
	fmv.d.x fa0, zero
	la a1, constants
	fld fa1, 0(a1)
	fld fa2, 8(a1)

	# Integer window, lane accumulators, zero and running maximum on four words
	vsetivli zero, 4, e32, m1, tu, ma
	vmv.v.i v2, 0
	vmv.v.i v8, 0
	vmv.v.i v11, 0
	vmv.v.i v13, 0
	vmv.v.i v14, 0
	li t0, -0x80000000
	vmv.v.x v12, t0
	la a3, coefficients
	vle32.v v9, (a3)

	# FP window, lane accumulators and running extremes on two doubles
	vsetivli zero, 2, e64, m1, ta, ma
	vmv.v.i v4, 0
	vmv.v.i v5, 0
	vmv.v.i v15, 0
	vmv.v.i v16, 0
	li a0, SAMPLES

loop:
	# Draw the next sample, a signed 16-bit value
	slli t0, t6, 13
	xor t6, t6, t0
	srli t0, t6, 7
	xor t6, t6, t0
	slli t0, t6, 17
	xor t6, t6, t0
	slli t1, t6, 48
	srai t1, t1, 48

	# Slide the sample into the integer window and accumulate it per lane
	vsetivli zero, 4, e32, m1, tu, ma
	vslide1down.vx v2, v2, t1
	vmacc.vv v8, v9, v2

	# Sum the window through a scalar and put the sum back into element 0 of v13
	vredsum.vs v10, v2, v11
	vmv.x.s t2, v10
	add a2, a2, t2
	vredmax.vs v12, v2, v12
	vmv.s.x v13, t2
	vadd.vv v14, v14, v13
	vxor.vv v14, v14, v2

	# Slide a quarter of the sample into the FP window
	fcvt.d.l ft0, t1
	fmul.d ft0, ft0, fa1
	vsetivli zero, 2, e64, m1, ta, ma
	vfslide1down.vf v4, v4, ft0
	vfmacc.vf v5, fa2, v4

	# Sum the sample and the window in order through element 0 of v6
	vfmv.s.f v6, ft0
	vfredosum.vs v7, v4, v6
	vfmv.f.s ft2, v7
	fadd.d fa0, fa0, ft2
	vfredmax.vs v15, v4, v15
	vfredmin.vs v16, v4, v16

	addi a0, a0, -1
	bnez a0, loop

	# Collect the integer results
	la a4, results
	sd a2, 0(a4)
	vsetivli zero, 4, e32, m1, ta, ma
	vmv.x.s t0, v12
	sd t0, 8(a4)
	vredxor.vs v17, v14, v11
	vmv.x.s t0, v17
	sd t0, 16(a4)
	vredsum.vs v18, v8, v11
	vmv.x.s t0, v18
	sd t0, 24(a4)
	vslidedown.vi v19, v8, 1
	vmv.x.s t0, v19
	sd t0, 32(a4)

	# Collect the FP results as bit patterns
	fsd fa0, 40(a4)
	vsetivli zero, 2, e64, m1, ta, ma
	vfmv.f.s ft0, v15
	fsd ft0, 48(a4)
	vfmv.f.s ft0, v16
	fsd ft0, 56(a4)
	fmv.d.x ft1, zero
	vfmv.s.f v20, ft1
	vfredosum.vs v21, v5, v20
	vfmv.f.s ft0, v21
	fsd ft0, 64(a4)

	# Compare every result, returning its position on a mismatch
	la a5, expected
	li a0, 1
	li a6, RESULTS + 1
1:	ld t0, 0(a4)
	ld t1, 0(a5)
	bne t0, t1, 2f
	addi a4, a4, 8
	addi a5, a5, 8
	addi a0, a0, 1
	bne a0, a6, 1b
	li a0, 0
2:	ret

	.section .rodata
	.balign 8
constants:
	.double 0.25
	.double 0.75
coefficients:
	.word 3, -1, 4, 2

	# Window sums, maximum, lane XOR, lane sum, lane 1, FP total, maximum, minimum and
	# lane sum, from grt_expected_vector.py
	.balign 8
expected:
	.dword 0xffffffffffde7b53
	.dword 0x0000000000007ff7
	.dword 0xfffffffffff2e760
	.dword 0xffffffffffbd91ea
	.dword 0x000000000008807d
	.dword 0xc118915000000000
	.dword 0x40bffdc000000000
	.dword 0xc0bfd94000000000
	.dword 0xc108825180000000

	.bss
	.balign 8
results:
	.space 8 * RESULTS
