# =============================================================================
# mem_order.S : scalar accesses after vector accesses to the same words
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a2, buffer
        li      a0, 16
        vsetvli t0, a0, e32, m4, ta, ma
        li      s0, 8

loop:
        # Scalar loads behind a vector store
        vle32.v v4, (a1)
        vadd.vx v4, v4, s0
        vse32.v v4, (a2)
        lw      t1, 0(a2)
        lw      t2, 60(a2)
        lbu     t3, 33(a2)

        # Scalar stores behind a vector load
        vle32.v v8, (a2)
        sw      t2, 0(a2)
        sw      t1, 60(a2)
        sb      t3, 32(a2)
        addi    t6, a2, 64
        vse32.v v8, (t6)
        vle32.v v12, (a2)
        sh      t1, 62(a2)
        addi    t6, a2, 128
        vse32.v v12, (t6)
        lw      t4, 128(a2)
        lw      t5, 188(a2)
        add     t4, t4, t5
        sw      t4, 4(a2)

        addi    a1, a1, 64
        addi    a2, a2, 192
        addi    s0, s0, -1
        bnez    s0, loop
        ecall

        .data
        .align  4
source:
        .set    value, 0x2f3e4d5c
        .rept   128
        .word   value
        .set    value, (value * 13 + 0x0a0b) & 0xffffffff
        .endr
buffer:
        .space  1600
