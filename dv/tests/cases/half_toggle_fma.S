# =============================================================================
# half_toggle_fma.S : FP16 multiply-adds under fast width changes
# =============================================================================

#include "chv_test.h"
#include "half_toggle.inc"

# A multiply-add with a scalar operand and a multiply that reads its result,
# each over 64 elements at LMUL 8, with a width pattern at every offset

.macro  fma_block offset
        TB_HALF(\offset)
        vsetvli t0, a0, e16, m8, ta, ma
        vfmacc.vf v8, f0, v16
        vfmul.vv v24, v16, v8
        csrr    t1, fflags
        mv      t2, t1
.endm

        .text
        .globl  main
main:
        fp16_table fma_accumulators, 64, 0x2545f491
        fp16_table fma_sources, 64, 0x6b8b4567

        li      a0, 64
        vsetvli t0, a0, e16, m8, ta, ma
        la_data t3, fma_accumulators
        vle16.v v8, (t3)
        la_data t3, fma_sources
        vle16.v v16, (t3)
        li      t3, 0x3c01
        fmv.h.x f0, t3

        half_sweep fma_block, 96
        ecall
