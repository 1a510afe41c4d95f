# =============================================================================
# ahead_bound.S : streaming loads from unaligned bases behind linked work
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a5, result
        la_data t0, mask
        addi    a2, a1, 1
        addi    a3, a1, 2
        addi    a4, a1, 3
        li      a0, 128
        li      a6, 100
        li      a7, 64
        fmv.h.x f1, a7
        vsetvli x0, a0, e8, m1, ta, ma
        vlm.v   v0, (t0)

        # Byte loads from every base offset into the source of an older
        # multiply, so the write limit holds each load back
        .irp    base, a1, a2, a3, a4
        vsetvli x0, a0, e8, m8, ta, ma
        vmul.vv v16, v8, v24
        vle8.v  v8, (\base)
        vadd.vv v24, v8, v16
        .endr

        # The same with a tail, from vstart 5, and masked
        vsetvli x0, a6, e8, m8, ta, ma
        vmul.vv v16, v8, v24
        csrwi   vstart, 5
        vle8.v  v8, (a2)
        vmul.vv v16, v8, v24
        vle8.v  v8, (a4), v0.t
        vadd.vv v24, v8, v16

        # Whole-register load from an odd base behind a reader of its group
        vsetvli x0, a0, e8, m8, ta, ma
        vmul.vv v16, v8, v24
        vl8re8.v v8, (a3)
        vadd.vv v24, v8, v16

        # Halfword rows from a base two bytes off, between FP16 multiply-adds
        # that read the row before, as in the kernels
        li      t1, 64
        vsetvli x0, t1, e16, m4, ta, ma
        vle16.v v4, (a3)
        .rept   4
        vfmacc.vf v16, f1, v4
        vle16.v v8, (a3)
        vfmacc.vf v20, f1, v4
        vfmacc.vf v16, f1, v8
        vle16.v v4, (a3)
        vfmacc.vf v20, f1, v8
        .endr

        vs8r.v  v16, (a5)
        addi    t2, a5, 128
        vs8r.v  v24, (t2)
        ecall

        .data
        .align  4
mask:
        .word   0x6db5a3c9, 0xf0e1d2c3, 0x13579bdf, 0xfedcba98
source:
        .set    value, 0x3c5a7e91
        .rept   40
        .word   value
        .set    value, (value * 9 + 0x2d) & 0xffffffff
        .endr
result:
        .space  256
