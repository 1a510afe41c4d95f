# =============================================================================
# indexed_bound.S : indexed accesses under the progress check
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The testbench denies 0xa040-0xa07f
#define AREA      0xa000

# An older integer or multiply instruction runs ahead of each access, so its
# register-file reads and writes compete with the index and store data reads
# of the access. Neither is linked to an access that stays clear of v24-v31.
.macro  indexed_case sew, lmul, access
        vsetvli t0, x0, e8, m8, ta, mu
        vadd.vv v24, v24, v24
        vsetvli t0, x0, e\sew, m\lmul, ta, mu
        \access
        vsetvli t0, x0, e32, m2, ta, mu
        vmacc.vv v28, v30, v30
        vsetvli t0, x0, e\sew, m\lmul, ta, mu
        \access
.endm

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, source
        la_data a2, buffer
        fixed_registers

        # Word offsets, last element first, in v8-v15 (32-bit), v16-v19 (16-bit)
        # and v20-v21 (8-bit)
        li      t3, 31
        vsetvli t0, x0, e32, m8, ta, mu
        vid.v   v8
        vrsub.vx v8, v8, t3
        vsll.vi v8, v8, 2
        vsetvli t0, x0, e16, m4, ta, mu
        vid.v   v16
        vrsub.vx v16, v16, t3
        vsll.vi v16, v16, 2
        reverse_offsets 8, 2

        # Index EEW above SEW
        indexed_case 8, 2, "vluxei32.v v4, (a1), v8"
        indexed_case 8, 2, "vluxei32.v v4, (a1), v8, v0.t"
        indexed_case 8, 2, "vsuxei32.v v4, (a2), v8"
        indexed_case 8, 2, "vsoxei32.v v4, (a2), v8, v0.t"
        indexed_case 8, 2, "vloxei16.v v4, (a1), v16"
        indexed_case 16, 2, "vluxei32.v v4, (a1), v8"
        indexed_case 16, 2, "vsuxei32.v v4, (a2), v8, v0.t"

        # Index EEW below SEW
        indexed_case 32, 2, "vluxei8.v v4, (a1), v20"
        indexed_case 32, 2, "vsuxei8.v v4, (a2), v20, v0.t"
        indexed_case 16, 4, "vluxei8.v v4, (a1), v20, v0.t"
        indexed_case 32, 8, "vsoxei16.v v24, (a2), v16"

        # Index EEW equal to SEW 8, the most elements per data EG
        indexed_case 8, 2, "vsuxei8.v v4, (a2), v20"
        indexed_case 8, 2, "vluxei8.v v4, (a1), v20, v0.t"

        # Alone in the sequencer, so no older entry adds to the bound
        vsetvli t0, x0, e8, m2, ta, mu
        csrr    t1, vxsat
        vsuxei8.v v4, (a2), v20
        csrr    t1, vxsat
        vsoxei8.v v6, (a2), v20, v0.t
        csrr    t1, vxsat
        vluxei8.v v6, (a1), v20
        csrr    t1, vxsat
        vsuxei32.v v4, (a2), v8
        csrr    t1, vxsat

        # Short accesses, checked in full before they may write, behind three
        # units that read every cycle
        .irp    count, 4, 5, 8
        li      a0, \count
        vsetvli t0, x0, e8, m8, ta, mu
        vadd.vv v24, v24, v24
        vsetvli t0, x0, e8, m2, ta, mu
        vrgather.vv v16, v18, v20
        vsetvli t0, x0, e16, m2, ta, mu
        vmacc.vv v12, v14, v14
        vsetvli t0, a0, e8, m1, ta, mu
        vsuxei8.v v4, (a2), v20
        vsetvli t0, x0, e8, m8, ta, mu
        vadd.vv v24, v24, v24
        vsetvli t0, x0, e16, m2, ta, mu
        vmacc.vv v12, v14, v14
        vsetvli t0, a0, e8, m1, ta, mu
        vluxei8.v v5, (a1), v20
        vsetvli t0, a0, e32, m1, ta, mu
        vsuxei8.v v4, (a2), v20, v0.t
        .endr

        # Back to back, so the index reads of each access start early
        vsetvli t0, x0, e8, m2, ta, mu
        vsuxei32.v v4, (a2), v8
        vluxei32.v v6, (a2), v8
        vsoxei32.v v6, (a2), v8, v0.t
        vloxei32.v v2, (a1), v8
        vluxei32.v v4, (a1), v8, v0.t
        vsuxei32.v v2, (a2), v8
        vsetvli t0, x0, e32, m2, ta, mu
        vsuxei8.v v4, (a2), v20
        vluxei8.v v6, (a2), v20, v0.t
        vsuxei8.v v6, (a2), v20
        vsetvli t0, x0, e16, m2, ta, mu
        vluxei32.v v2, (a1), v8
        vsuxei32.v v2, (a2), v8
        vluxei32.v v6, (a2), v8

        # Indices written just ahead of the access that reads them, by an
        # indexed load and by an add behind a streaming indexed store
        la_data a4, offsets
        vsetvli t0, x0, e32, m2, ta, mu
        vluxei8.v v12, (a4), v20
        vluxei32.v v4, (a1), v12
        vsuxei32.v v4, (a2), v12, v0.t
        vsetvli t0, x0, e32, m8, ta, mu
        vluxei8.v v24, (a4), v20
        vsetvli t0, x0, e8, m2, ta, mu
        vluxei32.v v4, (a1), v24
        vsuxei32.v v6, (a2), v24
        vsuxei32.v v4, (a2), v8
        vxor.vi v20, v20, 4
        vluxei8.v v6, (a1), v20
        vsuxei8.v v6, (a2), v20, v0.t
        vxor.vi v20, v20, 4

        # Element 8 fails its check, then the next access must still finish
        li      a3, AREA + 0x20
        vsetvli t0, x0, e8, m2, ta, mu
        vluxei32.v v4, (a3), v8
        vsuxei32.v v6, (a2), v8
        vsuxei32.v v6, (a3), v8, v0.t
        vluxei32.v v2, (a1), v8

        # Every element masked off
        vsetvli t0, x0, e8, m1, ta, mu
        vmv.v.i v0, 0
        vsetvli t0, x0, e8, m2, ta, mu
        vluxei32.v v4, (a1), v8, v0.t
        vsuxei32.v v4, (a2), v8, v0.t
        vsetvli t0, x0, e32, m2, ta, mu
        vsuxei8.v v4, (a2), v20, v0.t
        vluxei8.v v6, (a1), v20, v0.t
        vadd.vv v2, v6, v4

        vs8r.v  v0, (a2)
        ecall

        .data
        .align  4
source:
        .set    fill, 0x6b3a19d7
        .rept   32
        .word   fill
        .set    fill, (fill * 1103515245 + 12345) & 0xffffffff
        .endr
buffer:
        .space  128
offsets:
        .set    index, 0
        .rept   32
        .word   ((index * 13) % 32) * 4
        .set    index, index + 1
        .endr
