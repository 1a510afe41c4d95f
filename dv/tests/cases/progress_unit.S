# =============================================================================
# progress_unit.S : sparse unit-stride accesses under frequent stops
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a2, buffer
        la_data a3, masks
        la_data a4, loads
        la_data a5, result

        # Store data, 128 bytes
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vle8.v  v8, (a1)

        # Loaded bytes are odd, so the load destinations start even
        vmv.v.i v16, 0
        vmv.v.i v24, 0

        # Every element masked off
        vmclr.m v0
        vle8.v  v16, (a4), v0.t
        vse8.v  v8, (a2), v0.t
        vs8r.v  v16, (a5)

        # One active element in 16, from odd bases
        vlm.v   v0, (a3)
        addi    a4, a4, 131
        vle8.v  v24, (a4), v0.t
        addi    a2, a2, 129
        vse8.v  v8, (a2), v0.t
        addi    a5, a5, 128
        vs8r.v  v24, (a5)

        # One active element in 64
        addi    a3, a3, 16
        vlm.v   v0, (a3)
        addi    a4, a4, 130
        vle8.v  v16, (a4), v0.t
        addi    a2, a2, 130
        vse8.v  v8, (a2), v0.t
        addi    a5, a5, 128
        vs8r.v  v16, (a5)
        ecall

        .data
        .align  4

        # No source byte equals the 0xa5 fill of the store buffers
source:
        .set    index, 0
        .rept   128
        .byte   (index * 7 + 0x11) & 0xff
        .set    index, index + 1
        .endr
masks:
        .rept   8
        .byte   0x00, 0x10
        .endr
        .byte   0, 0, 0, 0, 0, 0x04, 0, 0, 0, 0, 0, 0, 0, 0x04, 0, 0
loads:
        .set    index, 0
        .rept   512
        .byte   ((index * 13 + 0x40) & 0xff) | 0x01
        .set    index, index + 1
        .endr
buffer:
        .fill   512, 1, 0xa5
result:
        .space  384
