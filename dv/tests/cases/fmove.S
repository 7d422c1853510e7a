# Chains of fmv.d

	.equ ITERATIONS, 800

	.text
	.globl main
main:
	# Load the starting values and the step of 1.0
	li t0, 1
	fcvt.d.l fa1, t0
	fcvt.d.l ft0, zero
	fcvt.d.l ft8, zero
	fcvt.d.l ft11, zero
	fcvt.d.l ft9, zero
	li a0, ITERATIONS

loop:
	# Count up and copy the count along a chain
	fadd.d ft0, ft0, fa1
	fmv.d ft1, ft0
	fmv.d ft2, ft1
	fmv.d ft3, ft2
	fadd.d ft4, ft3, ft2

	# Copy twice the count, negate it and add both back
	fmv.d ft5, ft4
	fmv.d ft6, ft5
	fneg.d ft7, ft6
	fadd.d ft8, ft8, ft6
	fsub.d ft11, ft11, ft7

	# Move the sum out and back, and move a register onto itself
	fmv.d ft10, ft8
	fmv.d ft8, ft10
	fmv.d ft9, ft9
	fabs.d ft9, ft7

	addi a0, a0, -1
	bnez a0, loop

	# Check the count, both sums and the last magnitude
	li a0, 1
	li t0, ITERATIONS
	fcvt.d.l fa2, t0
	feq.d t1, ft0, fa2
	beqz t1, done
	li a0, 2
	li t0, ITERATIONS * (ITERATIONS + 1)
	fcvt.d.l fa3, t0
	feq.d t1, ft8, fa3
	beqz t1, done
	li a0, 3
	feq.d t1, ft11, fa3
	beqz t1, done
	li a0, 4
	fadd.d fa2, fa2, fa2
	feq.d t1, ft9, fa2
	beqz t1, done
	li a0, 0
done:
	ret
