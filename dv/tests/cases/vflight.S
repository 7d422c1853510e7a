# Long runs of independent vector operations over every vector register

	.equ ROUNDS, 120
	.equ WORDS, 16

	.text
	.globl main
main:
	# Fill the state with 16 draws of the xorshift generator
	li t6, 0x6a09e667bb67ae85
	la a5, state
	li t1, WORDS
1:	slli t0, t6, 13
	xor t6, t6, t0
	srli t0, t6, 7
	xor t6, t6, t0
	slli t0, t6, 17
	xor t6, t6, t0
	sd t6, 0(a5)
	addi a5, a5, 8
	addi t1, t1, -1
	bnez t1, 1b

	la a5, state
	li a0, ROUNDS
	li a2, 0x5bd1e995
	li a3, 0x9e3779b97f4a7c15
	li a4, 13

loop:
	# Load seven registers of two words each
	vsetivli zero, 2, e64, m1, ta, ma
	addi t0, a5, 16
	addi t1, a5, 32
	addi t2, a5, 48
	addi t3, a5, 64
	addi t4, a5, 80
	addi t5, a5, 96
	vle64.v v1, (a5)
	vle64.v v2, (t0)
	vle64.v v3, (t1)
	vle64.v v4, (t2)
	vle64.v v5, (t3)
	vle64.v v6, (t4)
	vle64.v v7, (t5)

	# Write v8 to v31 from v1 to v7 only, so that all 24 can issue at once
	vadd.vv v8, v1, v2
	vsub.vv v9, v2, v3
	vxor.vv v10, v3, v4
	vand.vv v11, v4, v5
	vor.vv v12, v5, v6
	vmul.vv v13, v6, v7
	vadd.vx v14, v7, a0
	vxor.vx v15, v1, a2
	vsll.vi v16, v2, 3
	vsrl.vi v17, v3, 5
	vmaxu.vv v18, v4, v1
	vminu.vv v19, v5, v2
	vrsub.vx v20, v6, a3
	vmulhu.vv v21, v7, v3
	vsra.vi v22, v1, 7
	vadd.vi v23, v2, -9
	vxor.vv v24, v3, v5
	vsub.vv v25, v4, v6
	vmul.vx v26, v5, a0
	vor.vx v27, v6, a2
	vand.vx v28, v7, a3
	vadd.vv v29, v1, v7
	vsrl.vx v30, v2, a4
	vmax.vv v31, v3, v6

	# Fold the 24 results back into v1 to v7
	vadd.vv v1, v8, v9
	vadd.vv v2, v10, v11
	vadd.vv v3, v12, v13
	vadd.vv v4, v14, v15
	vadd.vv v5, v16, v17
	vadd.vv v6, v18, v19
	vadd.vv v7, v20, v21
	vxor.vv v1, v1, v22
	vxor.vv v2, v2, v23
	vxor.vv v3, v3, v24
	vxor.vv v4, v4, v25
	vxor.vv v5, v5, v26
	vxor.vv v6, v6, v27
	vxor.vv v7, v7, v28
	vsub.vv v1, v1, v29
	vsub.vv v2, v2, v30
	vsub.vv v3, v3, v31
	vse64.v v1, (a5)
	vse64.v v2, (t0)
	vse64.v v3, (t1)
	vse64.v v4, (t2)
	vse64.v v5, (t3)
	vse64.v v6, (t4)
	vse64.v v7, (t5)

	# Six independent operations on groups of four, then their fold
	vsetivli zero, 8, e64, m4, ta, ma
	addi t0, a5, 64
	vle64.v v0, (a5)
	vle64.v v4, (t0)
	vadd.vv v8, v0, v4
	vxor.vv v12, v0, v4
	vmul.vv v16, v0, v4
	vsub.vx v20, v4, a0
	vsrl.vi v24, v0, 11
	vor.vx v28, v4, a2
	vxor.vv v8, v8, v12
	vadd.vv v16, v16, v20
	vsub.vv v24, v24, v28
	vadd.vv v0, v8, v16
	vxor.vv v4, v24, v0
	vse64.v v0, (a5)
	vse64.v v4, (t0)

	# Three independent operations on groups of eight, then their fold
	vsetivli zero, 16, e64, m8, ta, ma
	vle64.v v0, (a5)
	vadd.vx v8, v0, a3
	vxor.vx v16, v0, a0
	vmul.vx v24, v0, a2
	vxor.vv v8, v8, v16
	vadd.vv v0, v8, v24
	vse64.v v0, (a5)

	addi a0, a0, -1
	bnez a0, loop

	# Compare every state word, returning its position on a mismatch
	la a6, expected
	li a0, 1
	li a7, WORDS + 1
2:	ld t0, 0(a5)
	ld t1, 0(a6)
	bne t0, t1, 3f
	addi a5, a5, 8
	addi a6, a6, 8
	addi a0, a0, 1
	bne a0, a7, 2b
	li a0, 0
3:	ret

	# Final state, from grt_expected_vector.py
	.section .rodata
	.balign 8
expected:
	.dword 0xf2b3d4e78b4bd435
	.dword 0xf2ca8fc6e583bcd3
	.dword 0xd5d776ff6c271eab
	.dword 0x56b3c38e055e0b2f
	.dword 0x4379247898300620
	.dword 0xfab85db5b1520d2f
	.dword 0xb4e6f166c6c78f49
	.dword 0x29310d8040c51090
	.dword 0xa73986aa076c48ce
	.dword 0x476f8872505d1357
	.dword 0x7638d98606f71dcc
	.dword 0xe334b2bab2a81a15
	.dword 0xd6363b285fda9884
	.dword 0x6c0d2b3f6e8aa006
	.dword 0xb99c3dd1f03f08d7
	.dword 0x92bad705b95bc8cc

	.bss
	.balign 8
state:
	.space 8 * WORDS
