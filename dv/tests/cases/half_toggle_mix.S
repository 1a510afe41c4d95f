# =============================================================================
# half_toggle_mix.S : every unit at work under fast width changes
# =============================================================================

#include "chv_test.h"
#include "half_toggle.inc"

# A load, an FP16 multiply-add, a multiply-add and an add chained on it, the
# four FP16 reductions and an integer one, a gather of the FP16 result and a
# store of it, at e16 with LMUL 2. The accumulators carry every block into the
# next, the store goes to a new address in every block, and the reductions come
# back through vfmv.f.s and vmv.x.s, so every block is compared.

.macro  mix_block offset
        TB_HALF(\offset)
        vsetvli t0, a0, e16, m2, ta, ma
        vle16.v v4, (a1)
        vfmacc.vf v8, f0, v16
        vmacc.vv v12, v20, v4
        vadd.vv v28, v28, v12
        vfredosum.vs v1, v8, v2
        vfredusum.vs v3, v8, v2
        vfredmin.vs v5, v8, v1
        vfredmax.vs v6, v16, v3
        vredsum.vs v7, v12, v7
        vrgather.vv v24, v8, v20
        vse16.v v24, (a2)
        vfmv.f.s ft1, v1
        vfmv.f.s ft2, v3
        vfmv.f.s ft3, v5
        vfmv.f.s ft4, v6
        vmv.x.s t3, v7
        csrr    t1, fflags
        mv      t2, t1
        addi    a2, a2, 32
.endm

        .text
        .globl  main
main:
        fp16_table mix_accumulators, 16, 0x2545f491
        fp16_table mix_sources, 16, 0x6b8b4567
        int16_table mix_integers, 48, 0x327b23c6

        li      a0, 16
        vsetvli t0, a0, e16, m2, ta, ma
        la_data t3, mix_accumulators
        vle16.v v8, (t3)
        la_data t3, mix_sources
        vle16.v v16, (t3)
        la_data a1, mix_integers
        addi    t3, a1, 32
        vle16.v v12, (t3)
        addi    t3, a1, 64
        vle16.v v28, (t3)

        # Gather indices from the last element down, so the first element
        # needs the last result of the multiply-add
        addi    t3, a0, -1
        vid.v   v20
        vrsub.vx v20, v20, t3

        # Scalars of the reductions
        vsetivli x0, 1, e16, m1, ta, ma
        li      t3, 0x3c00
        vmv.s.x v2, t3
        li      t3, 0x1234
        vmv.s.x v7, t3
        li      t3, 0x3c01
        fmv.h.x f0, t3
        la_data a2, mix_stores

        half_sweep mix_block, 220, 2
        ecall

        .data
        .align  4
mix_stores:
        .space  32 * 220
