/* ============================================================================
 * link.ld : memory layout of the top-level test programs
 * ============================================================================ */

OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  code (rx) : ORIGIN = 0x00000000, LENGTH = 0x8000
  data (rw) : ORIGIN = 0x00008000, LENGTH = 0x6000
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > code

  .data : {
    *(.rodata .rodata.*)
    *(.data .data.*)
    *(.sdata .sdata.*)
    *(.bss .bss.* .sbss .sbss.*)
  } > data

  /DISCARD/ : { *(.riscv.attributes) *(.comment) }
}
