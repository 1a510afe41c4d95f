# =============================================================================
# stop_ff_misalign.S : stops around misaligned fault-only-first loads
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The base 0xA001 is misaligned for e16. With elements 0 to 4 masked off the
# load trims vl from 16 to 5 at its first active element. A stop that removes
# the load must leave vl at 16.

        .set    misalign_window, 40

.macro  misalign_block offset, older
        TB_STOP(\offset)
        vsetvli t0, s3, e16, m2, ta, mu
        \older
        vle16ff.v v16, (a2), v0.t
        csrr    t1, vxsat
        mv      t2, t1
.endm

.macro  misalign_sweep older
        .set    misalign_offset, 1
  .rept misalign_window
        misalign_block misalign_offset, "\older"
        .set    misalign_offset, misalign_offset + 1
  .endr
.endm

        .text
        .globl  main
main:
        li      a2, 0xa001
        li      s3, 20
        fixed_registers

        # First active element 5
        vsetivli x0, 1, e32, m1, ta, ma
        li      t3, 0xffe0
        vmv.s.x v0, t3
        misalign_sweep "vredsum.vs v24, v8, v24"
        misalign_sweep "vadd.vv v24, v8, v24"

        misalign_block 1, "vadd.vv v24, v8, v24"
        ecall
