OUTPUT_ARCH(riscv)
ENTRY(_start)
SECTIONS
{
  . = 0x80000000;
  __text_start = .;
  .text : { *(.text.start) *(.text .text.*) }
  __text_end = .;
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  .data : { *(.rodata .rodata.* .srodata .srodata.* .data .data.* .sdata .sdata.*) }
  .bss : { *(.sbss .sbss.* .bss .bss.* COMMON) }
  /DISCARD/ : { *(.comment) *(.riscv.attributes) }
}
