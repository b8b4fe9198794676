/* ============================================================================
 * link.ld : memory layout of the test programs
 * ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

/* ----------------------------------------------------------------------------
 * Layout
 * ------------------------------------------------------------------------- */
TEXT_BASE = 0x10000;
DATA_BASE = 0x20000;

SECTIONS
{
  . = TEXT_BASE;
  .text : { *(.text.start) *(.text .text.*) }

  . = DATA_BASE;
  .data : { *(.rodata .rodata.*) *(.data .data.*) *(.sdata .sdata.*) }
  .bss  : { *(.sbss .sbss.*) *(.bss .bss.*) *(COMMON) }

  /DISCARD/ : { *(.note .note.*) *(.comment) }
}
