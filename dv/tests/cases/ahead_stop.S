# =============================================================================
# ahead_stop.S : stops while loads stream or wait behind a divide
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a5, result
        li      a0, 32
        li      s0, 0

        # The load is the restart candidate, stopped while it streams
        vsetvli x0, a0, e32, m8, ta, ma
        .irp    delay, 1, 3, 6, 10, 15, 21
        TB_STOP(\delay)
        vle32.v v8, (a1)
        vadd.vi v16, v8, 1
        addi    s0, s0, 1
        .endr

        # The load is younger than the divide that the stop halts
        .irp    delay, 8, 24, 60
        vsetivli x0, 4, e32, m1, ta, ma
        TB_STOP(\delay)
        vdivu.vv v1, v2, v3
        vsetvli x0, a0, e32, m8, ta, ma
        vle32.v v8, (a1)
        vse32.v v16, (a5)
        addi    s0, s0, 1
        .endr

        # Stops around the end of the divide, so that the load becomes the
        # restart candidate with its first words already at hand
        .irp    delay, 150, 153, 156, 158, 160, 162, 165, 170
        vsetivli x0, 4, e32, m1, ta, ma
        TB_STOP(\delay)
        vdivu.vv v1, v2, v3
        vsetvli x0, a0, e32, m8, ta, ma
        vle32.v v8, (a1)
        vadd.vv v24, v24, v8
        addi    s0, s0, 1
        .endr

        # Stops while a byte load from vstart 5 waits on the write limit of an
        # older gather, which reads the load's destination as its source until
        # it ends
        li      t1, 128
        .irp    delay, 198, 199, 200, 201, 202, 203, 204
        vsetvli x0, t1, e8, m8, ta, ma
        TB_STOP(\delay)
        vrgather.vv v24, v8, v16
        csrwi   vstart, 5
        vle8.v  v8, (a1)
        vadd.vv v16, v16, v8
        addi    s0, s0, 1
        .endr

        vs8r.v  v24, (a5)
        ecall

        .data
        .align  4
source:
        .set    value, 0x2468ace1
        .rept   32
        .word   value
        .set    value, (value * 7 + 0x65) & 0xffffffff
        .endr
result:
        .space  128
