# =============================================================================
# reset_traffic.S : reset in mid-traffic, then a full rerun
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a2, result
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        TB_RESET
        li      s0, 6

loop:
        vle32.v v8, (a1)
        vadd.vv v16, v8, v24
        vse32.v v16, (a2)
        vsetvli t1, x0, e8, m8, ta, ma
        vsub.vv v24, v24, v16
        vsetvli t1, x0, e32, m8, ta, ma
        addi    a1, a1, 128
        addi    a2, a2, 128
        addi    s0, s0, -1
        bnez    s0, loop
        ecall

        .data
        .align  4
source:
        .set    value, 0x4b5a6978
        .rept   192
        .word   value
        .set    value, (value * 29 + 0x0b0c) & 0xffffffff
        .endr
result:
        .space  768
