# =============================================================================
# ahead_halt.S : byte loads from vstart 5 behind gathers, for random stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a5, result
        li      t1, 128
        li      s0, 40

        # The gather reads v8 until it ends, so the load into v8 may read ahead
        # but waits on its write limit, and a stop can halt it there
repeat:
        vsetvli x0, t1, e8, m8, ta, ma
        vrgather.vv v24, v8, v16
        csrwi   vstart, 5
        vle8.v  v8, (a1)
        vadd.vv v16, v16, v8
        addi    s0, s0, -1
        bnez    s0, repeat

        vs8r.v  v16, (a5)
        ecall

        .data
        .align  4
source:
        .set    value, 0x5f3a1c87
        .rept   32
        .word   value
        .set    value, (value * 11 + 0x61) & 0xffffffff
        .endr
result:
        .space  128
