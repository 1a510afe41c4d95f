# =============================================================================
# stop_vxsat.S : vxsat of the elements written before a stop
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, late
        la_data a2, early
        la_data a5, result

        # Only the last elements saturate, so vxsat is clear at the stop
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vle8.v  v8, (a1)
        csrwi   vxsat, 0
        TB_STOP(6)
        vsadd.vv v16, v8, v8
        csrr    s0, vxsat

        # Only the first elements saturate, so vxsat is set at the stop
        vle8.v  v8, (a2)
        csrwi   vxsat, 0
        TB_STOP(14)
        vsaddu.vv v24, v8, v8
        csrr    s1, vxsat

        # Narrowing clip, stopped early
        li      a0, 64
        vsetvli t0, a0, e8, m4, ta, ma
        csrwi   vxsat, 0
        csrwi   vxrm, 1
        TB_STOP(5)
        vnclip.wi v4, v24, 2
        csrr    s2, vxsat

        sw      s0, 0(a5)
        sw      s1, 4(a5)
        sw      s2, 8(a5)
        addi    a5, a5, 16
        vs8r.v  v16, (a5)
        addi    a5, a5, 128
        vs8r.v  v24, (a5)
        addi    a5, a5, 128
        vs4r.v  v4, (a5)
        ecall

        .data
        .align  4
late:
        .rept   120
        .byte   0x11
        .endr
        .rept   8
        .byte   0x70
        .endr
early:
        .rept   8
        .byte   0xf0
        .endr
        .rept   120
        .byte   0x21
        .endr
result:
        .space  336
