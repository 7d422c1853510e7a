/* Linker script of the cases */

OUTPUT_ARCH(riscv)
ENTRY(_start)

/* Spike runs the cases with the same region (-m0x80000000:0x100000) */
MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : {
    *(.text.start)
    *(.text .text.*)
  } > ram

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data : ALIGN(64) {
    *(.tohost)
    *(.data .data.*)
  } > ram

  .sdata : ALIGN(8) {
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > ram

  __stack_top = ORIGIN(ram) + LENGTH(ram);
}
