# =============================================================================
# progress_restart_div8.S : divides at SEW 8 and LMUL 8 under periodic stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        # 128 elements, v0 as loaded
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vdivu.vv v24, v8, v16
        vrem.vv  v8, v16, v24, v0.t
        vdiv.vv  v16, v24, v8
        vremu.vv v24, v8, v16, v0.t

        # Every element active under the mask
        vmset.m v0
        vdiv.vv  v8, v16, v24, v0.t
        vremu.vv v16, v24, v8, v0.t
        ecall
