/* =============================================================================
 * link.ld : memory map of the trace programs
 * ============================================================================= */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text   : { *(.text.start) *(.text .text.*) }
  . = ALIGN(4096);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data   : { *(.data .data.* .sdata .sdata.*) }
  .bss    : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  __stack_top = 0x80400000;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note.*) *(.eh_frame*) }
}
