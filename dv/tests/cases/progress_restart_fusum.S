# =============================================================================
# progress_restart_fusum.S : FP16 unordered sums at LMUL 8 under periodic stops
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
        vfredusum.vs v1, v8, v2
        vfredusum.vs v2, v16, v3, v0.t
        vfredusum.vs v3, v24, v4

        # Every element active under the mask
        vmset.m v0
        vfredusum.vs v4, v8, v5, v0.t
        vfredusum.vs v5, v16, v6, v0.t
        .endr
        ecall
