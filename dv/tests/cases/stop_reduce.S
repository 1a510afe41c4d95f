# =============================================================================
# stop_reduce.S : stops during reductions and mask scans
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a5, result

        # Reductions restart from element zero
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        TB_STOP(5)
        vredsum.vs v1, v8, v2
        TB_STOP(20)
        vredmaxu.vs v3, v16, v1
        TB_STOP(12)
        vwredsum.vs v4, v24, v5
        vadd.vv v8, v8, v16
        TB_STOP(0)
        vredxor.vs v6, v8, v3

        li      a0, 64
        vsetvli t0, a0, e16, m8, ta, ma
        TB_STOP(8)
        vwredsumu.vs v7, v16, v7
        TB_STOP(30)
        vredminu.vs v9, v24, v9

        vsetivli x0, 4, e32, m1, ta, ma
        vs8r.v  v0, (a5)
        addi    a5, a5, 128
        vs2r.v  v8, (a5)
        ecall

        .data
        .align  4
result:
        .space  160
