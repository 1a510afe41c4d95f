# =============================================================================
# stop_indexed_commit.S : stops behind a committed indexed access
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The older instruction of each block is an indexed access, so the stop
# waits for it whenever it has committed. The index EEW differs from the SEW
# in most sweeps, and some candidates are indexed accesses whose index reads
# start while the older access is still streaming.

        .text
        .globl  main
main:
        la_data a1, source
        la_data a2, buffer
        fixed_registers

        # Word offsets, last element first, in v8-v15 (32-bit) and v20-v21 (8-bit)
        li      t3, 31
        vsetvli t0, x0, e32, m8, ta, mu
        vid.v   v8
        vrsub.vx v8, v8, t3
        vsll.vi v8, v8, 2
        reverse_offsets 8, 2

        stop_sweep 8, "vluxei32.v v4, (a1), v8", "vadd.vv v6, v4, v4"
        stop_sweep 8, "vsuxei32.v v4, (a2), v8, v0.t", "vluxei32.v v6, (a2), v8"
        stop_sweep 8, "vluxei32.v v4, (a1), v8, v0.t", "vsuxei32.v v6, (a2), v8"
        stop_sweep 16, "vsoxei32.v v4, (a2), v8", "vloxei32.v v6, (a2), v8, v0.t"
        stop_sweep 32, "vluxei8.v v4, (a1), v20", "vsuxei8.v v6, (a2), v20"
        stop_sweep 8, "vsuxei8.v v4, (a2), v20", "vadd.vv v6, v4, v4"
        stop_sweep 8, "vluxei8.v v4, (a1), v20, v0.t", "vsoxei8.v v6, (a2), v20"

        ecall

        .data
        .align  4
source:
        .set    fill, 0x3c91e0a5
        .rept   32
        .word   fill
        .set    fill, (fill * 1103515245 + 12345) & 0xffffffff
        .endr
buffer:
        .space  128
