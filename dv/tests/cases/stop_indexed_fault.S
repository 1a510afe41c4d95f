# =============================================================================
# stop_indexed_fault.S : stops at indexed accesses that fail a check
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The testbench denies 0xa040-0xa07f
#define AREA      0xa000

# The older instruction of each block is a committed indexed access, and the
# candidate an indexed access with an element that fails its check.

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, source
        la_data a2, buffer
        li      a3, AREA + 0x20
        li      a4, AREA + 0x08
        fixed_registers

        # Word offsets, last element first, in v8-v15 (32-bit) and v20-v21 (8-bit)
        li      t3, 31
        vsetvli t0, x0, e32, m8, ta, mu
        vid.v   v8
        vrsub.vx v8, v8, t3
        vsll.vi v8, v8, 2
        reverse_offsets 8, 2

        # Element 8, and at e32 element 2, fails its check
        stop_sweep 8, "vsuxei32.v v4, (a2), v8", "vluxei32.v v6, (a3), v8"
        stop_sweep 32, "vluxei8.v v4, (a1), v20", "vsuxei8.v v6, (a4), v20"

        ecall

        .data
        .align  4
source:
        .set    fill, 0x3c91e0a5
        .rept   32
        .word   fill
        .set    fill, (fill * 1103515245 + 12345) & 0xffffffff
        .endr
buffer:
        .space  128
