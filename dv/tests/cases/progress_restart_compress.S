# =============================================================================
# progress_restart_compress.S : vcompress at LMUL 8 under periodic stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        # Every pass repeated, so that stops land inside the class
        .rept   6

        # SEW 8, 128 elements, selectors as loaded
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vcompress.vm v24, v8, v1
        vcompress.vm v8, v16, v2

        # SEW 16 and SEW 32
        li      a0, 64
        vsetvli t0, a0, e16, m8, ta, ma
        vcompress.vm v16, v24, v3
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vcompress.vm v24, v8, v4

        # Every element selected, and none
        vmset.m v5
        vmclr.m v6
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vcompress.vm v16, v24, v5
        vcompress.vm v8, v16, v6
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vcompress.vm v24, v16, v5
        .endr
        ecall
