# =============================================================================
# fixp_vxrm.S : averaging, scaling shifts and clips in every vxrm mode
# =============================================================================

#include "chv_test.h"

        .macro  KEEP
        vs2r.v  v16, (a1)
        addi    a1, a1, 32
        .endm

        .macro  ROUNDING_OPS
        .irp    op, vaaddu.vv, vaadd.vv, vasubu.vv, vasub.vv, vssrl.vv, vssra.vv
        \op     v16, v8, v12
        KEEP
        .endr
        .irp    op, vaaddu.vx, vaadd.vx, vasubu.vx, vasub.vx, vssrl.vx, vssra.vx
        \op     v16, v8, a0
        KEEP
        .endr
        .irp    shift, 0, 1, 3, 7, 15, 31
        vssrl.vi v16, v8, \shift
        KEEP
        vssra.vi v16, v8, \shift
        KEEP
        .endr
        .irp    op, vnclipu.wv, vnclip.wv
        \op     v16, v20, v12
        KEEP
        .endr
        .irp    op, vnclipu.wx, vnclip.wx
        \op     v16, v20, a0
        KEEP
        .endr
        vnclipu.wi v16, v20, 1
        KEEP
        vnclip.wi v16, v20, 4
        KEEP
        csrr    t2, vxsat
        csrwi   vxsat, 0

        # Saturation, with vxsat read back after each
        .irp    op, vsaddu.vv, vsadd.vv, vssubu.vv, vssub.vv
        \op     v16, v8, v12
        KEEP
        csrr    t2, vxsat
        csrwi   vxsat, 0
        .endr
        vsadd.vi v16, v8, -16
        csrr    t2, vcsr
        csrwi   vcsr, 0
        KEEP
        .endm

        .macro  ALL_MODES sew, vl
        li      a3, \vl
        vsetvli t0, a3, \sew, m1, ta, ma
        .irp    mode, 0, 1, 2, 3
        csrwi   vxrm, \mode
        li      a0, 5
        ROUNDING_OPS
        li      a0, 0x80000003
        ROUNDING_OPS
        .endr
        .endm

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a2, operands
        vl8re32.v v8, (a2)
        addi    t0, a2, 128
        vl8re32.v v16, (t0)
        la_data a1, result

        ALL_MODES e8, 16
        ALL_MODES e16, 7
        ALL_MODES e32, 3

        # vcsr write sets both fields
        csrwi   vcsr, 5
        csrr    t2, vxrm
        csrr    t3, vxsat
        ecall

        .data
        .align  4
operands:
        .word   0x00000000, 0xffffffff, 0x7fffffff, 0x80000000
        .word   0x7f7f8080, 0x807f7f80, 0x01ff02fe, 0xfe02ff01
        .word   0x00010001, 0xfffefffe, 0x40004000, 0xc000c000
        .set    value, 0x3c5a7e91
        .rept   52
        .word   value
        .set    value, (value * 19 + 0x0e0f) & 0xffffffff
        .endr
        .align  4
result:
        .space  20480
