/* ============================================================================
 * chv_spike.ld : program image placement for the reference simulator
 * ============================================================================ */

/* The simulator keeps its debug module and boot ROM below 0x2000, so the code
 * area runs from 0x80000000 and the data and dump areas stay in place. */

ENTRY(_start)

SECTIONS
{
  .code 0x80000000 : { *(.code) }
  .boot 0x80008000 : { *(.boot) }
  .data 0x00008000 : { *(.data) }
}
