# Register moves through mv and c.mv

	.equ ITERATIONS, 1000

	.text
	.globl main
main:
	# Load the starting values
	li t0, 0
	li t1, 1
	li a1, 0x11
	li a2, 0x22
	li a3, 0x33
	li a4, 0x44
	li a5, 0x55
	li a7, 0
	li a0, ITERATIONS

loop:
	# Step a Fibonacci pair through two compressed moves
	add t2, t0, t1
	c.mv t0, t1
	c.mv t1, t2

	# Rotate a1 to a5 through a6 with full-size moves
	.option push
	.option norvc
	mv a6, a1
	mv a1, a2
	mv a2, a3
	mv a3, a4
	mv a4, a5
	mv a5, a6
	.option pop
	xor a5, a5, t2

	# Chain three moves and consume the last
	c.mv t3, t2
	c.mv t4, t3
	c.mv t5, t4
	add a7, a7, t5

	# Zero, self and x0 destination forms, which are moves that cannot be eliminated
	c.li t6, 0
	c.mv a7, a7
	.option push
	.option norvc
	addi zero, t5, 0
	.option pop
	add t6, t6, a1
	xor a7, a7, t6

	addi a0, a0, -1
	bnez a0, loop

	# Compare every live register with its reference value
	la a6, expected
	li a0, 1
	ld t2, 0(a6)
	bne t1, t2, done
	li a0, 2
	ld t2, 8(a6)
	bne a1, t2, done
	li a0, 3
	ld t2, 16(a6)
	bne a2, t2, done
	li a0, 4
	ld t2, 24(a6)
	bne a3, t2, done
	li a0, 5
	ld t2, 32(a6)
	bne a4, t2, done
	li a0, 6
	ld t2, 40(a6)
	bne a5, t2, done
	li a0, 7
	ld t2, 48(a6)
	bne a7, t2, done
	li a0, 0
done:
	ret

	# Final t1, a1 to a5 and a7, from grt_expected.py
	.section .rodata
	.balign 8
expected:
	.dword 0x7e0118524e9560ed
	.dword 0x7f0b821ccc66bfa1
	.dword 0x4f0b80b631f4620d
	.dword 0x5761c51d7e76c0ee
	.dword 0x4fa7771b3ab57042
	.dword 0xe0fff293a25354ac
	.dword 0xbfeb11975d7bbd7a
