# =============================================================================
# stream.S : long unit-stride load stream with one-cycle grants
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        addi    a2, a1, 128
        addi    a3, a1, 256
        addi    a4, a1, 384
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v0, (a1)
        vle32.v v8, (a2)
        vle32.v v16, (a3)
        vle32.v v24, (a4)
        vadd.vv v0, v0, v8
        vadd.vv v16, v16, v24
        la_data a5, result
        vse32.v v0, (a5)
        addi    a5, a5, 128
        vse32.v v16, (a5)
        ecall

        .data
        .align  4
source:
        .set    value, 0x600df00d
        .rept   128
        .word   value
        .set    value, (value * 3 + 0x777) & 0xffffffff
        .endr
result:
        .space  256
