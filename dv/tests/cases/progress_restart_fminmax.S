# =============================================================================
# progress_restart_fminmax.S : FP16 min and max reductions under periodic stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        # Mask of the passes
        vmv1r.v v7, v0

        # Every pass repeated, so that stops land inside the class
        .rept   3
        vmv1r.v v0, v7

        # 64 elements, v0 as loaded
        li      a0, 64
        vsetvli t0, a0, e16, m8, ta, ma
        vfredmin.vs  v1, v8, v2
        vfredmax.vs  v2, v16, v3, v0.t
        vfredmax.vs  v3, v24, v4

        # Every element active under the mask
        vmset.m v0
        vfredmin.vs  v4, v8, v5, v0.t
        vfredmax.vs  v5, v16, v6, v0.t
        .endr
        ecall
