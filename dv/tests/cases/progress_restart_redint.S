# =============================================================================
# progress_restart_redint.S : integer reductions at LMUL 8 under periodic stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        # Mask of the passes
        vmv1r.v v7, v0

        # Every pass repeated, so that stops land inside the class
        .rept   4
        vmv1r.v v0, v7

        # SEW 8, 128 elements, v0 as loaded
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vredsum.vs   v1, v8, v2
        vredmaxu.vs  v2, v16, v3, v0.t
        vwredsumu.vs v3, v24, v4
        vwredsum.vs  v4, v8, v5, v0.t

        # SEW 16, 64 elements
        li      a0, 64
        vsetvli t0, a0, e16, m8, ta, ma
        vredmin.vs   v5, v16, v6
        vredand.vs   v6, v24, v5, v0.t
        vwredsumu.vs v6, v8, v1
        vwredsum.vs  v1, v16, v2, v0.t

        # SEW 32, 32 elements
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vredxor.vs   v2, v24, v3
        vredminu.vs  v3, v8, v4, v0.t

        # Every element active under the mask
        vmset.m v0
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vredor.vs    v4, v16, v5, v0.t
        vwredsum.vs  v5, v24, v6, v0.t
        li      a0, 64
        vsetvli t0, a0, e16, m8, ta, ma
        vredmax.vs   v6, v8, v5, v0.t
        vwredsumu.vs v5, v16, v1, v0.t
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vredsum.vs   v1, v24, v2, v0.t
        .endr
        ecall
