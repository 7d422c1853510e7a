# Start-up code of the cases

	.section .text.start, "ax", @progbits
	.globl _start
_start:
	# Set the global and stack pointers
	.option push
	.option norelax
	la gp, __global_pointer$
	.option pop
	la sp, __stack_top

	# Clear the bss
	la t0, __bss_start
	la t1, __bss_end
1:	bgeu t0, t1, 2f
	sd zero, 0(t0)
	addi t0, t0, 8
	j 1b

	# Enable the FPU through mstatus.FS and clear fcsr
2:	li t0, 0x2000
	csrs mstatus, t0
	fscsr zero

#ifdef __riscv_vector
	# Enable the vector unit through mstatus.VS in vector builds only
	li t0, 0x200
	csrs mstatus, t0
#endif

	# Run the case
	call main

	# Report the exit code through tohost and wait for Spike to stop
	slli a0, a0, 1
	ori a0, a0, 1
	la t0, tohost
	sd a0, 0(t0)
3:	wfi
	j 3b

	# Spike's HTIF finds these two by name
	.section .tohost, "aw", @progbits
	.balign 64
	.globl tohost
tohost:
	.dword 0
	.balign 64
	.globl fromhost
fromhost:
	.dword 0
