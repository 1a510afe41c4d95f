# =============================================================================
# sew_chain.S : SEW changes between chained producers and consumers
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a2, result

        # e32 producer, e16 consumer in place, e8 consumer of that
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v8, (a1)
        vsetvli t1, x0, e16, m8, ta, ma
        vadd.vv v8, v8, v16
        vsetvli t1, x0, e8, m8, ta, ma
        vxor.vv v16, v8, v24
        vsetvli t0, a0, e32, m8, ta, ma
        vse32.v v8, (a2)
        addi    a2, a2, 128
        vse32.v v16, (a2)
        addi    a2, a2, 128

        # e8 producer, e32 consumer, e16 shift of the sum
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vle8.v  v24, (a1)
        vsetvli t1, x0, e32, m8, ta, ma
        vsub.vv v24, v24, v8
        vsetvli t1, x0, e16, m8, ta, ma
        vsra.vi v16, v24, 3
        vsetvli t1, x0, e8, m8, ta, ma
        vse8.v  v24, (a2)
        addi    a2, a2, 128
        vse8.v  v16, (a2)
        addi    a2, a2, 128

        # Shorter vl at the narrower SEW leaves a tail in the shared group
        li      a0, 20
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v0, (a1)
        li      a0, 50
        vsetvli t0, a0, e16, m8, ta, ma
        vadd.vi v0, v0, 7
        vsetvli t0, x0, e32, m8, ta, ma
        vse32.v v0, (a2)
        ecall

        .data
        .align  4
source:
        .set    value, 0x8badf00d
        .rept   32
        .word   value
        .set    value, (value * 5 + 0x3579) & 0xffffffff
        .endr
result:
        .space  640
