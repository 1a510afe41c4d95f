# =============================================================================
# kill_config.S : killed vsetvli and vxrm write ahead of dependent instructions
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a4, result
        li      a3, 100
        li      a0, 8
        vsetvli t0, a0, e32, m2, ta, ma
        csrwi   vxrm, 0
        vle32.v v2, (a1)
        addi    t1, a1, 32
        vle32.v v4, (t1)

        # Killed configuration, then its would-be consumers
        TB_KILL_BEGIN
        vsetvli x0, a3, e8, m8, ta, ma
        csrwi   vxrm, 3
        TB_KILL_END
        vaadd.vv v6, v2, v4
        vadd.vv v8, v2, v4
        vse32.v v6, (a4)
        addi    t1, a4, 32
        vse32.v v8, (t1)
        csrr    t2, vl
        csrr    t3, vxrm
        csrr    t4, vtype

        # Killed vsetvli with a destination, behind a store in progress
        addi    a4, a4, 64
        li      a0, 4
        vsetvli t0, a0, e16, m1, ta, ma
        vse16.v v2, (a4)
        TB_KILL_BEGIN
        vsetvli t5, a3, e32, m4, ta, ma
        vle32.v v12, (a1)
        csrwi   vxrm, 2
        TB_KILL_END
        vasub.vv v10, v2, v4
        addi    t1, a4, 16
        vse16.v v10, (t1)
        csrr    t2, vl
        csrr    t3, vxrm

        # Killed vstart write
        TB_KILL_BEGIN
        csrwi   vstart, 3
        TB_KILL_END
        vadd.vi v11, v2, 1
        addi    t1, a4, 32
        vse16.v v11, (t1)
        ecall

        .data
        .align  4
source:
        .set    value, 0x13579bdf
        .rept   16
        .word   value
        .set    value, (value * 11 + 0x0f1e) & 0xffffffff
        .endr
result:
        .space  160
