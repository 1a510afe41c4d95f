# =============================================================================
# stop_masked.S : masked tail-agnostic work resumed after stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, mask
        la_data a5, result
        li      a3, 0x5a

        # Masked LMUL-8 work with a tail, stopped at several depths
        li      a0, 120
        vsetvli t0, a0, e8, m8, ta, ma
        vlm.v   v0, (a1)
        TB_STOP(4)
        vadd.vv v8, v16, v24, v0.t
        TB_STOP(9)
        vsub.vx v16, v8, a3, v0.t
        TB_STOP(15)
        vand.vi v24, v8, 5, v0.t
        TB_STOP(22)
        vmaxu.vv v8, v16, v24, v0.t

        # Nonzero vstart before the stop as well
        li      a0, 50
        vsetvli t0, a0, e16, m8, ta, ma
        csrwi   vstart, 7
        TB_STOP(6)
        vsaddu.vv v16, v24, v8, v0.t
        vsetvli t0, a0, e16, m4, ta, ma
        TB_STOP(3)
        vnsrl.wi v4, v16, 3, v0.t

        # Widening, stopped twice
        li      a0, 30
        vsetvli t0, a0, e16, m2, ta, ma
        TB_STOP(5)
        vwaddu.vv v24, v8, v10, v0.t
        TB_STOP(2)
        vwsub.wv v24, v24, v12, v0.t

        vs8r.v  v8, (a5)
        addi    a5, a5, 128
        vs8r.v  v16, (a5)
        addi    a5, a5, 128
        vs8r.v  v24, (a5)
        addi    a5, a5, 128
        vs4r.v  v4, (a5)
        ecall

        .data
        .align  4
mask:
        .word   0x6db5a3c9, 0xf0e1d2c3, 0x13579bdf, 0xfedcba98
result:
        .space  448
