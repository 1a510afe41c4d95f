# =============================================================================
# trap_younger.S : instructions behind a trap leave no trace
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, source
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v16, (a1)

        # Misaligned group traps, then the next instructions work in place
        vadd.vv v3, v4, v8
        vadd.vi v16, v16, 1
        vsub.vx v16, v16, a0
        vadd.vv v9, v4, v8
        vadd.vv v16, v16, v16
        vxor.vi v24, v24, 5
        vadd.vv v1, v4, v8
        vsll.vi v24, v24, 1
        vadd.vi v16, v16, 3
        ecall

        .data
        .align  4
source:
        .set    value, 0x00010203
        .rept   32
        .word   value
        .set    value, (value * 5 + 0x3131) & 0xffffffff
        .endr
