# =============================================================================
# resolve_removed.S : resolves for instructions that a trap removes
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, source
        la_data a5, result
        li      s0, 6

        # Each pass runs an illegal instruction with younger ones behind it
repeat:
        li      a0, 16
        vsetvli t0, a0, e32, m2, ta, ma
        vle32.v v2, (a1)
        vadd.vv v3, v4, v8
        vsetvli t1, a0, e8, m1, ta, ma
        vadd.vi v16, v16, 1
        csrwi   vxrm, 2
        vsub.vv v17, v17, v18
        vsetvli t2, a0, e16, m4, ta, ma
        vle32.v v20, (a1)
        vse32.v v16, (a5)
        addi    a5, a5, 16
        addi    s0, s0, -1
        bnez    s0, repeat

        csrr    a0, vxrm
        csrr    a2, vl
        vs1r.v  v2, (a5)
        ecall

        .data
        .align  4
source:
        .set    value, 0x2468ace1
        .rept   32
        .word   value
        .set    value, (value * 13 + 0x3141) & 0xffffffff
        .endr
result:
        .space  128
