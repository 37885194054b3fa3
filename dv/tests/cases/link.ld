OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : { *(.text.init) *(.text .text.*) } > ram
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > ram
  .data : ALIGN(8) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram
  .bss : ALIGN(8) { *(.sbss .sbss.* .bss .bss.* COMMON) } > ram
  .tohost : ALIGN(64) { *(.tohost) } > ram
  __stack_top = ORIGIN(ram) + LENGTH(ram);
}
