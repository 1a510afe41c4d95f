# =============================================================================
# progress_restart_iota.S : viota at LMUL 8 under periodic stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        # Mask of the passes
        vmv1r.v v7, v0

        # Every pass repeated, so that stops land inside the class
        .rept   6
        vmv1r.v v0, v7

        # SEW 8, 128 elements, sources and v0 as loaded
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        viota.m v8, v1
        viota.m v16, v2, v0.t

        # SEW 16 and SEW 32
        li      a0, 64
        vsetvli t0, a0, e16, m8, ta, ma
        viota.m v24, v3
        viota.m v8, v4, v0.t
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        viota.m v16, v5, v0.t

        # Every element active under the mask, every source bit set
        vmset.m v0
        vmset.m v6
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        viota.m v24, v6, v0.t
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        viota.m v8, v6, v0.t
        .endr
        ecall
