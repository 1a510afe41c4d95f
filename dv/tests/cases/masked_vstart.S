# =============================================================================
# masked_vstart.S : masked tail-agnostic execution from a nonzero vstart
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, mask
        la_data a2, source
        la_data a5, result

        li      a0, 12
        vsetvli t0, a0, e32, m4, ta, ma
        vlm.v   v0, (a1)
        vle32.v v4, (a2)
        addi    t1, a2, 64
        vle32.v v8, (t1)
        vl4re32.v v12, (t1)
        csrwi   vstart, 3
        vadd.vv v12, v4, v8, v0.t
        vs4r.v  v12, (a5)
        addi    a5, a5, 64

        # SEW 8 with a scalar operand
        li      a0, 13
        vsetvli t0, a0, e8, m1, ta, ma
        csrwi   vstart, 5
        vsub.vx v13, v14, a0, v0.t
        vs1r.v  v13, (a5)
        addi    a5, a5, 16

        # Mask destination keeps its tail
        li      a0, 10
        vsetvli t0, a0, e16, m2, ta, ma
        csrwi   vstart, 2
        vmseq.vv v1, v4, v8, v0.t
        vs1r.v  v1, (a5)
        addi    a5, a5, 16

        # vstart at vl writes nothing
        csrwi   vstart, 10
        vadd.vi v2, v4, 1, v0.t
        vs2r.v  v2, (a5)
        addi    a5, a5, 32

        # Saturating add at vstart sets vxsat from active elements only
        li      a0, 16
        vsetvli t0, a0, e8, m1, ta, ma
        csrwi   vstart, 4
        vsaddu.vv v3, v14, v14, v0.t
        csrr    t2, vxsat
        vs1r.v  v3, (a5)
        ecall

        .data
        .align  4
mask:
        .word   0xa5c36e9d, 0x0f0f1234
source:
        .set    value, 0xc0de1234
        .rept   32
        .word   value
        .set    value, (value * 9 + 0x1357) & 0xffffffff
        .endr
result:
        .space  256
