# =============================================================================
# progress_restart_scan.S : mask scans of 128 elements under periodic stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a5, result

        # Mask of the passes
        vmv1r.v v15, v0

        # Every pass repeated, so that stops land inside the scans
        .rept   16
        vmv1r.v v0, v15

        # Sources and v0 as loaded
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vmsbf.m v1, v8
        vmsif.m v2, v9, v0.t
        vmsof.m v3, v10
        vcpop.m a1, v11
        vfirst.m a2, v12, v0.t

        # Sources without a set bit, so every scan runs to the end
        vmclr.m v13
        vmsbf.m v4, v13, v0.t
        vmsif.m v5, v13
        vmsof.m v6, v13, v0.t
        vfirst.m a3, v13
        vcpop.m a4, v13, v0.t

        # Every element active under the mask
        vmset.m v0
        vmsbf.m v7, v13, v0.t
        vcpop.m a6, v14, v0.t
        vfirst.m a7, v13, v0.t
        .endr

        # Scalar results of the last pass
        sw      a1, 0(a5)
        sw      a2, 4(a5)
        sw      a3, 8(a5)
        sw      a4, 12(a5)
        sw      a6, 16(a5)
        sw      a7, 20(a5)
        ecall

        .data
        .align  4
result:
        .space  32
