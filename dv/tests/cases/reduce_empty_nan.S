# =============================================================================
# reduce_empty_nan.S : FP16 reductions over masked-off elements with NaN vs1
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, scalars
        la_data a5, result

        # Scalars in vs1[0]
        vsetivli x0, 8, e16, m1, ta, ma
        vle16.v v4, (a1)
        addi    t1, a1, 2
        vle16.v v5, (t1)
        addi    t1, a1, 4
        vle16.v v6, (t1)
        addi    t1, a1, 6
        vle16.v v7, (t1)
        addi    t1, a1, 8
        vle16.v v3, (t1)

        # Every element masked off
        vsetivli x0, 4, e32, m1, ta, ma
        vmv.v.i v0, 0

        # Sums at LMUL 8 write vs1[0] as it is, with no flag
        li      a0, 17
        vsetvli t0, a0, e16, m8, ta, ma
        csrwi   fflags, 0
        vfredusum.vs v27, v8, v4, v0.t
        vfredosum.vs v26, v8, v5, v0.t
        vfredusum.vs v25, v16, v6, v0.t
        vfredosum.vs v24, v16, v3, v0.t
        csrr    a0, fflags
        sw      a0, 0(a5)

        # Min and max still apply to vs1[0]
        csrwi   fflags, 0
        vfredmin.vs v28, v8, v5, v0.t
        vfredmax.vs v29, v16, v4, v0.t
        csrr    a0, fflags
        sw      a0, 4(a5)

        # The same at LMUL 1 and 2
        li      a0, 5
        vsetvli t0, a0, e16, m1, ta, ma
        csrwi   fflags, 0
        vfredusum.vs v30, v9, v5, v0.t
        vfredosum.vs v31, v10, v4, v0.t
        li      a0, 11
        vsetvli t0, a0, e16, m2, ta, ma
        vfredmax.vs v23, v12, v6, v0.t
        vfredmin.vs v22, v14, v7, v0.t
        csrr    a0, fflags
        sw      a0, 8(a5)

        # Two active elements add a NaN vs1[0] and give the canonical NaN
        vsetivli x0, 1, e32, m1, tu, mu
        li      t1, 0x00010004
        vmv.s.x v0, t1
        li      a0, 17
        vsetvli t0, a0, e16, m8, ta, ma
        csrwi   fflags, 0
        vfredusum.vs v21, v8, v4, v0.t
        vfredosum.vs v20, v16, v5, v0.t
        csrr    a0, fflags
        sw      a0, 12(a5)

        # vl 0 leaves the destination alone
        li      a0, 0
        vsetvli t0, a0, e16, m8, ta, ma
        vfredusum.vs v19, v8, v4, v0.t
        vfredosum.vs v18, v8, v5

        # A mask compare over the low bits of an empty sum, then a whole-register
        # store from an odd base, as in the program that first showed the case
        vsetivli x0, 4, e32, m1, ta, ma
        li      t1, 0x40000000
        vmsgtu.vx v27, v11, t1
        addi    t2, a5, 19
        vs8r.v  v24, (t2)
        ecall

        .data
        .align  4
scalars:
        .half   0xfffc, 0x7c01, 0xfe00, 0x7e00, 0x3c00, 0xbc00, 0x0000, 0x8000
        .half   0x7c00, 0xfc00, 0x0001, 0x7bff, 0x3555, 0xc000, 0x4000, 0x3800
result:
        .space  16 + 128 + 16
