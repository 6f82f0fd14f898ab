OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.init) *(.text .text.*) }
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  . = ALIGN(64);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  . = ALIGN(64);
  .data : { *(.data .data.* .sdata .sdata.*) }
  . = ALIGN(64);
  .bss : { *(.sbss .sbss.* .bss .bss.* COMMON) }
  . = ALIGN(64);
  _end = .;
}
