OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x10000;
  .text : { *(.text.init) *(.text .text.*) }
  . = ALIGN(8);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  . = ALIGN(8);
  .data : { *(.data .data.* .sdata .sdata.*) }
  . = ALIGN(8);
  .bss : { *(.sbss .sbss.* .bss .bss.* COMMON) }
  _end = .;
  /DISCARD/ : { *(.comment) *(.note*) *(.eh_frame*) }
}
