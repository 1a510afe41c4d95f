# =============================================================================
# mul_div.S : multiply, multiply-add, vsmul and divide at every SEW
# =============================================================================

#include "chv_test.h"

        .macro  KEEP
        vs2r.v  v16, (a1)
        addi    a1, a1, 32
        .endm

        .macro  MUL_OPS
        .irp    op, vmul.vv, vmulh.vv, vmulhu.vv, vmulhsu.vv, vdivu.vv, vdiv.vv, vremu.vv, vrem.vv, vsmul.vv, vwmul.vv, vwmulu.vv, vwmulsu.vv
        \op     v16, v8, v12
        KEEP
        .endr
        .irp    op, vmul.vx, vmulh.vx, vmulhu.vx, vmulhsu.vx, vdivu.vx, vdiv.vx, vremu.vx, vrem.vx, vsmul.vx, vwmul.vx, vwmulu.vx, vwmulsu.vx
        \op     v16, v8, a0
        KEEP
        .endr
        .irp    op, vmacc.vv, vnmsac.vv, vmadd.vv, vnmsub.vv, vwmacc.vv, vwmaccu.vv, vwmaccsu.vv
        \op     v16, v12, v8
        KEEP
        .endr
        .irp    op, vmacc.vx, vnmsac.vx, vmadd.vx, vnmsub.vx, vwmacc.vx, vwmaccu.vx, vwmaccsu.vx, vwmaccus.vx
        \op     v16, a0, v8
        KEEP
        .endr
        csrr    t2, vxsat
        csrwi   vxsat, 0
        .endm

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a2, operands
        vl8re32.v v8, (a2)
        la_data a1, result
        li      a0, 0x80000007
        .irp    sew, e8, e16, e32
        li      a3, 64
        vsetvli t0, a3, \sew, m1, ta, ma
        MUL_OPS
        .endr
        ecall

        .data
        .align  4
operands:
        .word   0x00000000, 0xffffffff, 0x7fffffff, 0x80000000
        .word   0x7f7f8080, 0x807f7f80, 0x01ff02fe, 0xfe02ff01
        .set    value, 0x1d2c3b4a
        .rept   24
        .word   value
        .set    value, (value * 23 + 0x0c0d) & 0xffffffff
        .endr
        .align  4
result:
        .space  4096
