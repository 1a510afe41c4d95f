# =============================================================================
# widen_overlap.S : widening and narrowing destinations overlapping sources
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, source
        la_data a2, result

        li      a0, 16
        vsetvli t0, a0, e16, m2, ta, ma
        vle16.v v10, (a1)
        addi    t1, a1, 32
        vle16.v v12, (t1)

        # Source in the highest-numbered part of the destination
        vwadd.vv v8, v10, v12
        vs4r.v  v8, (a2)
        addi    a2, a2, 64
        vwsubu.vv v16, v18, v12
        vs4r.v  v16, (a2)
        addi    a2, a2, 64

        # Wide source equal to the destination
        vwadd.wv v8, v8, v12
        vs4r.v  v8, (a2)
        addi    a2, a2, 64

        # LMUL 1 at SEW 8
        li      a0, 16
        vsetvli t0, a0, e8, m1, ta, ma
        vwaddu.vx v4, v5, a0
        vs2r.v  v4, (a2)
        addi    a2, a2, 32

        # Narrowing into the lowest-numbered part of the source
        vsetvli t0, a0, e16, m2, ta, ma
        vnsrl.wi v8, v8, 3
        vs2r.v  v8, (a2)
        addi    a2, a2, 32

        # Source in the lowest part of a widening destination is reserved
        vwadd.vv v20, v20, v12
        vs4r.v  v20, (a2)
        addi    a2, a2, 64
        ecall

        .data
        .align  4
source:
        .set    value, 0x7ff1800f
        .rept   32
        .word   value
        .set    value, (value * 7 + 0x2468) & 0xffffffff
        .endr
result:
        .space  512
