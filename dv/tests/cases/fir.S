# =============================================================================
# fir.S : Q15 FIR filter on widening multiply-adds
# =============================================================================

#include "chv_test.h"

#define TAPS    8
#define OUTPUTS 70

        .text
        .globl  main
main:
        la_data a1, taps
        la_data a2, samples
        la_data a3, filtered
        li      a4, OUTPUTS
        csrwi   vxrm, 0

        # Coefficients stay in scalar registers
        lh      s2, 0(a1)
        lh      s3, 2(a1)
        lh      s4, 4(a1)
        lh      s5, 6(a1)
        lh      s6, 8(a1)
        lh      s7, 10(a1)
        lh      s8, 12(a1)
        lh      s9, 14(a1)

        # One strip of outputs per pass, inputs in two alternating groups
strip:
        vsetvli t0, a4, e16, m4, ta, ma
        vle16.v v8, (a2)
        addi    t1, a2, 2
        vle16.v v12, (t1)
        addi    t1, a2, 4
        vwmul.vx v16, v8, s2
        vle16.v v8, (t1)
        vwmacc.vx v16, s3, v12
        addi    t1, a2, 6
        vle16.v v12, (t1)
        vwmacc.vx v16, s4, v8
        addi    t1, a2, 8
        vle16.v v8, (t1)
        vwmacc.vx v16, s5, v12
        addi    t1, a2, 10
        vle16.v v12, (t1)
        vwmacc.vx v16, s6, v8
        addi    t1, a2, 12
        vle16.v v8, (t1)
        vwmacc.vx v16, s7, v12
        addi    t1, a2, 14
        vle16.v v12, (t1)
        vwmacc.vx v16, s8, v8
        vwmacc.vx v16, s9, v12

        # Round and saturate back to Q15
        vnclip.wi v4, v16, 15
        vse16.v v4, (a3)
        slli    t2, t0, 1
        add     a2, a2, t2
        add     a3, a3, t2
        sub     a4, a4, t0
        bnez    a4, strip

        csrr    a0, vxsat
        la_data t1, status
        sw      a0, 0(t1)
        ecall

        .data
        .align  4
taps:
        .half   0x0d2f, 0x1a54, 0x2b11, 0x3f02, 0x3f02, 0x2b11, 0x1a54, 0x0d2f
samples:
        .set    value, 0x1234
        .rept   OUTPUTS + TAPS
        .half   value
        .set    value, (value * 25173 + 13849) & 0xffff
        .endr
        .align  4
filtered:
        .space  2 * OUTPUTS
        .align  4
status:
        .word   0
