# =============================================================================
# stop_ff_vl.S : stops that remove a fault-only-first load
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# A block sets vl to 2, runs four instructions on it, then raises vl to 31
# for a fault-only-first load that does not fault. A stop whose candidate is
# acknowledged during the stop removes the load while its final vl may still
# be on its way, and vl must read 2 at the state check that follows.

        .set    ff_window, 40

.macro  ff_block offset, sew, lmul, csrs
        TB_STOP(\offset)
        vsetvli t0, s2, e\sew, m\lmul, ta, ma
        vrgatherei16.vv v20, v24, v4
        vsbc.vvm v28, v8, v12, v0
        vsmul.vv v8, v24, v8
        vssra.vv v20, v8, v0, v0.t
  .if \csrs
        csrwi   vxrm, 3
        csrwi   frm, 4
  .endif
        vsetivli t0, 31, e16, m4, tu, ma
        vle32ff.v v24, (a1)
        csrr    t1, vxsat
        mv      t2, t1
  .if \csrs
        csrwi   vxrm, 1
        csrwi   frm, 2
  .endif
.endm

.macro  ff_sweep sew, lmul, csrs
        .set    ff_offset, 1
  .rept ff_window
        ff_block ff_offset, \sew, \lmul, \csrs
        .set    ff_offset, ff_offset + 1
  .endr
.endm

        .text
        .globl  main
main:
        la_data a1, source
        li      s2, 2
        fixed_registers

        # The program of the fault report, then vl 2 at e32 and m1, whose
        # VLMAX of 4 is below the load's vl, then vxrm and frm written between
        # the candidate and the load
        ff_sweep 16, 4, 0
        ff_sweep 32, 1, 0
        csrwi   vxrm, 1
        csrwi   frm, 2
        ff_sweep 16, 4, 1

        ecall

        .data
        .align  4
source:
        .set    ff_fill, 0x3c6ef372
        .rept   32
        .word   ff_fill
        .set    ff_fill, (ff_fill * 1664525 + 1013904223) & 0xffffffff
        .endr
