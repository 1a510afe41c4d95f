# =============================================================================
# reduce_empty_nan.S : FP16 reductions over masked-off elements with NaN vs1
# =============================================================================

#include "chv_test.h"

#define MINMAX_COUNT 12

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

        # Min and max copy vs1[0] as well, the signaling NaN without NV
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

        # Min and max at e16, m2 for every vl from 1 to 16 and every scalar of
        # the table, with no active element
        la_data a2, minmax_scalars
        la_data a4, minmax_results
        vsetivli x0, 4, e32, m1, ta, ma
        vmv.v.i v0, 0
        li      a3, 1
1:      vsetvli t0, a3, e16, m2, ta, ma
        jal     minmax_pass
        addi    a3, a3, 1
        li      t1, 17
        blt     a3, t1, 1b

        # One active element, the first and then the last, takes part as usual
        li      a3, 16
        vsetvli t0, a3, e16, m2, ta, ma
        li      t1, 0x0001
        vmv.s.x v0, t1
        jal     minmax_pass
        li      t1, 0x8000
        vmv.s.x v0, t1
        jal     minmax_pass
        ecall

# Each scalar of the table goes to vs1[0] through vfmv.s.f, and the results of
# vfredmin and vfredmax come back through vfmv.f.s with the flags of each
minmax_pass:
        li      s0, 0
2:      slli    t1, s0, 1
        add     t1, t1, a2
        lh      t1, 0(t1)
        fmv.h.x ft0, t1
        vfmv.s.f v2, ft0
        csrwi   fflags, 0
        vfredmin.vs v3, v8, v2, v0.t
        vfmv.f.s ft1, v3
        csrr    t3, fflags
        fsh     ft1, 0(a4)
        sh      t3, 2(a4)
        csrwi   fflags, 0
        vfredmax.vs v3, v8, v2, v0.t
        vfmv.f.s ft1, v3
        csrr    t3, fflags
        fsh     ft1, 4(a4)
        sh      t3, 6(a4)
        addi    a4, a4, 8
        addi    s0, s0, 1
        li      t1, MINMAX_COUNT
        blt     s0, t1, 2b
        ret

        .data
        .align  4
scalars:
        .half   0xfffc, 0x7c01, 0xfe00, 0x7e00, 0x3c00, 0xbc00, 0x0000, 0x8000
        .half   0x7c00, 0xfc00, 0x0001, 0x7bff, 0x3555, 0xc000, 0x4000, 0x3800
result:
        .space  16 + 128 + 16

minmax_scalars:
        .half   0x7d00, 0xfd01, 0x7e55, 0xfe01, 0x7e00, 0x3c00, 0xc500, 0x7c00
        .half   0xfc00, 0x8000, 0x0001, 0x7bff
        .align  4
minmax_results:
        .space  (16 + 2) * MINMAX_COUNT * 8
