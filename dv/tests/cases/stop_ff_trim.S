# =============================================================================
# stop_ff_trim.S : stops that remove a trimmed fault-only-first load
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The PMP denies 0xA040 to 0xA07F, so the load from 0xA03B trims vl from 28
# to 5. A stop that removes the load must leave vl at 28.

        .set    trim_window, 40

.macro  trim_block offset, older
        TB_STOP(\offset)
        vsetvli t0, s3, e8, m2, ta, ma
        \older
        vle8ff.v v16, (a2)
        csrr    t1, vxsat
        mv      t2, t1
.endm

.macro  trim_sweep older
        .set    trim_offset, 1
  .rept trim_window
        trim_block trim_offset, "\older"
        .set    trim_offset, trim_offset + 1
  .endr
.endm

        .text
        .globl  main
main:
        li      a2, 0xa03b
        li      s3, 28
        fixed_registers

        # The reduction of the fault report, then an add, which is halted
        # rather than started again
        trim_sweep "vredsum.vs v24, v8, v24"
        trim_sweep "vadd.vv v24, v8, v24"

        # The core waits at a stop hint until the stop of the last block is
        # taken, so one more block keeps the program from ending before it
        trim_block 1, "vadd.vv v24, v8, v24"

        ecall
